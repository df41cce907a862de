module lnh_sched
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    parameter int unsigned PORT = 0,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned NumSlots = lnh_num_slots(CFG)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  lnh_enq_t                              enq_i,
    input  logic                                  enq_valid_i,
    input  logic                                  flush_i,
    input  lnh_link_state_e                       link_state_i,
    input  lnh_speed_e                            speed_i,
    input  lnh_speed_e      [        NP-1:0]      speeds_i,
    input  logic                                  x2_i,
    input  logic                                  config_done_i,
    input  logic                                  gate_i,
    input  lnh_slot_stat_t  [  NumSlots-1:0]      slot_stat_i,
    input  logic            [           1:0][2:0] credit_i,
    input  logic            [           7:0]      type2_wait_i,
    input  logic            [           2:0]      hub_depth_i,
    input  lnh_hs_rsp_t                           hs_rsp_i,
    input  logic                                  hs_rsp_valid_i,
    output logic            [           1:0]      wait_credit_o,
    output logic            [LNH_DESC_W-1:0]      hs_req_o,
    output logic                                  hs_req_valid_o,
    input  logic                                  hs_req_ready_i,
    output lnh_tx_pkt_t                           pkt_o,
    output logic                                  pkt_valid_o,
    input  logic                                  pkt_ready_i,
    output logic            [LNH_DESC_W-1:0]      release_o,
    output logic                                  release_valid_o,
    output logic                                  pending_o,
    output logic                                  hs_drop_o,
    input  lnh_local_hdr_t                        lmp_i,
    input  logic                                  lmp_valid_i,
    output logic                                  lmp_ready_o,
    input  lnh_local_hdr_t                        itp_i,
    input  logic                                  itp_valid_i,
    output logic                                  itp_ready_o,
    output lnh_enq_t                              ret_o,
    output logic                                  ret_valid_o,
    input  logic                                  ret_ready_i
);

  // the upstream egress serves ports 1 to N, the controller and deferred returns
  localparam int unsigned NumDs = int'(CFG.num_ds);
  localparam int unsigned NumSources = (PORT == 0) ? NumDs + 2 : 1;
  localparam int unsigned CtlSource = NumDs;
  localparam int unsigned DeferredSource = NumDs + 1;
  localparam int unsigned SourceWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned NumQueues = 2 * NumSources;
  localparam int unsigned QueueWidth = $clog2(NumQueues);
  // a source owns at most as many buffers of one class as port 0 has slots
  localparam int unsigned QueueDepth = lnh_port_slots(CFG, 0);
  localparam int unsigned Prefetch = 2;
  localparam int unsigned OutstandingWidth = $clog2(Prefetch + 1);
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam logic [OutstandingWidth-1:0] PrefetchLimit = OutstandingWidth'(Prefetch);
  localparam logic [LNH_EP_W-1:0] CtlSrc = LNH_EP_W'(lnh_ctl_ep(CFG));

  typedef struct packed {
    logic [LNH_DESC_W-1:0] desc;
    lnh_class_e            cls;
    logic                  deferred;
  } lnh_sched_tag_t;

  typedef struct packed {
    lnh_tx_pkt_t pkt;
    logic        deferred;
  } lnh_sched_out_t;

  // only the source ports of this egress are read
  logic unused_speeds;
  assign unused_speeds = ^speeds_i;

  // queue selection

  logic [SourceWidth-1:0] enq_source;

  always_comb begin
    enq_source = '0;
    if (PORT == 0) begin
      if (enq_i.deferred) begin
        enq_source = SourceWidth'(DeferredSource);
      end else if (enq_i.src == CtlSrc) begin
        enq_source = SourceWidth'(CtlSource);
      end else begin
        enq_source = SourceWidth'(enq_i.src - 1'b1);
      end
    end
  end

  // per (class, source) queues

  logic flush_q;
  logic [1:0][NumSources-1:0] push;
  logic [1:0][NumSources-1:0] queue_ready;
  logic [1:0][NumSources-1:0] head_valid;
  lnh_enq_t [1:0][NumSources-1:0] head;
  logic [1:0][NumSources-1:0][CountWidth-1:0] queue_count;
  logic [1:0][NumSources-1:0] pick_pop;
  logic [1:0][NumSources-1:0] drain_pop;
  logic [1:0][NumSources-1:0] pop;
  logic [1:0][NumSources-1:0] qualified;
  logic [NumSources-1:0] t2_refill;
  logic unused_counts;

  // only the port 0 type 1 count is read, for itp order
  assign unused_counts = ^queue_count;

  for (genvar c = 0; c < 2; c++) begin : g_class
    for (genvar i = 0; i < NumSources; i++) begin : g_source
      logic dph_ready_now;
      logic dph_ready_q;
      logic stable_q;
      logic popped_q;
      logic cut_allowed;
      lnh_speed_e src_speed;
      logic [LNH_SLOT_W-1:0] slot;

      assign push[c][i] = enq_valid_i && enq_i.cls == lnh_class_e'(c) &&
          enq_source == SourceWidth'(i);
      assign pop[c][i] = pick_pop[c][i] || drain_pop[c][i];

      lnh_fifo #(
          .T    (lnh_enq_t),
          .DEPTH(QueueDepth)
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (push[c][i]),
          .in_ready_o (queue_ready[c][i]),
          .in_data_i  (enq_i),
          .out_valid_o(head_valid[c][i]),
          .out_ready_i(pop[c][i]),
          .out_data_o (head[c][i]),
          .count_o    (queue_count[c][i])
      );

      // cut-through needs a source port at least as fast, and the replica length on gen 2; no
      // downstream port is as fast as port 0 at x2
      if (PORT != 0) begin : g_from_upstream
        assign src_speed = speeds_i[0];
      end else if (i < NumDs) begin : g_from_port
        assign src_speed = speeds_i[i+1];
      end else begin : g_from_other
        assign src_speed = LNH_GEN1;
      end
      if (PORT != 0 || i < NumDs) begin : g_cut
        assign cut_allowed = src_speed >= speed_i && (speed_i == LNH_GEN1 || head[c][i].len_ok) &&
            !(PORT == 0 && x2_i);
      end else begin : g_no_cut
        logic unused_src_speed;
        assign unused_src_speed = ^src_speed;
        assign cut_allowed = 1'b0;
      end

      assign slot = head[c][i].desc[LNH_DESC_W-1:1];
      // The pool reader holds the first beat, and with it the framer holds the start set, until the start
      // threshold is in. A dph is picked only once the writer has taken its dpp's first beat, so that the
      // framer never waits for a dpp that the rate rule does not bound.
      assign dph_ready_now = slot_stat_i[slot].closed ||
          (cut_allowed && slot_stat_i[slot].cut_ready && slot_stat_i[slot].begun);

      // slot status is registered, so a new head waits one cycle before a dph can be picked
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dph_ready_q <= 1'b0;
          stable_q    <= 1'b0;
          popped_q    <= 1'b0;
        end else begin
          dph_ready_q <= dph_ready_now;
          stable_q    <= head_valid[c][i] && !pop[c][i];
          popped_q    <= pop[c][i];
        end
      end

      assign qualified[c][i] = head_valid[c][i] &&
          (!head[c][i].has_dpp || (dph_ready_q && stable_q));

      // A dph that moves up behind a popped head cannot be picked for a cycle, but it was queued and ready
      // before, so a type 1 pick in that cycle still counts towards the type 2 wait.
      if (c == 1) begin : g_refill
        assign t2_refill[i] = head_valid[c][i] && popped_q && head[c][i].has_dpp && dph_ready_now;
      end else begin : g_no_refill
        logic unused_popped;
        assign unused_popped = popped_q;
      end
    end
  end

  // credit and link conditions

  logic [OutstandingWidth-1:0] outstanding_q;
  logic [1:0][OutstandingWidth-1:0] inflight_q;
  logic [1:0][OutstandingWidth:0] committed;
  logic [1:0] credit_ok;
  logic link_ok;
  logic local_link_ok;
  logic room;
  logic hs_req_free;
  logic link_up;
  logic in_u3;
  logic u3_q;

  // a gen 1 link has one credit count, reported on both classes
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      committed[c] = (speed_i == LNH_GEN1) ? inflight_q[0] + inflight_q[1] : {1'b0, inflight_q[c]};
      credit_ok[c] = 4'(credit_i[c]) > 4'(committed[c]);
    end
  end

  assign link_ok = link_state_i == LNH_LS_U0 && config_done_i && !gate_i && !flush_i && !flush_q;
  assign hs_req_free = !hs_req_valid_o || hs_req_ready_i;
  assign room = outstanding_q < PrefetchLimit && hs_req_free;

  // a flush with the link in U0 comes from the upstream port, and the link's own lmps go on
  assign local_link_ok = link_state_i == LNH_LS_U0 && !gate_i;
  assign link_up = lnh_link_up(link_state_i);
  assign in_u3 = PORT != 0 && link_state_i == LNH_LS_U3;

  // local headers

  lnh_tx_pkt_t local_q;
  logic local_valid_q;
  logic local_wait_q;
  logic local_held;
  logic local_free;
  logic lmp_want;
  logic itp_want;
  logic itp_ordered;
  logic t1_block;
  logic pick_local;
  logic pick_lmp;
  logic local_kill;
  lnh_local_hdr_t local_hdr;
  lnh_tx_pkt_t local_pkt;

  // A local header can be picked while earlier picks are still outstanding. It then waits in local_wait_q
  // until they have left, and nothing is picked from the queues until it has left itself.
  assign local_held = local_valid_q || local_wait_q;
  assign local_free = !local_held;
  assign lmp_want = lmp_valid_i && local_link_ok && credit_ok[0];
  assign pick_lmp = pick_local && lmp_want;
  assign lmp_ready_o = pick_lmp;
  assign local_hdr = lmp_want ? lmp_i : itp_i;

  always_comb begin
    local_pkt = '0;
    local_pkt.entry.hdr = local_hdr.hdr;
    local_pkt.entry.dl = local_hdr.dl;
    local_pkt.entry.len_ok = 1'b1;
    local_pkt.entry.cls = LNH_CLS_T1;
    local_pkt.entry.src = LNH_EP_W'(PORT);
    local_pkt.local_hdr = 1'b1;
    local_pkt.itp = local_hdr.itp && !lmp_want;
    local_pkt.stamp = local_hdr.stamp;
  end

  // a picked lmp waits out Recovery, U1, U2 and U3, while an itp copy survives Recovery only
  assign local_kill = local_held &&
      (!link_up || (local_q.itp && !(link_state_i inside {LNH_LS_U0, LNH_LS_RECOVERY})));

  if (PORT != 0) begin : g_itp
    localparam int unsigned AheadWidth = CountWidth;
    logic seen_q;
    logic push_q;
    logic [AheadWidth-1:0] ahead_q;
    logic [AheadWidth-1:0] older;
    logic fresh;
    logic ordered;

    // a copy is new when itp_valid_i rises, one or two cycles after the router's itp, so a port 0 header
    // enqueued in the cycle before the rise is newer than the itp and is not counted ahead of it, and no
    // port 0 type 1 head is picked in the rising cycle
    assign fresh = itp_valid_i && !seen_q;
    assign ordered = itp_valid_i && !fresh && ahead_q == '0;
    assign itp_ordered = ordered;
    assign itp_want = ordered && link_ok && credit_ok[0];
    assign itp_ready_o = pick_local && !lmp_want;
    assign t1_block = fresh;
    assign older = queue_count[0][0] - AheadWidth'(pop[0][0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q  <= 1'b0;
        push_q  <= 1'b0;
        ahead_q <= '0;
      end else begin
        seen_q <= itp_valid_i && !itp_ready_o;
        push_q <= push[0][0];
        if (fresh) begin
          ahead_q <= (older > AheadWidth'(push_q)) ? older - AheadWidth'(push_q) : '0;
        end else if (pop[0][0] && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end else begin : g_no_itp
    logic unused_itp;
    assign unused_itp = ^{itp_i, itp_valid_i};
    assign itp_ordered = 1'b0;
    assign itp_want = 1'b0;
    assign t1_block = 1'b0;
    assign itp_ready_o = 1'b0;
  end

  // class choice and round robin per class

  logic [1:0][NumSources-1:0] request;
  logic [1:0][NumSources-1:0] grant;
  logic [1:0][SourceWidth-1:0] grant_idx;
  logic [1:0] class_any;
  logic [1:0] class_take;
  logic [7:0] t1_streak_q;
  logic local_any;
  logic t1_any;
  logic t2_ready;
  logic pick;
  logic pick_t2;
  logic pick_queue;
  lnh_enq_t picked;

  for (genvar c = 0; c < 2; c++) begin : g_arb
    logic unused_valid;

    assign request[c] = qualified[c] & {NumSources{credit_ok[c] && link_ok}} &
        ~((c == 0) ? NumSources'(t1_block) : '0);
    assign class_any[c] = |request[c];

    lnh_rr_arb #(
        .N(NumSources)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (request[c]),
        .take_i     (class_take[c]),
        .grant_o    (grant[c]),
        .grant_idx_o(grant_idx[c]),
        .valid_o    (unused_valid)
    );
  end

  // an lmp goes ahead of everything, and an itp copy in line is a type 1 header older than every
  // queued one
  assign local_any = lmp_want || itp_want;
  assign t1_any = class_any[0] || local_any;
  assign pick_t2 = class_any[1] && !lmp_want && (!t1_any || t1_streak_q >= type2_wait_i);
  assign pick_queue = room && !local_held && (pick_t2 || (!local_any && class_any[0]));
  assign pick_local = !pick_t2 && local_any && local_free;
  assign pick = pick_queue || pick_local;
  assign class_take = {pick_queue && pick_t2, pick_queue && !pick_t2};
  assign pick_pop = {
    grant[1] & {NumSources{class_take[1]}}, grant[0] & {NumSources{class_take[0]}}
  };
  assign picked = head[pick_t2][grant_idx[pick_t2]];
  assign t2_ready = class_any[1] || (|t2_refill && credit_ok[1] && link_ok);

  // type 2 waits for at most type2_wait_i type 1 picks while it is eligible
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_streak_q <= '0;
    end else if (pick) begin
      if (pick_t2) begin
        t1_streak_q <= '0;
      end else if (t2_ready && t1_streak_q != '1) begin
        t1_streak_q <= t1_streak_q + 1'b1;
      end
    end
  end

  // header store request

  logic tag_valid;
  logic unused_tag_ready;
  logic [$clog2(Prefetch+1)-1:0] unused_tag_count;
  logic unused_picked;

  assign unused_picked = ^{picked.src, picked.has_dpp, picked.len_ok};
  lnh_sched_tag_t tag;
  lnh_sched_tag_t picked_tag;

  assign picked_tag = '{desc: picked.desc, cls: picked.cls, deferred: picked.deferred};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_req_valid_o <= 1'b0;
      hs_req_o       <= '0;
    end else if (pick_queue) begin
      hs_req_valid_o <= 1'b1;
      hs_req_o       <= picked.desc;
    end else if (hs_req_ready_i) begin
      hs_req_valid_o <= 1'b0;
    end
  end

  lnh_fifo #(
      .T    (lnh_sched_tag_t),
      .DEPTH(Prefetch)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pick_queue),
      .in_ready_o (unused_tag_ready),
      .in_data_i  (picked_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(hs_rsp_valid_i),
      .out_data_o (tag),
      .count_o    (unused_tag_count)
  );

  // response, final length and prefetch buffer

  logic unused_out_ready;
  logic [$clog2(Prefetch+1)-1:0] unused_out_count;
  logic rsp_drop;
  logic rsp_keep;
  lnh_sched_out_t rsp_out;
  lnh_sched_out_t out;
  logic out_valid;
  logic out_pop;
  logic out_offer;
  logic take;
  logic take_out;
  logic take_local;
  logic [LNH_SLOT_W-1:0] rsp_slot;

  assign rsp_drop = hs_rsp_valid_i && (hs_rsp_i.bad || flush_q);
  assign rsp_keep = hs_rsp_valid_i && !rsp_drop;
  assign rsp_slot = tag.desc[LNH_DESC_W-1:1];

  // a deferred header leaves with DF and Hub Depth set and without its dpp
  always_comb begin
    rsp_out.deferred = tag.deferred;
    rsp_out.pkt.desc = tag.desc;
    rsp_out.pkt.local_hdr = 1'b0;
    rsp_out.pkt.itp = 1'b0;
    rsp_out.pkt.stamp = '0;
    rsp_out.pkt.entry = hs_rsp_i.entry;
    rsp_out.pkt.entry.cls = tag.cls;
    // without a replica only a closed slot has a length, and the pool reader takes 0 as no length
    if (!hs_rsp_i.entry.len_ok) begin
      rsp_out.pkt.entry.len = slot_stat_i[rsp_slot].closed ? slot_stat_i[rsp_slot].len : '0;
    end
    if (tag.deferred) begin
      rsp_out.pkt.entry.df = 1'b1;
      rsp_out.pkt.entry.depth = hub_depth_i;
      rsp_out.pkt.entry.has_dpp = 1'b0;
    end
  end

  lnh_fifo #(
      .T    (lnh_sched_out_t),
      .DEPTH(Prefetch)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_keep),
      .in_ready_o (unused_out_ready),
      .in_data_i  (rsp_out),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out),
      .count_o    (unused_out_count)
  );

  // the local header goes ahead of the prefetch buffer once no earlier pick is left in it
  logic picked_ahead;

  assign picked_ahead = tag_valid || out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q <= 1'b0;
      local_wait_q  <= 1'b0;
    end else if (pick_local) begin
      local_valid_q <= !picked_ahead;
      local_wait_q  <= picked_ahead;
    end else if (take_local || local_kill) begin
      local_valid_q <= 1'b0;
      local_wait_q  <= 1'b0;
    end else if (local_wait_q && !picked_ahead) begin
      local_valid_q <= 1'b1;
      local_wait_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_local) begin
      local_q <= local_pkt;
    end
  end

  // nothing is offered while the entry gate is set or the link is in U3
  assign out_offer = out_valid && !flush_q && !gate_i && !in_u3 && !u3_q;
  assign pkt_o = local_valid_q ? local_q : out.pkt;
  assign pkt_valid_o = local_valid_q ? (!gate_i && !local_kill && !in_u3) : out_offer;
  assign take = pkt_valid_o && pkt_ready_i;
  assign take_local = take && local_valid_q;
  assign take_out = take && !local_valid_q;

  // flush drain and U3 return

  lnh_enq_t [NumQueues-1:0] head_flat;
  logic [NumQueues-1:0] drain_request;
  logic [NumQueues-1:0] drain_grant;
  logic [QueueWidth-1:0] drain_idx;
  logic drain_any;
  logic ret_free;
  logic out_evict;
  logic out_release;
  logic out_return;
  logic queue_evict;
  logic queue_release;
  logic queue_return;
  lnh_enq_t drained;
  lnh_enq_t returned;

  assign head_flat = head;
  assign drain_request = head_valid;
  assign drained = head_flat[drain_idx];
  assign ret_free = !ret_valid_o || ret_ready_i;

  // a deferred copy at a port in U3 is released, since its primary has already gone upstream
  assign out_evict = out_valid && !rsp_drop && (flush_q || (u3_q && (out.deferred || ret_free)));
  assign out_release = out_evict && (flush_q || out.deferred);
  assign out_return = out_evict && !out_release;

  // returns keep queue order, so queue heads wait for every picked header
  assign queue_evict = drain_any && !rsp_drop && !out_evict && (flush_q ||
      (u3_q && !out_valid && !tag_valid && (drained.deferred || ret_free)));
  assign queue_release = queue_evict && (flush_q || drained.deferred);
  assign queue_return = queue_evict && !queue_release;
  assign drain_pop = drain_grant & {NumQueues{queue_evict}};
  assign out_pop = take_out || out_evict;

  lnh_rr_arb #(
      .N(NumQueues)
  ) u_drain_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (drain_request),
      .take_i     (queue_evict),
      .grant_o    (drain_grant),
      .grant_idx_o(drain_idx),
      .valid_o    (drain_any)
  );

  always_comb begin
    returned = drained;
    if (out_return) begin
      returned.desc = out.pkt.desc;
      returned.cls = out.pkt.entry.cls;
      returned.src = out.pkt.entry.src;
      returned.len_ok = out.pkt.entry.len_ok;
    end
    returned.deferred = 1'b1;
    returned.has_dpp  = 1'b0;
  end

  if (PORT != 0) begin : g_return
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_valid_o <= 1'b0;
        u3_q        <= 1'b0;
      end else begin
        u3_q <= in_u3;
        if (out_return || queue_return) begin
          ret_valid_o <= 1'b1;
        end else if (ret_ready_i) begin
          ret_valid_o <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_return || queue_return) begin
        ret_o <= returned;
      end
    end
  end else begin : g_no_return
    logic unused_ret;
    assign unused_ret = ^{ret_ready_i, returned};
    assign ret_valid_o = 1'b0;
    assign ret_o = '0;
    assign u3_q = 1'b0;
  end

  // in-flight accounting

  // a take, an eviction, a dropped response and a local kill can meet in one cycle
  logic [1:0] leave_out;
  logic [1:0] leave_rsp;
  logic leave_local;
  logic [OutstandingWidth-1:0] outstanding_d;

  assign leave_local = take_local || local_kill;
  assign outstanding_d = outstanding_q + OutstandingWidth'(pick) - OutstandingWidth'(out_pop)
      - OutstandingWidth'(rsp_drop) - OutstandingWidth'(leave_local);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      leave_out[c] = out_pop && out.pkt.entry.cls == lnh_class_e'(c);
      leave_rsp[c] = rsp_drop && tag.cls == lnh_class_e'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      inflight_q    <= '0;
      flush_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      inflight_q[0] <= inflight_q[0] + OutstandingWidth'(class_take[0] || pick_local)
          - OutstandingWidth'(leave_out[0]) - OutstandingWidth'(leave_rsp[0])
          - OutstandingWidth'(leave_local);
      inflight_q[1] <= inflight_q[1] + OutstandingWidth'(class_take[1])
          - OutstandingWidth'(leave_out[1]) - OutstandingWidth'(leave_rsp[1]);
      flush_q <= flush_i;
    end
  end

  // releases, events and status

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_o       <= '0;
      hs_drop_o       <= 1'b0;
      wait_credit_o   <= '0;
      pending_o       <= 1'b0;
    end else begin
      release_valid_o <= rsp_drop || out_release || queue_release;
      if (rsp_drop) begin
        release_o <= tag.desc;
      end else if (out_release) begin
        release_o <= out.pkt.desc;
      end else if (queue_release) begin
        release_o <= drained.desc;
      end
      hs_drop_o <= hs_rsp_valid_i && hs_rsp_i.bad;
      wait_credit_o[0] <= ((link_ok && (|qualified[0] || itp_ordered)) ||
          (lmp_valid_i && local_link_ok)) && !credit_ok[0];
      wait_credit_o[1] <= link_ok && (|qualified[1]) && !credit_ok[1];
      pending_o <= (|head_valid) || outstanding_q != '0;
    end
  end

