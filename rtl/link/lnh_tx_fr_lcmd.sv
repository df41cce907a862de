module lnh_tx_fr_lcmd
  import lnh_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         in_u0_i,
    input  lnh_lc_info_t ack_lc_i,
    input  logic         ack_valid_i,
    output logic         ack_ready_o,
    input  lnh_lc_info_t rty_lc_i,
    input  logic         rty_valid_i,
    output logic         rty_ready_o,
    input  lnh_lc_info_t crd_lc_i,
    input  logic         crd_valid_i,
    output logic         crd_ready_o,
    input  lnh_lc_info_t pm_lc_i,
    input  logic         pm_valid_i,
    output logic         pm_ready_o,
    input  logic         take_i,
    output logic         full_o,
    output lnh_lc_info_t next_o,
    output logic         next_pm_o,
    output logic         rty_take_o
);

  localparam int unsigned NumChannels = 4;
  localparam int unsigned RtyChannel = 1;
  localparam int unsigned PmChannel = 3;

  // index order is the priority order

  lnh_lc_info_t [NumChannels-1:0] lc_in;
  logic [NumChannels-1:0] lc_valid_in;
  lnh_lc_info_t [NumChannels-1:0] lc_hold_q;
  logic [NumChannels-1:0] lc_full_q;
  logic [NumChannels-1:0] lc_ready_q;
  logic [NumChannels-1:0] lc_take;
  logic [NumChannels-1:0] lc_full_d;

  assign lc_in = {pm_lc_i, crd_lc_i, rty_lc_i, ack_lc_i};
  assign lc_valid_in = {pm_valid_i, crd_valid_i, rty_valid_i, ack_valid_i};
  assign ack_ready_o = lc_ready_q[0];
  assign rty_ready_o = lc_ready_q[RtyChannel];
  assign crd_ready_o = lc_ready_q[2];
  assign pm_ready_o = lc_ready_q[PmChannel];
  assign rty_take_o = rty_valid_i && lc_ready_q[RtyChannel];
  assign full_o = lc_full_q != '0;

  always_comb begin
    lc_take   = '0;
    next_o    = lc_hold_q[0];
    next_pm_o = 1'b0;
    for (int ch = NumChannels - 1; ch >= 0; ch--) begin
      if (lc_full_q[ch]) begin
        lc_take     = '0;
        lc_take[ch] = take_i;
        next_o      = lc_hold_q[ch];
        next_pm_o   = ch == PmChannel;
      end
    end
    for (int ch = 0; ch < NumChannels; ch++) begin
      lc_full_d[ch] = (lc_full_q[ch] && !lc_take[ch]) || (lc_valid_in[ch] && lc_ready_q[ch]);
      if (!in_u0_i) lc_full_d[ch] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_full_q  <= '0;
      lc_ready_q <= '0;
    end else begin
      lc_full_q  <= lc_full_d;
      lc_ready_q <= ~lc_full_d & {NumChannels{in_u0_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (lc_valid_in[ch] && lc_ready_q[ch]) lc_hold_q[ch] <= lc_in[ch];
    end
  end

`ifndef LNH_NO_SVA
  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> full_o);
  a_one_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lc_take));
  a_ready_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lc_ready_q & lc_full_q) == '0);
`endif

endmodule
