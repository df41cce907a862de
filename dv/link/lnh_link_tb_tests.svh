// a header plus whatever follows it, with the expectation the deframer owes
task automatic packet(tb_hdr_opts_t o, int len, tb_dpp_fault_e fault, int set_fault = -1);
  lnh_rx_hdr_t r;
  bit bad_hdr;
  r = send_hdr(o);
  if (!(o.is_dph || o.dph_start)) return;
  bad_hdr = !r.crc16_ok || !r.crc5_ok || r.k_err;
  if (r.dph && r.replica_ok && bad_hdr) begin
    send_dpp(len, fault, set_fault, 1'b1, 1'b1);
  end else if (r.dph) begin
    if (len > LNH_MAX_DPP) send_long_dpp(len);
    else send_dpp(len, fault, set_fault, 1'b1, 1'b0);
  end else begin
    send_dpp(len, fault, set_fault, 1'b0, 1'b0);
  end
endtask

// too long: bad, content not compared
function automatic void send_long_dpp(int len);
  byte unsigned data[$];
  logic [31:0] crc;
  tb_stream_t e;
  for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
  crc = tb_crc32(data);
  put_set(LNH_K_SDP, -1);
  foreach (data[i]) put_byte(data[i]);
  for (int i = 0; i < 4; i++) put_byte(crc[8*i+:8]);
  put_set(LNH_K_END, -1);
  e.data.delete();
  e.bad = 1'b1;
  e.check_data = 1'b0;
  e.tag = 0;
  exp_stream.push_back(e);
  expect_bad_ending();
endfunction

// data symbols that look like a header start, only a length-based skip gets past them
function automatic void send_decoy_dpp(int len);
  byte unsigned data[$];
  logic [31:0] crc;
  for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
  crc = tb_crc32(data);
  put_set(LNH_K_SDP, -1);
  for (int i = 0; i < len; i++) begin
    if (i >= 8 && i < 12) put_byte(data[i], (i == 11) ? LNH_K_EPF : LNH_K_SHP);
    else put_byte(data[i]);
  end
  for (int i = 0; i < 4; i++) put_byte(crc[8*i+:8]);
  put_set(LNH_K_END, -1);
endfunction

function automatic int random_len();
  int pick;
  pick = int'($urandom_range(9));
  if (pick < 3) return int'($urandom_range(16));
  if (pick < 7) return int'($urandom_range(256));
  if (pick < 9) return int'($urandom_range(LNH_MAX_DPP));
  return LNH_MAX_DPP - int'($urandom_range(3));
endfunction

function automatic logic [10:0] random_info(int ch);
  logic [10:0] info;
  do begin
    info = 11'(($urandom));
    info[10:9] = 2'(ch);
  end while (info == LNH_LC_LDN || info == LNH_LC_LUP);
  return info;
endfunction

// the partner answers a failed header with LRTY after most packets, so a wait may span a few packets
function automatic void partner_retry();
  if (rx_waiting && $urandom_range(3) != 0) send_lrty();
endfunction

