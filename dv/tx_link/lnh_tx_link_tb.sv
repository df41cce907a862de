module lnh_tx_link_tb;
  import lnh_pkg::*;

  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned LongDpp = 160;
  // an LBAD on rx_lc_i in cycle r acts in r + 1, and the framer takes the LRTY in r + 2 at the earliest, so
  // a header whose hdr_start_o pulses in r + 2 or before may still go ahead of it
  localparam int unsigned BeginSlack = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b1;
  logic u0_entry = 1'b0;
  lnh_link_state_e link_state = LNH_LS_DOWN;
  lnh_speed_e speed = LNH_GEN2;

  always #1 clk = ~clk;

  lnh_tx_pkt_t pkt = '0;
  logic pkt_valid = 1'b0;
  logic pkt_ready;
  lnh_lc_info_t rx_lc = '0;
  logic rx_lc_valid = 1'b0;
  logic hdr_start;
  logic hdr_sent;
  logic [1:0][2:0] credit;
  lnh_tx_hdr_t tx_hdr;
  logic tx_hdr_valid;
  logic tx_hdr_ready;
  lnh_lc_info_t rty_lc;
  logic rty_valid;
  logic rty_ready;
  logic [LNH_DESC_W-1:0] release_desc;
  logic release_valid;
  logic recovery;
  logic replay;
  logic idle;
  logic local_ack;

  lnh_tx_replay #(
      .PORT(1)
  ) u_replay (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .x2_i           (1'b0),
      .link_state_i   (link_state),
      .tick_i         (1'b0),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
      .wait_credit_i  (2'b00),
      .hdr_start_i    (hdr_start),
      .hdr_sent_i     (hdr_sent),
      .credit_o       (credit),
      .hdr_o          (tx_hdr),
      .hdr_valid_o    (tx_hdr_valid),
      .hdr_ready_i    (tx_hdr_ready),
      .rty_lc_o       (rty_lc),
      .rty_valid_o    (rty_valid),
      .rty_ready_i    (rty_ready),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .recovery_o     (recovery),
      .replay_o       (replay),
      .idle_o         (idle),
      .local_ack_o    (local_ack),
      .corr_wr_i      ('0),
      .corr_wr_valid_i(1'b0)
  );

  lnh_rd_beat_t rd_beat = '0;
  logic rd_valid = 1'b0;
  logic rd_ready;
  lnh_rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready = 1'b1;
  logic rd_abort;
  logic sym_ready = 1'b1;
  lnh_tx_sym_t tx_sym;
  lnh_lc_info_t pm_sent_lc;
  logic pm_sent;
  lnh_tx_hdr_t framer_hdr;
  logic tx_edb;
  logic [3:0] lc_ready_unused;

  lnh_tx_framer #(
      .UPSTREAM_FACING(1'b0)
  ) u_framer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_reset_i  (link_reset),
      .u0_entry_i    (u0_entry),
      .tick_i        (1'b0),
      .link_state_i  (link_state),
      .ack_lc_i      ('0),
      .ack_valid_i   (1'b0),
      .ack_ready_o   (lc_ready_unused[0]),
      .rty_lc_i      (rty_lc),
      .rty_valid_i   (rty_valid),
      .rty_ready_o   (rty_ready),
      .crd_lc_i      ('0),
      .crd_valid_i   (1'b0),
      .crd_ready_o   (lc_ready_unused[2]),
      .pm_lc_i       ('0),
      .pm_valid_i    (1'b0),
      .pm_ready_o    (lc_ready_unused[3]),
      .hdr_i         (tx_hdr),
      .hdr_valid_i   (tx_hdr_valid),
      .hdr_ready_o   (tx_hdr_ready),
      .rd_i          (rd_beat),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready),
      .rd_req_o      (rd_req),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_abort_o    (rd_abort),
      .sym_ready_i   (sym_ready),
      .idle_us_i     (16'hffff),
      .sym_o         (tx_sym),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .hdr_o         (framer_hdr),
      .tx_edb_o      (tx_edb)
  );

  assign lc_ready_unused[1] = 1'b0;

  // test control

  string test_name = "tx_link_lbad";
  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    if (errors < 10) $display("error at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // every block reads the cycle number of the edge it runs at
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // headers of the current U0 period, by sequence number

  typedef struct {
    lnh_tx_pkt_t pkt;
    byte unsigned data[$];
  } sent_t;

  sent_t sent_by_seq[16];
  int accepted = 0;
  int acked = 0;

  // pool reader model: a DPP is found by its slot, the first beat comes after a random delay

  byte unsigned pool[int][$];
  byte unsigned read_data[$];
  bit read_busy = 1'b0;
  int read_pos = 0;
  int first_delay = 0;
  int first_delay_max = 0;
  int reads_aborted = 0;
  bit req_stalls = 1'b0;
  int req_stall_left = 0;
  int aborts_before_accept = 0;
  bit abort_waiting;
  bit abort_waiting_q = 1'b0;

  always @(posedge clk) begin
    bit v;
    if (!rst_n || link_reset) begin
      read_busy = 1'b0;
      rd_valid <= 1'b0;
    end else begin
      v = rd_valid && !rd_ready;
      if (rd_valid && rd_ready && rd_beat.last) read_busy = 1'b0;
      if (rd_abort) begin
        reads_aborted++;
        read_busy = 1'b0;
        v = 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        if (!pool.exists(int'(rd_req.slot))) begin
          fail($sformatf("read of slot %0d, which holds no DPP", rd_req.slot));
        end else begin
          read_data = pool[int'(rd_req.slot)];
          read_pos = 0;
          read_busy = 1'b1;
          first_delay = $urandom_range(first_delay_max);
          if (int'(rd_req.len) != read_data.size()) fail("read length differs from the DPP");
        end
      end
      if (read_busy && !v && first_delay > 0) begin
        first_delay--;
      end else if (read_busy && !v && (read_pos < read_data.size() || (read_data.size() == 0 && read_pos == 0))) begin
        lnh_rd_beat_t b;
        int n;
        b = '0;
        n = read_data.size() - read_pos;
        if (n > 4) n = 4;
        for (int i = 0; i < n; i++) b.data[i] = read_data[read_pos+i];
        b.count = 4'(n);
        b.last  = (read_pos + n == read_data.size());
        read_pos += (n == 0) ? 1 : n;
        rd_beat <= b;
        v = 1'b1;
      end
      rd_valid <= v;
    end

    // Long request stalls keep the read of the header behind the packet in progress unaccepted when LRTY
    // withdraws that header.
    if (!req_stalls) begin
      rd_req_ready <= $urandom_range(3) != 0;
    end else if (req_stall_left > 0) begin
      req_stall_left--;
      rd_req_ready <= 1'b0;
    end else begin
      req_stall_left = $urandom_range(40, 8);
      rd_req_ready <= 1'b1;
    end
    abort_waiting = rst_n && u_framer.u_read.kill_waiting;
    if (abort_waiting && !abort_waiting_q) aborts_before_accept++;
    abort_waiting_q = abort_waiting;
  end

  // wire parser

  typedef enum {
    ItemHdr,
    ItemLc
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    lnh_lc_info_t lc;
    int seq;
    bit dl;
    bit has_dpp;
    byte unsigned data[$];
    bit dpp_end;
    bit dpp_bad;
    longint begin_cycle;
    longint wire_cycle;
  } item_t;

  typedef enum {
    WireHunt,
    WireSet,
    WireHdr,
    WireReplica,
    WireCmd,
    WireDpp,
    WireDppEnd
  } wire_state_e;

  item_t trace[$];
  longint begin_q[$];
  wire_state_e wire_state = WireHunt;
  lnh_kind_e set_kind;
  int set_count = 0;
  int byte_count = 0;
  byte unsigned hdr_bytes[16];
  byte unsigned cmd_bytes[4];
  byte unsigned dpp_bytes[$];

  function automatic void finish_header();
    item_t item;
    item.kind = ItemHdr;
    item.seq = int'(hdr_bytes[14][3:0]);
    item.dl = hdr_bytes[15][1];
    item.has_dpp = hdr_bytes[0][4:0] == LNH_TYPE_DPH;
    item.dpp_end = 1'b0;
    item.dpp_bad = 1'b0;
    item.wire_cycle = cycle;
    if (begin_q.size() == 0) begin
      fail("header on the wire without hdr_start_o");
      item.begin_cycle = -1;
    end else begin
      item.begin_cycle = begin_q.pop_front();
    end
    trace.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      wire_state = WireHunt;
      begin_q.delete();
    end else begin
      if (hdr_start) begin
        begin_q.push_back(cycle);
      end
      if (tx_sym.valid && sym_ready) begin
        for (int lane = 0; lane < int'(tx_sym.count); lane++) begin
          lnh_kind_e k;
          byte unsigned d;
          k = tx_sym.word.kind[lane];
          d = tx_sym.word.data[lane];
          unique case (wire_state)
            WireHunt: begin
              if (k == LNH_K_DATA) fail("data symbol between packets");
              set_kind  = k;
              set_count = 1;
              wire_state = WireSet;
            end
            WireSet: begin
              set_count++;
              if (set_count == 4) begin
                byte_count = 0;
                unique case (set_kind)
                  LNH_K_SHP, LNH_K_DPHP: wire_state = WireHdr;
                  LNH_K_SLC: wire_state = WireCmd;
                  LNH_K_SDP: begin
                    dpp_bytes.delete();
                    wire_state = WireDpp;
                  end
                  default: begin
                    fail($sformatf("unexpected framing set of kind %0d", set_kind));
                    wire_state = WireHunt;
                  end
                endcase
              end
            end
            WireHdr: begin
              hdr_bytes[byte_count] = d;
              byte_count++;
              if (byte_count == 16) begin
                finish_header();
                byte_count = 0;
                wire_state = (set_kind == LNH_K_DPHP) ? WireReplica : WireHunt;
              end
            end
            WireReplica: begin
              byte_count++;
              if (byte_count == 4) wire_state = WireHunt;
            end
            WireCmd: begin
              cmd_bytes[byte_count] = d;
              byte_count++;
              if (byte_count == 4) begin
                item_t item;
                item.kind = ItemLc;
                item.lc = {cmd_bytes[1][2:0], cmd_bytes[0]};
                item.wire_cycle = cycle;
                trace.push_back(item);
                wire_state = WireHunt;
              end
            end
            WireDpp: begin
              if (k == LNH_K_DATA) begin
                dpp_bytes.push_back(d);
              end else begin
                int last;
                last = -1;
                for (int i = trace.size() - 1; i >= 0 && last < 0; i--) if (trace[i].kind == ItemHdr) last = i;
                if (last < 0 || !trace[last].has_dpp || trace[last].dpp_end) begin
                  fail("DPP without its DPH");
                end else begin
                  for (int i = 0; i + 4 < dpp_bytes.size(); i++) trace[last].data.push_back(dpp_bytes[i]);
                  trace[last].dpp_end = 1'b1;
                  trace[last].dpp_bad = (k == LNH_K_EDB);
                end
                set_count  = 1;
                wire_state = WireDppEnd;
              end
            end
            WireDppEnd: begin
              set_count++;
              if (set_count == 4) wire_state = WireHunt;
            end
            default: wire_state = WireHunt;
          endcase
        end
      end
    end
  end

  // scheduler model

  lnh_tx_pkt_t sched_q[$];

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      pkt_valid <= 1'b0;
    end else begin
      if (pkt_valid && pkt_ready) begin
        sent_t s;
        s.pkt = pkt;
        s.data = pool[int'(pkt.desc) / 2];
        sent_by_seq[accepted%16] = s;
        accepted++;
        void'(sched_q.pop_front());
      end
      if (sched_q.size() != 0) begin
        pkt <= sched_q[0];
        pkt_valid <= 1'b1;
      end else begin
        pkt_valid <= 1'b0;
      end
    end
  end

  function automatic void queue_header(bit dph, int len);
    lnh_tx_pkt_t p;
    int slot;
    byte unsigned data[$];
    slot = accepted + sched_q.size();
    p = '0;
    p.entry.hdr[0] = {$urandom} & 32'hffff_ffe0;
    p.entry.hdr[0][4:0] = dph ? LNH_TYPE_DPH : LNH_TYPE_TP;
    p.entry.hdr[1] = $urandom;
    p.entry.hdr[2] = $urandom;
    p.entry.has_dpp = dph;
    p.entry.len_ok = 1'b1;
    p.entry.len = dph ? LNH_LEN_W'(len) : '0;
    p.entry.cls = dph ? LNH_CLS_T2 : LNH_CLS_T1;
    p.desc = LNH_DESC_W'(2 * slot);
    for (int i = 0; i < len; i++) data.push_back(8'($urandom));
    pool[slot] = data;
    sched_q.push_back(p);
  endfunction

  // link commands to the replay buffer, one per cycle

  lnh_lc_info_t lc_q[$];

  always @(posedge clk) begin
    if (lc_q.size() != 0) begin
      rx_lc <= lc_q.pop_front();
      rx_lc_valid <= 1'b1;
    end else begin
      rx_lc_valid <= 1'b0;
    end
  end

  task automatic send_lc(lnh_lc_info_t lc);
    lc_q.push_back(lc);
    while (lc_q.size() != 0) @(posedge clk);
  endtask

  function automatic lnh_lc_info_t lcrd(int type2, int letter);
    return {2'b00, 2'b01, 3'b000, 1'(type2), 1'b0, 2'(letter)};
  endfunction

  task automatic link_up();
    link_reset <= 1'b1;
    link_state <= LNH_LS_DOWN;
    repeat (12) @(posedge clk);
    link_reset <= 1'b0;
    link_state <= LNH_LS_U0;
    u0_entry <= 1'b1;
    @(posedge clk);
    u0_entry <= 1'b0;
    trace.delete();
    pool.delete();
    lbad_log.delete();
    foreach (first_offer[s]) first_offer[s] = -1;
    accepted = 0;
    acked = 0;
    repeat (3) @(posedge clk);
    send_lc(lnh_lc_lgood(4'd15));
    for (int c = 0; c < 2; c++) for (int letter = 0; letter < 4; letter++) send_lc(lcrd(c, letter));
    repeat (3) @(posedge clk);
  endtask

  function automatic int wire_headers();
    int n;
    n = 0;
    foreach (trace[i]) if (trace[i].kind == ItemHdr) n++;
    return n;
  endfunction

  // coverage of the held headers and the framer phase at the LBAD

  typedef enum int {
    PhaseIdle,
    PhaseHeader,
    PhaseData,
    PhaseEnd
  } phase_e;

  int held_at_lbad = -1;
  phase_e phase_at_lbad;
  int cover_count[4][4];
  int max_held = 0;

  // generator states of the framer
  function automatic phase_e framer_phase();
    string gen;
    gen = u_framer.gen_q.name();
    if (gen == "GenHdr" || gen == "GenPreData") return PhaseHeader;
    if (gen == "GenData") return PhaseData;
    if (gen == "GenCrc" || gen == "GenTail") return PhaseEnd;
    return PhaseIdle;
  endfunction

  longint lbad_log[$];
  longint first_offer[16];

  always @(posedge clk) begin
    if (rst_n && tx_hdr_valid && first_offer[int'(tx_hdr.hdr[3][19:16])] < 0)
      first_offer[int'(tx_hdr.hdr[3][19:16])] = cycle;
  end

  // headers read out of the replay buffer that have not begun, counted where the LBAD acts
  always @(posedge clk) begin
    if (rst_n && rx_lc_valid && rx_lc == LNH_LC_LBAD) lbad_log.push_back(cycle);
    if (rst_n && u_replay.lbad_act) begin
      held_at_lbad = int'(u_framer.hdr_full_q && u_framer.gen_q.name() != "GenHdr") +
          int'(u_replay.u_hdr_buf.hdr_valid_q) + int'(u_replay.u_hdr_buf.rd_pending_q) + int'(u_replay.read_issue);
      phase_at_lbad = framer_phase();
    end
  end

  // Check the wire against the rule: every header that goes ahead of an LRTY began at most BeginSlack cycles
  // after its LBAD, and each LRTY restarts the order at the oldest unacknowledged header. After an LRTY a
  // header carries DL exactly when the replay buffer offered it to the framer before the LBAD acted, one cycle
  // after it reached rx_lc_i. A DPH carries its whole DPP.
  task automatic check_wire(longint lbad_cycles[$], string what);
    int next_seq;
    int lrty_seen;
    longint act;
    longint last_begin;
    bit dl;
    next_seq = 0;
    lrty_seen = 0;
    last_begin = -1;
    act = -1;
    foreach (trace[i]) begin
      if (trace[i].kind == ItemLc) begin
        if (trace[i].lc != LNH_LC_LRTY) begin
          fail($sformatf("%s: link command %03h on the wire", what, trace[i].lc));
          continue;
        end
        if (lrty_seen >= lbad_cycles.size()) begin
          fail($sformatf("%s: more LRTYs than LBADs", what));
        end else if (last_begin > lbad_cycles[lrty_seen] + BeginSlack) begin
          fail($sformatf(
               "%s: a header that began in cycle %0d went ahead of the LRTY for the LBAD of cycle %0d",
               what,
               last_begin,
               lbad_cycles[lrty_seen]
               ));
        end
        if (lrty_seen < lbad_cycles.size()) act = lbad_cycles[lrty_seen] + 1;
        lrty_seen++;
        next_seq = acked;
        continue;
      end
      last_begin = trace[i].begin_cycle;
      if (trace[i].seq != next_seq % 16) begin
        fail($sformatf("%s: header %0d on the wire, expected %0d", what, trace[i].seq, next_seq % 16));
        next_seq = trace[i].seq;
      end
      if (next_seq >= accepted) begin
        fail($sformatf("%s: header %0d was never accepted", what, trace[i].seq));
        next_seq++;
        continue;
      end
      dl = act >= 0 && first_offer[next_seq%16] >= 0 && first_offer[next_seq%16] <= act;
      if (trace[i].dl != dl)
        fail($sformatf("%s: header %0d has DL %0b, expected %0b", what, trace[i].seq, trace[i].dl, dl));
      if (trace[i].has_dpp != sent_by_seq[next_seq%16].pkt.entry.has_dpp) begin
        fail($sformatf("%s: header %0d has the wrong type", what, trace[i].seq));
      end else if (trace[i].has_dpp) begin
        if (!trace[i].dpp_end || trace[i].dpp_bad || trace[i].data != sent_by_seq[next_seq%16].data)
          fail($sformatf(
               "%s: DPP of header %0d not whole (%0d of %0d bytes, ended %0b, bad %0b)",
               what,
               trace[i].seq,
               trace[i].data.size(),
               sent_by_seq[next_seq%16].data.size(),
               trace[i].dpp_end,
               trace[i].dpp_bad
               ));
      end
      next_seq++;
    end
    if (lrty_seen != lbad_cycles.size())
      fail($sformatf("%s: %0d LRTYs for %0d LBADs", what, lrty_seen, lbad_cycles.size()));
    if (next_seq != accepted) fail($sformatf("%s: %0d headers after the last LRTY, expected up to %0d", what, next_seq, accepted));
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (sched_q.size() == 0 && !tx_sym.valid && !u_framer.hdr_full_q && !tx_hdr_valid && !rty_valid &&
          !u_replay.u_hdr_buf.rd_pending_q && u_replay.cursor_q == u_replay.write_q)
        quiet++;
      else quiet = 0;
    end
  endtask

  // One case: header 0 leaves and is acknowledged, then a DPH with a long DPP (the packet in progress) and
  // behind it the given number of headers. The LBAD is sent the given number of cycles after the long DPH
  // began. With a second offset, another LBAD follows once the replay has begun again.
  int sym_ready_percent = 100;
  int replay_held_hits = 0;

  always @(posedge clk) sym_ready <= $urandom_range(99) < sym_ready_percent;

  task automatic run_case(int behind, int offset, int second_offset, bit stalls);
    int start_count;
    string what;
    what = $sformatf("behind %0d offset %0d second %0d stalls %0b", behind, offset, second_offset, stalls);
    if ($test$plusargs("verbose")) $display("cycle %0d: case %s", cycle, what);
    sym_ready_percent = stalls ? 70 : 100;
    link_up();

    queue_header(1'b0, 0);
    while (wire_headers() < 1) @(posedge clk);
    send_lc(lnh_lc_lgood(4'd0));
    acked = 1;
    repeat (4) @(posedge clk);

    start_count = begin_q.size() + wire_headers();
    queue_header(1'b1, LongDpp);
    for (int i = 0; i < behind; i++) begin
      bit dph;
      dph = (i % 2) == 0;
      queue_header(dph, dph ? 4 + $urandom_range(24) : 0);
    end
    while (begin_q.size() + wire_headers() <= start_count) @(posedge clk);
    repeat (offset) @(posedge clk);
    held_at_lbad = -1;
    send_lc(LNH_LC_LBAD);
    repeat (3) @(posedge clk);
    if (held_at_lbad < 0) begin
      fail($sformatf("%s: the LBAD did not act", what));
    end else begin
      cover_count[held_at_lbad > 3 ? 3 : held_at_lbad][phase_at_lbad]++;
      if (held_at_lbad > max_held) max_held = held_at_lbad;
    end

    if (second_offset >= 0) begin
      while (!replay) @(posedge clk);
      start_count = begin_q.size() + wire_headers();
      while (begin_q.size() + wire_headers() <= start_count) @(posedge clk);
      repeat (second_offset) @(posedge clk);
      held_at_lbad = -1;
      send_lc(LNH_LC_LBAD);
      repeat (3) @(posedge clk);
      if (held_at_lbad < 0) fail($sformatf("%s: the second LBAD did not act", what));
      else if (held_at_lbad > 0) replay_held_hits++;
    end

    wait_quiet();
    check_wire(lbad_log, what);
    if (recovery) fail($sformatf("%s: recovery requested", what));
  endtask

  initial begin
    int unsigned seed;
    string names[4];
    names = '{"idle", "header words", "DPP data", "DPP end"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // every number of headers behind the packet in progress, the LBAD swept across its header and DPP
    for (int stalls = 0; stalls < 2; stalls++) begin
      for (int behind = 0; behind <= 3; behind++) begin
        for (int offset = 0; offset < LongDpp / 4 + 16; offset += 2) begin
          first_delay_max = (offset % 3 == 0) ? 8 : 0;
          run_case(behind, offset, -1, stalls[0]);
        end
      end
    end

    // an LBAD during the replay, while resends are held
    for (int behind = 1; behind <= 3; behind++) begin
      for (int second = 0; second < 24; second += 3) begin
        first_delay_max = (second % 2 == 0) ? 6 : 0;
        run_case(behind, 6, second, 1'b0);
      end
    end

    // LRTY while the read of the withdrawn header waits for its request to be accepted
    req_stalls = 1'b1;
    for (int behind = 1; behind <= 3; behind++) begin
      for (int offset = LongDpp / 4 - 16; offset < LongDpp / 4 + 16; offset += 2) begin
        first_delay_max = 0;
        run_case(behind, offset, -1, 1'b0);
      end
    end
    req_stalls = 1'b0;

    for (int held = 0; held < 4; held++) begin
      $display("held %0d: idle %0d, header words %0d, DPP data %0d, DPP end %0d", held, cover_count[held][0],
               cover_count[held][1], cover_count[held][2], cover_count[held][3]);
    end
    $display("%0d reads aborted, %0d of them before the request was accepted", reads_aborted, aborts_before_accept);
    $display("%0d second LBADs with resends held, at most %0d headers held", replay_held_hits, max_held);

    // the framer holds one header and the replay buffer one more, so two is the most that can be held, and
    // only one while the packet in progress is still in its header words, because it fills the framer's
    // holding register until its last header word
    for (int held = 0; held <= 2; held++) begin
      for (int phase = 0; phase < 4; phase++) begin
        if (held == 2 && phase == PhaseHeader) continue;
        if (cover_count[held][phase] == 0)
          fail($sformatf("no LBAD with %0d headers held in phase %s", held, names[phase]));
      end
    end
    if (reads_aborted == 0) fail("no pool read withdrawn");
    if (aborts_before_accept == 0) fail("no pool read withdrawn before its request was accepted");
    if (replay_held_hits == 0) fail("no LBAD during a replay with resends held");

    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
