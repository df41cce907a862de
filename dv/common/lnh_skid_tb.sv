module lnh_skid_tb #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

  typedef struct packed {
    logic [7:0] payload;
    logic [3:0] tag;
  } entry_t;

  localparam int unsigned DEPTH = 2;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   in_valid;
  logic   in_ready;
  entry_t in_data;
  logic   out_valid;
  logic   out_ready;
  entry_t out_data;

  lnh_skid #(
      .T(entry_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  always #5 clk = !clk;

  string name = "skid";
  int errors = 0;
  string first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  // reference queue
  entry_t model[$];
  bit ready_armed;
  bit push = 1'b0;
  bit pop = 1'b0;

  int pushes = 0;
  int pops = 0;
  int both = 0;
  int full_seen = 0;
  int streamed = 0;
  int busy_resets = 0;

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    ready_armed = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned mode;

      @(negedge clk);

      // account for the edge that just passed
      if (pop) model.pop_front();
      if (push) model.push_back(in_data);
      if (push) pushes++;
      if (pop) pops++;
      if (push && pop) both++;
      if (rst_n) ready_armed = 1'b1;

      // compare
      if (!rst_n) begin
        if (in_ready || out_valid)
          fail($sformatf("cycle %0d: ready or valid high in reset", cycle));
      end else begin
        if (out_valid != (model.size() != 0))
          fail($sformatf("cycle %0d: out_valid %0b, model holds %0d", cycle, out_valid, model.size()
               ));
        if (ready_armed && in_ready != (model.size() < DEPTH))
          fail($sformatf("cycle %0d: in_ready %0b, model holds %0d", cycle, in_ready, model.size()
               ));
        if (out_valid && model.size() != 0 && out_data != model[0])
          fail($sformatf("cycle %0d: data %h, expected %h", cycle, out_data, model[0]));
        if (model.size() == DEPTH) full_seen++;
      end

      // reset in mid-traffic now and then
      if (rst_n && model.size() != 0 && $urandom_range(999) == 0) begin
        rst_n = 1'b0;
        model.delete();
        ready_armed = 1'b0;
        busy_resets++;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end

      // stimulus: light, heavy and random backpressure, then a full-rate stream
      mode = (cycle / 500) % 4;
      in_valid = $urandom_range(99) < (mode == 1 ? 90 : 50);
      in_data = entry_t'($urandom);
      out_ready = $urandom_range(99) < (mode == 0 ? 90 : mode == 1 ? 20 : 50);
      if (mode == 3) begin
        in_valid  = 1'b1;
        out_ready = 1'b1;
      end

      // handshakes seen by the next edge
      push = rst_n && in_valid && in_ready;
      pop  = rst_n && out_valid && out_ready;
      if (mode == 3 && push && pop) streamed++;
    end

    if (pushes < int'(CYCLES / 5)) fail($sformatf("only %0d pushes", pushes));
    if (both == 0 && DEPTH > 1) fail("push and pop never met");
    if (full_seen == 0) fail("never full");
    if (busy_resets == 0) fail("no reset under traffic");
    if (streamed < int'(CYCLES / 4) - 100)
      fail($sformatf("only %0d transfers in stream phases", streamed));

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(10 * (CYCLES + 1000));
    $display("FAIL %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
