module lnh_tick_timer_tb #(
    parameter int unsigned WIDTH  = 10,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 100000
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick;
  logic start;
  logic stop;
  logic [WIDTH-1:0] limit;
  logic running;
  logic expired;

  lnh_tick_timer #(
      .WIDTH(WIDTH)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .tick_i   (tick),
      .start_i  (start),
      .stop_i   (stop),
      .limit_i  (limit),
      .running_o(running),
      .expired_o(expired)
  );

  always #5 clk = !clk;

  string name = "tick_timer";
  int errors = 0;
  string first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  // reference: ticks counted since the last start
  bit model_running = 1'b0;
  bit model_expired = 1'b0;
  longint ticks_seen = 0;
  int expiries = 0;
  int stops = 0;
  int busy_resets = 0;
  int long_runs = 0;

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    tick  = 1'b0;
    start = 1'b0;
    stop  = 1'b0;
    limit = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // the edge that just passed
      model_expired = 1'b0;
      if (rst_n) begin
        if (stop) begin
          model_running = 1'b0;
        end else if (start) begin
          model_running = 1'b1;
          ticks_seen = 0;
        end else if (model_running && tick) begin
          ticks_seen++;
          if (ticks_seen == longint'(limit) + 1) begin
            model_running = 1'b0;
            model_expired = 1'b1;
            expiries++;
            if (limit == {WIDTH{1'b1}}) long_runs++;
          end
        end
      end

      if (running != model_running) fail($sformatf("cycle %0d: running %0b", cycle, running));
      if (expired != model_expired) fail($sformatf("cycle %0d: expired %0b", cycle, expired));

      // reset in mid-run now and then
      if (rst_n && model_running && $urandom_range(499) == 0) begin
        rst_n = 1'b0;
        model_running = 1'b0;
        busy_resets++;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end

      // the limit only changes while the timer is idle
      tick  = $urandom_range(3) == 0;
      start = !model_running ? $urandom_range(9) == 0 : $urandom_range(999) == 0;
      stop  = $urandom_range(299) == 0;
      if (stop && model_running) stops++;
      if (!model_running && start) begin
        limit = ($urandom_range(19) == 0) ? {WIDTH{1'b1}} : WIDTH'($urandom_range(12));
        if (limit == {WIDTH{1'b1}}) begin
          tick = 1'b1;
          stop = 1'b0;
        end
      end
      if (model_running && limit == {WIDTH{1'b1}}) begin
        tick  = 1'b1;
        stop  = 1'b0;
        start = 1'b0;
      end
    end

    if (expiries < 100) fail($sformatf("only %0d expiries", expiries));
    if (long_runs == 0) fail("no run at the largest limit");
    if (stops == 0 || busy_resets == 0) fail("no stop or no reset in a run");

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
