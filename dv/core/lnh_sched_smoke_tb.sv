module lnh_sched_smoke_tb;
  import lnh_pkg::*;

  localparam lnh_cfg_t CFG = LNH_CFG_SMALL;
  localparam int unsigned NP = lnh_num_ports(CFG);
  localparam int unsigned CTL = lnh_ctl_ep(CFG);
  localparam int unsigned NumSlots = lnh_num_slots(CFG);
  localparam int unsigned IdleLatency = 6;
  localparam int unsigned WATCHDOG = 50000;

  // index 0 is the upstream egress, index 1 is downstream port 2
  localparam int UP = 0;
  localparam int DN = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  lnh_enq_t enq[2];
  logic enq_valid[2];
  logic flush[2];
  lnh_link_state_e link_state[2];
  lnh_speed_e speed[2];
  lnh_speed_e [NP-1:0] speeds;
  logic config_done[2];
  logic gate[2];
  lnh_slot_stat_t [NumSlots-1:0] slot_stat;
  logic [1:0][2:0] credit[2];
  logic [7:0] type2_wait;
  logic up_x2 = 1'b0;
  lnh_hs_rsp_t hs_rsp[2];
  logic hs_rsp_valid[2];
  logic [1:0] wait_credit[2];
  logic [LNH_DESC_W-1:0] hs_req[2];
  logic hs_req_valid[2];
  logic hs_req_ready[2];
  lnh_tx_pkt_t pkt[2];
  logic pkt_valid[2];
  logic pkt_ready[2];
  logic [LNH_DESC_W-1:0] release_desc[2];
  logic release_valid[2];
  logic pending[2];
  logic hs_drop[2];
  logic [2:0] hub_depth;
  lnh_local_hdr_t lmp[2];
  logic lmp_valid[2];
  logic lmp_ready[2];
  lnh_local_hdr_t itp[2];
  logic itp_valid[2];
  logic itp_ready[2];
  lnh_enq_t ret[2];
  logic ret_valid[2];
  logic ret_ready[2];

  lnh_sched #(
      .CFG (CFG),
      .PORT(0)
  ) dut_up (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enq_i          (enq[UP]),
      .enq_valid_i    (enq_valid[UP]),
      .flush_i        (flush[UP]),
      .link_state_i   (link_state[UP]),
      .speed_i        (speed[UP]),
      .speeds_i       (speeds),
      .x2_i           (up_x2),
      .config_done_i  (config_done[UP]),
      .gate_i         (gate[UP]),
      .slot_stat_i    (slot_stat),
      .credit_i       (credit[UP]),
      .type2_wait_i   (type2_wait),
      .hs_rsp_i       (hs_rsp[UP]),
      .hs_rsp_valid_i (hs_rsp_valid[UP]),
      .wait_credit_o  (wait_credit[UP]),
      .hs_req_o       (hs_req[UP]),
      .hs_req_valid_o (hs_req_valid[UP]),
      .hs_req_ready_i (hs_req_ready[UP]),
      .pkt_o          (pkt[UP]),
      .pkt_valid_o    (pkt_valid[UP]),
      .pkt_ready_i    (pkt_ready[UP]),
      .release_o      (release_desc[UP]),
      .release_valid_o(release_valid[UP]),
      .pending_o      (pending[UP]),
      .hs_drop_o      (hs_drop[UP]),
      .hub_depth_i    (hub_depth),
      .lmp_i          (lmp[UP]),
      .lmp_valid_i    (lmp_valid[UP]),
      .lmp_ready_o    (lmp_ready[UP]),
      .itp_i          (itp[UP]),
      .itp_valid_i    (itp_valid[UP]),
      .itp_ready_o    (itp_ready[UP]),
      .ret_o          (ret[UP]),
      .ret_valid_o    (ret_valid[UP]),
      .ret_ready_i    (ret_ready[UP])
  );

  lnh_sched #(
      .CFG (CFG),
      .PORT(2)
  ) dut_dn (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enq_i          (enq[DN]),
      .enq_valid_i    (enq_valid[DN]),
      .flush_i        (flush[DN]),
      .link_state_i   (link_state[DN]),
      .speed_i        (speed[DN]),
      .speeds_i       (speeds),
      .x2_i           (1'b0),
      .config_done_i  (config_done[DN]),
      .gate_i         (gate[DN]),
      .slot_stat_i    (slot_stat),
      .credit_i       (credit[DN]),
      .type2_wait_i   (type2_wait),
      .hs_rsp_i       (hs_rsp[DN]),
      .hs_rsp_valid_i (hs_rsp_valid[DN]),
      .wait_credit_o  (wait_credit[DN]),
      .hs_req_o       (hs_req[DN]),
      .hs_req_valid_o (hs_req_valid[DN]),
      .hs_req_ready_i (hs_req_ready[DN]),
      .pkt_o          (pkt[DN]),
      .pkt_valid_o    (pkt_valid[DN]),
      .pkt_ready_i    (pkt_ready[DN]),
      .release_o      (release_desc[DN]),
      .release_valid_o(release_valid[DN]),
      .pending_o      (pending[DN]),
      .hs_drop_o      (hs_drop[DN]),
      .hub_depth_i    (hub_depth),
      .lmp_i          (lmp[DN]),
      .lmp_valid_i    (lmp_valid[DN]),
      .lmp_ready_o    (lmp_ready[DN]),
      .itp_i          (itp[DN]),
      .itp_valid_i    (itp_valid[DN]),
      .itp_ready_o    (itp_ready[DN]),
      .ret_o          (ret[DN]),
      .ret_valid_o    (ret_valid[DN]),
      .ret_ready_i    (ret_ready[DN])
  );

  always #5 clk = ~clk;

  // header store model, fixed latency after the request handshake

  lnh_hentry_t store[NumSlots];
  bit store_bad[NumSlots];
  int cycle = 0;

  typedef struct {
    int slot;
    int due;
  } read_t;

  read_t reads[2][$];
  int requests[2];

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar u = 0; u < 2; u++) begin : g_models
    always @(posedge clk) begin
      if (rst_n && hs_req_valid[u] && hs_req_ready[u]) begin
        reads[u].push_back('{slot: int'(hs_req[u] >> 1), due: cycle + LNH_HS_LATENCY});
        requests[u]++;
      end
    end

    always_comb begin
      hs_rsp_valid[u] = 1'b0;
      hs_rsp[u] = '0;
      if (reads[u].size() > 0 && reads[u][0].due == cycle) begin
        hs_rsp_valid[u] = 1'b1;
        hs_rsp[u].entry = store[reads[u][0].slot];
        hs_rsp[u].bad   = store_bad[reads[u][0].slot];
      end
    end

    always @(posedge clk) begin
      if (reads[u].size() > 0 && reads[u][0].due == cycle) void'(reads[u].pop_front());
    end
  end

  // tx_replay model

  lnh_tx_pkt_t taken[2][$];
  lnh_enq_t returns[2][$];
  int taken_cycle[2][$];
  int released[2][$];
  int drops[2];
  bit spend_credit[2];

  for (genvar u = 0; u < 2; u++) begin : g_sinks
    always @(posedge clk) begin
      if (rst_n && pkt_valid[u] && pkt_ready[u]) begin
        taken[u].push_back(pkt[u]);
        taken_cycle[u].push_back(cycle);
        if (!spend_credit[u]) begin
          // the link partner returns every credit at once
        end else if (speed[u] == LNH_GEN1) begin
          credit[u][0] <= credit[u][0] - 1'b1;
          credit[u][1] <= credit[u][1] - 1'b1;
        end else begin
          credit[u][pkt[u].entry.cls] <= credit[u][pkt[u].entry.cls] - 1'b1;
        end
      end
      if (rst_n && release_valid[u]) released[u].push_back(int'(release_desc[u]));
      if (rst_n && hs_drop[u]) drops[u]++;
      if (rst_n && ret_valid[u] && ret_ready[u]) returns[u].push_back(ret[u]);
    end
  end

  // local header sources, the head of each queue is offered

  lnh_local_hdr_t lmp_q[2][$];
  lnh_local_hdr_t itp_q[2][$];
  int lmp_taken[2];
  int itp_taken[2];

  for (genvar u = 0; u < 2; u++) begin : g_locals
    always @(posedge clk) begin
      if (rst_n && lmp_valid[u] && lmp_ready[u]) begin
        void'(lmp_q[u].pop_front());
        lmp_taken[u]++;
      end
      if (rst_n && itp_valid[u] && itp_ready[u]) begin
        void'(itp_q[u].pop_front());
        itp_taken[u]++;
      end
    end

    // a queue changed at a negedge is offered from the second rising edge after it
    always @(posedge clk) begin
      #1;
      lmp_valid[u] = lmp_q[u].size() > 0;
      lmp[u] = lmp_q[u].size() > 0 ? lmp_q[u][0] : '0;
      itp_valid[u] = itp_q[u].size() > 0;
      itp[u] = itp_q[u].size() > 0 ? itp_q[u][0] : '0;
    end
  end

  int errors = 0;
  string first_error = "";

  task automatic fail(string why);
    if ($test$plusargs("trace")) $display("error: %s", why);
    errors++;
    if (first_error == "") first_error = why;
  endtask

  // stimulus helpers

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    for (int u = 0; u < 2; u++) begin
      enq[u] = '0;
      enq_valid[u] = 1'b0;
      flush[u] = 1'b0;
      link_state[u] = LNH_LS_U0;
      speed[u] = LNH_GEN2;
      config_done[u] = 1'b1;
      gate[u] = 1'b0;
      credit[u] = {3'd4, 3'd4};
      hs_req_ready[u] = 1'b1;
      pkt_ready[u] = 1'b1;
      taken[u].delete();
      taken_cycle[u].delete();
      released[u].delete();
      reads[u].delete();
      returns[u].delete();
      lmp_q[u].delete();
      itp_q[u].delete();
      lmp_taken[u] = 0;
      itp_taken[u] = 0;
      ret_ready[u] = 1'b1;
      requests[u] = 0;
      drops[u] = 0;
      spend_credit[u] = 0;
    end
    speeds = '0;
    for (int p = 0; p < NP; p++) speeds[p] = LNH_GEN2;
    slot_stat  = '0;
    type2_wait = 8'd2;
    hub_depth  = 3'd0;
    for (int s = 0; s < NumSlots; s++) begin
      store[s] = '0;
      store_bad[s] = 0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // store a header for slot and queue descriptor 2*slot+odd
  task automatic put(int u, int slot, lnh_class_e cls, int src, bit deferred = 0, bit has_dpp = 0,
                     bit len_ok = 1, bit odd = 0, int len = 64);
    lnh_hentry_t e;
    e = '0;
    e.hdr[0] = {7'd1, 20'h0, has_dpp ? LNH_TYPE_DPH : LNH_TYPE_TP};
    e.hdr[1] = 32'h5100_0000 + 32'(slot);
    e.hdr[2] = 32'h5200_0000 + 32'(src);
    e.df = deferred;
    e.has_dpp = has_dpp;
    e.len_ok = len_ok;
    e.len = LNH_LEN_W'(len);
    e.cls = cls;
    e.src = LNH_EP_W'(src);
    store[slot] = e;
    enq[u] = '{
        desc: LNH_DESC_W'(2 * slot + int'(odd)),
        cls: cls,
        src: LNH_EP_W'(src),
        deferred: deferred,
        has_dpp: has_dpp && !deferred,
        len_ok: len_ok
    };
    enq_valid[u] = 1'b1;
    @(negedge clk);
    enq_valid[u] = 1'b0;
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic string slots_of(int u);
    string s = "";
    foreach (taken[u][k]) s = {s, $sformatf(" %0d", taken[u][k].desc >> 1)};
    return s;
  endfunction

  task automatic expect_order(int u, int want[$], string name);
    bit ok;
    ok = taken[u].size() == want.size();
    for (int k = 0; ok && k < want.size(); k++) ok = int'(taken[u][k].desc >> 1) == want[k];
    if (!ok) fail($sformatf("%s: slots taken%s", name, slots_of(u)));
  endtask

  // a local header as lnh_lmp or lnh_itp would offer it
  function automatic lnh_local_hdr_t make_local(bit is_itp, int n);
    lnh_local_hdr_t l;
    l.hdr[0] = is_itp ? {27'h0, LNH_TYPE_ITP} : {23'(n), 4'(LNH_LMP_PORT_CAP), LNH_TYPE_LMP};
    l.hdr[1] = 32'h7100_0000 + 32'(n);
    l.hdr[2] = 32'h7200_0000 + 32'(n);
    l.dl = 1'(n % 2);
    l.itp = is_itp;
    l.stamp = LNH_ITP_TIME_W'(1000 * n + 7);
    return l;
  endfunction

  // a local header leaves as a type 1 header of its own port with no buffer and no dpp
  task automatic check_local(int u, int k, lnh_local_hdr_t l, string name);
    lnh_tx_pkt_t t;
    int port;
    port = (u == UP) ? 0 : 2;
    if (k >= taken[u].size()) begin
      fail($sformatf("%s: header %0d not taken", name, k));
      return;
    end
    t = taken[u][k];
    if (!t.local_hdr || t.entry.hdr != l.hdr || t.entry.dl != l.dl || t.entry.has_dpp ||
        !t.entry.len_ok || t.entry.cls != LNH_CLS_T1 || t.entry.src != LNH_EP_W'(port) ||
        t.desc != '0 || t.itp != l.itp || (l.itp && t.stamp != l.stamp))
      fail($sformatf("%s: local header %0d fields %p", name, k, t));
  endtask

  // slots in order, -1 for a local header
  task automatic expect_seq(int u, int want[$], string name);
    bit ok;
    string got = "";
    ok = taken[u].size() == want.size();
    for (int k = 0; ok && k < want.size(); k++) begin
      if (want[k] < 0) ok = taken[u][k].local_hdr;
      else ok = !taken[u][k].local_hdr && int'(taken[u][k].desc >> 1) == want[k];
    end
    foreach (taken[u][k])
      got = {got, taken[u][k].local_hdr ? " L" : $sformatf(" %0d", taken[u][k].desc >> 1)};
    if (!ok) fail($sformatf("%s: taken%s", name, got));
  endtask

  // port p owns slot 3p for type 1 and slots 3p+1 and 3p+2 for type 2, the controller owns 15

  initial begin
    int want  [$];
    int start;

    // type 1 ahead of type 2, bounded wait of one
    restart();
    link_state[UP] = LNH_LS_U1;
    type2_wait = 8'd1;
    put(UP, 4, LNH_CLS_T2, 1);
    put(UP, 7, LNH_CLS_T2, 2);
    put(UP, 9, LNH_CLS_T1, 3);
    put(UP, 12, LNH_CLS_T1, 4);
    put(UP, 15, LNH_CLS_T1, CTL);
    settle(10);
    if (taken[UP].size() != 0 || requests[UP] != 0) fail("picked outside U0");
    if (!pending[UP]) fail("pending not reported");
    link_state[UP] = LNH_LS_U0;
    settle(40);
    want = '{9, 4, 12, 7, 15};
    expect_order(UP, want, "type 2 wait 1");
    if (pending[UP]) fail("pending after drain");

    // a long wait lets every type 1 header go first
    restart();
    link_state[UP] = LNH_LS_U1;
    type2_wait = 8'd8;
    put(UP, 4, LNH_CLS_T2, 1);
    put(UP, 7, LNH_CLS_T2, 2);
    put(UP, 9, LNH_CLS_T1, 3);
    put(UP, 12, LNH_CLS_T1, 4);
    put(UP, 15, LNH_CLS_T1, CTL);
    link_state[UP] = LNH_LS_U0;
    settle(40);
    want = '{9, 12, 15, 4, 7};
    expect_order(UP, want, "type 2 wait 8");

    // round robin among sources, per source order kept
    restart();
    link_state[UP] = LNH_LS_U1;
    put(UP, 4, LNH_CLS_T2, 1);
    put(UP, 5, LNH_CLS_T2, 1);
    put(UP, 7, LNH_CLS_T2, 2);
    put(UP, 8, LNH_CLS_T2, 2);
    put(UP, 13, LNH_CLS_T2, 4);
    put(UP, 14, LNH_CLS_T2, 4);
    link_state[UP] = LNH_LS_U0;
    settle(50);
    want = '{4, 7, 13, 5, 8, 14};
    expect_order(UP, want, "round robin");

    // credit limits picks, wait_credit reports the wait
    restart();
    spend_credit[UP] = 1;
    credit[UP] = {3'd0, 3'd1};
    pkt_ready[UP] = 1'b0;
    put(UP, 3, LNH_CLS_T1, 1);
    put(UP, 6, LNH_CLS_T1, 2);
    put(UP, 10, LNH_CLS_T2, 3);
    settle(20);
    if (requests[UP] != 1) fail($sformatf("credit 1: %0d header store reads", requests[UP]));
    if (!pkt_valid[UP] || pkt[UP].desc != 6'd6) fail("credit 1: first header not offered");
    if (wait_credit[UP] != 2'b11) fail($sformatf("wait_credit %b, want 11", wait_credit[UP]));
    pkt_ready[UP] = 1'b1;
    settle(10);
    if (taken[UP].size() != 1 || requests[UP] != 1) fail("credit 0: picked without credit");
    credit[UP][0] = 3'd1;
    settle(12);
    credit[UP][1] = 3'd1;
    settle(12);
    want = '{3, 6, 10};
    expect_order(UP, want, "credit");
    if (wait_credit[UP] != 2'b00) fail("wait_credit left on");

    // one credit count on a gen 1 link
    restart();
    spend_credit[UP] = 1;
    speed[UP] = LNH_GEN1;
    credit[UP] = {3'd1, 3'd1};
    pkt_ready[UP] = 1'b0;
    put(UP, 3, LNH_CLS_T1, 1);
    put(UP, 4, LNH_CLS_T2, 1);
    settle(20);
    if (requests[UP] != 1) fail($sformatf("gen 1 credit: %0d reads", requests[UP]));

    // gate and configuration hold picks
    restart();
    gate[UP] = 1'b1;
    put(UP, 3, LNH_CLS_T1, 1);
    settle(15);
    gate[UP] = 1'b0;
    config_done[UP] = 1'b0;
    settle(15);
    if (requests[UP] != 0) fail("picked while gated or unconfigured");
    config_done[UP] = 1'b1;
    settle(15);
    want = '{3};
    expect_order(UP, want, "gate release");

    // idle latency and prefetch of two headers
    restart();
    @(negedge clk);
    start = cycle;
    put(UP, 3, LNH_CLS_T1, 1);
    settle(12);
    if (taken_cycle[UP].size() != 1) fail("idle: header not delivered");
    else if (taken_cycle[UP][0] - start != IdleLatency)
      fail($sformatf("idle latency %0d cycles", taken_cycle[UP][0] - start));
    restart();
    pkt_ready[UP] = 1'b0;
    put(UP, 3, LNH_CLS_T1, 1);
    put(UP, 6, LNH_CLS_T1, 2);
    put(UP, 9, LNH_CLS_T1, 3);
    settle(15);
    if (requests[UP] != 2) fail($sformatf("prefetch: %0d reads, want 2", requests[UP]));
    pkt_ready[UP] = 1'b1;
    settle(15);
    want = '{3, 6, 9};
    expect_order(UP, want, "prefetch");
    if (taken_cycle[UP].size() == 3 && taken_cycle[UP][1] != taken_cycle[UP][0] + 1)
      fail("prefetch: gap between the two prefetched headers");

    // header store request backpressure
    restart();
    hs_req_ready[UP] = 1'b0;
    put(UP, 3, LNH_CLS_T1, 1);
    settle(10);
    hs_req_ready[UP] = 1'b1;
    settle(10);
    want = '{3};
    expect_order(UP, want, "request backpressure");

    // cut-through on the gen 2 upstream egress
    restart();
    speeds[1] = LNH_GEN1;
    for (int s = 0; s < NumSlots; s++) begin
      slot_stat[s].len   = LNH_LEN_W'(100 + s);
      slot_stat[s].begun = 1'b1;
    end
    put(UP, 4, LNH_CLS_T2, 1, 0, 1, 0);
    put(UP, 7, LNH_CLS_T2, 2, 0, 1, 1, 0, 700);
    put(UP, 10, LNH_CLS_T2, 3, 0, 1, 0);
    put(UP, 15, LNH_CLS_T1, CTL, 0, 1, 0);
    settle(10);
    if (taken[UP].size() != 0) fail("dph picked before its slot was ready");
    slot_stat[4].cut_ready  = 1'b1;
    slot_stat[7].cut_ready  = 1'b1;
    slot_stat[10].cut_ready = 1'b1;
    slot_stat[15].cut_ready = 1'b1;
    settle(15);
    want = '{7};
    expect_order(UP, want, "cut-through gen 2 source with replica");
    slot_stat[4].closed  = 1'b1;
    slot_stat[10].closed = 1'b1;
    slot_stat[15].closed = 1'b1;
    settle(20);
    want = '{7, 15, 10, 4};
    expect_order(UP, want, "store and forward");
    if (taken[UP].size() == 4) begin
      if (taken[UP][0].entry.len != 11'd700) fail("replica length not kept");
      if (taken[UP][1].entry.len != 11'd115 || taken[UP][3].entry.len != 11'd104)
        fail("slot length not used");
      if (!taken[UP][0].entry.has_dpp) fail("dph lost has_dpp");
    end

    // port 0 at x2 drains a dpp faster than a downstream port fills it, so its dph waits for the whole dpp
    restart();
    up_x2 = 1'b1;
    slot_stat[7].len   = LNH_LEN_W'(300);
    slot_stat[7].begun = 1'b1;
    put(UP, 7, LNH_CLS_T2, 2, 0, 1, 1, 0, 700);
    slot_stat[7].cut_ready = 1'b1;
    settle(15);
    if (taken[UP].size() != 0) fail("x2: dph from a downstream port cut through");
    slot_stat[7].closed = 1'b1;
    settle(12);
    want = '{7};
    expect_order(UP, want, "x2 store and forward");
    up_x2 = 1'b0;

    // cut-through on a gen 1 egress needs no replica
    restart();
    speed[DN] = LNH_GEN1;
    speeds[0] = LNH_GEN1;
    put(DN, 1, LNH_CLS_T2, 0, 0, 1, 0);
    settle(10);
    if (taken[DN].size() != 0) fail("gen 1 dph picked before cut_ready");
    slot_stat[1].cut_ready = 1'b1;
    settle(12);
    if (taken[DN].size() != 0) fail("gen 1 dph picked before its dpp began");
    slot_stat[1].begun = 1'b1;
    slot_stat[1].len   = LNH_LEN_W'(LNH_MAX_DPP);
    settle(12);
    want = '{1};
    expect_order(DN, want, "gen 1 cut-through");

    // a slower source waits for the whole dpp
    restart();
    speeds[0] = LNH_GEN1;
    put(DN, 2, LNH_CLS_T2, 0, 0, 1, 1);
    slot_stat[2].cut_ready = 1'b1;
    settle(15);
    if (taken[DN].size() != 0) fail("slower source cut through");
    slot_stat[2].closed = 1'b1;
    settle(12);
    want = '{2};
    expect_order(DN, want, "slower source closed");

    // deferred entries leave without their dpp
    restart();
    put(UP, 1, LNH_CLS_T2, 0, 1, 1, 1);
    put(DN, 2, LNH_CLS_T2, 0, 1, 1, 1, 1);
    store[1].has_dpp = 1'b1;
    store[2].has_dpp = 1'b1;
    settle(15);
    if (taken[UP].size() != 1 || taken[UP][0].entry.has_dpp || taken[UP][0].desc != 6'd2)
      fail("deferred return");
    if (taken[DN].size() != 1 || taken[DN][0].entry.has_dpp || taken[DN][0].desc != 6'd5)
      fail("deferred copy");

    // uncorrectable header store read
    restart();
    store_bad[3] = 1;
    put(UP, 3, LNH_CLS_T1, 1);
    put(UP, 6, LNH_CLS_T1, 2);
    settle(15);
    want = '{6};
    expect_order(UP, want, "bad read");
    if (released[UP].size() != 1 || released[UP][0] != 6) fail("bad read not released");
    if (drops[UP] != 1) fail("bad read not counted");

    // flush of queued and prefetched headers
    restart();
    pkt_ready[UP] = 1'b0;
    put(UP, 3, LNH_CLS_T1, 1);
    put(UP, 6, LNH_CLS_T1, 2);
    put(UP, 9, LNH_CLS_T1, 3);
    put(UP, 10, LNH_CLS_T2, 3);
    put(UP, 2, LNH_CLS_T2, 0, 1);
    settle(10);
    flush[UP] = 1'b1;
    settle(20);
    flush[UP] = 1'b0;
    if (taken[UP].size() != 0) fail("flush: header delivered");
    released[UP].sort();
    want = '{4, 6, 12, 18, 20};
    if (released[UP] != want) fail($sformatf("flush: released %p", released[UP]));
    if (pending[UP]) fail("flush: pending left");
    settle(10);
    if (requests[UP] != 2) fail("flush: picked during flush");


    // an lmp goes first, configured or not
    begin
      lnh_local_hdr_t l;
      restart();
      l = make_local(0, 3);
      link_state[UP] = LNH_LS_U1;
      config_done[UP] = 1'b0;
      put(UP, 4, LNH_CLS_T2, 1);
      put(UP, 9, LNH_CLS_T1, 3);
      lmp_q[UP].push_back(l);
      settle(10);
      if (lmp_taken[UP] != 0 || taken[UP].size() != 0) fail("lmp: taken outside U0");
      link_state[UP] = LNH_LS_U0;
      settle(20);
      want = '{-1};
      expect_seq(UP, want, "lmp unconfigured");
      check_local(UP, 0, l, "lmp unconfigured");
      if (requests[UP] != 0) fail("lmp: header store read");
      config_done[UP] = 1'b1;
      settle(30);
      want = '{-1, 9, 4};
      expect_seq(UP, want, "lmp then queued headers");
      restart();
      link_state[UP] = LNH_LS_U1;
      put(UP, 4, LNH_CLS_T2, 1);
      put(UP, 9, LNH_CLS_T1, 3);
      lmp_q[UP].push_back(make_local(0, 4));
      lmp_q[UP].push_back(make_local(0, 5));
      settle(2);
      link_state[UP] = LNH_LS_U0;
      settle(40);
      // the lmps count as type 1 picks for the type 2 wait of two
      want = '{-1, -1, 4, 9};
      expect_seq(UP, want, "lmps ahead of queued headers");
      check_local(UP, 1, make_local(0, 5), "second lmp");
    end

    // an lmp needs the gate clear and a type 1 credit, and holds that credit until taken
    begin
      restart();
      spend_credit[UP] = 1;
      credit[UP] = {3'd2, 3'd0};
      gate[UP] = 1'b1;
      lmp_q[UP].push_back(make_local(0, 6));
      settle(10);
      if (lmp_taken[UP] != 0) fail("lmp: taken while gated");
      gate[UP] = 1'b0;
      settle(10);
      if (lmp_taken[UP] != 0) fail("lmp: taken without a type 1 credit");
      if (wait_credit[UP] != 2'b01)
        fail($sformatf("lmp: wait_credit %b, want 01", wait_credit[UP]));
      pkt_ready[UP] = 1'b0;
      credit[UP][0] = 3'd1;
      settle(10);
      if (lmp_taken[UP] != 1) fail("lmp: not taken with a credit");
      put(UP, 3, LNH_CLS_T1, 1);
      settle(10);
      if (requests[UP] != 0) fail("lmp: its credit was picked twice");
      pkt_ready[UP] = 1'b1;
      settle(10);
      if (requests[UP] != 0) fail("lmp: credit not spent");
      credit[UP][0] = 3'd1;
      settle(12);
      want = '{-1, 3};
      expect_seq(UP, want, "lmp credit");
    end

    // an itp copy needs configuration and keeps its place among port 0 type 1 headers
    begin
      lnh_local_hdr_t l;
      restart();
      l = make_local(1, 7);
      type2_wait = 8'd8;
      link_state[DN] = LNH_LS_U1;
      put(DN, 0, LNH_CLS_T1, 0);
      itp_q[DN].push_back(l);
      settle(3);
      put(DN, 1, LNH_CLS_T1, 0);
      put(DN, 2, LNH_CLS_T2, 0);
      config_done[DN] = 1'b0;
      link_state[DN]  = LNH_LS_U0;
      settle(15);
      if (itp_taken[DN] != 0 || taken[DN].size() != 0) fail("itp: taken unconfigured");
      config_done[DN] = 1'b1;
      settle(40);
      want = '{0, -1, 1, 2};
      expect_seq(DN, want, "itp order");
      check_local(DN, 1, l, "itp order");
      if (itp_taken[DN] != 1) fail("itp: not taken once");
    end

    // an itp copy alone waits for configuration and for the end of a flush
    begin
      restart();
      config_done[DN] = 1'b0;
      itp_q[DN].push_back(make_local(1, 15));
      settle(10);
      if (itp_taken[DN] != 0) fail("itp: taken while unconfigured");
      config_done[DN] = 1'b1;
      flush[DN] = 1'b1;
      settle(10);
      if (itp_taken[DN] != 0) fail("itp: taken during a flush");
      flush[DN] = 1'b0;
      settle(10);
      want = '{-1};
      expect_seq(DN, want, "itp after configuration");
    end

    // a replaced copy takes the place of the new itp
    begin
      lnh_local_hdr_t l;
      restart();
      l = make_local(1, 8);
      link_state[DN] = LNH_LS_U1;
      put(DN, 0, LNH_CLS_T1, 0);
      itp_q[DN].push_back(make_local(1, 9));
      settle(3);
      put(DN, 1, LNH_CLS_T1, 0);
      // lnh_itp drops valid for a cycle before a replacing copy, and slot 2 is enqueued in that cycle
      itp_q[DN].delete();
      settle(1);
      itp_q[DN].push_back(l);
      put(DN, 2, LNH_CLS_T1, 0);
      link_state[DN] = LNH_LS_U0;
      settle(40);
      want = '{0, 1, -1, 2};
      expect_seq(DN, want, "replaced itp order");
      check_local(DN, 2, l, "replaced itp");
    end

    // a copy is picked behind a held header and leaves right after it, ahead of a header queued later
    begin
      restart();
      pkt_ready[DN] = 1'b0;
      put(DN, 0, LNH_CLS_T1, 0);
      settle(8);
      itp_q[DN].push_back(make_local(1, 30));
      settle(6);
      if (itp_taken[DN] != 1) fail("behind held: copy not picked while a header is held");
      if (taken[DN].size() != 0) fail("behind held: a header left while pkt_ready was low");
      put(DN, 1, LNH_CLS_T1, 0);
      settle(8);
      pkt_ready[DN] = 1'b1;
      settle(20);
      want = '{0, -1, 1};
      expect_seq(DN, want, "copy behind a held header");
      check_local(DN, 1, make_local(1, 30), "copy behind a held header");
    end

    // a header enqueued while a waiting copy is replaced stays behind the new copy, the copy being held
    // back by an lmp that waits behind a held header
    begin
      restart();
      pkt_ready[DN] = 1'b0;
      put(DN, 0, LNH_CLS_T1, 0);
      settle(8);
      lmp_q[DN].push_back(make_local(0, 22));
      settle(4);
      if (lmp_taken[DN] != 1) fail("window: lmp not picked behind a held header");
      itp_q[DN].push_back(make_local(1, 20));
      settle(6);
      if (itp_taken[DN] != 0) fail("window: copy picked while a local header waits");
      itp_q[DN].delete();
      settle(1);
      itp_q[DN].push_back(make_local(1, 21));
      put(DN, 1, LNH_CLS_T1, 0);
      settle(8);
      pkt_ready[DN] = 1'b1;
      settle(20);
      want = '{0, -1, -1, 1};
      expect_seq(DN, want, "replacement window order");
      check_local(DN, 1, make_local(0, 22), "replacement window lmp");
      check_local(DN, 2, make_local(1, 21), "replacement window");
    end

    // a replacing copy with the same stamp, as with ITP_UNIT 0, is still a new copy
    begin
      lnh_local_hdr_t first;
      lnh_local_hdr_t second;
      restart();
      first = make_local(1, 18);
      second = make_local(1, 19);
      second.stamp = first.stamp;
      link_state[DN] = LNH_LS_U1;
      put(DN, 0, LNH_CLS_T1, 0);
      itp_q[DN].push_back(first);
      settle(3);
      put(DN, 1, LNH_CLS_T1, 0);
      itp_q[DN].delete();
      settle(1);
      itp_q[DN].push_back(second);
      put(DN, 2, LNH_CLS_T1, 0);
      link_state[DN] = LNH_LS_U0;
      settle(40);
      want = '{0, 1, -1, 2};
      expect_seq(DN, want, "equal stamp replacement order");
      check_local(DN, 2, second, "equal stamp replacement");
    end

    // an itp copy counts as type 1 for the type 2 wait
    begin
      restart();
      type2_wait = 8'd1;
      link_state[DN] = LNH_LS_U1;
      put(DN, 1, LNH_CLS_T2, 0);
      itp_q[DN].push_back(make_local(1, 10));
      settle(3);
      put(DN, 0, LNH_CLS_T1, 0);
      link_state[DN] = LNH_LS_U0;
      settle(40);
      want = '{-1, 1, 0};
      expect_seq(DN, want, "itp and type 2 wait");
    end

    // a dph that moves up behind a picked one is ready at once for the type 2 wait, so after an lmp and a dph
    // only one of the itp copy and the tp goes before the second dph
    begin
      restart();
      type2_wait = 8'd1;
      link_state[DN] = LNH_LS_U1;
      put(DN, 1, LNH_CLS_T2, 0, 0, 1);
      put(DN, 2, LNH_CLS_T2, 0, 0, 1);
      slot_stat[1].closed = 1'b1;
      slot_stat[2].closed = 1'b1;
      itp_q[DN].push_back(make_local(1, 23));
      settle(3);
      put(DN, 0, LNH_CLS_T1, 0);
      lmp_q[DN].push_back(make_local(0, 24));
      settle(3);
      link_state[DN] = LNH_LS_U0;
      settle(40);
      want = '{-1, 1, -1, 2, 0};
      expect_seq(DN, want, "lmp, itp and type 2 wait");
      check_local(DN, 0, make_local(0, 24), "lmp, itp and type 2 wait");
      check_local(DN, 2, make_local(1, 23), "lmp, itp and type 2 wait");
    end

    // the same at the upstream egress with an lmp and type 1 headers of two ports
    begin
      restart();
      type2_wait = 8'd1;
      link_state[UP] = LNH_LS_U1;
      put(UP, 4, LNH_CLS_T2, 1, 0, 1);
      put(UP, 5, LNH_CLS_T2, 1, 0, 1);
      slot_stat[4].closed = 1'b1;
      slot_stat[5].closed = 1'b1;
      put(UP, 6, LNH_CLS_T1, 2);
      put(UP, 9, LNH_CLS_T1, 3);
      lmp_q[UP].push_back(make_local(0, 25));
      settle(3);
      link_state[UP] = LNH_LS_U0;
      settle(60);
      want = '{-1, 4, 6, 5, 9};
      expect_seq(UP, want, "lmp, type 1 queues and type 2 wait");
    end

    // a picked copy survives Recovery and is lost in U1, U2 and U3, an lmp waits them out
    begin
      restart();
      pkt_ready[DN] = 1'b0;
      itp_q[DN].push_back(make_local(1, 11));
      settle(8);
      if (itp_taken[DN] != 1 || !pkt_valid[DN]) fail("itp in Recovery: copy not offered");
      link_state[DN] = LNH_LS_RECOVERY;
      settle(4);
      link_state[DN] = LNH_LS_U0;
      pkt_ready[DN]  = 1'b1;
      settle(10);
      want = '{-1};
      expect_seq(DN, want, "itp kept through Recovery");
      check_local(DN, 0, make_local(1, 11), "itp kept through Recovery");
      restart();
      pkt_ready[DN] = 1'b0;
      itp_q[DN].push_back(make_local(1, 17));
      settle(8);
      link_state[DN] = LNH_LS_U1;
      settle(4);
      if (pending[DN]) fail("itp in U1: pending left");
      link_state[DN] = LNH_LS_U0;
      pkt_ready[DN]  = 1'b1;
      settle(10);
      if (taken[DN].size() != 0) fail("itp in U1: copy sent after U1");
      restart();
      pkt_ready[DN] = 1'b0;
      itp_q[DN].push_back(make_local(1, 16));
      settle(8);
      link_state[DN] = LNH_LS_U3;
      settle(4);
      link_state[DN] = LNH_LS_U0;
      pkt_ready[DN]  = 1'b1;
      settle(10);
      if (taken[DN].size() != 0) fail("itp in U3: copy sent after U3");
      if (pending[DN]) fail("itp in U3: pending left");
      if (released[DN].size() != 0 || returns[DN].size() != 0)
        fail("itp in U3: released or returned");
      pkt_ready[DN] = 1'b0;
      lmp_q[DN].push_back(make_local(0, 12));
      settle(8);
      link_state[DN] = LNH_LS_U2;
      settle(4);
      if (!pending[DN]) fail("lmp in U2: not pending");
      link_state[DN] = LNH_LS_U3;
      settle(4);
      if (returns[DN].size() != 0) fail("lmp in U3: returned");
      link_state[DN] = LNH_LS_U0;
      pkt_ready[DN]  = 1'b1;
      settle(10);
      want = '{-1};
      expect_seq(DN, want, "lmp kept through U2 and U3");
      check_local(DN, 0, make_local(0, 12), "lmp kept through U2 and U3");
    end

    // an upstream flush leaves the downstream link's lmps alone, a link reset drops them
    begin
      restart();
      link_state[DN] = LNH_LS_U1;
      put(DN, 0, LNH_CLS_T1, 0);
      link_state[DN] = LNH_LS_U0;
      flush[DN] = 1'b1;
      lmp_q[DN].push_back(make_local(0, 13));
      settle(15);
      want = '{-1};
      expect_seq(DN, want, "lmp during upstream flush");
      if (released[DN].size() != 1 || released[DN][0] != 0)
        fail("upstream flush: header not released");
      pkt_ready[DN] = 1'b0;
      lmp_q[DN].push_back(make_local(0, 14));
      settle(8);
      link_state[DN] = LNH_LS_DOWN;
      settle(4);
      link_state[DN] = LNH_LS_U0;
      flush[DN] = 1'b0;
      pkt_ready[DN] = 1'b1;
      settle(10);
      if (taken[DN].size() != 1) fail("link down: lmp sent after the link went down");
      if (pending[DN]) fail("link down: pending left");
    end

    // the entry gate withdraws a prefetched header
    begin
      restart();
      pkt_ready[UP] = 1'b0;
      put(UP, 3, LNH_CLS_T1, 1);
      settle(10);
      if (!pkt_valid[UP]) fail("gate: header not offered");
      gate[UP] = 1'b1;
      @(posedge clk);
      #1;
      if (pkt_valid[UP]) fail("gate: header offered while gated");
      pkt_ready[UP] = 1'b1;
      settle(10);
      if (taken[UP].size() != 0) fail("gate: header taken while gated");
      gate[UP] = 1'b0;
      settle(5);
      want = '{3};
      expect_order(UP, want, "gate withdrawal");
    end

    // a deferred header from the upstream scheduler gets DF and Hub Depth
    begin
      restart();
      hub_depth = 3'd3;
      put(UP, 1, LNH_CLS_T2, 0, 1, 1, 1);
      store[1].df = 1'b0;
      store[1].depth = 3'd0;
      store[1].has_dpp = 1'b1;
      settle(15);
      if (taken[UP].size() != 1 || !taken[UP][0].entry.df || taken[UP][0].entry.depth != 3'd3 ||
          taken[UP][0].entry.has_dpp)
        fail("returned header: DF, Hub Depth or has_dpp");
    end

    // a port in U3 returns picked and queued headers in order and releases deferred copies
    begin
      int t1[$];
      int t2[$];
      restart();
      pkt_ready[DN] = 1'b0;
      put(DN, 0, LNH_CLS_T1, 0, 0, 0, 1, 0, 20);
      put(DN, 1, LNH_CLS_T2, 0, 0, 1, 0);
      slot_stat[1].closed = 1'b1;
      settle(10);
      if (requests[DN] != 2) fail($sformatf("u3: %0d headers picked, want 2", requests[DN]));
      put(DN, 3, LNH_CLS_T1, 0, 1, 0, 1, 1);
      put(DN, 2, LNH_CLS_T2, 0, 0, 1, 1);
      put(DN, 4, LNH_CLS_T1, 0);
      ret_ready[DN]  = 1'b0;
      link_state[DN] = LNH_LS_U3;
      settle(2);
      pkt_ready[DN] = 1'b1;
      settle(10);
      if (!ret_valid[DN]) fail("u3: nothing returned");
      ret_ready[DN] = 1'b1;
      settle(20);
      if (taken[DN].size() != 0) fail("u3: header sent in U3");
      if (released[DN].size() != 1 || released[DN][0] != 7)
        fail($sformatf("u3: released %p", released[DN]));
      foreach (returns[DN][k]) begin
        lnh_enq_t r;
        r = returns[DN][k];
        if (!r.deferred || r.has_dpp || r.src != '0 || r.desc[0])
          fail($sformatf("u3: return %0d fields %p", k, r));
        if (r.cls == LNH_CLS_T1) t1.push_back(int'(r.desc >> 1));
        else t2.push_back(int'(r.desc >> 1));
      end
      want = '{0, 4};
      if (t1 != want) fail($sformatf("u3: type 1 returns %p", t1));
      want = '{1, 2};
      if (t2 != want) fail($sformatf("u3: type 2 returns %p", t2));
      if (returns[DN].size() != 4) fail($sformatf("u3: %0d returns", returns[DN].size()));
      else if (returns[DN][0].desc != 0 || returns[DN][1].desc != 2)
        fail("u3: picked headers not returned first");
      if (pending[DN]) fail("u3: pending left");
      link_state[DN] = LNH_LS_U0;
      put(DN, 5, LNH_CLS_T1, 0);
      settle(12);
      want = '{5};
      expect_order(DN, want, "after U3");
    end

    if (errors == 0) $display("PASS sched_smoke");
    else $display("FAIL sched_smoke: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL sched_smoke: watchdog");
    $finish;
  end

endmodule