`ifndef LNH_NO_SVA
  logic [LNH_DESC_W-1:0] enq_desc;
  assign enq_desc = enq_i.desc;

  a_enqueue_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i |-> (push & queue_ready) != '0);
  a_enqueue_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enq_valid_i && PORT == 0 && !enq_i.deferred) |-> enq_i.src != '0);
  a_pick_link_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_queue |-> link_state_i == LNH_LS_U0 && config_done_i && !gate_i && !flush_i);
  a_pick_local_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_local |-> link_state_i == LNH_LS_U0 && !gate_i && (lmp_want || config_done_i));
  a_pick_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_queue |-> 4'(credit_i[picked.cls]) > 4'(committed[picked.cls]));
  a_pick_local_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_local |-> 4'(credit_i[0]) > 4'(committed[0]));
  a_pick_local_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_local |-> !local_held && !pick_queue);
  a_no_pick_behind_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_queue |-> !local_held);
  a_local_after_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_valid_q |-> !tag_valid && !out_valid);
  a_local_one_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(local_valid_q && local_wait_q));
  a_local_wait_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_wait_q && !picked_ahead && !local_kill |=> local_valid_q);
  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= PrefetchLimit + OutstandingWidth'(local_held) &&
      outstanding_q == inflight_q[0] + inflight_q[1]);
  a_response_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hs_rsp_valid_i |-> tag_valid);
  a_one_release_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rsp_drop, out_release, queue_release}
  ));
  a_pkt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pkt_valid_o && !pkt_ready_i) |=> (pkt_valid_o && $stable(
      pkt_o
  )) || (!pkt_valid_o && (flush_q || gate_i || in_u3 || u3_q || local_kill)));
  a_hs_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_req_valid_o && !hs_req_ready_i) |=> hs_req_valid_o && $stable(
      hs_req_o
  ));
  a_no_local_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> !out.pkt.local_hdr);
  a_quiet_in_u3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_o |-> !in_u3);
  if (PORT != 0) begin : g_return_checks
    a_return_in_u3 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (out_return || queue_return) |-> u3_q && !flush_q && ret_free);
  end
  a_ret_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ret_valid_o && !ret_ready_i) |=> ret_valid_o && $stable(
      ret_o
  ));
  a_ret_deferred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ret_valid_o |-> ret_o.deferred && !ret_o.has_dpp && !ret_o.desc[0]);

  // ghost state for order and single release
  localparam int unsigned NumDesc = 2 ** LNH_DESC_W;
  logic [NumDesc-1:0] live_q;
  logic [NumDesc-1:0][7:0] seq_of_desc_q;
  logic [1:0][NumSources-1:0][7:0] push_seq_q;
  logic [1:0][NumSources-1:0][7:0] pop_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      seq_of_desc_q <= '0;
      push_seq_q    <= '0;
      pop_seq_q     <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < NumSources; i++) begin
          if (push[c][i]) begin
            seq_of_desc_q[enq_desc] <= push_seq_q[c][i];
            push_seq_q[c][i] <= push_seq_q[c][i] + 1'b1;
          end
          if (pop[c][i]) begin
            pop_seq_q[c][i] <= pop_seq_q[c][i] + 1'b1;
          end
        end
      end
      if (take_out) begin
        live_q[pkt_o.desc] <= 1'b0;
      end
      if (release_valid_o) begin
        live_q[release_o] <= 1'b0;
      end
      if (out_return || queue_return) begin
        live_q[returned.desc] <= 1'b0;
      end
      if (enq_valid_i) begin
        live_q[enq_desc] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_order
    for (genvar i = 0; i < NumSources; i++) begin : g_queue
      a_queue_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pop[c][i] |-> seq_of_desc_q[head[c][i].desc] == pop_seq_q[c][i]);
      a_queue_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid[c][i] |-> head[c][i].cls == lnh_class_e'(c));
    end
  end

  a_enqueue_not_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> !live_q[enq_desc]);
  a_release_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o |-> live_q[release_o]);
  a_return_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_return || queue_return) |-> live_q[returned.desc]);
  a_take_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_out |-> live_q[pkt_o.desc]);
  a_take_release_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_out && release_valid_o) |-> pkt_o.desc != release_o);
`endif

endmodule
