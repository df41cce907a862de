module lnh_rr_arb_tb #(
    parameter int unsigned N = 4,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] req;
  logic take;
  logic [N-1:0] grant;
  logic [IndexWidth-1:0] grant_idx;
  logic valid;

  lnh_rr_arb #(
      .N(N)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .take_i     (take),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (valid)
  );

  always #5 clk = !clk;

  string name = "rr_arb";
  int errors = 0;
  string first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  // reference pointer and waiting counts
  int unsigned pointer;
  int unsigned waited[N];
  int unsigned expected;
  bit expected_valid;
  int takes = 0;
  int busy_resets = 0;
  int max_wait = 0;

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    req = '0;
    take = 1'b0;
    pointer = 0;
    foreach (waited[i]) waited[i] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // the take of the previous cycle moved the pointer
      if (rst_n && take && expected_valid) begin
        pointer = (expected + 1) % N;
        takes++;
        for (int i = 0; i < N; i++) begin
          if (i == int'(expected)) waited[i] = 0;
          else if (req[i]) waited[i]++;
          if (int'(waited[i]) > max_wait) max_wait = waited[i];
          if (waited[i] > N - 1)
            fail($sformatf("cycle %0d: requester %0d passed over %0d times", cycle, i, waited[i]));
        end
        req[expected] = 1'b0;
      end

      // reset in mid-traffic now and then
      if (rst_n && req != '0 && $urandom_range(999) == 0) begin
        rst_n   = 1'b0;
        pointer = 0;
        foreach (waited[i]) waited[i] = 0;
        busy_resets++;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end

      // requests are held until taken, apart from a rare withdrawal
      for (int i = 0; i < N; i++) begin
        if (!req[i] && $urandom_range(99) < 30) req[i] = 1'b1;
        else if (req[i] && $urandom_range(99) == 0) begin
          req[i] = 1'b0;
          waited[i] = 0;
        end
      end
      take = $urandom_range(99) < 60;

      expected_valid = req != '0;
      expected = 0;
      for (int k = N - 1; k >= 0; k--) begin
        if (req[(pointer+k)%N]) expected = (pointer + k) % N;
      end

      #1;
      if (valid != expected_valid) fail($sformatf("cycle %0d: valid %0b", cycle, valid));
      if (expected_valid && (grant != (N'(1) << expected) || grant_idx != IndexWidth'(expected)))
        fail($sformatf(
             "cycle %0d: grant %b index %0d, expected %0d", cycle, grant, grant_idx, expected));
      if (!expected_valid && grant != '0)
        fail($sformatf("cycle %0d: grant without request", cycle));
      if (!expected_valid) take = 1'b0;
    end

    if (takes < int'(CYCLES / 10)) fail($sformatf("only %0d takes", takes));
    if (busy_resets == 0) fail("no reset under traffic");
    if (N > 2 && max_wait < 2) fail("no requester ever waited");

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
