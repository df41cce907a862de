module lnh_ram_tb #(
    parameter int unsigned WIDTH  = 288,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

`ifdef LNH_TB_TWO_PORT
  localparam bit TWO_PORT = 1'b1;
`else
  localparam bit TWO_PORT = 1'b0;
`endif
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [WIDTH-1:0] word_t;

  logic clk = 1'b0;
  logic en;
  logic we;
  logic re;
  logic [AddrWidth-1:0] waddr;
  logic [AddrWidth-1:0] raddr;
  word_t wdata;
  word_t rdata;

`ifdef LNH_TB_TWO_PORT
  lnh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );
`else
  // one port: the write address is the port address
  lnh_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .en_i   (en),
      .we_i   (we),
      .addr_i (waddr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );
`endif

  always #5 clk = !clk;

  string name = "ram";
  int errors = 0;
  string first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | word_t'($urandom);
    return word;
  endfunction

  // reference contents
  word_t model[DEPTH];
  bit known[DEPTH];
  word_t expected;
  bit expected_known = 1'b0;
  int reads_checked = 0;
  int collisions = 0;

  task automatic idle();
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
  endtask

  task automatic write_word(input int unsigned addr, input word_t word);
    @(negedge clk);
    idle();
    en = 1'b1;
    we = 1'b1;
    waddr = AddrWidth'(addr);
    wdata = word;
    @(negedge clk);
    idle();
    model[addr] = word;
    known[addr] = 1'b1;
  endtask

  task automatic read_word(input int unsigned addr, output word_t word);
    @(negedge clk);
    idle();
    en = 1'b1;
    re = 1'b1;
    if (TWO_PORT) raddr = AddrWidth'(addr);
    else waddr = AddrWidth'(addr);
    @(negedge clk);
    idle();
    word = rdata;
  endtask

`ifndef LNH_FAKERAM
  task automatic backdoor_checks();
    word_t word;
    word_t first_fill[DEPTH];
    int ones = 0;

    // random fill is repeatable and not constant
    dut.fill_random(7);
    for (int a = 0; a < DEPTH; a++) begin
      read_word(a, first_fill[a]);
      ones += $countones(first_fill[a]);
    end
    if (ones < WIDTH * DEPTH / 4 || ones > WIDTH * DEPTH * 3 / 4)
      fail($sformatf("fill_random set %0d of %0d bits", ones, WIDTH * DEPTH));
    dut.fill_random(7);
    for (int a = 0; a < DEPTH; a++) begin
      read_word(a, word);
      if (word != first_fill[a]) fail($sformatf("fill_random(7) differs at %0d", a));
    end

    // every bit of a few words flips and flips back
    for (int a = 0; a < DEPTH; a += (DEPTH / 3) + 1) begin
      write_word(a, random_word());
      for (int b = 0; b < WIDTH; b++) begin
        dut.flip_bit(AddrWidth'(a), b);
        read_word(a, word);
        if (word != (model[a] ^ (word_t'(1) << b)))
          fail($sformatf("flip_bit(%0d, %0d) read %h", a, b, word));
        dut.flip_bit(AddrWidth'(a), b);
      end
      read_word(a, word);
      if (word != model[a]) fail($sformatf("word %0d not restored after flips", a));
    end
  endtask
`endif

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    idle();
    waddr = '0;
    raddr = '0;
    wdata = '0;
    foreach (known[a]) known[a] = 1'b0;
    repeat (2) @(negedge clk);

`ifndef LNH_FAKERAM
    backdoor_checks();
`endif

    // random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      word_t old_word;
      bit read_now;

      @(negedge clk);

      // the previous read, or the held word
      if (expected_known) begin
        if (rdata != expected)
          fail($sformatf("cycle %0d: read %h, expected %h", cycle, rdata, expected));
        reads_checked++;
      end

      idle();
      if (TWO_PORT) begin
        we = $urandom_range(99) < 50;
        re = $urandom_range(99) < 50;
        waddr = AddrWidth'($urandom_range(DEPTH - 1));
        raddr = ($urandom_range(99) < 30) ? waddr : AddrWidth'($urandom_range(DEPTH - 1));
        read_now = re;
        if (we && re && raddr == waddr) collisions++;
      end else begin
        en = $urandom_range(99) < 70;
        we = $urandom_range(99) < 50;
        waddr = AddrWidth'($urandom_range(DEPTH - 1));
        read_now = en && !we;
      end
      wdata = random_word();

      // a read returns the contents before this cycle's write
      old_word = model[TWO_PORT?raddr : waddr];
      if (read_now) begin
        expected = old_word;
        expected_known = known[TWO_PORT?raddr : waddr];
      end
      if (we && (TWO_PORT || en)) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
      end
    end

    if (reads_checked < int'(CYCLES / 4)) fail($sformatf("only %0d reads checked", reads_checked));
    if (TWO_PORT && collisions == 0) fail("no read met a write to the same address");

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(10 * (CYCLES + 4 * DEPTH * (WIDTH + 4) + 1000));
    $display("FAIL %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
