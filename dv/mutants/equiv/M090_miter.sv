module lnh_tick_timer_miter (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        tick_i,
    input logic        start_i,
    input logic        stop_i,
    input logic [15:0] limit_i
);

  logic gold_running;
  logic gold_expired;
  logic mutant_running;
  logic mutant_expired;

  lnh_tick_timer gold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (start_i),
      .stop_i   (stop_i),
      .limit_i  (limit_i),
      .running_o(gold_running),
      .expired_o(gold_expired)
  );

  lnh_tick_timer_mutant mutant (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (start_i),
      .stop_i   (stop_i),
      .limit_i  (limit_i),
      .running_o(mutant_running),
      .expired_o(mutant_expired)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // count_q is read only while the timer runs, and every start clears it
  always_comb begin
    if (started_q) begin
      assert (gold_running == mutant_running);
      assert (gold_expired == mutant_expired);
      assert (gold.running_q == mutant.running_q);
      assert (!gold.running_q || gold.count_q == mutant.count_q);
    end
  end

endmodule
