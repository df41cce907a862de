module lnh_rst_sync_tb #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned PULSES = 200
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_sync_n;

  lnh_rst_sync dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  always #5 clk = !clk;

  string name = "rst_sync";
  int errors = 0;
  string first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  // reset changes never coincide with a clock edge
  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) fail("output high while reset is asserted at start");
    #($urandom_range(8));

    for (int pulse = 0; pulse < PULSES; pulse++) begin
      int edges;
      int held;

      rst_n = 1'b1;
      edges = 0;
      while (rst_sync_n !== 1'b1 && edges < 5) begin
        @(posedge clk);
        #1;
        edges++;
      end
      if (edges != 2) fail($sformatf("pulse %0d: release after %0d edges", pulse, edges));

      // the output follows an assertion at once
      repeat ($urandom_range(4)) @(posedge clk);
      @(posedge clk);
      #($urandom_range(3) + 1);
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) fail($sformatf("pulse %0d: output not low at once", pulse));

      // some pulses end before the next edge
      held = $urandom_range(2);
      if (held == 0) #($urandom_range(3) + 1);
      else begin
        repeat (held) @(posedge clk);
        #($urandom_range(8) + 1);
      end
    end

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(100 * PULSES + 1000);
    $display("FAIL %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
