module lnh_tick_timer #(
    parameter int unsigned WIDTH = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tick_i,
    input  logic             start_i,
    input  logic             stop_i,
    input  logic [WIDTH-1:0] limit_i,
    output logic             running_o,
    output logic             expired_o
);

  logic [WIDTH-1:0] count_q;
  logic running_q;
  logic expired_q;
  logic final_tick;

  assign final_tick = running_q && tick_i && (count_q >= limit_i);

  // stop beats start, start beats a tick in the same cycle. The compare is
  // at-or-above so that a limit lowered below the count still expires.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      running_q <= 1'b0;
      expired_q <= 1'b0;
    end else begin
      expired_q <= 1'b0;
      if (stop_i) begin
        running_q <= 1'b0;
      end else if (start_i) begin
        running_q <= 1'b1;
        count_q   <= '0;
      end else if (final_tick) begin
        running_q <= 1'b0;
        expired_q <= 1'b1;
      end else if (running_q && tick_i) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign running_o = running_q;
  assign expired_o = expired_q;

`ifndef LNH_NO_SVA
  a_expiry_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expired_q |=> !expired_q);
  a_expiry_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expired_q |-> !running_q);
  a_start_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && !stop_i |=> running_q && count_q == '0);
  a_stop_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |=> !running_q && !expired_q);
`endif

endmodule
