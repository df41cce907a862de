module lnh_hubctl_counter #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned INC_W = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [INC_W-1:0] inc_i,
    input  logic             clear_i,
    output logic [WIDTH-1:0] value_o
);

  localparam logic [WIDTH-1:0] Max = '1;

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] base;
  logic [  WIDTH:0] sum;

  // the clear takes the old value away, and an event of the same cycle counts into the new one
  assign base = clear_i ? '0 : count_q;
  assign sum  = {1'b0, base} + (WIDTH + 1)'(inc_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || inc_i != '0) begin
      count_q <= sum[WIDTH] ? Max : sum[WIDTH-1:0];
    end
  end

  assign value_o = count_q;

`ifndef LNH_NO_SVA
  a_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == Max && !clear_i |=> count_q == Max);
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> count_q >= $past(count_q));
  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> count_q == WIDTH'($past(
      inc_i
  )));
`endif

endmodule
