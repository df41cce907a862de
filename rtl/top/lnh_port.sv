module lnh_port
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    parameter int unsigned PORT = 0,
    parameter int unsigned LANES = LNH_LANES,
    parameter type rx_sym_t = lnh_rx_sym_t,
    parameter type tx_sym_t = lnh_tx_sym_t,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG),
    localparam int unsigned OWN_SLOTS = lnh_port_slots(CFG, PORT)
) (
    input logic clk_i,
    input logic rst_ni,

    // pcs and ltssm
    input  rx_sym_t          rx_sym_i,
    output tx_sym_t          tx_sym_o,
    input  logic             tx_ready_i,
    input  lnh_link_status_t link_i,
    input  logic             reported_down_i,
    input  logic             x2_i,
    output lnh_link_req_e    link_req_o,

    // register block
    input  logic          tick_i,
    // each unit reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnh_core_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          retrain_i,
    input  logic          itp_miss_i,
    input  logic          uncfg_drop_i,
    output lnh_port_evt_t evt_o,
    output logic          hs_drop_o,

    // router
    output lnh_rx_pkt_t pkt_o,
    output logic        pkt_valid_o,
    input  logic        pkt_ready_i,
    input  lnh_enq_t    enq_i,
    input  logic        enq_valid_i,
    input  logic        wake_i,
    output logic        config_done_o,

    // other ports
    input lnh_speed_e [NP-1:0] speeds_i,
    input logic                flush_i,

    // pool
    output lnh_bind_t                       bind_o,
    output logic                            bind_valid_o,
    output lnh_dpp_beat_t                   dpp_o,
    output logic                            dpp_valid_o,
    input  logic           [ OWN_SLOTS-1:0] slot_free_i,
    input  lnh_slot_stat_t [ NUM_SLOTS-1:0] slot_stat_i,
    output logic           [LNH_DESC_W-1:0] hs_req_o,
    output logic                            hs_req_valid_o,
    input  logic                            hs_req_ready_i,
    input  lnh_hs_rsp_t                     hs_rsp_i,
    input  logic                            hs_rsp_valid_i,
    output lnh_rd_req_t                     rd_req_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    input  lnh_rd_beat_t                    rd_i,
    input  logic                            rd_valid_i,
    output logic                            rd_ready_o,
    output logic                            rd_abort_o,
    output logic           [LNH_DESC_W-1:0] ack_rel_o,
    output logic                            ack_rel_valid_o,
    output logic           [LNH_DESC_W-1:0] flush_rel_o,
    output logic                            flush_rel_valid_o,

    // itp
    input  logic           [LNH_ITP_TIME_W-1:0] itp_time_i,
    output logic           [LNH_ITP_TIME_W-1:0] pkt_stamp_o,
    input  lnh_local_hdr_t                      itp_i,
    input  logic                                itp_valid_i,
    output logic                                itp_ready_o,

    // link management
    input  lnh_lmp_cfg_t               lmp_cfg_i,
    input  logic           [2:0][31:0] lmp_rx_i,
    input  logic                       lmp_rx_valid_i,
    input  logic           [2:0][31:0] ctl_lmp_i,
    input  logic                       ctl_lmp_valid_i,
    output logic                       ctl_lmp_ready_o,
    output logic           [2:0][31:0] lmp_up_o,
    output logic                       lmp_up_valid_o,
    input  logic                       lmp_up_ready_i,
    output lnh_lmp_state_e             lmp_state_o,

    // power management
    input  lnh_lpm_cfg_t lpm_cfg_i,
    input  logic         ds_u1_i,
    input  logic         ds_u2_i,
    output lnh_enq_t     ret_o,
    output logic         ret_valid_o,
    input  logic         ret_ready_i
);

  // link state

  logic            link_reset;
  logic            u0_entry;
  logic            in_u0;
  lnh_link_state_e state_q;

  assign link_reset = !lnh_link_up(link_i.state);
  assign in_u0 = link_i.state == LNH_LS_U0;
  assign u0_entry = in_u0 && (state_q != LNH_LS_U0);

  // the lane count is taken at each entry to U0 and held while the link is up
  logic x2_q;
  logic x2;

  assign x2 = u0_entry ? x2_i : x2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LNH_LS_DOWN;
      x2_q    <= 1'b0;
    end else begin
      state_q <= link_i.state;
      x2_q    <= x2;
    end
  end

  // link management
  lnh_local_hdr_t lmp_tx;
  logic           lmp_tx_valid;
  logic           lmp_tx_ready;
  logic           lmp_config_done;
  logic           rx_traffic;

  assign config_done_o = lmp_config_done;

  // receive path

  lnh_rx_hdr_t  rx_hdr;
  logic         rx_hdr_valid;
  lnh_lc_info_t rx_lc;
  logic         rx_lc_valid;
  logic         lcmd_drop;
  logic         dpp_bad;
  logic         hdr_arriving;
  logic         rx_ignore;

  lnh_rx_deframer #(
      .LANES(LANES),
      .sym_t(rx_sym_t)
  ) u_deframer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset),
      .u0_entry_i  (u0_entry),
      .speed_i     (link_i.speed),
      .sym_i       (rx_sym_i),
      .bind_valid_i (bind_valid_o),
      .bind_tag_i   (bind_o.tag),
      .bind_accept_i(bind_o.accept),
      .ignore_set_i(rx_ignore),
      .hdr_o       (rx_hdr),
      .hdr_valid_o (rx_hdr_valid),
      .lc_o        (rx_lc),
      .lc_valid_o  (rx_lc_valid),
      .dpp_o       (dpp_o),
      .dpp_valid_o (dpp_valid_o),
      .lcmd_drop_o (lcmd_drop),
      .dpp_bad_o   (dpp_bad),
      .hdr_busy_o  (hdr_arriving)
  );

  lnh_lc_info_t ack_lc;
  logic         ack_valid;
  logic         ack_ready;
  lnh_lc_info_t crd_lc;
  logic         crd_valid;
  logic         crd_ready;
  lnh_lc_info_t peer_lc;
  logic         peer_lc_valid;
  logic         rx_recovery;
  logic         hdr_checking;
  logic         lbad_sent;

  lnh_rx_ack #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_rx_ack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (link_i.speed),
      .x2_i         (x2),
      .periodic_tt_i(cfg_i.periodic_tt),
      .hdr_i        (rx_hdr),
      .hdr_valid_i  (rx_hdr_valid),
      .lc_i         (rx_lc),
      .lc_valid_i   (rx_lc_valid),
      .slot_free_i  (slot_free_i),
      .bind_o       (bind_o),
      .bind_valid_o (bind_valid_o),
      .pkt_o        (pkt_o),
      .pkt_valid_o  (pkt_valid_o),
      .pkt_ready_i  (pkt_ready_i),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (peer_lc),
      .rx_lc_valid_o(peer_lc_valid),
      .recovery_o   (rx_recovery),
      .hdr_err_o    (evt_o.hdr_err),
      .seq_err_o    (evt_o.seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (evt_o.no_credit),
      .check_busy_o (hdr_checking)
  );

  // the deframer also stops counting dpps after an LBAD for a sequence error and after a Recovery request
  assign rx_ignore = lbad_sent || rx_recovery;

  // itp time and port 0's stamps

  logic [LNH_ITP_TIME_W-1:0] itp_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) itp_time_q <= '0;
    else itp_time_q <= itp_time_i;
  end

  if (PORT == 0) begin : g_stamp
    // the deframer asserts that it issues a header record this many cycles after its last symbol
    localparam int unsigned RecordLag = LNH_RX_RECORD_LAG;
    // port 0's slots start at slot 0
    localparam int unsigned SlotW = $clog2(OWN_SLOTS);
    logic [RecordLag-1:0][LNH_ITP_TIME_W-1:0] time_hist_q;
    logic [2**LNH_TAG_W-1:0][LNH_ITP_TIME_W-1:0] tag_stamp_q;
    logic [OWN_SLOTS-1:0][LNH_ITP_TIME_W-1:0] slot_stamp_q;
    logic [LNH_ITP_TIME_W-1:0] bind_stamp;

    assign bind_stamp = tag_stamp_q[bind_o.tag];

    always_ff @(posedge clk_i) begin
      time_hist_q <= {time_hist_q[RecordLag-2:0], itp_time_q};
      if (rx_hdr_valid) tag_stamp_q[rx_hdr.tag] <= time_hist_q[RecordLag-1];
      if (bind_valid_o && bind_o.accept) slot_stamp_q[bind_o.slot[SlotW-1:0]] <= bind_stamp;
    end

    // the header buffer can present a header in the cycle its bind is issued
    always_comb begin
      pkt_stamp_o = slot_stamp_q[pkt_o.slot[SlotW-1:0]];
      if (bind_valid_o && bind_o.accept && bind_o.slot == pkt_o.slot) pkt_stamp_o = bind_stamp;
    end
  end else begin : g_no_stamp
    assign pkt_stamp_o = '0;
  end

  // transmit path

  lnh_tx_hdr_t             framer_hdr;
  tx_sym_t                 framer_sym;
  lnh_corr_wr_t            corr_wr;
  logic                    corr_wr_valid;
  logic                    local_ack;

  lnh_tx_pkt_t             sched_pkt;
  logic                    sched_pkt_valid;
  logic                    sched_pkt_ready;
  logic         [1:0][2:0] credit;
  logic         [1:0]      wait_credit;
  lnh_tx_hdr_t             tx_hdr;
  logic                    tx_hdr_valid;
  logic                    tx_hdr_ready;
  logic                    hdr_start;
  logic                    hdr_sent;
  lnh_lc_info_t            pm_sent_lc;
  logic                    pm_sent;
  lnh_lc_info_t            rty_lc;
  logic                    rty_valid;
  logic                    rty_ready;
  logic                    tx_recovery;
  logic                    tx_idle;
  logic                    tx_handed;
  logic                    pending;
  logic                    lpm_gate;

  lnh_sched #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i || link_reset),
      .link_state_i   (link_i.state),
      .speed_i        (link_i.speed),
      .speeds_i       (speeds_i),
      .x2_i           (x2),
      .config_done_i  (lmp_config_done),
      .gate_i         (lpm_gate),
      .type2_wait_i   (cfg_i.type2_wait),
      .hub_depth_i    (cfg_i.hub_depth),
      .enq_i          (enq_i),
      .enq_valid_i    (enq_valid_i),
      .slot_stat_i    (slot_stat_i),
      .credit_i       (credit),
      .wait_credit_o  (wait_credit),
      .hs_req_o       (hs_req_o),
      .hs_req_valid_o (hs_req_valid_o),
      .hs_req_ready_i (hs_req_ready_i),
      .hs_rsp_i       (hs_rsp_i),
      .hs_rsp_valid_i (hs_rsp_valid_i),
      .pkt_o          (sched_pkt),
      .pkt_valid_o    (sched_pkt_valid),
      .pkt_ready_i    (sched_pkt_ready),
      .release_o      (flush_rel_o),
      .release_valid_o(flush_rel_valid_o),
      .hs_drop_o      (hs_drop_o),
      .pending_o      (pending),
      .lmp_i          (lmp_tx),
      .lmp_valid_i    (lmp_tx_valid),
      .lmp_ready_o    (lmp_tx_ready),
      .itp_i          (itp_i),
      .itp_valid_i    (itp_valid_i),
      .itp_ready_o    (itp_ready_o),
      .ret_o          (ret_o),
      .ret_valid_o    (ret_valid_o),
      .ret_ready_i    (ret_ready_i)
  );

  logic tx_ecc_corr;
  logic tx_ecc_uncorr;

  lnh_tx_replay #(
      .PORT(PORT),
      .HDRS((PORT == 0) ? LNH_UP_TX_HDRS : LNH_TX_HDRS)
  ) u_tx_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .link_state_i   (link_i.state),
      .speed_i        (link_i.speed),
      .x2_i           (x2_q),
      .tick_i         (tick_i),
      .pkt_i          (sched_pkt),
      .pkt_valid_i    (sched_pkt_valid),
      .pkt_ready_o    (sched_pkt_ready),
      .credit_o       (credit),
      .wait_credit_i  (wait_credit),
      .rx_lc_i        (peer_lc),
      .rx_lc_valid_i  (peer_lc_valid),
      .hdr_o          (tx_hdr),
      .hdr_valid_o    (tx_hdr_valid),
      .hdr_ready_i    (tx_hdr_ready),
      .hdr_start_i    (hdr_start),
      .hdr_sent_i     (hdr_sent),
      .rty_lc_o       (rty_lc),
      .rty_valid_o    (rty_valid),
      .rty_ready_i    (rty_ready),
      .release_o      (ack_rel_o),
      .release_valid_o(ack_rel_valid_o),
      .recovery_o     (tx_recovery),
      .replay_o       (evt_o.replay),
      .idle_o         (tx_idle),
      .handed_over_o  (tx_handed),
      .local_ack_o    (local_ack),
      .corr_wr_i      (corr_wr),
      .corr_wr_valid_i(corr_wr_valid),
      .ecc_corr_o     (tx_ecc_corr),
      .ecc_uncorr_o   (tx_ecc_uncorr)
  );

  // a tp, dph or itp taken by the router
  assign rx_traffic = pkt_valid_o && pkt_ready_i &&
      pkt_o.entry.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] != LNH_TYPE_LMP;

  lnh_lmp #(
      .PORT(PORT)
  ) u_lmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .link_state_i (link_i.state),
      .lmp_cfg_i    (lmp_cfg_i),
      .rx_i         (lmp_rx_i),
      .rx_valid_i   (lmp_rx_valid_i),
      .rx_traffic_i (rx_traffic),
      .tx_o         (lmp_tx),
      .tx_valid_o   (lmp_tx_valid),
      .tx_ready_i   (lmp_tx_ready),
      .tx_ack_i     (local_ack),
      .ctl_i        (ctl_lmp_i),
      .ctl_valid_i  (ctl_lmp_valid_i),
      .ctl_ready_o  (ctl_lmp_ready_o),
      .up_o         (lmp_up_o),
      .up_valid_o   (lmp_up_valid_o),
      .up_ready_i   (lmp_up_ready_i),
      .state_o      (lmp_state_o),
      .config_done_o(lmp_config_done),
      .lmp_drop_o   (evt_o.lmp_drop)
  );

  // power management

  logic                busy_q;
  logic                inflight_q;
  lnh_lc_info_t        pm_lc;
  logic                pm_valid;
  logic                pm_ready;
  lnh_link_req_e       lpm_req;
  logic                lpm_recovery;

  // the first LGOOD_n after entry to U0 is the partner's advertisement
  logic                adv_wait_q;
  logic                peer_lgood;

  // an enqueue reaches pending two cycles later, a controller lmp reaches lmp_tx_valid two cycles later
  // and a received header reaches ack_valid three cycles later, so each is stretched to leave no cycle in
  // which the port looks idle
  logic          [1:0] enq_hold_q;
  logic          [1:0] ctl_hold_q;
  logic          [2:0] rx_hold_q;
  logic                ctl_take;

  assign ctl_take   = ctl_lmp_valid_i && ctl_lmp_ready_o;

  assign peer_lgood = peer_lc_valid && lnh_lc_kind(peer_lc) == LNH_LC_K_LGOOD;

  // the received side and both advertisements count only in U0, so that a link in U1 or U2 is not woken
  // for them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_wait_q <= 1'b0;
      enq_hold_q <= '0;
      ctl_hold_q <= '0;
      rx_hold_q <= '0;
      busy_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      if (u0_entry) adv_wait_q <= !peer_lgood;
      else if (!in_u0 || peer_lgood) adv_wait_q <= 1'b0;

      enq_hold_q <= {enq_hold_q[0], enq_valid_i};
      ctl_hold_q <= {ctl_hold_q[0], ctl_take};
      rx_hold_q <= {rx_hold_q[1:0], rx_hdr_valid};

      busy_q <= pending || !tx_idle || enq_valid_i || (|enq_hold_q) || lmp_tx_valid || ctl_take ||
          (|ctl_hold_q) ||
          (in_u0 && (u0_entry || adv_wait_q || rx_hdr_valid || (|rx_hold_q) || pkt_valid_o || ack_valid ||
                     crd_valid));
      inflight_q <= !tx_idle;
    end
  end

  // the scheduler offers nothing to tx_replay while the gate is set, and a header it picked before stays
  // with it and goes back upstream at U3, so only tx_replay has to be idle for LGO_U3
  lnh_lpm #(
      .UPSTREAM     (PORT == 0),
      .SETTLE_CYCLES(4),
      .QUIET_CYCLES (6)
  ) u_lpm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .link_state_i (link_i.state),
      .x2_i         (x2),
      .tick_i       (tick_i),
      .cfg_i        (lpm_cfg_i),
      .rx_lc_i      (peer_lc),
      .rx_lc_valid_i(peer_lc_valid),
      .busy_i       (busy_q),
      .inflight_i   (inflight_q),
      .ds_u1_i      (ds_u1_i),
      .ds_u2_i      (ds_u2_i),
      .pm_lc_o      (pm_lc),
      .pm_valid_o   (pm_valid),
      .pm_ready_i   (pm_ready),
      .pm_sent_lc_i (pm_sent_lc),
      .pm_sent_i    (pm_sent),
      .gate_o       (lpm_gate),
      .req_o        (lpm_req),
      .recovery_o   (lpm_recovery),
      .lpm_entry_o  (evt_o.lpm_entry),
      .lpm_reject_o (evt_o.lpm_reject)
  );

  lnh_tx_framer #(
      .UPSTREAM_FACING(PORT == 0),
      .LANES          (LANES),
      .sym_t          (tx_sym_t)
  ) u_framer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_reset_i  (link_reset),
      .u0_entry_i    (u0_entry),
      .link_state_i  (link_i.state),
      .tick_i        (tick_i),
      .idle_us_i     (cfg_i.idle_us),
      .rx_busy_i     (hdr_arriving || hdr_checking),
      .ack_lc_i      (ack_lc),
      .ack_valid_i   (ack_valid),
      .ack_ready_o   (ack_ready),
      .rty_lc_i      (rty_lc),
      .rty_valid_i   (rty_valid),
      .rty_ready_o   (rty_ready),
      .crd_lc_i      (crd_lc),
      .crd_valid_i   (crd_valid),
      .crd_ready_o   (crd_ready),
      .pm_lc_i       (pm_lc),
      .pm_valid_i    (pm_valid),
      .pm_ready_o    (pm_ready),
      .hdr_i         (tx_hdr),
      .hdr_valid_i   (tx_hdr_valid),
      .hdr_ready_o   (tx_hdr_ready),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .hdr_o         (framer_hdr),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_i          (rd_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready_o),
      .rd_abort_o    (rd_abort_o),
      .sym_o         (framer_sym),
      .sym_ready_i   (tx_ready_i),
      .tx_edb_o      (evt_o.tx_edb)
  );

  lnh_tx_itp_patch #(
      .LANES(LANES),
      .sym_t(tx_sym_t)
  ) u_itp_patch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (link_reset || !in_u0),
      .time_i         (itp_time_q),
      .hdr_i          (framer_hdr),
      .sym_i          (framer_sym),
      .sym_ready_i    (tx_ready_i),
      .sym_o          (tx_sym_o),
      .corr_wr_o      (corr_wr),
      .corr_wr_valid_o(corr_wr_valid)
  );

  // link requests

  // After an LAU given whatever the traffic, headers that tx_replay took before the entry gate must leave
  // ahead of the request, resends that wait for a credit included. An LBAD is followed by LRTY and a
  // replay, so it holds the request back until tx_replay reports the replay handed over.
  logic peer_lbad;
  logic tx_handed_over;

  assign peer_lbad = peer_lc_valid && lnh_lc_kind(peer_lc) == LNH_LC_K_LBAD;
  assign tx_handed_over = tx_handed && !peer_lbad && !rty_valid;

  // LPMA and the last header leave the framer a few cycles after they are taken, so U1, U2 and U3 are held
  // back until the pm holding register and the framer's header register are empty, every header has been
  // handed over and tx_sym_o has been quiet for TxQuietCycles, to avoid an LTSSM that acts at once cutting
  // them off. Once raised, the request stays up while link commands leave, because an LTSSM that samples it
  // late must not see it drop in U0.
  localparam int unsigned TxQuietCycles = 4;
  localparam int unsigned TxQuietWidth = $clog2(TxQuietCycles + 1);

  logic          [TxQuietWidth-1:0] tx_quiet_q;
  logic                             tx_quiet;
  logic                             lpm_sleep_req;
  logic                             lpm_raised_q;
  lnh_link_req_e                    lpm_req_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tx_quiet_q <= '0;
    else if (tx_sym_o.valid || !pm_ready || !tx_hdr_ready || !tx_handed_over) tx_quiet_q <= '0;
    else if (!tx_quiet) tx_quiet_q <= tx_quiet_q + 1'b1;
  end

  assign tx_quiet = tx_quiet_q == TxQuietWidth'(TxQuietCycles);
  assign lpm_sleep_req = lpm_req inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} && in_u0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lpm_raised_q <= 1'b0;
    else lpm_raised_q <= lpm_sleep_req && (lpm_raised_q || tx_quiet);
  end

  assign lpm_req_out = (lpm_sleep_req && !lpm_raised_q && !tx_quiet) ? LNH_REQ_NONE : lpm_req;

  logic retrain_hold_q;
  logic recovery_q;
  logic wake_q;

  // a core reset leaves the partner with sequence and credit state the port has lost, so the link is
  // taken down before any traffic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_hold_q <= 1'b1;
      recovery_q <= 1'b0;
      wake_q <= 1'b0;
    end else begin
      // lnh_hub shows port 0 as down in Gen 1x2, so only the state the LTSSM reports ends the hold
      if (reported_down_i) retrain_hold_q <= 1'b0;
      // a header that cannot be sent leaves a gap in the sequence numbers, so the link is taken down
      if (tx_ecc_uncorr) retrain_hold_q <= 1'b1;

      if (link_reset || link_i.state == LNH_LS_RECOVERY) recovery_q <= 1'b0;
      else if ((rx_recovery || tx_recovery || lpm_recovery) && in_u0) recovery_q <= 1'b1;

      if (link_reset || in_u0) wake_q <= 1'b0;
      else if (wake_i) wake_q <= 1'b1;
    end
  end

  always_comb begin
    link_req_o = LNH_REQ_NONE;
    if (retrain_hold_q || retrain_i) link_req_o = LNH_REQ_RETRAIN;
    else if (recovery_q) link_req_o = LNH_REQ_RECOVERY;
    else if (wake_q) link_req_o = LNH_REQ_U0;
    else link_req_o = lpm_req_out;
  end

  // events

  assign evt_o.recovery = (rx_recovery || tx_recovery || lpm_recovery) && in_u0 && !recovery_q;
  assign evt_o.lbad_sent = lbad_sent;
  assign evt_o.lcmd_drop = lcmd_drop;
  assign evt_o.dpp_bad = dpp_bad;
  assign evt_o.ecc_corr = tx_ecc_corr;
  assign evt_o.ecc_uncorr = tx_ecc_uncorr;
  assign evt_o.itp_miss = itp_miss_i;
  assign evt_o.uncfg_drop = uncfg_drop_i;

