module lnh_router
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  lnh_rx_pkt_t      [            NP-1:0]            pkt_i,
    input  logic             [            NP-1:0]            pkt_valid_i,
    output logic             [            NP-1:0]            pkt_ready_o,
    input  logic             [LNH_ITP_TIME_W-1:0]            pkt_stamp_i,
    input  lnh_rx_pkt_t                                      ctl_pkt_i,
    input  logic                                             ctl_pkt_valid_i,
    output logic                                             ctl_pkt_ready_o,
    input  lnh_enq_t         [            NP-1:0]            ret_i,
    input  logic             [            NP-1:0]            ret_valid_i,
    output logic             [            NP-1:0]            ret_ready_o,
    input  lnh_link_status_t [            NP-1:0]            link_i,
    input  logic             [            NP-1:0]            config_done_i,
    input  lnh_core_cfg_t                                    cfg_i,
    output lnh_hs_wr_t                                       hs_wr_o,
    output logic                                             hs_wr_valid_o,
    output lnh_enq_t         [            NP-1:0]            enq_o,
    output logic             [            NP-1:0]            enq_valid_o,
    output lnh_enq_t                                         ctl_enq_o,
    output logic                                             ctl_enq_valid_o,
    output logic             [    LNH_DESC_W-1:0]            release_o,
    output logic                                             release_valid_o,
    output logic             [            NP-1:0]            wake_o,
    output lnh_local_hdr_t                                   itp_o,
    output logic                                             itp_valid_o,
    output logic             [            NP-1:0][2:0][31:0] lmp_o,
    output logic             [            NP-1:0]            lmp_valid_o,
    output logic                                             misroute_o,
    output logic                                             itp_drop_o,
    output logic             [            NP-1:0]            uncfg_drop_o
);

  localparam int unsigned NumIngress = NP + 2;
  localparam int unsigned IngressWidth = $clog2(NumIngress);
  localparam int unsigned CtlEp = lnh_ctl_ep(CFG);
  localparam int unsigned RetIngress = NP + 1;
  localparam int unsigned NumDs = NP - 1;
  localparam int unsigned DsWidth = (NumDs > 1) ? $clog2(NumDs) : 1;
  localparam logic [LNH_EP_W-1:0] CtlSrc = LNH_EP_W'(CtlEp);
  localparam logic [LNH_EP_W-1:0] RetSrc = LNH_EP_W'(RetIngress);
  localparam logic [LNH_EP_W-1:0] NumPorts = LNH_EP_W'(NP);
  localparam logic [3:0] LastDownstream = 4'(CFG.num_ds);

  typedef enum logic [3:0] {
    LNH_RT_PORT,
    LNH_RT_UPSTREAM,
    LNH_RT_CTL,
    LNH_RT_MISROUTE,
    LNH_RT_ITP,
    LNH_RT_ITP_DROP,
    LNH_RT_LMP,
    LNH_RT_RETURN
  } lnh_route_e;

  typedef struct packed {
    lnh_rx_pkt_t               pkt;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } lnh_router_up_t;

  // u3 returns share one input of the arbiter

  lnh_enq_t [NumDs-1:0] ds_ret;
  logic [NumDs-1:0] ds_ret_valid;
  logic [NumDs-1:0] ds_ret_grant;
  logic [DsWidth-1:0] ds_ret_idx;
  logic ds_ret_any;
  logic ret_in_ready;
  logic ret_take;
  lnh_enq_t ret_head;
  logic ret_head_valid;
  logic unused_ret0;

  assign ds_ret = ret_i[NP-1:1];
  assign ds_ret_valid = ret_valid_i[NP-1:1];
  assign unused_ret0 = ^{ret_i[0], ret_valid_i[0]};
  assign ret_take = ds_ret_any && ret_in_ready;
  assign ret_ready_o = {ds_ret_grant & {NumDs{ret_in_ready}}, 1'b0};

  lnh_rr_arb #(
      .N(NumDs)
  ) u_ret_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ds_ret_valid),
      .take_i     (ret_take),
      .grant_o    (ds_ret_grant),
      .grant_idx_o(ds_ret_idx),
      .valid_o    (ds_ret_any)
  );

  // input skid buffers and arbitration

  lnh_rx_pkt_t [NumIngress-1:0] in_pkt;
  logic [NumIngress-1:0] in_valid;
  logic [NumIngress-1:0] in_ready;
  lnh_rx_pkt_t [NumIngress-1:0] skid_pkt;
  logic [NumIngress-1:0] skid_valid;
  logic [NumIngress-1:0] grant;
  logic [IngressWidth-1:0] grant_idx;
  logic grant_valid;
  logic [LNH_ITP_TIME_W-1:0] skid_stamp;

  assign in_pkt          = {lnh_rx_pkt_t'('0), ctl_pkt_i, pkt_i};
  assign in_valid        = {ds_ret_any, ctl_pkt_valid_i, pkt_valid_i};
  assign pkt_ready_o     = in_ready[NP-1:0];
  assign ctl_pkt_ready_o = in_ready[NP];
  assign ret_in_ready    = in_ready[RetIngress];

  for (genvar e = 0; e < NumIngress; e++) begin : g_skid
    if (e == 0) begin : g_upstream
      lnh_router_up_t skid_out;

      // the upstream port's stamps travel with its headers
      lnh_skid #(
          .T(lnh_router_up_t)
      ) u_skid (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid[e]),
          .in_ready_o (in_ready[e]),
          .in_data_i  ('{pkt: in_pkt[e], stamp: pkt_stamp_i}),
          .out_valid_o(skid_valid[e]),
          .out_ready_i(grant[e]),
          .out_data_o (skid_out)
      );

      assign skid_pkt[e] = skid_out.pkt;
      assign skid_stamp  = skid_out.stamp;
    end else if (e == RetIngress) begin : g_return
      lnh_skid #(
          .T(lnh_enq_t)
      ) u_skid (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid[e]),
          .in_ready_o (in_ready[e]),
          .in_data_i  (ds_ret[ds_ret_idx]),
          .out_valid_o(ret_head_valid),
          .out_ready_i(grant[e]),
          .out_data_o (ret_head)
      );

      logic unused_in;
      assign unused_in = ^in_pkt[e];
      assign skid_valid[e] = ret_head_valid;
      assign skid_pkt[e] = '0;
    end else begin : g_plain
      lnh_skid #(
          .T(lnh_rx_pkt_t)
      ) u_skid (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid[e]),
          .in_ready_o (in_ready[e]),
          .in_data_i  (in_pkt[e]),
          .out_valid_o(skid_valid[e]),
          .out_ready_i(grant[e]),
          .out_data_o (skid_pkt[e])
      );
    end
  end

  lnh_rr_arb #(
      .N(NumIngress)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (skid_valid),
      .take_i     (grant_valid),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  // granted header

  logic s1_valid_q;
  lnh_rx_pkt_t s1_pkt_q;
  logic [LNH_EP_W-1:0] s1_src_q;
  logic [LNH_ITP_TIME_W-1:0] s1_stamp_q;
  lnh_enq_t s1_ret_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      s1_pkt_q   <= skid_pkt[grant_idx];
      s1_src_q   <= LNH_EP_W'(grant_idx);
      s1_stamp_q <= skid_stamp;
      s1_ret_q   <= ret_head;
    end
  end

  // route decision

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.periodic_tt, cfg_i.type2_wait, cfg_i.cut_lines, cfg_i.idle_us, cfg_i.itp_unit};

  logic [LNH_TYPE_W-1:0] s1_type;
  logic [3:0] nibble;
  logic depth_ok;
  logic addr_match;
  lnh_route_e route;

  assign s1_type = s1_pkt_q.entry.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W];
  assign addr_match = s1_pkt_q.entry.hdr[0][LNH_ADDR_LSB+:LNH_ADDR_W] == cfg_i.hub_addr;
  assign depth_ok = cfg_i.depth_valid && (cfg_i.hub_depth <= 3'(LNH_MAX_DEPTH));

  always_comb begin
    case (cfg_i.hub_depth)
      3'd0: nibble = s1_pkt_q.entry.hdr[0][LNH_ROUTE_LSB+0+:4];
      3'd1: nibble = s1_pkt_q.entry.hdr[0][LNH_ROUTE_LSB+4+:4];
      3'd2: nibble = s1_pkt_q.entry.hdr[0][LNH_ROUTE_LSB+8+:4];
      3'd3: nibble = s1_pkt_q.entry.hdr[0][LNH_ROUTE_LSB+12+:4];
      default: nibble = s1_pkt_q.entry.hdr[0][LNH_ROUTE_LSB+16+:4];
    endcase
  end

  always_comb begin
    route = LNH_RT_MISROUTE;
    if (s1_src_q == RetSrc) begin
      route = LNH_RT_RETURN;
    end else if (s1_src_q == CtlSrc) begin
      route = LNH_RT_UPSTREAM;
    end else if (s1_type == LNH_TYPE_LMP) begin
      route = LNH_RT_LMP;
    end else if (s1_type == LNH_TYPE_ITP) begin
      route = (s1_src_q == '0) ? LNH_RT_ITP : LNH_RT_ITP_DROP;
    end else if (s1_src_q != '0) begin
      route = LNH_RT_UPSTREAM;
    end else if (!depth_ok) begin
      route = LNH_RT_CTL;
    end else if (nibble == '0) begin
      route = addr_match ? LNH_RT_CTL : LNH_RT_MISROUTE;
    end else if (nibble <= LastDownstream) begin
      route = LNH_RT_PORT;
    end
  end

  logic s2_valid_q;
  lnh_rx_pkt_t s2_pkt_q;
  lnh_route_e s2_route_q;
  logic [LNH_PORT_W-1:0] s2_port_q;
  logic [LNH_ITP_TIME_W-1:0] s2_stamp_q;
  lnh_enq_t s2_ret_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_pkt_q           <= s1_pkt_q;
      s2_pkt_q.entry.src <= s1_src_q;
      s2_route_q         <= route;
      s2_port_q          <= (route == LNH_RT_PORT) ? LNH_PORT_W'(nibble) : '0;
      s2_stamp_q         <= s1_stamp_q;
      s2_ret_q           <= s1_ret_q;
    end
  end

  // source configuration

  // configuration is read here, one stage after the decision, so that a header that follows the lmp
  // completing it on the same port is already taken as configured
  logic [LNH_PORT_W-1:0] s2_src_port;
  logic from_port;
  logic unconfigured;

  assign s2_src_port = s2_pkt_q.entry.src[LNH_PORT_W-1:0];
  assign from_port = s2_pkt_q.entry.src < NumPorts;
  assign unconfigured = s2_valid_q && from_port && !config_done_i[s2_src_port] &&
      s2_route_q != LNH_RT_LMP;

  // deferral, header store write and enqueues

  lnh_link_state_e target_state;
  logic target_ready;
  logic target_sleeps;
  logic to_port;
  logic defer;
  logic copy;
  logic returned;
  logic [LNH_DESC_W-1:0] primary;
  lnh_hentry_t entry;
  lnh_enq_t enq;

  // a port in U3 takes the header into its queue and returns it upstream itself, so that it keeps its
  // place among the headers already queued there
  assign target_state = link_i[s2_port_q].state;
  assign target_ready = config_done_i[s2_port_q] &&
      (target_state inside {LNH_LS_U0, LNH_LS_RECOVERY, LNH_LS_U3});
  assign target_sleeps = config_done_i[s2_port_q] &&
      (target_state == LNH_LS_U1 || target_state == LNH_LS_U2);

  assign to_port = s2_valid_q && s2_route_q == LNH_RT_PORT && !unconfigured;
  assign defer = to_port && !target_ready;
  assign copy = defer && target_sleeps;
  assign returned = s2_valid_q && s2_route_q == LNH_RT_RETURN;
  assign primary = {s2_pkt_q.slot, 1'b0};

  always_comb begin
    entry = s2_pkt_q.entry;
    if (defer) begin
      entry.df      = 1'b1;
      entry.depth   = cfg_i.hub_depth;
      entry.has_dpp = 1'b0;
    end
  end

  always_comb begin
    enq.desc     = primary;
    enq.cls      = entry.cls;
    enq.src      = entry.src;
    enq.deferred = defer;
    enq.has_dpp  = entry.has_dpp;
    enq.len_ok   = entry.len_ok;
    if (returned) begin
      enq          = s2_ret_q;
      enq.deferred = 1'b1;
      enq.has_dpp  = 1'b0;
    end
  end

  logic stored;
  logic dropped;
  logic to_upstream;

  assign stored = s2_valid_q && !unconfigured &&
      s2_route_q inside {LNH_RT_PORT, LNH_RT_UPSTREAM, LNH_RT_CTL};
  assign dropped = s2_valid_q && !stored && !returned;
  assign to_upstream = (s2_valid_q && s2_route_q == LNH_RT_UPSTREAM && !unconfigured) ||
      defer || returned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_wr_valid_o   <= 1'b0;
      enq_valid_o     <= '0;
      ctl_enq_valid_o <= 1'b0;
      release_valid_o <= 1'b0;
      wake_o          <= '0;
      itp_valid_o     <= 1'b0;
      lmp_valid_o     <= '0;
      misroute_o      <= 1'b0;
      itp_drop_o      <= 1'b0;
      uncfg_drop_o    <= '0;
    end else begin
      hs_wr_valid_o   <= stored;
      enq_valid_o     <= '0;
      wake_o          <= '0;
      lmp_valid_o     <= '0;
      uncfg_drop_o    <= '0;
      ctl_enq_valid_o <= s2_valid_q && s2_route_q == LNH_RT_CTL && !unconfigured;
      release_valid_o <= dropped;
      itp_valid_o     <= s2_valid_q && s2_route_q == LNH_RT_ITP && !unconfigured;
      misroute_o      <= s2_valid_q && s2_route_q == LNH_RT_MISROUTE && !unconfigured;
      itp_drop_o      <= s2_valid_q && s2_route_q == LNH_RT_ITP_DROP && !unconfigured;
      if (unconfigured) begin
        uncfg_drop_o[s2_src_port] <= 1'b1;
      end
      if (s2_valid_q && s2_route_q == LNH_RT_LMP) begin
        lmp_valid_o[s2_src_port] <= 1'b1;
      end
      if (to_upstream) begin
        enq_valid_o[0] <= 1'b1;
      end
      if ((to_port && !defer) || copy) begin
        enq_valid_o[s2_port_q] <= 1'b1;
      end
      if (copy) begin
        wake_o[s2_port_q] <= 1'b1;
      end
    end
  end

  // the copy shares the header store entry and takes the slot's second descriptor
  logic [2:0][31:0] lmp_hdr_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      hs_wr_o.slot <= s2_pkt_q.slot;
      hs_wr_o.copy <= copy;
      hs_wr_o.entry <= entry;
      release_o <= primary;
      ctl_enq_o <= enq;
      lmp_hdr_q <= s2_pkt_q.entry.hdr;
      itp_o <= '{hdr: s2_pkt_q.entry.hdr, dl: s2_pkt_q.entry.dl, itp: 1'b1, stamp: s2_stamp_q};
      for (int p = 0; p < NP; p++) begin
        enq_o[p] <= enq;
      end
      if (copy) begin
        enq_o[s2_port_q].desc <= {s2_pkt_q.slot, 1'b1};
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_lmp
    assign lmp_o[p] = lmp_hdr_q;
  end

`ifndef LNH_NO_SVA
  logic returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= 1'b0;
    end else begin
      returned_q <= returned;
    end
  end

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hs_wr_valid_o, release_valid_o, returned_q}
  ));
  a_enqueue_needs_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enq_valid_o != '0 || ctl_enq_valid_o) |-> hs_wr_valid_o || returned_q);
  a_write_needs_enqueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_wr_valid_o || returned_q) |-> (enq_valid_o != '0 || ctl_enq_valid_o));
  a_return_upstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      returned_q |-> enq_valid_o == NP'(1) && enq_o[0].deferred && !enq_o[0].has_dpp && !ctl_enq_valid_o);
  a_copy_two_enqueues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_wr_valid_o && hs_wr_o.copy) |-> enq_valid_o[0] && $countones(
      enq_valid_o
  ) == 2);
  a_copy_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_wr_valid_o && hs_wr_o.copy) == (wake_o != '0));
  a_deferred_no_dpp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_wr_valid_o && hs_wr_o.entry.df && enq_o[0].deferred) |-> !hs_wr_o.entry.has_dpp);
  a_one_downstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(enq_valid_o[NP-1:1]) <= 1);
  a_wake_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wake_o));
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {itp_valid_o, misroute_o, itp_drop_o, lmp_valid_o, uncfg_drop_o}
  ));
  a_local_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (itp_valid_o || lmp_valid_o != '0 || uncfg_drop_o != '0) |-> release_valid_o);
  a_itp_from_upstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itp_valid_o |-> $past(
      s2_pkt_q.entry.src == '0
  ));
  a_return_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ret_ready_o) && !ret_ready_o[0]);
  for (genvar p = 1; p < NP; p++) begin : g_port_checks
    a_enqueue_port_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (enq_valid_o[p] && !hs_wr_o.copy) |-> $past(
        config_done_i[p] && link_i[p].state inside {LNH_LS_U0, LNH_LS_RECOVERY, LNH_LS_U3}
    ));
    a_copy_port_asleep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (enq_valid_o[p] && hs_wr_o.copy) |-> $past(
        config_done_i[p] && link_i[p].state inside {LNH_LS_U1, LNH_LS_U2}
    ));
  end
  a_upstream_not_deferred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_valid_q && s2_route_q == LNH_RT_UPSTREAM) |-> !defer);
`endif

endmodule
