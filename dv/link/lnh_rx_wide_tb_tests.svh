function automatic int random_len();
  int pick;
  pick = int'($urandom_range(9));
  if (pick < 3) return int'($urandom_range(16));
  if (pick < 7) return int'($urandom_range(256));
  if (pick < 9) return int'($urandom_range(LNH_MAX_DPP));
  return LNH_MAX_DPP - int'($urandom_range(3));
endfunction

function automatic logic [10:0] random_info();
  return 11'(($urandom));
endfunction

// data symbols that look like a header start, only a length-based skip gets past them
function automatic void send_decoy_dpp(int len, int at = 8);
  byte unsigned data[$];
  logic [31:0] crc;
  for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
  crc = tb_crc32(data);
  put_set(LNH_K_SDP, -1);
  for (int i = 0; i < len; i++) begin
    if (i >= at && i < at + 4) put_byte(data[i], (i == at + 3) ? LNH_K_EPF : LNH_K_SHP);
    else put_byte(data[i]);
  end
  for (int i = 0; i < 4; i++) put_byte(crc[8*i+:8]);
  put_set(LNH_K_END, -1);
endfunction

// start set with only the lanes in keep of the expected kinds, then 16 data bytes
function automatic void send_weak_start(lnh_kind_e lead, logic [3:0] keep);
  for (int i = 0; i < 4; i++) begin
    if (keep[i]) put_byte(8'h00, (i == 3) ? LNH_K_EPF : lead);
    else put_byte(8'(($urandom)));
  end
  for (int i = 0; i < 16; i++) put_byte(8'(($urandom)));
endfunction

// the partner answers a failed header with LRTY after most packets, so a wait may span a few packets
function automatic void partner_retry();
  if (rx_waiting && $urandom_range(3) != 0) send_lrty();
endfunction

task automatic random_traffic(int count);
  for (int n = 0; n < count; n++) begin
    int pick;
    tb_hdr_opts_t o;
    pick = int'($urandom_range(99));
    if (pick < 25) begin
      int mode;
      logic [10:0] info;
      mode = int'($urandom_range(9));
      info = random_info();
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
      int draw;
      dph = (pick >= 45);
      len = random_len();
      draw = int'($urandom_range(1));
      o = clean_opts(dph, dph && speed == LNH_GEN2 && draw == 1, len);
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
        int set_fault;
        pick_fault = int'($urandom_range(19));
        fault = DppClean;
        if (pick_fault == 0 && len > 0) fault = DppFlip;
        if (pick_fault == 1 && len > 0) fault = DppKind;
        if (pick_fault == 2) fault = DppAbort;
        draw = int'($urandom_range(4));
        set_fault = (draw == 0) ? int'($urandom_range(3)) : -1;
        packet(o, len, fault, set_fault);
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

task automatic pulse_link_reset();
  link_reset <= 1'b1;
  repeat (4) @(posedge clk);
  link_reset <= 1'b0;
  rx_waiting = 1'b0;
  exp_tag = 0;
  @(posedge clk);
endtask

// the records of headers sent back to back must leave two and three cycles apart in turn
task automatic check_alternation(string section, int unsigned first, int unsigned count);
  for (int i = int'(first) + 1; i < int'(first + count) && i < got_hdr_at.size(); i++) begin
    int unsigned gap;
    int unsigned gap_before;
    gap = got_hdr_at[i] - got_hdr_at[i-1];
    if (gap != 2 && gap != 3) fail($sformatf("%s: records %0d cycles apart", section, gap));
    if (i > int'(first) + 1) begin
      gap_before = got_hdr_at[i-1] - got_hdr_at[i-2];
      if (gap + gap_before != 5)
        fail($sformatf("%s: records %0d and %0d cycles apart", section, gap_before, gap));
    end
  end
  if (got_hdr_at.size() < first + count)
    fail($sformatf("%s: back-to-back records missing", section));
endtask

task automatic run_directed();
  int skp_runs[] = '{1, 2, 3, 5, 7, 8, 9, 15, 16, 17, 24};
  tb_hdr_opts_t o;
  logic [10:0] a;
  logic [10:0] b;

  full_rate = 1'b1;
  speed <= LNH_GEN2;
  a = LNH_LC_LGOOD | 11'd5;
  b = LNH_LC_LCRD | 11'd2;

  // every start lane for headers, link commands and dpp start sets, with the dpp end in every lane too
  for (int lane = 0; lane < LANES; lane++) begin
    for (int gap = 0; gap < LANES; gap++) begin
      lnh_rx_hdr_t r;
      int len;
      wait_line_empty();
      put_skp(lane);
      len = 8 + (lane + gap) % LANES;
      r   = send_hdr(clean_opts(1'b1, (gap % 2) == 1, len));
      put_skp(gap);
      send_dpp(len, DppClean, -1, 1'b1, 1'b0);
    end
    wait_line_empty();
    put_skp(lane);
    void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    wait_line_empty();
    put_skp(lane);
    send_lcmd(a, a, -1, -1);
    send_lcmd(b, b, -1, -1);
    wait_line_empty();
    put_skp(lane);
    send_lcmd(a, b, 3, -1);
    for (int corrupt = 0; corrupt < 4; corrupt++) begin
      wait_line_empty();
      put_skp(lane);
      o = clean_opts(1'b0, 1'b0, 0);
      o.corrupt_set = corrupt;
      void'(send_hdr(o));
      wait_line_empty();
      put_skp(lane);
      send_lcmd(b, b, -1, -1, -1, corrupt);
    end
  end
  check_section("start lanes");

  // skp runs inside headers, replicas, link commands and dpps, and whole words of skp
  foreach (skp_runs[i]) begin
    int run;
    run = skp_runs[i];
    for (int at = 0; at < 24; at += 3) begin
      arm_skp(at, run);
      packet(clean_opts(1'b1, 1'b1, 20 + at), 20 + at, DppClean);
      arm_skp(at % 8, run);
      send_lcmd(a, a, -1, -1);
      arm_skp(at, run);
      packet(clean_opts(1'b1, 1'b0, 5 + at), 5 + at, DppClean);
      arm_skp(4 + at % 16, run);
      void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
      arm_skp(28 + 2 * at, run);
      packet(clean_opts(1'b1, 1'b1, 40), 40, DppClean);
    end
  end
  put_skp(LANES * 3);
  send_lcmd(a, a, -1, -1);
  put_skp(LANES * 2 + 3);
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
  check_section("skp runs");

  // back to back at the full word rate
  begin
    int unsigned first;
    first = 0;
    for (int n = 0; n < 16; n++) void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    wait_line_empty();
    check_alternation("back-to-back headers", first, 16);
    first = got_hdr.size();
    put_skp(3);
    for (int n = 0; n < 16; n++) begin
      o = clean_opts(1'b0, 1'b0, 0);
      if (n % 5 == 2) o.flip_bit = n * 7;
      void'(send_hdr(o));
    end
    send_lrty();
    wait_line_empty();
    check_alternation("back-to-back headers from lane 3", first, 16);
    first = got_lc.size();
    for (int n = 0; n < 16; n++) send_lcmd(random_info(), 11'h0, -1, 0);
    wait_line_empty();
    for (int i = int'(first) + 1; i < got_lc_at.size(); i++) begin
      if (got_lc_at[i] != got_lc_at[i-1] + 1) fail("back-to-back link commands not one a cycle");
    end
    for (int n = 0; n < 12; n++) begin
      packet(clean_opts(1'b1, (n % 2) == 0, n % 3), n % 3, DppClean);
      send_lcmd(random_info(), 11'h0, -1, 0);
    end
  end
  check_section("back to back");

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
  for (int lane = 0; lane < LANES; lane++) begin
    put_skp(lane);
    o = clean_opts(1'b1, 1'b1, 300);
    o.flip_bit = 6 * 8 + 2;
    void'(send_hdr(o));
    send_decoy_dpp(300);
    expect_empty_skipped();
    void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
    send_lcmd(a, a, -1, -1);
    send_lrty();
  end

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
  for (int bit_index = 0; bit_index < 32; bit_index += 5) begin
    o = clean_opts(1'b1, 1'b1, 17 + bit_index);
    o.replica_flip = bit_index % 16;
    o.replica_differ = bit_index >= 16;
    packet(o, 17 + bit_index, DppClean);
  end

  // a record and the sdp right behind its replica in every lane, with the header good and bad
  for (int lane = 0; lane < LANES; lane++) begin
    for (int hit = 0; hit < 3; hit++) begin
      wait_line_empty();
      put_skp(lane);
      o = clean_opts(1'b1, 1'b1, 6 + lane);
      if (hit == 1) o.flip_bit = 20;
      if (hit == 2) o.k_byte = 9;
      packet(o, 6 + lane, DppClean);
      o = clean_opts(1'b1, 1'b1, 2);
      if (hit != 0) o.flip_bit = 120;
      packet(o, 2, DppClean);
      if (hit != 0) begin
        o = clean_opts(1'b1, 1'b1, 12);
        o.flip_bit = 100;
        void'(send_hdr(o));
        send_decoy_dpp(12, hit - 1);
        expect_empty_skipped();
      end
      send_lcmd(a, a, -1, -1);
      send_lrty();
    end
  end

  // replica of zero and of the largest length, bad header, skip right up to the next set
  o = clean_opts(1'b1, 1'b1, 0);
  o.flip_bit = 100;
  packet(o, 0, DppClean);
  o = clean_opts(1'b1, 1'b1, 1024);
  o.k_byte = 3;
  packet(o, 1024, DppClean);
  send_lcmd(a, a, -1, -1);
  send_lrty();
  check_section("replica");

  // dpp endings, the crc checked by the testbench's own bit-serial model
  for (int len = 0; len < 2 * LANES; len++) begin
    packet(clean_opts(1'b1, len % 2 == 0, len), len, DppClean);
    if (len > 0) packet(clean_opts(1'b1, 1'b1, len), len, DppFlip);
    if (len > 0) packet(clean_opts(1'b1, 1'b0, len), len, DppKind);
    packet(clean_opts(1'b1, 1'b1, len), len, DppAbort);
  end
  packet(clean_opts(1'b1, 1'b1, 1030), 1030, DppClean);
  packet(clean_opts(1'b1, 1'b1, 1025), 1025, DppClean);
  packet(clean_opts(1'b1, 1'b1, 1024), 1024, DppClean);
  packet(clean_opts(1'b1, 1'b0, 1023), 1023, DppClean);

  // framing sets with one symbol hit
  for (int lane = 0; lane < 4; lane++) begin
    o = clean_opts(1'b1, 1'b1, 21 + lane);
    o.corrupt_set = lane;
    packet(o, 21 + lane, DppClean, lane);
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

  // sdp without a dph, dph without an sdp, and two such sets in one word
  for (int lane = 0; lane < LANES; lane++) begin
    put_skp(lane);
    send_dpp(lane, DppClean, -1, 1'b0, 1'b0);
    put_set(LNH_K_SDP, -1);
    expect_drop();
    put_set(LNH_K_SDP, -1);
    expect_drop();
    put_set(LNH_K_END, -1);
    void'(send_hdr(clean_opts(1'b1, 1'b0, 9)));
    put_set(LNH_K_END, -1);
    expect_empty_bad();
    put_set(LNH_K_SDP, -1);
    expect_drop();
    put_set(LNH_K_END, -1);
    packet(clean_opts(1'b1, 1'b1, 3 + lane), 3 + lane, DppFlip);
    put_set(LNH_K_SDP, -1);
    expect_drop();
    put_set(LNH_K_EDB, -1);
  end
  send_lcmd(b, b, -1, -1);
  void'(send_hdr(clean_opts(1'b1, 1'b1, 9)));
  expect_empty_bad();
  void'(send_hdr(clean_opts(1'b0, 1'b0, 0)));
  check_section("dpp endings");

  // link reset in mid-dpp
  void'(send_hdr(clean_opts(1'b1, 1'b1, 800)));
  put_set(LNH_K_SDP, -1);
  for (int i = 0; i < 200; i++) put_byte(8'(i));
  wait_line_empty();
  begin
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b0;
    exp_stream.push_back(e);
  end
  pulse_link_reset();
  packet(clean_opts(1'b1, 1'b1, 100), 100, DppClean);
  send_lcmd(a, a, -1, -1);
  check_section("link reset");

  bind_cases();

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
  pulse_link_reset();
  speed <= LNH_GEN1;
  @(posedge clk);
  o = clean_opts(1'b1, 1'b1, 50);
  o.flip_bit = 9;
  packet(o, 50, DppClean);
  send_lrty();
  for (int lane = 0; lane < LANES; lane++) begin
    put_skp(lane);
    o = clean_opts(1'b1, 1'b1, 37 + lane);
    o.replica = 1'b0;
    packet(o, 37 + lane, DppClean);
  end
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
  check_section("gen 1");

  bind_cases();
endtask

// random traffic in three line modes on both speeds
task automatic run_random();
  for (int phase = 0; phase < 6; phase++) begin
    string section;
    speed <= (phase == 5) ? LNH_GEN1 : LNH_GEN2;
    @(posedge clk);
    full_rate = (phase % 3) != 2;
    skp_insert_percent = (phase % 3 == 1) ? 5 : 0;
    skp_percent = 20;
    gap_percent = 10;
    random_traffic(150);
    section = $sformatf("random phase %0d", phase);
    check_section(section);
    pulse_link_reset();
  end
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
  int lane;
  gen = (speed == LNH_GEN1) ? "gen 1" : "gen 2";
  start = (speed == LNH_GEN2);
  lane = 0;

  // a dph whose type bit 2 or df is hit, its dpp right behind, then LRTY and the resend
  for (int field = 0; field < 2; field++) begin
    foreach (lengths[i]) begin
      tb_dpp_fault_e fault;
      fault = (i == 3) ? DppFlip : DppClean;
      put_skp(lane % LANES);
      lane++;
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
    put_skp(lane % LANES);
    lane++;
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
    put_skp(lane % LANES);
    lane++;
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

  // stray sets next to the LRTY in every lane, the one before it in the wait and the one after it not
  for (int offset = 0; offset < LANES; offset++) begin
    o = clean_opts(1'b0, 1'b0, 0);
    o.flip_bit = 2 * 32 + 6;
    void'(send_hdr(o));
    wait_line_empty();
    put_skp(offset);
    send_dpp(0, DppClean, -1, 1'b0, 1'b0);
    send_lrty();
    send_dpp(0, DppClean, -1, 1'b0, 1'b0);
  end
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
