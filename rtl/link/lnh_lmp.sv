module lnh_lmp
  import lnh_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        link_reset_i,
    input  logic                        u0_entry_i,
    input  lnh_link_state_e             link_state_i,
    input  lnh_lmp_cfg_t                lmp_cfg_i,
    input  logic            [2:0][31:0] rx_i,
    input  logic                        rx_valid_i,
    input  logic                        rx_traffic_i,
    output lnh_local_hdr_t              tx_o,
    output logic                        tx_valid_o,
    input  logic                        tx_ready_i,
    input  logic                        tx_ack_i,
    input  logic            [2:0][31:0] ctl_i,
    input  logic                        ctl_valid_i,
    output logic                        ctl_ready_o,
    output logic            [2:0][31:0] up_o,
    output logic                        up_valid_o,
    input  logic                        up_ready_i,
    output lnh_lmp_state_e              state_o,
    output logic                        config_done_o,
    output logic                        lmp_drop_o
);

  localparam bit Upstream = PORT == 0;
  localparam int unsigned CountW = 4;

  typedef logic [2:0][31:0] lnh_lmp_words_t;

  function automatic lnh_lmp_words_t own_lmp(lnh_lmp_words_t payload, lnh_lmp_sub_e subtype);
    lnh_lmp_words_t words;
    words = payload;
    words[0][LNH_TYPE_LSB+:LNH_TYPE_W] = LNH_TYPE_LMP;
    words[0][LNH_LMP_SUB_LSB+:LNH_SUB_W] = subtype;
    return words;
  endfunction

  // received lmp

  logic [LNH_SUB_W-1:0] rx_sub;
  logic rx_known;
  logic rx_cap;
  logic rx_cfg;
  logic rx_rsp;

  assign rx_sub = rx_i[0][LNH_LMP_SUB_LSB+:LNH_SUB_W];
  assign rx_known = rx_sub inside {LNH_LMP_SET_LINK_FUNC, LNH_LMP_U2_INACT, LNH_LMP_VENDOR_TEST,
                                   LNH_LMP_PORT_CAP, LNH_LMP_PORT_CFG, LNH_LMP_PORT_CFG_RSP, LNH_LMP_PTM};
  assign rx_cap = rx_valid_i && rx_sub == LNH_LMP_PORT_CAP;
  assign rx_cfg = rx_valid_i && rx_sub == LNH_LMP_PORT_CFG;
  assign rx_rsp = rx_valid_i && rx_sub == LNH_LMP_PORT_CFG_RSP;

  // configuration exchange

  lnh_lmp_state_e state_q;
  logic cap_owed_q;
  logic reply_owed_q;
  logic start;
  logic partner_step;
  logic complete;
  logic rsp_acked;
  logic reply_out_q;
  logic trained_q;

  // a link found in U0 after the core reset has not come from Polling, and it is retrained first
  assign start = state_q == LNH_LMP_IDLE && u0_entry_i && trained_q;

  // a downstream port replies to the partner's capability, the upstream port to the host's configuration
  assign partner_step = state_q == LNH_LMP_CAP && (Upstream ? rx_cfg : rx_cap);
  // the host sends a tp, dph or itp only once it has the response, so one stands in for a lost LGOOD_n
  assign complete = state_q == LNH_LMP_CFG && (Upstream ? rsp_acked || (rx_traffic_i && reply_out_q) :
                                                          rx_rsp && reply_out_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trained_q <= 1'b0;
    end else if (link_reset_i) begin
      trained_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LNH_LMP_IDLE;
    end else if (link_reset_i) begin
      state_q <= LNH_LMP_IDLE;
    end else if (start) begin
      state_q <= LNH_LMP_CAP;
    end else if (partner_step) begin
      state_q <= LNH_LMP_CFG;
    end else if (complete) begin
      state_q <= LNH_LMP_DONE;
    end
  end

  // a port completed in this cycle is already configured for the header behind the completing event
  assign config_done_o = !link_reset_i && (state_q == LNH_LMP_DONE || complete);
  assign state_o = state_q;

  // send register

  lnh_lmp_words_t tx_words_q;
  lnh_lmp_words_t tx_words;
  logic tx_valid_q;
  logic tx_reply_q;
  lnh_lmp_words_t ctl_words_q;
  lnh_lmp_words_t ctl_words;
  logic ctl_valid_q;
  logic tx_free;
  logic tx_handed;
  logic load_cap;
  logic load_reply;
  logic load_ctl;

  assign tx_handed = tx_valid_q && tx_ready_i;
  assign tx_free = !tx_valid_q || tx_ready_i;
  assign load_cap = tx_free && cap_owed_q;
  assign load_reply = tx_free && !cap_owed_q && reply_owed_q;
  assign load_ctl = tx_free && !cap_owed_q && !reply_owed_q && ctl_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_owed_q   <= 1'b0;
      reply_owed_q <= 1'b0;
      reply_out_q  <= 1'b0;
      tx_valid_q   <= 1'b0;
      tx_reply_q   <= 1'b0;
      ctl_valid_q  <= 1'b0;
    end else if (link_reset_i) begin
      cap_owed_q   <= 1'b0;
      reply_owed_q <= 1'b0;
      reply_out_q  <= 1'b0;
      tx_valid_q   <= 1'b0;
      tx_reply_q   <= 1'b0;
      ctl_valid_q  <= 1'b0;
    end else begin
      if (start) cap_owed_q <= 1'b1;
      else if (load_cap) cap_owed_q <= 1'b0;

      if (partner_step) reply_owed_q <= 1'b1;
      else if (load_reply) reply_owed_q <= 1'b0;

      if (tx_handed && tx_reply_q) reply_out_q <= 1'b1;

      if (load_cap || load_reply || load_ctl) begin
        tx_valid_q <= 1'b1;
        tx_reply_q <= load_reply;
      end else if (tx_handed) begin
        tx_valid_q <= 1'b0;
        tx_reply_q <= 1'b0;
      end

      if (ctl_valid_i && ctl_ready_o) ctl_valid_q <= 1'b1;
      else if (load_ctl) ctl_valid_q <= 1'b0;
    end
  end

  // the controller chooses the subtype and payload, never the type
  always_comb begin
    ctl_words = ctl_words_q;
    ctl_words[0][LNH_TYPE_LSB+:LNH_TYPE_W] = LNH_TYPE_LMP;
    if (load_cap) tx_words = own_lmp(lmp_cfg_i.cap, LNH_LMP_PORT_CAP);
    else if (load_reply && Upstream) tx_words = own_lmp(lmp_cfg_i.rsp, LNH_LMP_PORT_CFG_RSP);
    else if (load_reply) tx_words = own_lmp(lmp_cfg_i.cfg, LNH_LMP_PORT_CFG);
    else tx_words = ctl_words;
  end

  always_ff @(posedge clk_i) begin
    if (load_cap || load_reply || load_ctl) tx_words_q <= tx_words;
    if (ctl_valid_i && ctl_ready_o) ctl_words_q <= ctl_i;
  end

  // a port whose link is down takes the controller's lmp and discards it
  assign ctl_ready_o = !ctl_valid_q;

  assign tx_o.hdr = tx_words_q;
  assign tx_o.dl = 1'b0;
  assign tx_o.itp = 1'b0;
  assign tx_o.stamp = '0;
  assign tx_valid_o = tx_valid_q;

  // acknowledgments, in the order the lmps were handed over

  logic [CountW-1:0] unacked_q;
  logic [CountW-1:0] rsp_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unacked_q  <= '0;
      rsp_left_q <= '0;
    end else if (link_reset_i) begin
      unacked_q  <= '0;
      rsp_left_q <= '0;
    end else begin
      unacked_q <= unacked_q + CountW'(tx_handed) - CountW'(tx_ack_i);
      if (tx_handed && tx_reply_q && Upstream) rsp_left_q <= unacked_q + 1'b1 - CountW'(tx_ack_i);
      else if (tx_ack_i && rsp_left_q != '0) rsp_left_q <= rsp_left_q - 1'b1;
    end
  end

  assign rsp_acked = Upstream && tx_ack_i && rsp_left_q == CountW'(1);

  // capture for the controller

  lnh_lmp_words_t up_words_q;
  logic up_valid_q;
  logic capture;
  logic drop_q;

  assign capture = rx_valid_i && rx_known && (!up_valid_q || up_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_valid_q <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      if (capture) up_valid_q <= 1'b1;
      else if (up_ready_i) up_valid_q <= 1'b0;
      drop_q <= rx_valid_i && !capture;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) up_words_q <= rx_i;
  end

  assign up_o = up_words_q;
  assign up_valid_o = up_valid_q;
  assign lmp_drop_o = drop_q;

`ifndef LNH_NO_SVA
  a_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o && !tx_ready_i && !link_reset_i |=> tx_valid_o && $stable(
      tx_o
  ));
  a_tx_is_lmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o |-> tx_o.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_LMP);
  a_up_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      up_valid_o && !up_ready_i |=> up_valid_o && $stable(
      up_o
  ));
  a_ack_has_lmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ack_i && !link_reset_i |-> unacked_q != '0);
  a_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_handed && !tx_ack_i && !link_reset_i |-> unacked_q != '1);
  a_rsp_within_unacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_left_q <= unacked_q);
  a_down_is_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_reset_i |=> state_q == LNH_LMP_IDLE);
  a_start_in_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> link_state_i == LNH_LS_U0);
  a_done_from_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != LNH_LMP_DONE ##1 state_q == LNH_LMP_DONE |-> $past(
      state_q == LNH_LMP_CFG
  ));
  a_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LNH_LMP_DONE && !link_reset_i |=> state_q == LNH_LMP_DONE);
  a_reply_in_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reply_owed_q || tx_reply_q |-> state_q == LNH_LMP_CFG && !reply_out_q);
`endif

endmodule
