module lnh_hub
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    parameter type up_rx_sym_t = lnh_up_rx_sym_t,
    parameter type up_tx_sym_t = lnh_up_tx_sym_t,
    parameter type up_link_status_t = lnh_up_link_status_t,
    parameter type rx_sym_t = lnh_rx_sym_t,
    parameter type tx_sym_t = lnh_tx_sym_t,
    parameter type link_status_t = lnh_link_status_t,
    parameter type link_req_t = lnh_link_req_e,
    parameter type apb_req_t = lnh_apb_req_t,
    parameter type apb_rsp_t = lnh_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // upstream port
    input  up_rx_sym_t      up_rx_sym_i,
    output up_tx_sym_t      up_tx_sym_o,
    input  logic            up_tx_ready_i,
    input  up_link_status_t up_link_i,
    output link_req_t       up_link_req_o,

    // downstream ports
    input  rx_sym_t      [CFG.num_ds:1] ds_rx_sym_i,
    output tx_sym_t      [CFG.num_ds:1] ds_tx_sym_o,
    input  logic         [CFG.num_ds:1] ds_tx_ready_i,
    input  link_status_t [CFG.num_ds:1] ds_link_i,
    output link_req_t    [CFG.num_ds:1] ds_link_req_o,

    // controller
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  localparam int unsigned NP = lnh_num_ports(CFG);
  localparam int unsigned NE = NP + 1;
  localparam int unsigned CTL = lnh_ctl_ep(CFG);
  localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG);
  localparam int unsigned NREL = 2 * NP + 2;

  logic                      rst_n;

  // link status as reported, and as the core acts on it: port 0 in Gen 1x2 counts as down
  lnh_link_status_t [NP-1:0] link_reported;
  lnh_link_status_t [NP-1:0] link_i;
  logic                      up_x2;

  always_comb begin
    link_reported[0].state = up_link_i.state;
    link_reported[0].speed = up_link_i.speed;
    for (int p = 1; p < NP; p++) link_reported[p] = ds_link_i[p];
    link_i = link_reported;
    if (!lnh_up_mode_ok(up_link_i)) link_i[0].state = LNH_LS_DOWN;
  end

  assign up_x2 = up_link_i.lanes == LNH_X2;

  lnh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // register block

  lnh_core_cfg_t                                  cfg;
  logic                                           tick;
  logic           [       NP-1:0]                 retrain;
  lnh_port_evt_t  [       NP-1:0]                 port_evt;
  lnh_port_evt_t  [       NP-1:0]                 unit_evt;
  logic           [       NP-1:0][           1:0] ecc_second;
  logic           [       NP-1:0]                 hs_drop;
  logic                                           misroute;
  logic                                           itp_drop;

  // endpoints: ports 0 to NP-1, then the controller
  lnh_bind_t      [       NE-1:0]                 wr_bind;
  logic           [       NE-1:0]                 wr_bind_valid;
  lnh_dpp_beat_t  [       NE-1:0]                 dpp;
  logic           [       NE-1:0]                 dpp_valid;
  logic           [NUM_SLOTS-1:0]                 slot_free;
  lnh_slot_stat_t [NUM_SLOTS-1:0]                 slot_stat;
  lnh_hs_wr_t                                     hs_wr;
  logic                                           hs_wr_valid;
  logic           [       NE-1:0][LNH_DESC_W-1:0] hs_req;
  logic           [       NE-1:0]                 hs_req_valid;
  logic           [       NE-1:0]                 hs_req_ready;
  lnh_hs_rsp_t    [       NE-1:0]                 hs_rsp;
  logic           [       NE-1:0]                 hs_rsp_valid;
  lnh_rd_req_t    [       NE-1:0]                 rd_req;
  logic           [       NE-1:0]                 rd_req_valid;
  logic           [       NE-1:0]                 rd_req_ready;
  lnh_rd_beat_t   [       NE-1:0]                 rd;
  logic           [       NE-1:0]                 rd_valid;
  logic           [       NE-1:0]                 rd_ready;
  logic           [       NE-1:0]                 rd_abort;
  logic           [     NREL-1:0][LNH_DESC_W-1:0] rel_desc;
  logic           [     NREL-1:0]                 rel_valid;
  // the controller's corrected reads have no counter of their own
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       NE-1:0]                 ecc_corr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [       NE-1:0]                 ecc_uncorr;

  // router side
  lnh_rx_pkt_t    [       NP-1:0]                 rx_pkt;
  logic           [       NP-1:0]                 rx_pkt_valid;
  logic           [       NP-1:0]                 rx_pkt_ready;
  lnh_rx_pkt_t                                    ctl_pkt;
  logic                                           ctl_pkt_valid;
  logic                                           ctl_pkt_ready;
  lnh_enq_t       [       NP-1:0]                 enq;
  logic           [       NP-1:0]                 enq_valid;
  lnh_enq_t                                       ctl_enq;
  logic                                           ctl_enq_valid;
  logic           [       NP-1:0]                 wake;
  logic           [       NP-1:0]                 config_done;
  lnh_speed_e     [       NP-1:0]                 speeds;
  logic           [       NP-1:0]                 port_down;

  for (genvar p = 0; p < NP; p++) begin : g_link
    assign speeds[p] = link_i[p].speed;
    assign port_down[p] = !lnh_link_up(link_i[p].state);
  end

  // itp, link management and power management
  logic           [LNH_ITP_TIME_W-1:0]            itp_time;
  logic           [LNH_ITP_TIME_W-1:0]            pkt_stamp        [NP];
  lnh_local_hdr_t                                 router_itp;
  logic                                           router_itp_valid;
  lnh_local_hdr_t                                 itp_copy;
  logic           [            NP-1:0]            itp_valid;
  logic           [            NP-1:0]            itp_ready;
  logic           [            NP-1:0]            itp_miss;
  logic           [            NP-1:0][2:0][31:0] lmp_rx;
  logic           [            NP-1:0]            lmp_rx_valid;
  logic           [            NP-1:0]            uncfg_drop;
  lnh_lmp_cfg_t                                   lmp_cfg;
  lnh_ctl_lmp_t                                   ctl_lmp;
  logic                                           ctl_lmp_valid;
  logic           [            NP-1:0]            ctl_lmp_ready;
  logic           [            NP-1:0][2:0][31:0] lmp_up;
  logic           [            NP-1:0]            lmp_up_valid;
  logic           [            NP-1:0]            lmp_up_ready;
  lnh_lmp_state_e [            NP-1:0]            lmp_state;
  lnh_lpm_cfg_t   [            NP-1:0]            lpm_cfg;
  logic                                           ds_u1;
  logic                                           ds_u2;
  lnh_enq_t       [            NP-1:0]            ret;
  logic           [            NP-1:0]            ret_valid;
  logic           [            NP-1:0]            ret_ready;

  // the controller's lmp is taken by the port it names
  logic                                           ctl_lmp_taken;

  assign ctl_lmp_taken = |(ctl_lmp_ready & (NP'(1) << ctl_lmp.port));

  lnh_itp #(
      .CFG(CFG)
  ) u_itp (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .link_i       (link_i),
      .config_done_i(config_done),
      .itp_i        (router_itp),
      .itp_valid_i  (router_itp_valid),
      .time_o       (itp_time),
      .itp_o        (itp_copy),
      .itp_valid_o  (itp_valid),
      .itp_ready_i  (itp_ready),
      .itp_miss_o   (itp_miss)
  );

  // every downstream port in U1 or deeper, in U2 or deeper, a port that is down counting as deepest
  always_comb begin
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    for (int p = 1; p < NP; p++) begin
      if (link_i[p].state inside {LNH_LS_U0, LNH_LS_RECOVERY}) ds_u1 = 1'b0;
      if (link_i[p].state inside {LNH_LS_U0, LNH_LS_RECOVERY, LNH_LS_U1}) ds_u2 = 1'b0;
    end
  end

  lnh_hubctl #(
      .CFG(CFG)
  ) u_hubctl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .irq_o          (irq_o),
      .cfg_o          (cfg),
      .tick_o         (tick),
      .link_i         (link_reported),
      .up_lanes_i     (up_link_i.lanes),
      .retrain_o      (retrain),
      .port_evt_i     (port_evt),
      .ecc_second_i   (ecc_second),
      .hs_drop_i      (hs_drop),
      .misroute_i     (misroute),
      .itp_drop_i     (itp_drop),
      .lpm_cfg_o      (lpm_cfg),
      .lmp_cfg_o      (lmp_cfg),
      .lmp_tx_o       (ctl_lmp),
      .lmp_tx_valid_o (ctl_lmp_valid),
      .lmp_tx_ready_i (ctl_lmp_taken),
      .lmp_rx_i       (lmp_up),
      .lmp_rx_valid_i (lmp_up_valid),
      .lmp_rx_ready_o (lmp_up_ready),
      .lmp_state_i    (lmp_state),
      .ctl_pkt_o      (ctl_pkt),
      .ctl_pkt_valid_o(ctl_pkt_valid),
      .ctl_pkt_ready_i(ctl_pkt_ready),
      .bind_o         (wr_bind[CTL]),
      .bind_valid_o   (wr_bind_valid[CTL]),
      .dpp_o          (dpp[CTL]),
      .dpp_valid_o    (dpp_valid[CTL]),
      .slot_free_i    (slot_free[lnh_ctl_slot(CFG)]),
      .slot_stat_i    (slot_stat),
      .enq_i          (ctl_enq),
      .enq_valid_i    (ctl_enq_valid),
      .hs_req_o       (hs_req[CTL]),
      .hs_req_valid_o (hs_req_valid[CTL]),
      .hs_req_ready_i (hs_req_ready[CTL]),
      .hs_rsp_i       (hs_rsp[CTL]),
      .hs_rsp_valid_i (hs_rsp_valid[CTL]),
      .rd_req_o       (rd_req[CTL]),
      .rd_req_valid_o (rd_req_valid[CTL]),
      .rd_req_ready_i (rd_req_ready[CTL]),
      .rd_i           (rd[CTL]),
      .rd_valid_i     (rd_valid[CTL]),
      .rd_ready_o     (rd_ready[CTL]),
      .rd_abort_o     (rd_abort[CTL]),
      .release_o      (rel_desc[NREL-1]),
      .release_valid_o(rel_valid[NREL-1]),
      .ecc_uncorr_i   (ecc_uncorr[CTL])
  );

  lnh_router #(
      .CFG(CFG)
  ) u_router (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .link_i         (link_i),
      .config_done_i  (config_done),
      .pkt_i          (rx_pkt),
      .pkt_valid_i    (rx_pkt_valid),
      .pkt_ready_o    (rx_pkt_ready),
      .ctl_pkt_i      (ctl_pkt),
      .ctl_pkt_valid_i(ctl_pkt_valid),
      .ctl_pkt_ready_o(ctl_pkt_ready),
      .hs_wr_o        (hs_wr),
      .hs_wr_valid_o  (hs_wr_valid),
      .enq_o          (enq),
      .enq_valid_o    (enq_valid),
      .ctl_enq_o      (ctl_enq),
      .ctl_enq_valid_o(ctl_enq_valid),
      .release_o      (rel_desc[NREL-2]),
      .release_valid_o(rel_valid[NREL-2]),
      .wake_o         (wake),
      .misroute_o     (misroute),
      .itp_drop_o     (itp_drop),
      .pkt_stamp_i    (pkt_stamp[0]),
      .itp_o          (router_itp),
      .itp_valid_o    (router_itp_valid),
      .lmp_o          (lmp_rx),
      .lmp_valid_o    (lmp_rx_valid),
      .uncfg_drop_o   (uncfg_drop),
      .ret_i          (ret),
      .ret_valid_i    (ret_valid),
      .ret_ready_o    (ret_ready)
  );

  lnh_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cut_lines_i   (cfg.cut_lines),
      .port_down_i   (port_down),
      .bind_i        (wr_bind),
      .bind_valid_i  (wr_bind_valid),
      .dpp_i         (dpp),
      .dpp_valid_i   (dpp_valid),
      .slot_free_o   (slot_free),
      .slot_stat_o   (slot_stat),
      .hs_wr_i       (hs_wr),
      .hs_wr_valid_i (hs_wr_valid),
      .hs_req_i      (hs_req),
      .hs_req_valid_i(hs_req_valid),
      .hs_req_ready_o(hs_req_ready),
      .hs_rsp_o      (hs_rsp),
      .hs_rsp_valid_o(hs_rsp_valid),
      .rd_req_i      (rd_req),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_o          (rd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_abort_i    (rd_abort),
      .rel_desc_i    (rel_desc),
      .rel_valid_i   (rel_valid),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr)
  );

  // ports

  // every port is built on port 0's word, and a downstream port uses its lanes 0 to 3
  up_rx_sym_t [NP-1:0] port_rx_sym;
  up_tx_sym_t [NP-1:0] port_tx_sym;
  logic       [NP-1:0] port_tx_ready;
  link_req_t  [NP-1:0] port_link_req;

  always_comb begin
    port_rx_sym = '0;
    port_rx_sym[0] = up_rx_sym_i;
    port_tx_ready = {ds_tx_ready_i, up_tx_ready_i};
    for (int p = 1; p < NP; p++) begin
      port_rx_sym[p].valid = ds_rx_sym_i[p].valid;
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        port_rx_sym[p].word.data[lane] = ds_rx_sym_i[p].word.data[lane];
        port_rx_sym[p].word.kind[lane] = ds_rx_sym_i[p].word.kind[lane];
      end
    end
  end

  always_comb begin
    up_tx_sym_o   = port_tx_sym[0];
    up_link_req_o = port_link_req[0];
    for (int p = 1; p < NP; p++) begin
      ds_tx_sym_o[p].valid = port_tx_sym[p].valid;
      ds_tx_sym_o[p].count = port_tx_sym[p].count[2:0];
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        ds_tx_sym_o[p].word.data[lane] = port_tx_sym[p].word.data[lane];
        ds_tx_sym_o[p].word.kind[lane] = port_tx_sym[p].word.kind[lane];
      end
      ds_link_req_o[p] = port_link_req[p];
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    localparam int unsigned SlotBase = lnh_slot_base(CFG, p);
    localparam int unsigned OwnSlots = lnh_port_slots(CFG, p);

    lnh_port #(
        .CFG     (CFG),
        .PORT    (p),
        .LANES   ((p == 0) ? LNH_UP_LANES : LNH_LANES),
        .rx_sym_t(up_rx_sym_t),
        .tx_sym_t(up_tx_sym_t)
    ) u_port (
        .rx_sym_i         (port_rx_sym[p]),
        .tx_sym_o         (port_tx_sym[p]),
        .tx_ready_i       (port_tx_ready[p]),
        .x2_i             ((p == 0) && up_x2),
        .link_req_o       (port_link_req[p]),
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .link_i           (link_i[p]),
        .reported_down_i  (link_reported[p].state == LNH_LS_DOWN),
        .tick_i           (tick),
        .cfg_i            (cfg),
        .retrain_i        (retrain[p]),
        .itp_miss_i       (itp_miss[p]),
        .uncfg_drop_i     (uncfg_drop[p]),
        .evt_o            (unit_evt[p]),
        .hs_drop_o        (hs_drop[p]),
        .pkt_o            (rx_pkt[p]),
        .pkt_valid_o      (rx_pkt_valid[p]),
        .pkt_ready_i      (rx_pkt_ready[p]),
        .enq_i            (enq[p]),
        .enq_valid_i      (enq_valid[p]),
        .wake_i           (wake[p]),
        .config_done_o    (config_done[p]),
        .speeds_i         (speeds),
        .flush_i          ((p != 0) && port_down[0]),
        .bind_o           (wr_bind[p]),
        .bind_valid_o     (wr_bind_valid[p]),
        .dpp_o            (dpp[p]),
        .dpp_valid_o      (dpp_valid[p]),
        .slot_free_i      (slot_free[SlotBase+:OwnSlots]),
        .slot_stat_i      (slot_stat),
        .hs_req_o         (hs_req[p]),
        .hs_req_valid_o   (hs_req_valid[p]),
        .hs_req_ready_i   (hs_req_ready[p]),
        .hs_rsp_i         (hs_rsp[p]),
        .hs_rsp_valid_i   (hs_rsp_valid[p]),
        .rd_req_o         (rd_req[p]),
        .rd_req_valid_o   (rd_req_valid[p]),
        .rd_req_ready_i   (rd_req_ready[p]),
        .rd_i             (rd[p]),
        .rd_valid_i       (rd_valid[p]),
        .rd_ready_o       (rd_ready[p]),
        .rd_abort_o       (rd_abort[p]),
        .ack_rel_o        (rel_desc[p]),
        .ack_rel_valid_o  (rel_valid[p]),
        .flush_rel_o      (rel_desc[NP+p]),
        .flush_rel_valid_o(rel_valid[NP+p]),
        .itp_time_i       (itp_time),
        .pkt_stamp_o      (pkt_stamp[p]),
        .itp_i            (itp_copy),
        .itp_valid_i      (itp_valid[p]),
        .itp_ready_o      (itp_ready[p]),
        .lmp_cfg_i        (lmp_cfg),
        .lmp_rx_i         (lmp_rx[p]),
        .lmp_rx_valid_i   (lmp_rx_valid[p]),
        .ctl_lmp_i        (ctl_lmp.hdr),
        .ctl_lmp_valid_i  (ctl_lmp_valid && ctl_lmp.port == LNH_PORT_W'(p)),
        .ctl_lmp_ready_o  (ctl_lmp_ready[p]),
        .lmp_up_o         (lmp_up[p]),
        .lmp_up_valid_o   (lmp_up_valid[p]),
        .lmp_up_ready_i   (lmp_up_ready[p]),
        .lmp_state_o      (lmp_state[p]),
        .lpm_cfg_i        (lpm_cfg[p]),
        .ds_u1_i          (ds_u1),
        .ds_u2_i          (ds_u2),
        .ret_o            (ret[p]),
        .ret_valid_o      (ret_valid[p]),
        .ret_ready_i      (ret_ready[p])
    );

    // pool ecc events are counted against the egress port that read the line, beside the port's own
    always_comb begin
      port_evt[p] = unit_evt[p];
      port_evt[p].ecc_corr = ecc_corr[p] || unit_evt[p].ecc_corr;
      port_evt[p].ecc_uncorr = ecc_uncorr[p] || unit_evt[p].ecc_uncorr;
    end

    assign ecc_second[p] = {
      ecc_uncorr[p] && unit_evt[p].ecc_uncorr, ecc_corr[p] && unit_evt[p].ecc_corr
    };
  end

`ifndef LNH_NO_SVA
  // the scheduler orders an itp copy by the cycle its valid rises, so the rise must come one cycle after the
  // router's itp, or two for a replacing copy
  for (genvar p = 1; p < NP; p++) begin : g_itp_checks
    a_itp_offer_timing :
    assert property (@(posedge clk_i) disable iff (!rst_n) $rose(
        itp_valid[p]
    ) |-> $past(
        router_itp_valid, 1
    ) || $past(
        router_itp_valid, 2
    ));
  end
`endif

endmodule