`ifndef LNH_NO_SVA
  // until configuration completes only lmps leave, besides link commands. The framer can still take a
  // header in the cycle the link goes down and configuration falls with it, and it drops that header, so
  // a take while the link is down is left out here and a_quiet_outside_u0 keeps it off tx_sym_o.
  a_uncfg_lmp_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_hdr_valid && tx_hdr_ready && !link_reset && !lmp_config_done |-> lnh_hdr_type(
      tx_hdr.hdr
  ) == LNH_TYPE_LMP);

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(link_req_o));

  // a raised U1, U2 or U3 gives way only to RETRAIN or RECOVERY while the link stays in U0
  lnh_link_req_e link_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_req_q <= LNH_REQ_NONE;
    else link_req_q <= link_req_o;
  end

  a_sleep_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_u0 && state_q == LNH_LS_U0 && link_req_q inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} |->
      link_req_o == link_req_q || link_req_o inside {LNH_REQ_RETRAIN, LNH_REQ_RECOVERY});

  // the framer's output register may still offer one word in the cycle the link leaves U0, and the pcs
  // takes nothing outside U0
  a_quiet_outside_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_sym_o.valid |-> in_u0 || state_q == LNH_LS_U0);

  // entry gate
  logic lgo_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lgo_sent_q <= 1'b0;
    else if (!lpm_gate) lgo_sent_q <= 1'b0;
    else if (pm_valid && pm_ready && pm_lc inside {LNH_LC_LGO_U1, LNH_LC_LGO_U2})
      lgo_sent_q <= 1'b1;
  end

  a_gate_no_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lpm_gate && !(hs_req_valid_o && !hs_req_ready_i) |=> !hs_req_valid_o);
  a_no_header_after_lgo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lgo_sent_q |-> !hdr_start);
  // a header queued for the port keeps it busy from the enqueue until pending shows it
  a_enq_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |=> busy_q ##1 busy_q ##1 busy_q);
  a_ctl_lmp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_take |=> busy_q ##1 busy_q ##1 busy_q);
  a_lgo_u3_nothing_unacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_valid && pm_ready && pm_lc == LNH_LC_LGO_U3 |-> tx_idle);

  // link budget of the pool writer
  localparam int unsigned BudgetCap =
      lnh_buf_pkg::LNH_WRITER_FRAME_SYMBOLS + LANES * (lnh_buf_pkg::LNH_WRITER_RX_SLIP + 1);

  logic [7:0] budget_q;
  logic [7:0] beat_cost;

  assign beat_cost = 8'(lnh_buf_pkg::lnh_writer_beat_cost(dpp_o.first, dpp_o.last, dpp_o.count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= 8'(BudgetCap);
    end else begin
      budget_q <= 8'(lnh_buf_pkg::lnh_writer_budget_next(
                     int'(budget_q), dpp_valid_o ? int'(beat_cost) : 0, LANES, BudgetCap));
    end
  end

  // the depths of the writer's line queue hold only for beats within the budget
  a_link_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dpp_valid_o |-> beat_cost <= budget_q);
`endif

endmodule