task automatic random_deframer_traffic(int count);
  for (int n = 0; n < count; n++) begin
    int pick;
    tb_hdr_opts_t o;
    pick = int'($urandom_range(99));
    if (pick < 25) begin
      int mode;
      logic [10:0] info;
      mode = int'($urandom_range(9));
      info = 11'(($urandom));
      unique case (mode)
        0: send_lcmd(info, info, int'($urandom_range(15)), -1);
        1: send_lcmd(info, info, -1, int'($urandom_range(15)));
        2: send_lcmd(info, info, int'($urandom_range(15)), int'($urandom_range(15)));
        3: send_lcmd(info, info, -1, -1, int'($urandom_range(3)));
        default: send_lcmd(info, info, -1, -1);
      endcase
    end else if (pick < 27) begin
      send_dpp(random_len(), DppClean, -1, 1'b0, 1'b0);
    end else begin
      bit dph;
      int len;
      dph = (pick >= 45);
      len = random_len();
      o   = clean_opts(dph, dph && speed == LNH_GEN2 && $urandom_range(1) == 1, len);
      if ($urandom_range(4) == 0) o.corrupt_set = int'($urandom_range(3));
      if ($urandom_range(9) == 0) o.flip_bit = int'($urandom_range(127));
      if ($urandom_range(19) == 0) o.k_byte = int'($urandom_range(15));
      if (o.dph_start && $urandom_range(9) == 0) o.replica_flip = int'($urandom_range(15));
      if (!o.dph_start && $urandom_range(9) == 0) o.deferred = 1'b1;
      if (dph && $urandom_range(29) == 0) begin
        lnh_rx_hdr_t r;
        r = send_hdr(o);
        if (r.dph) expect_empty_bad();
        void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
        partner_retry();
        continue;
      end
      begin
        tb_dpp_fault_e fault;
        int pick_fault;
        pick_fault = int'($urandom_range(19));
        fault = DppClean;
        if (pick_fault == 0 && len > 0) fault = DppFlip;
        if (pick_fault == 1 && len > 0) fault = DppKind;
        if (pick_fault == 2) fault = DppAbort;
        packet(o, len, fault, ($urandom_range(4) == 0) ? int'($urandom_range(3)) : -1);
        partner_retry();
      end
    end
    if (line_q.size() > 4000) while (line_q.size() > 500) @(posedge clk);
  end
endtask

task automatic pulse_u0_entry();
  wait_line_empty();
  u0_entry <= 1'b1;
  @(posedge clk);
  u0_entry <= 1'b0;
  rx_waiting = 1'b0;
endtask

task automatic check_section(string name, bit rules_differ = 1'b0);
  section = name;
  wait_line_empty();
  compare_all();
  if (rules_differ && old_dpp_bad == exp_dpp_bad)
    fail($sformatf("dpp_bad %0d by either rule, the case does not tell them apart", exp_dpp_bad));
  clear_all();
  section = "";
endtask

// start set with only the lanes in keep of the expected kinds, then 16 data bytes
function automatic void send_weak_start(lnh_kind_e lead, logic [3:0] keep);
  for (int i = 0; i < 4; i++) begin
    if (keep[i]) put_byte(8'h00, (i == 3) ? LNH_K_EPF : lead);
    else put_byte(8'(($urandom)));
  end
  for (int i = 0; i < 16; i++) put_byte(8'(($urandom)));
endfunction

task automatic run_directed();
  tb_hdr_opts_t o;
  logic [10:0] a;
  logic [10:0] b;

  speed <= LNH_GEN2;
  a = LNH_LC_LGOOD | 11'd5;
  b = LNH_LC_LCRD | 11'd2;

  // link command copies
  send_lcmd(a, a, -1, -1);
  send_lcmd(a, b, -1, -1);
  send_lcmd(a, b, -1, 4);
  send_lcmd(a, b, 12, -1);
  send_lcmd(a, a, 3, 9);
  send_lcmd(b, a, -1, -1, 1);
  send_lcmd(a, b, -1, -1, 3);
  send_lcmd(11'h7ff, 11'h7ff, -1, -1);

  // gen 2 dph, length field hit, replica intact
  o = clean_opts(1'b1, 1'b1, 300);
  o.flip_bit = 6 * 8 + 2;
  void'(send_hdr(o));
  send_decoy_dpp(300);
  expect_empty_skipped();
  o = clean_opts(1'b0, 1'b0, 0);
  void'(send_hdr(o));
  send_lcmd(a, a, -1, -1);
  send_lrty();

  // replica fails too
  o = clean_opts(1'b1, 1'b1, 40);
  o.flip_bit = 7 * 8;
  o.replica_differ = 1'b1;
  packet(o, 40, DppClean);
  o = clean_opts(1'b1, 1'b1, 41);
  o.flip_bit = 3;
  o.replica_flip = 14;
  packet(o, 41, DppClean);
  send_lrty();

  // good header, hit replica
  o = clean_opts(1'b1, 1'b1, 17);
  o.replica_flip = 2;
  packet(o, 17, DppClean);

  // dpp endings
  packet(clean_opts(1'b1, 1'b1, 64), 64, DppFlip);
  packet(clean_opts(1'b1, 1'b0, 65), 65, DppKind);
  packet(clean_opts(1'b1, 1'b1, 66), 66, DppAbort);
  packet(clean_opts(1'b1, 1'b1, 1030), 1030, DppClean);
  packet(clean_opts(1'b1, 1'b1, 1025), 1025, DppClean);
  packet(clean_opts(1'b1, 1'b1, 1024), 1024, DppClean);
  packet(clean_opts(1'b1, 1'b0, 0), 0, DppClean);
  packet(clean_opts(1'b1, 1'b1, 3), 3, DppClean);

  // framing sets with one symbol hit
  for (int lane = 0; lane < 4; lane++) begin
    o = clean_opts(1'b1, 1'b1, 21 + lane);
    o.corrupt_set = lane;
    packet(o, 21 + lane, DppClean, lane);
    o = clean_opts(1'b0, 1'b0, 0);
    o.corrupt_set = lane;
    void'(send_hdr(o));
  end

  // start sets with two of four symbols are not framing
  for (int first = 0; first < 4; first++) begin
    for (int second = first + 1; second < 4; second++) begin
      logic [3:0] keep;
      keep = '0;
      keep[first] = 1'b1;
      keep[second] = 1'b1;
      send_weak_start(LNH_K_SHP, keep);
      send_weak_start(LNH_K_DPHP, keep);
      void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    end
  end

  // k symbol inside a header
  o = clean_opts(1'b0, 1'b0, 0);
  o.k_byte = 5;
  void'(send_hdr(o));
  o = clean_opts(1'b1, 1'b1, 12);
  o.k_byte = 15;
  packet(o, 12, DppClean);
  send_lrty();

  // sdp without a dph, dph without an sdp
  send_dpp(30, DppClean, -1, 1'b0, 1'b0);
  void'(send_hdr(clean_opts(1'b1, 1'b0, 9)));
  expect_empty_bad();
  send_lcmd(b, b, -1, -1);
  void'(send_hdr(clean_opts(1'b1, 1'b1, 9)));
  expect_empty_bad();
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));

  // gen 2 dphstart with its replica, then the next packet at once
  packet(clean_opts(1'b1, 1'b1, 37), 37, DppClean);
  packet(clean_opts(1'b1, 1'b1, 0), 0, DppClean);
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));

  check_section("directed");

  bind_cases();

  // random traffic with skp and corruption
  skp_percent = 25;
  random_deframer_traffic(400);
  check_section("random gen 2");

  // link reset in mid-dpp
  skp_percent = 10;
  void'(send_hdr(clean_opts(1'b1, 1'b1, 800)));
  put_set(LNH_K_SDP, -1);
  for (int i = 0; i < 200; i++) put_byte(8'(i));
  wait_line_empty();
  link_reset <= 1'b1;
  repeat (10) @(posedge clk);
  link_reset <= 1'b0;
  rx_waiting = 1'b0;
  begin
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b0;
    e.tag = 0;
    exp_stream.push_back(e);
  end
  exp_tag = 0;
  packet(clean_opts(1'b1, 1'b1, 100), 100, DppClean);
  send_lcmd(a, a, -1, -1);
  check_section("link reset");

  // packets cut off by the exit from U0
  put_set(LNH_K_SLC, -1);
  put_word16(tb_word5(b));
  pulse_u0_entry();
  send_lcmd(a, a, -1, -1);
  put_set(LNH_K_SHP, -1);
  for (int i = 0; i < 9; i++) put_byte(8'(i));
  pulse_u0_entry();
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
  void'(send_hdr(clean_opts(1'b1, 1'b1, 200)));
  put_set(LNH_K_SDP, -1);
  for (int i = 0; i < 50; i++) put_byte(8'(i));
  pulse_u0_entry();
  begin
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b0;
    e.tag = 0;
    exp_stream.push_back(e);
    expect_bad_ending();
  end
  void'(send_hdr(clean_opts(1'b1, 1'b0, 30)));
  pulse_u0_entry();
  expect_empty_bad();
  packet(clean_opts(1'b1, 1'b1, 70), 70, DppClean);
  send_lcmd(b, b, -1, -1);
  check_section("u0 entry");

  // gen 1
  link_reset <= 1'b1;
  repeat (4) @(posedge clk);
  speed <= LNH_GEN1;
  link_reset <= 1'b0;
  rx_waiting = 1'b0;
  exp_tag = 0;
  @(posedge clk);
  o = clean_opts(1'b1, 1'b1, 50);
  o.flip_bit = 9;
  packet(o, 50, DppClean);
  send_lrty();

  // gen 1 dphstart without a replica, the next set follows the header directly
  o = clean_opts(1'b1, 1'b1, 37);
  o.replica = 1'b0;
  packet(o, 37, DppClean);
  o = clean_opts(1'b1, 1'b1, 0);
  o.replica = 1'b0;
  packet(o, 0, DppClean);
  o = clean_opts(1'b0, 1'b1, 0);
  o.replica = 1'b0;
  void'(send_hdr(o));
  send_lcmd(a, a, -1, -1);
  void'(send_hdr(o));
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
  o = clean_opts(1'b1, 1'b1, 0);
  o.replica = 1'b0;
  o.deferred = 1'b1;
  void'(send_hdr(o));
  o = clean_opts(1'b1, 1'b1, 5);
  o.replica = 1'b0;
  packet(o, 5, DppClean);
  check_section("gen 1");

  bind_cases();

  random_deframer_traffic(200);
  check_section("random gen 1");
endtask

// loopback

task automatic run_loopback();
  int unsigned stalls = 0;
  int unsigned ldn_seen;
  logic [10:0] sent_lc[4][$];
  logic [10:0] rx_lc[4][$];
  logic [10:0] priority_lc[4];

  speed <= LNH_GEN2;
  skp_percent = 10;
  gap_percent = 5;
  for (int n = 0; n < 600; n++) begin
    int pick;
    pick = int'($urandom_range(99));
    if (pick < 30) begin
      int ch;
      logic [10:0] info;
      ch   = int'($urandom_range(3));
      info = random_info(ch);
      lc_queue[ch].push_back(info);
      sent_lc[ch].push_back(info);
    end else begin
      bit dph;
      bit stall;
      int len;
      dph   = (pick >= 50);
      len   = random_len();
      stall = dph && $urandom_range(39) == 0 && len > 4;
      if (stall) begin
        while (hdr_queue.size() != 0 || pool_data.size() != 0) @(posedge clk);
        stall_read = 1'b1;
        stalls++;
      end
      queue_packet(len, dph, dph && $urandom_range(1) == 1, stall);
      if (stall) begin
        while (hdr_queue.size() != 0 || pool_data.size() != 0) @(posedge clk);
      end
    end
    if ($urandom_range(49) == 0) ready_percent = 30 + $urandom_range(70);
    while (hdr_queue.size() > 4) @(posedge clk);
  end
  while (hdr_queue.size() != 0) @(posedge clk);
  for (int ch = 0; ch < 4; ch++) while (lc_queue[ch].size() != 0) @(posedge clk);

  // all four channels wait behind a long packet, then leave in priority order
  repeat (3000) @(posedge clk);
  ready_percent = 70;
  queue_packet(LNH_MAX_DPP, 1'b1, 1'b1, 1'b0);
  @(posedge hdr_start);
  while (!(rd_valid && rd_ready)) @(posedge clk);
  repeat (20) @(posedge clk);
  lc_eager = 1'b1;
  for (int ch = 3; ch >= 0; ch--) begin
    priority_lc[ch] = random_info(ch);
    lc_queue[ch].push_back(priority_lc[ch]);
    sent_lc[ch].push_back(priority_lc[ch]);
  end
  repeat (2000) @(posedge clk);

  // a link command offered at every offset around the expiry of the idle interval
  for (int offset = 3 * 50 - 20; offset <= 5 * 50 + 20; offset += 3) begin
    int unsigned seen;
    logic [10:0] info;
    seen = ldn_taken;
    while (ldn_taken == seen) @(posedge clk);
    repeat (offset) @(posedge clk);
    info = random_info(2);
    lc_queue[2].push_back(info);
    sent_lc[2].push_back(info);
  end
  repeat (2000) @(posedge clk);
  wait_line_empty();

  // a command held by the pcs across the expiry of the idle interval leaves with no LDN behind it
  for (int round = 0; round < 3; round++) begin
    int unsigned seen;
    logic [10:0] info;
    seen = ldn_taken;
    while (ldn_taken == seen) @(posedge clk);
    repeat (20 + 7 * round) @(posedge clk);
    ready_percent = 0;
    repeat (2) @(posedge clk);
    info = random_info(2);
    lc_queue[2].push_back(info);
    sent_lc[2].push_back(info);
    while (!tx_sym.valid) @(posedge clk);
    repeat (2 * (int'(idle_us) + 1) * 50) @(posedge clk);
    ready_percent = 70;
  end
  repeat (2000) @(posedge clk);
  wait_line_empty();

  // a header waits while the receiver checks one, then for at most the hold limit
  ready_percent = 100;
  for (int round = 0; round < 2; round++) begin
    int unsigned taken_at;
    int unsigned released_at;
    int unsigned start_at;
    rx_busy = 1'b1;
    queue_packet(8, 1'b0, 1'b0, 1'b0);
    while (!(tx_hdr_valid && tx_hdr_ready)) @(posedge clk);
    taken_at = cycle;
    released_at = 0;
    while (!(tx_sym.valid && start_set_offered())) begin
      @(posedge clk);
      if (round == 0 && cycle == taken_at + 20) begin
        rx_busy = 1'b0;
        released_at = cycle;
      end
    end
    start_at = cycle;
    rx_busy  = 1'b0;
    if (round == 0 && (released_at == 0 || start_at < released_at + 2)) begin
      fail($sformatf(
           "header offered %0d cycles after its intake, the receiver busy for the first 20",
           start_at - taken_at
           ));
    end
    if (round == 1 && (start_at < taken_at + HoldLimit || start_at > taken_at + HoldLimit + 8)) begin
      fail($sformatf(
           "header offered %0d cycles after its intake with the receiver always busy, hold limit %0d",
           start_at - taken_at,
           HoldLimit
           ));
    end
    wait_line_empty();
  end
  ready_percent = 70;

  // link commands per channel, idle commands apart
  ldn_seen = 0;
  foreach (got_lc[i]) begin
    if (got_lc[i] == LNH_LC_LDN) ldn_seen++;
    else rx_lc[got_lc[i][10:9]].push_back(got_lc[i]);
  end
  for (int ch = 0; ch < 4; ch++) begin
    if (rx_lc[ch] != sent_lc[ch]) begin
      fail($sformatf(
           "channel %0d: %0d link commands, sent %0d", ch, rx_lc[ch].size(), sent_lc[ch].size()));
    end
  end
  if (ldn_seen == 0) fail("no ldn after the idle interval");
  begin
    int first;
    first = -1;
    foreach (got_lc[i]) if (got_lc[i] == priority_lc[0]) first = i;
    if ($test$plusargs("trace")) begin
      foreach (priority_lc[ch]) $display("priority %0d %h", ch, priority_lc[ch]);
      for (int i = (first > 2 ? first - 2 : 0); i < got_lc.size(); i++)
      $display("lc %0d %h", i, got_lc[i]);
    end
    if (first < 0 || first + 3 >= got_lc.size()) begin
      fail("priority link commands missing");
    end else begin
      for (int ch = 0; ch < 4; ch++) begin
        if (got_lc[first+ch] != priority_lc[ch]) fail("link commands left out of priority order");
      end
    end
  end
  exp_lc = got_lc;
  if (hdr_ends_seen != exp_hdr.size())
    fail($sformatf("%0d header ends seen on the wire, %0d headers sent", hdr_ends_seen, exp_hdr.size()));
  if (pm_ends_seen != sent_lc[3].size())
    fail($sformatf("%0d pm command ends seen on the wire, %0d sent", pm_ends_seen, sent_lc[3].size()));
  if (edb_seen != stalls) fail($sformatf("%0d edb for %0d stalled reads", edb_seen, stalls));
  if (aborts_seen != stalls)
    fail($sformatf("%0d aborts for %0d stalled reads", aborts_seen, stalls));
  if (stalls == 0) fail("no stalled read drawn");
  if (withdrawn == 0 || withdrawn_reads == 0)
    fail($sformatf("%0d headers and %0d reads withdrawn by LRTY, expected some of each", withdrawn, withdrawn_reads));
  compare_all();
endtask

// dpp counts around headers that failed a check or were not accepted, at the present speed
task automatic bind_cases();
  int lengths[4] = '{0, 4, 1024, 64};
  tb_dpp_fault_e bad_faults[2] = '{DppFlip, DppAbort};
  tb_hdr_opts_t o;
  lnh_rx_hdr_t r;
  string gen;
  string what;
  bit start;
  gen = (speed == LNH_GEN1) ? "gen 1" : "gen 2";
  start = (speed == LNH_GEN2);

  // a dph whose type bit 2 or df is hit, its dpp right behind, then LRTY and the resend
  for (int field = 0; field < 2; field++) begin
    foreach (lengths[i]) begin
      tb_dpp_fault_e fault;
      fault = (i == 3) ? DppFlip : DppClean;
      o = clean_opts(1'b1, 1'b0, lengths[i]);
      o.flip_bit = (field == 0) ? 2 : 15 * 8 + 2;
      r = send_hdr(o);
      if (r.dph || (field == 0 && r.crc16_ok) || (field == 1 && r.crc5_ok))
        fail("hit dph not read as another header with a failed check");
      send_dpp(lengths[i], fault, -1, 1'b0, 1'b0);
      send_lrty();
      packet(clean_opts(1'b1, 1'b0, lengths[i]), lengths[i], DppClean);
      what = (field == 0) ? "type bit 2" : "df";
      what = $sformatf("%s, dph with %s hit, dpp of %0d bytes", gen, what, lengths[i]);
      if (fault == DppFlip) what = {what, " with a bad crc-32"};
      check_section(what, 1'b1);
    end
  end

  // an itp or lmp hit so that it reads as a dph with df clear, and another header next
  for (int kind = 0; kind < 2; kind++) begin
    o = clean_opts(1'b0, 1'b0, 0);
    o.type_field = (kind == 0) ? LNH_TYPE_ITP : LNH_TYPE_LMP;
    o.flip_bit = (kind == 0) ? 2 : 3;
    r = send_hdr(o);
    if (!r.dph || r.crc16_ok) fail("hit header not read as a dph with a failed check");
    expect_empty_bad();
    void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    send_lrty();
    o.flip_bit = -1;
    void'(send_hdr(o));
    what = (kind == 0) ? "itp" : "lmp";
    check_section($sformatf("%s, %s read as a dph", gen, what), 1'b1);
  end

  // a tp hit in dw2, then at once a good dph whose dpp is bad, then LRTY and the resend
  foreach (bad_faults[i]) begin
    o = clean_opts(1'b0, 1'b0, 0);
    o.flip_bit = 2 * 32 + 6;
    void'(send_hdr(o));
    packet(clean_opts(1'b1, start, 40), 40, bad_faults[i]);
    send_lrty();
    void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    packet(clean_opts(1'b1, start, 40), 40, DppClean);
    what = (bad_faults[i] == DppFlip) ? "a bad crc-32" : "dppabort";
    check_section($sformatf("%s, tp hit in dw2, then a dph whose dpp has %s", gen, what), 1'b1);
  end

  // controls that count
  packet(clean_opts(1'b1, start, 40), 40, DppFlip);
  check_section($sformatf("%s, bad dpp of an accepted header", gen));
  send_dpp(30, DppClean, -1, 1'b0, 1'b0);
  check_section($sformatf("%s, stray sdpstart outside the wait", gen));
  o = clean_opts(1'b0, 1'b0, 0);
  o.flip_bit = 2 * 32 + 6;
  void'(send_hdr(o));
  send_dpp(20, DppClean, -1, 1'b0, 1'b0);
  send_lrty();
  send_dpp(20, DppClean, -1, 1'b0, 1'b0);
  check_section($sformatf("%s, stray sdpstart in the wait and after LRTY", gen), 1'b1);

  // an LBAD for a sequence error rejects the header and starts the wait with its bind
  seq_error_next = 1'b1;
  packet(clean_opts(1'b1, 1'b0, 24), 24, DppFlip);
  wait_line_empty();
  rx_waiting = 1'b1;
  send_dpp(16, DppClean, -1, 1'b0, 1'b0);
  packet(clean_opts(1'b1, start, 24), 24, DppFlip);
  send_dpp(0, DppClean, -1, 1'b0, 1'b0);
  send_lrty();
  send_dpp(16, DppClean, -1, 1'b0, 1'b0);
  packet(clean_opts(1'b1, start, 24), 24, DppFlip);
  check_section($sformatf("%s, sequence error LBAD", gen), 1'b1);
endtask
