module lnh_router_smoke_tb;
  import lnh_pkg::*;

  localparam lnh_cfg_t CFG = LNH_CFG_SMALL;
  localparam int unsigned NP = lnh_num_ports(CFG);
  localparam int unsigned CTL = lnh_ctl_ep(CFG);
  localparam int unsigned LATENCY = 4;
  localparam int unsigned WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  lnh_rx_pkt_t [NP-1:0] pkt = '0;
  logic [NP-1:0] pkt_valid = '0;
  logic [NP-1:0] pkt_ready;
  lnh_rx_pkt_t ctl_pkt = '0;
  logic ctl_pkt_valid = 1'b0;
  logic ctl_pkt_ready;
  lnh_link_status_t [NP-1:0] link;
  logic [NP-1:0] config_done;
  lnh_core_cfg_t cfg;
  lnh_hs_wr_t hs_wr;
  logic hs_wr_valid;
  lnh_enq_t [NP-1:0] enq;
  logic [NP-1:0] enq_valid;
  lnh_enq_t ctl_enq;
  logic ctl_enq_valid;
  logic [LNH_DESC_W-1:0] release_desc;
  logic release_valid;
  logic [NP-1:0] wake;
  logic misroute;
  logic itp_drop;
  logic [LNH_ITP_TIME_W-1:0] stamp = '0;
  lnh_local_hdr_t itp;
  logic itp_valid;
  logic [NP-1:0][2:0][31:0] lmp;
  logic [NP-1:0] lmp_valid;
  logic [NP-1:0] uncfg_drop;
  lnh_enq_t [NP-1:0] ret = '0;
  logic [NP-1:0] ret_valid = '0;
  logic [NP-1:0] ret_ready;

  lnh_router #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .ctl_pkt_i      (ctl_pkt),
      .ctl_pkt_valid_i(ctl_pkt_valid),
      .ctl_pkt_ready_o(ctl_pkt_ready),
      .link_i         (link),
      .config_done_i  (config_done),
      .cfg_i          (cfg),
      .hs_wr_o        (hs_wr),
      .hs_wr_valid_o  (hs_wr_valid),
      .enq_o          (enq),
      .enq_valid_o    (enq_valid),
      .ctl_enq_o      (ctl_enq),
      .ctl_enq_valid_o(ctl_enq_valid),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .wake_o         (wake),
      .misroute_o     (misroute),
      .itp_drop_o     (itp_drop),
      .pkt_stamp_i    (stamp),
      .itp_o          (itp),
      .itp_valid_o    (itp_valid),
      .lmp_o          (lmp),
      .lmp_valid_o    (lmp_valid),
      .uncfg_drop_o   (uncfg_drop),
      .ret_i          (ret),
      .ret_valid_i    (ret_valid),
      .ret_ready_o    (ret_ready)
  );

  always #5 clk = ~clk;

  // expected outcome of one header, written from the routing rules

  typedef enum {
    OUT_PORT,
    OUT_UPSTREAM,
    OUT_CTL,
    OUT_MISROUTE,
    OUT_ITP,
    OUT_ITP_UNIT,
    OUT_LMP,
    OUT_UNCFG
  } outcome_e;

  typedef struct {
    outcome_e kind;
    int port;
    bit defer;
    bit copy;
  } expect_t;

  function automatic expect_t model(int source, lnh_rx_pkt_t p);
    expect_t e;
    logic [4:0] kind;
    logic [31:0] dw0;
    int nibble;
    lnh_link_state_e state;
    dw0 = p.entry.hdr[0];
    kind = dw0[4:0];
    e = '{kind: OUT_MISROUTE, port: 0, defer: 0, copy: 0};

    // reserved type codes take the tp rules
    if (source == CTL) begin
      e.kind = OUT_UPSTREAM;
    end else if (kind == 5'b00000) begin
      e.kind = OUT_LMP;
    end else if (!config_done[source]) begin
      e.kind = OUT_UNCFG;
    end else if (kind == 5'b01100) begin
      e.kind = (source == 0) ? OUT_ITP_UNIT : OUT_ITP;
    end else if (source != 0) begin
      e.kind = OUT_UPSTREAM;
    end else if (!cfg.depth_valid || cfg.hub_depth > 4) begin
      e.kind = OUT_CTL;
    end else begin
      nibble = int'((dw0 >> (5 + 4 * int'(cfg.hub_depth))) & 32'hf);
      if (nibble == 0) begin
        e.kind = (dw0[31:25] == cfg.hub_addr) ? OUT_CTL : OUT_MISROUTE;
      end else if (nibble <= int'(CFG.num_ds)) begin
        e.kind = OUT_PORT;
        e.port = nibble;
        state  = link[nibble].state;
        // a port in U3 queues the header and returns it upstream itself
        if (!(config_done[nibble] && state inside {LNH_LS_U0, LNH_LS_RECOVERY, LNH_LS_U3})) begin
          e.defer = 1;
          e.copy  = config_done[nibble] && (state == LNH_LS_U1 || state == LNH_LS_U2);
        end
      end
    end
    return e;
  endfunction

  // header builder

  function automatic lnh_rx_pkt_t make_pkt(logic [4:0] kind, logic [19:0] route, logic [6:0] addr,
                                           int slot, int source);
    lnh_rx_pkt_t p;
    p = '0;
    p.slot = LNH_SLOT_W'(slot);
    p.entry.hdr[0] = {addr, route, kind};
    p.entry.hdr[1] = 32'h1234_5000 + 32'(slot);
    p.entry.hdr[2] = 32'hcafe_0000 + 32'(source);
    p.entry.dl = 1'b0;
    p.entry.df = 1'b0;
    p.entry.depth = 3'd0;
    p.entry.has_dpp = (kind == LNH_TYPE_DPH);
    p.entry.len_ok = 1'b1;
    p.entry.len = 11'd512;
    p.entry.cls = (kind == LNH_TYPE_DPH) ? LNH_CLS_T2 : LNH_CLS_T1;
    p.entry.src = LNH_EP_W'(source);
    return p;
  endfunction

  // observed outcomes, one per output cycle

  typedef struct {
    bit hs_valid;
    lnh_hs_wr_t hs;
    logic [NP-1:0] enq_valid;
    lnh_enq_t [NP-1:0] enq;
    bit ctl_valid;
    lnh_enq_t ctl;
    bit rel_valid;
    logic [LNH_DESC_W-1:0] rel;
    logic [NP-1:0] wake;
    bit misroute;
    bit itp;
    bit itp_unit;
    lnh_local_hdr_t itp_hdr;
    logic [NP-1:0] lmp;
    logic [2:0][31:0] lmp_hdr;
    logic [NP-1:0] uncfg;
    int cycle;
  } observed_t;

  // the stamp presented with each upstream header
  logic [LNH_ITP_TIME_W-1:0] stamp_of_slot[int];

  observed_t seen[$];
  int cycle = 0;
  int errors = 0;
  string first_error = "";

  int handshake_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && ((pkt_valid & pkt_ready) != '0 || (ctl_pkt_valid && ctl_pkt_ready))) begin
      handshake_cycle <= cycle;
    end
    if (rst_n && pkt_valid[0] && pkt_ready[0]) stamp_of_slot[int'(pkt[0].slot)] = stamp;
    if (rst_n && (hs_wr_valid || release_valid || enq_valid != '0 || ctl_enq_valid ||
                  wake != '0 || misroute || itp_drop || itp_valid || lmp_valid != '0 ||
                  uncfg_drop != '0)) begin
      seen.push_back('{hs_wr_valid, hs_wr, enq_valid, enq, ctl_enq_valid, ctl_enq, release_valid,
                     release_desc, wake, misroute, itp_drop, itp_valid, itp, lmp_valid, lmp[0],
                     uncfg_drop, cycle});
    end
  end

  task automatic fail(string why);
    if ($test$plusargs("trace")) $display("error: %s", why);
    errors++;
    if (first_error == "") first_error = why;
  endtask

  // compare one observed cycle with the expected outcome of the header in slot
  task automatic check(int source, lnh_rx_pkt_t p, observed_t o, string name);
    expect_t e;
    logic [LNH_DESC_W-1:0] primary;
    logic [NP-1:0] want_enq;
    logic [NP-1:0] want_wake;
    e = model(source, p);
    primary = {p.slot, 1'b0};
    want_enq = '0;
    want_wake = '0;
    if (e.kind == OUT_UPSTREAM) want_enq[0] = 1'b1;
    if (e.kind == OUT_PORT && !e.defer) want_enq[e.port] = 1'b1;
    if (e.kind == OUT_PORT && e.defer) want_enq[0] = 1'b1;
    if (e.copy) want_enq[e.port] = 1'b1;
    if (e.copy) want_wake[e.port] = 1'b1;
    if (o.enq_valid != want_enq)
      fail($sformatf("%s: enqueue mask %b, want %b", name, o.enq_valid, want_enq));
    if (o.wake != want_wake) fail($sformatf("%s: wake %b, want %b", name, o.wake, want_wake));
    if (o.ctl_valid != (e.kind == OUT_CTL))
      fail($sformatf("%s: controller enqueue %0d", name, o.ctl_valid));
    if (o.misroute != (e.kind == OUT_MISROUTE))
      fail($sformatf("%s: misroute %0d", name, o.misroute));
    if (o.itp != (e.kind == OUT_ITP)) fail($sformatf("%s: itp drop %0d", name, o.itp));
    if (o.itp_unit != (e.kind == OUT_ITP_UNIT))
      fail($sformatf("%s: itp unit %0d", name, o.itp_unit));
    if (o.lmp != (e.kind == OUT_LMP ? NP'(1) << source : '0))
      fail($sformatf("%s: lmp valid %b", name, o.lmp));
    if (o.uncfg != (e.kind == OUT_UNCFG ? NP'(1) << source : '0))
      fail($sformatf("%s: unconfigured drop %b", name, o.uncfg));
    if (e.kind == OUT_LMP && o.lmp_hdr != p.entry.hdr) fail($sformatf("%s: lmp header", name));
    if (e.kind == OUT_ITP_UNIT) begin
      if (o.itp_hdr.hdr != p.entry.hdr || o.itp_hdr.dl != p.entry.dl || !o.itp_hdr.itp)
        fail($sformatf("%s: itp header", name));
      if (!stamp_of_slot.exists(int'(p.slot)) || o.itp_hdr.stamp != stamp_of_slot[int'(p.slot)])
        fail($sformatf("%s: itp stamp %0h", name, o.itp_hdr.stamp));
    end
    if (e.kind inside {OUT_MISROUTE, OUT_ITP, OUT_ITP_UNIT, OUT_LMP, OUT_UNCFG}) begin
      if (!o.rel_valid || o.rel != primary) fail($sformatf("%s: release missing", name));
      if (o.hs_valid) fail($sformatf("%s: header store written for a drop", name));
      return;
    end
    if (o.rel_valid) fail($sformatf("%s: unexpected release", name));
    if (!o.hs_valid) begin
      fail($sformatf("%s: no header store write", name));
      return;
    end
    if (o.hs.slot != p.slot) fail($sformatf("%s: slot %0d", name, o.hs.slot));
    if (o.hs.copy != e.copy) fail($sformatf("%s: copy %0d", name, o.hs.copy));
    if (o.hs.entry.hdr != p.entry.hdr) fail($sformatf("%s: header changed", name));
    if (o.hs.entry.src != LNH_EP_W'(source)) fail($sformatf("%s: src %0d", name, o.hs.entry.src));
    if (e.defer) begin
      if (!o.hs.entry.df || o.hs.entry.depth != cfg.hub_depth || o.hs.entry.has_dpp)
        fail($sformatf(
             "%s: deferred entry df %0d depth %0d has_dpp %0d",
             name,
             o.hs.entry.df,
             o.hs.entry.depth,
             o.hs.entry.has_dpp
             ));
      if (!o.enq[0].deferred || o.enq[0].desc != primary || o.enq[0].has_dpp)
        fail($sformatf("%s: deferred return enqueue", name));
      if (e.copy && (o.enq[e.port].desc != primary + 1 || !o.enq[e.port].deferred))
        fail($sformatf("%s: copy enqueue desc %0d", name, o.enq[e.port].desc));
    end else begin
      if (o.hs.entry.df != p.entry.df || o.hs.entry.depth != p.entry.depth ||
          o.hs.entry.has_dpp != p.entry.has_dpp)
        fail($sformatf("%s: entry altered", name));
      for (int q = 0; q < NP; q++) begin
        if (want_enq[q] && (o.enq[q].desc != primary || o.enq[q].deferred ||
            o.enq[q].has_dpp != p.entry.has_dpp || o.enq[q].cls != p.entry.cls ||
            o.enq[q].src != LNH_EP_W'(source)))
          fail($sformatf("%s: enqueue at %0d", name, q));
      end
      if (e.kind == OUT_CTL && o.ctl.desc != primary)
        fail($sformatf("%s: controller enqueue desc", name));
    end
  endtask

  // drive one header and wait for its outcome

  task automatic send(int source, lnh_rx_pkt_t p);
    @(negedge clk);
    stamp = LNH_ITP_TIME_W'($urandom);
    if (source == CTL) begin
      ctl_pkt = p;
      ctl_pkt_valid = 1'b1;
    end else begin
      pkt[source] = p;
      pkt_valid[source] = 1'b1;
    end
    do @(posedge clk); while (!(source == CTL ? ctl_pkt_ready : pkt_ready[source]));
    @(negedge clk);
    ctl_pkt_valid = 1'b0;
    pkt_valid = '0;
  endtask

  // u3 returns, driven from one queue per port

  lnh_enq_t ret_q[NP][$];
  int ret_cycle = 0;

  always @(posedge clk) begin
    for (int q = 0; q < NP; q++) begin
      if (rst_n && ret_valid[q] && ret_ready[q]) begin
        void'(ret_q[q].pop_front());
        ret_cycle <= cycle;
      end
    end
  end

  always @(negedge clk) begin
    for (int q = 0; q < NP; q++) begin
      ret_valid[q] = ret_q[q].size() > 0;
      ret[q] = ret_q[q].size() > 0 ? ret_q[q][0] : '0;
    end
  end

  // a return is enqueued upstream as deferred without its dpp and writes nothing
  task automatic check_return(lnh_enq_t r, observed_t o, string name);
    lnh_enq_t want;
    want = r;
    want.deferred = 1'b1;
    want.has_dpp = 1'b0;
    if (o.enq_valid != NP'(1)) fail($sformatf("%s: enqueue mask %b", name, o.enq_valid));
    if (o.enq[0] != want) fail($sformatf("%s: enqueue %p, want %p", name, o.enq[0], want));
    if (o.hs_valid || o.rel_valid || o.ctl_valid || o.wake != '0 || o.itp || o.itp_unit ||
        o.misroute || o.lmp != '0 || o.uncfg != '0)
      fail($sformatf("%s: other outcome", name));
  endtask

  task automatic route_one(int source, lnh_rx_pkt_t p, string name);
    seen.delete();
    send(source, p);
    repeat (LATENCY + 3) @(posedge clk);
    if (seen.size() != 1) begin
      fail($sformatf("%s: %0d output cycles, want 1", name, seen.size()));
      return;
    end
    if (seen[0].cycle - handshake_cycle != LATENCY) fail($sformatf("%s: latency", name));
    check(source, p, seen[0], name);
  endtask

  task automatic set_port(int q, lnh_link_state_e state, bit done);
    link[q].state  = state;
    config_done[q] = done;
  endtask

  localparam logic [4:0] TP = LNH_TYPE_TP;
  localparam logic [4:0] DPH = LNH_TYPE_DPH;
  localparam logic [4:0] ITP = LNH_TYPE_ITP;
  localparam logic [4:0] LMP = LNH_TYPE_LMP;

  initial begin
    for (int q = 0; q < NP; q++) begin
      link[q] = '{state: LNH_LS_U0, speed: LNH_GEN2};
      config_done[q] = 1'b1;
    end
    cfg = '0;
    cfg.hub_depth = 3'd0;
    cfg.depth_valid = 1'b1;
    cfg.hub_addr = 7'd9;
    cfg.type2_wait = 8'd4;
    cfg.cut_lines = 3'd2;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // latency from the input handshake to the header store write
    seen.delete();
    @(negedge clk);
    pkt[0] = make_pkt(TP, 20'h00003, 7'd5, 1, 0);
    pkt_valid[0] = 1'b1;
    @(negedge clk);
    pkt_valid = '0;
    repeat (LATENCY + 3) @(posedge clk);
    if (seen.size() != 1) fail("latency: no single outcome");
    else begin
      if (seen[0].cycle - handshake_cycle != LATENCY)
        fail($sformatf("latency %0d cycles, want %0d", seen[0].cycle - handshake_cycle, LATENCY));
      check(0, make_pkt(TP, 20'h00003, 7'd5, 1, 0), seen[0], "depth 0 nibble 3");
    end

    // routing by nibble at depth 0 and 2
    route_one(0, make_pkt(DPH, 20'h00004, 7'd5, 2, 0), "depth 0 nibble 4");
    route_one(0, make_pkt(TP, 20'h00005, 7'd5, 2, 0), "depth 0 nibble 5");
    cfg.hub_depth = 3'd2;
    route_one(0, make_pkt(TP, 20'h00203, 7'd5, 1, 0), "depth 2 nibble 2");
    route_one(0, make_pkt(DPH, 20'h00104, 7'd5, 2, 0), "depth 2 nibble 1");
    route_one(0, make_pkt(TP, 20'h00f03, 7'd5, 1, 0), "depth 2 nibble 15");
    route_one(0, make_pkt(TP, 20'h00013, 7'd9, 1, 0), "depth 2 nibble 0 hub address");
    route_one(0, make_pkt(TP, 20'h00013, 7'd8, 1, 0), "depth 2 nibble 0 other address");
    cfg.hub_depth = 3'd4;
    route_one(0, make_pkt(TP, 20'h30000, 7'd5, 1, 0), "depth 4 nibble 3");
    cfg.hub_depth = 3'd6;
    route_one(0, make_pkt(TP, 20'h30000, 7'd5, 1, 0), "depth 6");
    cfg.hub_depth   = 3'd1;

    // depth not valid
    cfg.depth_valid = 1'b0;
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 0, 0), "depth not valid tp");
    route_one(0, make_pkt(DPH, 20'h00020, 7'd5, 0, 0), "depth not valid dph");
    cfg.depth_valid = 1'b1;

    // lmp and itp drops, downstream and controller traffic
    route_one(0, make_pkt(ITP, 20'h00020, 7'd0, 2, 0), "upstream itp");
    route_one(0, make_pkt(LMP, 20'h00000, 7'd0, 1, 0), "upstream lmp");
    route_one(3, make_pkt(ITP, 20'h00000, 7'd0, 10, 3), "downstream itp");
    route_one(2, make_pkt(LMP, 20'h00000, 7'd0, 7, 2), "downstream lmp");
    route_one(2, make_pkt(5'b11100, 20'h00000, 7'd0, 7, 2), "downstream type 11100");
    route_one(2, make_pkt(DPH, 20'h00000, 7'd3, 8, 2), "downstream dph");
    route_one(4, make_pkt(TP, 20'h00000, 7'd3, 13, 4), "downstream tp");
    route_one(CTL, make_pkt(TP, 20'h00000, 7'd3, 15, 0), "controller tp");

    // reserved type codes route as tp
    for (int code = 0; code < 32; code++) begin
      logic [4:0] kind;
      kind = 5'(code);
      if (kind inside {TP, DPH, ITP, LMP}) continue;
      route_one(0, make_pkt(kind, 20'((code % 4 + 1) << 4), 7'd5, code % 3, 0), $sformatf(
                "upstream type %b to port %0d", kind, code % 4 + 1));
      route_one(code % 4 + 1, make_pkt(kind, 20'h00000, 7'd3, code % 3, code % 4 + 1), $sformatf(
                "downstream type %b from port %0d", kind, code % 4 + 1));
    end
    route_one(0, make_pkt(5'b00010, 20'h00003, 7'd9, 1, 0), "type 00010 nibble 0 hub address");
    route_one(0, make_pkt(5'b11111, 20'h00003, 7'd8, 1, 0), "type 11111 nibble 0 other address");
    route_one(0, make_pkt(5'b11111, 20'h00053, 7'd5, 1, 0), "type 11111 nibble 5");
    route_one(CTL, make_pkt(5'b00010, 20'h00000, 7'd3, 15, 0), "controller type 00010");
    cfg.depth_valid = 1'b0;
    route_one(0, make_pkt(5'b00010, 20'h00020, 7'd5, 0, 0), "type 00010 depth not valid");
    cfg.depth_valid = 1'b1;
    set_port(2, LNH_LS_U1, 1'b1);
    route_one(0, make_pkt(5'b11111, 20'h00020, 7'd5, 1, 0), "type 11111 u1 deferral");
    set_port(2, LNH_LS_U0, 1'b1);

    // deferral by target state
    set_port(2, LNH_LS_U1, 1'b1);
    route_one(0, make_pkt(DPH, 20'h00020, 7'd5, 1, 0), "u1 deferral with copy");
    set_port(2, LNH_LS_U2, 1'b1);
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 0, 0), "u2 deferral with copy");
    set_port(2, LNH_LS_U3, 1'b1);
    route_one(0, make_pkt(DPH, 20'h00020, 7'd5, 2, 0), "u3 deferral without copy");
    set_port(2, LNH_LS_U0, 1'b0);
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 2, 0), "unconfigured deferral");
    set_port(2, LNH_LS_U1, 1'b0);
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 2, 0), "unconfigured u1 deferral");
    set_port(2, LNH_LS_POLLING, 1'b0);
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 2, 0), "polling deferral");
    set_port(2, LNH_LS_RECOVERY, 1'b1);
    route_one(0, make_pkt(DPH, 20'h00020, 7'd5, 2, 0), "recovery enqueued");
    set_port(2, LNH_LS_U0, 1'b1);

    // every input at once, one header per cycle
    begin
      lnh_rx_pkt_t sent[NP+1];
      bit matched[NP+1];
      set_port(3, LNH_LS_U2, 1'b1);
      seen.delete();
      @(negedge clk);
      for (int e = 0; e <= NP; e++) begin
        if (e == 0) sent[e] = make_pkt(TP, 20'h00030, 7'd5, 0, 0);
        else if (e == CTL) sent[e] = make_pkt(TP, 20'h0, 7'd1, 15, 0);
        else sent[e] = make_pkt(e == 1 ? DPH : TP, 20'h0, 7'd2, 3 * e + 1, e);
        matched[e] = 0;
        if (e == CTL) begin
          ctl_pkt = sent[e];
          ctl_pkt_valid = 1'b1;
        end else begin
          pkt[e] = sent[e];
          pkt_valid[e] = 1'b1;
        end
      end
      @(negedge clk);
      pkt_valid = '0;
      ctl_pkt_valid = 1'b0;
      repeat (NP + LATENCY + 6) @(posedge clk);
      if (seen.size() != NP + 1) fail($sformatf("burst: %0d outcomes", seen.size()));
      for (int k = 0; k < seen.size(); k++) begin
        for (int e = 0; e <= NP; e++) begin
          if (!matched[e] && seen[k].hs_valid && seen[k].hs.slot == sent[e].slot) begin
            matched[e] = 1;
            check(e, sent[e], seen[k], $sformatf("burst input %0d", e));
          end
        end
      end
      for (int e = 0; e <= NP; e++) if (!matched[e]) fail($sformatf("burst input %0d lost", e));
      for (int k = 1; k < seen.size(); k++)
      if (seen[k].cycle != seen[k-1].cycle + 1) fail("burst: not one header per cycle");
      set_port(3, LNH_LS_U0, 1'b1);
    end

    // back to back from one port keeps order
    begin
      seen.delete();
      @(negedge clk);
      pkt[1] = make_pkt(TP, 20'h0, 7'd2, 4, 1);
      pkt_valid[1] = 1'b1;
      @(posedge clk);
      @(negedge clk);
      pkt[1] = make_pkt(TP, 20'h0, 7'd2, 5, 1);
      @(posedge clk);
      @(negedge clk);
      pkt_valid = '0;
      repeat (LATENCY + 4) @(posedge clk);
      if (seen.size() != 2 || seen[0].hs.slot != 5'd4 || seen[1].hs.slot != 5'd5)
        fail("same port order");
    end

    // lmps reach their own port whether it is configured or not
    route_one(3, make_pkt(LMP, 20'h00000, 7'd0, 10, 3), "configured downstream lmp");
    set_port(3, LNH_LS_U0, 1'b0);
    route_one(3, make_pkt(LMP, 20'h00080, 7'd0, 11, 3), "unconfigured downstream lmp");
    set_port(0, LNH_LS_U0, 1'b0);
    route_one(0, make_pkt(LMP, 20'h00000, 7'd0, 1, 0), "unconfigured upstream lmp");

    // traffic from an unconfigured port is dropped and counted there
    route_one(0, make_pkt(TP, 20'h00020, 7'd5, 1, 0), "unconfigured upstream tp");
    route_one(0, make_pkt(DPH, 20'h00020, 7'd5, 2, 0), "unconfigured upstream dph");
    route_one(0, make_pkt(ITP, 20'h00000, 7'd0, 0, 0), "unconfigured upstream itp");
    route_one(0, make_pkt(5'b10100, 20'h00020, 7'd5, 0, 0), "unconfigured upstream type 10100");
    route_one(3, make_pkt(TP, 20'h00000, 7'd0, 10, 3), "unconfigured downstream tp");
    route_one(3, make_pkt(DPH, 20'h00000, 7'd0, 11, 3), "unconfigured downstream dph");
    route_one(3, make_pkt(ITP, 20'h00000, 7'd0, 9, 3), "unconfigured downstream itp");
    route_one(CTL, make_pkt(TP, 20'h00000, 7'd3, 15, 0),
              "controller with the upstream unconfigured");
    set_port(0, LNH_LS_U0, 1'b1);
    set_port(3, LNH_LS_U0, 1'b1);

    // itps from the upstream port carry their dl and stamp to the itp unit
    begin
      lnh_rx_pkt_t p;
      p = make_pkt(ITP, 20'h00000, 7'd0, 2, 0);
      p.entry.dl = 1'b1;
      p.entry.hdr[1] = 32'h001f_ff00;
      route_one(0, p, "upstream itp with dl");
    end

    // a configured port in U3 queues the header
    set_port(4, LNH_LS_U3, 1'b1);
    route_one(0, make_pkt(DPH, 20'h00040, 7'd5, 2, 0), "u3 port enqueued");
    route_one(0, make_pkt(TP, 20'h00040, 7'd5, 1, 0), "u3 port tp enqueued");
    set_port(4, LNH_LS_U0, 1'b1);

    // a single u3 return and its latency
    begin
      lnh_enq_t r;
      r = '{
          desc: 6'd4,
          cls: LNH_CLS_T2,
          src: 4'd0,
          deferred: 1'b0,
          has_dpp: 1'b1,
          len_ok: 1'b1
      };
      seen.delete();
      ret_q[2].push_back(r);
      repeat (LATENCY + 6) @(posedge clk);
      if (ret_q[2].size() != 0) fail("return not taken");
      if (seen.size() != 1) fail($sformatf("return: %0d output cycles", seen.size()));
      else begin
        check_return(r, seen[0], "single return");
        if (seen[0].cycle - ret_cycle != LATENCY)
          fail($sformatf("return latency %0d", seen[0].cycle - ret_cycle));
      end
    end

    // returns from every downstream port among headers, one outcome per cycle
    begin
      lnh_enq_t want[NP][$];
      lnh_rx_pkt_t sent[NP+1];
      bit matched[NP+1];
      int got[NP];
      seen.delete();
      for (int q = 1; q < NP; q++) begin
        for (int k = 0; k < 3; k++) begin
          lnh_enq_t r;
          r = '{
              desc: LNH_DESC_W'(2 * k),
              cls: lnh_class_e'(k % 2),
              src: 4'd0,
              deferred: 1'b0,
              has_dpp: 1'(k == 1),
              len_ok: 1'(q % 2)
          };
          r.desc = LNH_DESC_W'(2 * (3 * 0 + k)) + LNH_DESC_W'(q << 3);
          want[q].push_back(r);
          ret_q[q].push_back(r);
        end
        got[q] = 0;
      end
      @(negedge clk);
      stamp = 24'h00abcd;
      for (int e = 0; e <= NP; e++) begin
        if (e == 0) sent[e] = make_pkt(ITP, 20'h00000, 7'd0, 1, 0);
        else if (e == CTL) sent[e] = make_pkt(TP, 20'h0, 7'd1, 15, 0);
        else sent[e] = make_pkt(TP, 20'h0, 7'd2, 3 * e + 1, e);
        matched[e] = 0;
        if (e == CTL) begin
          ctl_pkt = sent[e];
          ctl_pkt_valid = 1'b1;
        end else begin
          pkt[e] = sent[e];
          pkt_valid[e] = 1'b1;
        end
      end
      @(negedge clk);
      // a second upstream itp waits in the skid buffer with its own stamp
      sent[0] = make_pkt(ITP, 20'h00000, 7'd0, 2, 0);
      pkt[0] = sent[0];
      stamp = 24'h00beef;
      pkt_valid = '0;
      pkt_valid[0] = 1'b1;
      ctl_pkt_valid = 1'b0;
      do @(posedge clk); while (!pkt_ready[0]);
      @(negedge clk);
      pkt_valid = '0;
      repeat (4 * NP + LATENCY + 10) @(posedge clk);
      for (int k = 0; k < seen.size(); k++) begin
        if (seen[k].enq_valid[0] && seen[k].enq[0].deferred && !seen[k].hs_valid) begin
          int q;
          q = int'(seen[k].enq[0].desc >> 3);
          if (q < 1 || q >= NP || got[q] >= want[q].size()) begin
            fail($sformatf("mixed: unexpected return desc %0d", seen[k].enq[0].desc));
          end else begin
            check_return(want[q][got[q]], seen[k], $sformatf(
                         "mixed return %0d of port %0d", got[q], q));
            got[q]++;
          end
        end else if (seen[k].itp_unit && seen[k].itp_hdr.stamp == 24'h00beef) begin
          check(0, sent[0], seen[k], "mixed second itp");
        end else begin
          for (int e = 1; e <= NP; e++) begin
            if (!matched[e] && seen[k].hs_valid && seen[k].hs.slot == sent[e].slot) begin
              matched[e] = 1;
              check(e, sent[e], seen[k], $sformatf("mixed input %0d", e));
            end
          end
          if (seen[k].itp_unit && seen[k].itp_hdr.stamp == 24'h00abcd) matched[0] = 1;
        end
      end
      for (int e = 0; e <= NP; e++) if (!matched[e]) fail($sformatf("mixed input %0d lost", e));
      for (int q = 1; q < NP; q++)
      if (got[q] != 3) fail($sformatf("mixed: %0d returns from port %0d", got[q], q));
      if (seen.size() != NP + 2 + 3 * (NP - 1))
        fail($sformatf("mixed: %0d outcomes, want %0d", seen.size(), NP + 2 + 3 * (NP - 1)));
    end

    if (errors == 0) $display("PASS router_smoke");
    else $display("FAIL router_smoke: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL router_smoke: watchdog");
    $finish;
  end

endmodule
