module lnh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

`ifndef LNH_NO_SVA
  a_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  a_two_cycle_release :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2));
`endif

endmodule
