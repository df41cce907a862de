module lnh_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  T out_data_q;
  T spare_data_q;
  logic out_valid_q;
  logic spare_valid_q;
  logic in_ready_q;
  logic push;
  logic stalled;

  assign push    = in_valid_i && in_ready_q;
  assign stalled = out_valid_q && !out_ready_i;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      in_ready_q    <= 1'b0;
    end else begin
      if (stalled) begin
        spare_valid_q <= spare_valid_q || push;
        in_ready_q    <= !(spare_valid_q || push);
      end else begin
        out_valid_q   <= spare_valid_q || push;
        spare_valid_q <= 1'b0;
        in_ready_q    <= 1'b1;
      end
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (stalled) begin
      if (push) begin
        spare_data_q <= in_data_i;
      end
    end else if (spare_valid_q) begin
      out_data_q <= spare_data_q;
    end else if (push) begin
      out_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

`ifndef LNH_NO_SVA
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stalled |=> out_valid_q && out_data_q == $past(
      out_data_q
  ));
  a_spare_only_when_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> out_valid_q);
  a_ready_is_spare_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> in_ready_q == !spare_valid_q);
`endif

endmodule
