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
    input  logic                                  config_done_i,
    input  logic                                  gate_i,
    input  lnh_slot_stat_t  [  NumSlots-1:0]      slot_stat_i,
    input  logic            [           1:0][2:0] credit_i,
    input  logic            [           7:0]      type2_wait_i,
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
    output logic                                  hs_drop_o
);

  // the upstream egress serves ports 1 to N, the controller and deferred returns
  localparam int unsigned NumDs = int'(CFG.num_ds);
  localparam int unsigned NumSources = (PORT == 0) ? NumDs + 2 : 1;
  localparam int unsigned CtlSource = NumDs;
  localparam int unsigned DeferredSource = NumDs + 1;
  localparam int unsigned SourceWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned NumQueues = 2 * NumSources;
  localparam int unsigned QueueWidth = $clog2(NumQueues);
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned Prefetch = 2;
  localparam int unsigned OutstandingWidth = $clog2(Prefetch + 1);
  localparam logic [OutstandingWidth-1:0] PrefetchLimit = OutstandingWidth'(Prefetch);
  localparam logic [LNH_EP_W-1:0] CtlSrc = LNH_EP_W'(lnh_ctl_ep(CFG));

  typedef struct packed {
    logic [LNH_DESC_W-1:0] desc;
    lnh_class_e            cls;
    logic                  deferred;
  } lnh_sched_tag_t;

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
  logic [1:0][NumSources-1:0] pick_pop;
  logic [1:0][NumSources-1:0] drain_pop;
  logic [1:0][NumSources-1:0] pop;
  logic [1:0][NumSources-1:0] qualified;

  for (genvar c = 0; c < 2; c++) begin : g_class
    for (genvar i = 0; i < NumSources; i++) begin : g_source
      logic dph_ready_now;
      logic dph_ready_q;
      logic stable_q;
      logic cut_allowed;
      logic [LNH_SLOT_W-1:0] slot;
      logic [$clog2(QueueDepth+1)-1:0] unused_count;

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
          .count_o    (unused_count)
      );

      // cut-through needs a source port at least as fast, and the replica length on gen 2
      if (PORT != 0) begin : g_from_upstream
        assign cut_allowed = speeds_i[0] >= speed_i && (speed_i == LNH_GEN1 || head[c][i].len_ok);
      end else if (i < NumDs) begin : g_from_port
        assign cut_allowed = speeds_i[i+1] >= speed_i && (speed_i == LNH_GEN1 || head[c][i].len_ok);
      end else begin : g_from_other
        assign cut_allowed = 1'b0;
      end

      assign slot = head[c][i].desc[LNH_DESC_W-1:1];
      assign dph_ready_now = slot_stat_i[slot].closed ||
          (cut_allowed && slot_stat_i[slot].cut_ready);

      // slot status is registered, so a new head waits one cycle before a dph can be picked
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dph_ready_q <= 1'b0;
          stable_q    <= 1'b0;
        end else begin
          dph_ready_q <= dph_ready_now;
          stable_q    <= head_valid[c][i] && !pop[c][i];
        end
      end

      assign qualified[c][i] = head_valid[c][i] &&
          (!head[c][i].has_dpp || (dph_ready_q && stable_q));
    end
  end

  // credit and link conditions

  logic [OutstandingWidth-1:0] outstanding_q;
  logic [1:0][OutstandingWidth-1:0] inflight_q;
  logic [1:0][OutstandingWidth:0] committed;
  logic [1:0] credit_ok;
  logic link_ok;
  logic room;
  logic hs_req_free;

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

  // class choice and round robin per class

  logic [1:0][NumSources-1:0] request;
  logic [1:0][NumSources-1:0] grant;
  logic [1:0][SourceWidth-1:0] grant_idx;
  logic [1:0] class_any;
  logic [1:0] class_take;
  logic [7:0] t1_streak_q;
  logic pick;
  logic pick_t2;
  lnh_enq_t picked;

  for (genvar c = 0; c < 2; c++) begin : g_arb
    logic unused_valid;

    assign request[c]   = qualified[c] & {NumSources{credit_ok[c] && link_ok}};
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

  assign pick_t2 = class_any[1] && (!class_any[0] || t1_streak_q >= type2_wait_i);
  assign pick = room && (class_any[0] || class_any[1]);
  assign class_take = {pick && pick_t2, pick && !pick_t2};
  assign pick_pop = {
    grant[1] & {NumSources{class_take[1]}}, grant[0] & {NumSources{class_take[0]}}
  };
  assign picked = head[pick_t2][grant_idx[pick_t2]];

  // type 2 waits for at most type2_wait_i type 1 picks while it is eligible
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_streak_q <= '0;
    end else if (pick) begin
      if (pick_t2) begin
        t1_streak_q <= '0;
      end else if (class_any[1] && t1_streak_q != '1) begin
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
    end else if (pick) begin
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
      .in_valid_i (pick),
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
  lnh_tx_pkt_t rsp_pkt;
  logic out_valid;
  logic out_pop;
  logic out_drain;
  logic take;
  logic [LNH_SLOT_W-1:0] rsp_slot;

  assign rsp_drop = hs_rsp_valid_i && (hs_rsp_i.bad || flush_q);
  assign rsp_keep = hs_rsp_valid_i && !rsp_drop;
  assign rsp_slot = tag.desc[LNH_DESC_W-1:1];

  always_comb begin
    rsp_pkt.desc = tag.desc;
    rsp_pkt.entry = hs_rsp_i.entry;
    rsp_pkt.entry.cls = tag.cls;
    if (!hs_rsp_i.entry.len_ok) begin
      rsp_pkt.entry.len = slot_stat_i[rsp_slot].len;
    end
    if (tag.deferred) begin
      rsp_pkt.entry.has_dpp = 1'b0;
    end
  end

  lnh_fifo #(
      .T    (lnh_tx_pkt_t),
      .DEPTH(Prefetch)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_keep),
      .in_ready_o (unused_out_ready),
      .in_data_i  (rsp_pkt),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (pkt_o),
      .count_o    (unused_out_count)
  );

  assign pkt_valid_o = out_valid && !flush_q;
  assign take = pkt_valid_o && pkt_ready_i;
  assign out_drain = flush_q && out_valid && !rsp_drop;
  assign out_pop = take || out_drain;

  // flush drain, one release per cycle

  lnh_enq_t [NumQueues-1:0] head_flat;
  logic [NumQueues-1:0] drain_request;
  logic [NumQueues-1:0] drain_grant;
  logic [QueueWidth-1:0] drain_idx;
  logic drain_any;
  logic queue_drain;
  logic [LNH_DESC_W-1:0] drained;

  assign head_flat = head;
  assign drain_request = head_valid;
  assign queue_drain = flush_q && drain_any && !rsp_drop && !out_drain;
  assign drain_pop = drain_grant & {NumQueues{queue_drain}};
  assign drained = head_flat[drain_idx].desc;

  lnh_rr_arb #(
      .N(NumQueues)
  ) u_drain_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (drain_request),
      .take_i     (queue_drain),
      .grant_o    (drain_grant),
      .grant_idx_o(drain_idx),
      .valid_o    (drain_any)
  );

  // in-flight accounting

  // a take and a dropped response can meet in one cycle
  logic [1:0] leave_out;
  logic [1:0] leave_rsp;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      leave_out[c] = (take || out_drain) && pkt_o.entry.cls == lnh_class_e'(c);
      leave_rsp[c] = rsp_drop && tag.cls == lnh_class_e'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      inflight_q    <= '0;
      flush_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(pick)
          - OutstandingWidth'(take || out_drain) - OutstandingWidth'(rsp_drop);
      for (int c = 0; c < 2; c++) begin
        inflight_q[c] <= inflight_q[c] + OutstandingWidth'(class_take[c])
            - OutstandingWidth'(leave_out[c]) - OutstandingWidth'(leave_rsp[c]);
      end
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
      release_valid_o <= rsp_drop || out_drain || queue_drain;
      if (rsp_drop) begin
        release_o <= tag.desc;
      end else if (out_drain) begin
        release_o <= pkt_o.desc;
      end else if (queue_drain) begin
        release_o <= drained;
      end
      hs_drop_o <= hs_rsp_valid_i && hs_rsp_i.bad;
      for (int c = 0; c < 2; c++) begin
        wait_credit_o[c] <= link_ok && (|qualified[c]) && !credit_ok[c];
      end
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
      pick |-> link_state_i == LNH_LS_U0 && config_done_i && !gate_i && !flush_i);
  a_pick_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |-> 4'(credit_i[picked.cls]) > 4'(committed[picked.cls]));
  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= PrefetchLimit && outstanding_q == inflight_q[0] + inflight_q[1]);
  a_response_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hs_rsp_valid_i |-> tag_valid);
  a_one_release_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rsp_drop, out_drain, queue_drain}
  ));
  a_pkt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pkt_valid_o && !pkt_ready_i && !flush_i) |=> pkt_valid_o && $stable(
      pkt_o
  ));
  a_hs_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hs_req_valid_o && !hs_req_ready_i) |=> hs_req_valid_o && $stable(
      hs_req_o
  ));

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
      if (take) begin
        live_q[pkt_o.desc] <= 1'b0;
      end
      if (release_valid_o) begin
        live_q[release_o] <= 1'b0;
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
  a_take_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> live_q[pkt_o.desc]);
  a_take_release_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take && release_valid_o) |-> pkt_o.desc != release_o);
`endif

endmodule
