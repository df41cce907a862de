module lnh_link_tb;
  import lnh_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;

  typedef struct packed {
    lnh_kind_e  kind;
    logic [7:0] data;
  } tb_sym_t;

  typedef struct {
    byte unsigned data[$];
    bit           bad;
    bit           check_data;
    int unsigned  tag;
  } tb_stream_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b0;
  logic u0_entry = 1'b0;
  lnh_speed_e speed = LNH_GEN2;
  lnh_link_state_e link_state = LNH_LS_U0;
  logic tick = 1'b0;
  string test_name;
  bit loopback;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  string first_error;
  string section = "";

  always #1 clk = !clk;

  task automatic fail(string msg);
    if (errors == 0) first_error = (section == "") ? msg : {section, ": ", msg};
    errors++;
  endtask

  // independent crc models

  function automatic logic [15:0] tb_crc16(byte unsigned bytes[12]);
    logic [15:0] r = 16'hffff;
    logic [15:0] f;
    foreach (bytes[i]) begin
      for (int b = 0; b < 8; b++) begin
        logic fb;
        fb = r[15] ^ bytes[i][b];
        r  = {r[14:0], 1'b0};
        if (fb) r = r ^ 16'h100b;
      end
    end
    for (int i = 0; i < 16; i++) f[i] = !r[15-i];
    return f;
  endfunction

  function automatic logic [4:0] tb_crc5(logic [10:0] bits);
    logic [4:0] r = 5'h1f;
    logic [4:0] f;
    for (int b = 0; b < 11; b++) begin
      logic fb;
      fb = r[4] ^ bits[b];
      r  = {r[3:0], 1'b0};
      if (fb) r = r ^ 5'b00101;
    end
    for (int i = 0; i < 5; i++) f[i] = !r[4-i];
    return f;
  endfunction

  function automatic logic [31:0] tb_crc32(byte unsigned bytes[$]);
    logic [31:0] r = 32'hffffffff;
    logic [31:0] f;
    foreach (bytes[i]) begin
      for (int b = 0; b < 8; b++) begin
        logic fb;
        fb = r[31] ^ bytes[i][b];
        r  = {r[30:0], 1'b0};
        if (fb) r = r ^ 32'h04c11db7;
      end
    end
    for (int i = 0; i < 32; i++) f[i] = !r[31-i];
    return f;
  endfunction

  function automatic logic [15:0] tb_word5(logic [10:0] info);
    return {tb_crc5(info), info};
  endfunction

  // line model: symbols queued here reach the deframer with random skp and gaps

  tb_sym_t line_q[$];
  int unsigned skp_percent = 10;
  int unsigned gap_percent = 10;
  lnh_rx_sym_t rx_sym;

  always @(posedge clk) begin
    lnh_rx_sym_t word;
    bit any;
    word = '0;
    any  = 1'b0;
    if (rst_n && $urandom_range(99) >= gap_percent) begin
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        word.word.kind[lane] = LNH_K_SKP;
        word.word.data[lane] = 8'(($urandom));
        if (line_q.size() != 0 && $urandom_range(99) >= skp_percent) begin
          tb_sym_t s;
          s = line_q.pop_front();
          word.word.kind[lane] = s.kind;
          word.word.data[lane] = s.data;
          any = 1'b1;
        end
      end
      word.valid = any || ($urandom_range(3) == 0);
    end
    rx_sym <= word;
  end

  // deframer

  lnh_rx_hdr_t hdr;
  logic hdr_valid;
  lnh_lc_info_t lc;
  logic lc_valid;
  lnh_dpp_beat_t dpp;
  logic dpp_valid;
  logic lcmd_drop;
  logic dpp_bad;
  logic hdr_busy;

  // binds of lnh_rx_ack
  `include "lnh_link_tb_bind.svh"

  lnh_rx_deframer u_deframer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_reset_i(link_reset),
      .u0_entry_i  (u0_entry),
      .speed_i     (speed),
      .sym_i       (rx_sym),
      .bind_valid_i (bind_pipe[BindLag-1].valid),
      .bind_tag_i   (bind_pipe[BindLag-1].tag),
      .bind_accept_i(bind_pipe[BindLag-1].accept),
      .ignore_set_i (ignore_set),
      .hdr_o       (hdr),
      .hdr_valid_o (hdr_valid),
      .lc_o        (lc),
      .lc_valid_o  (lc_valid),
      .dpp_o       (dpp),
      .dpp_valid_o (dpp_valid),
      .lcmd_drop_o (lcmd_drop),
      .dpp_bad_o   (dpp_bad),
      .hdr_busy_o  (hdr_busy)
  );

  // the header flag must rise the cycle after a start symbol arrives and stay up to the record
  logic lead_seen_q = 1'b0;
  int unsigned busy_misses = 0;

  always @(posedge clk) begin
    bit lead;
    lead = 1'b0;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      if (rx_sym.valid && rx_sym.word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) lead = 1'b1;
    end
    if (rst_n && !link_reset && !u0_entry && ((lead_seen_q && !hdr_busy) || (hdr_valid && !hdr_busy))) begin
      busy_misses++;
      if (busy_misses == 1)
        fail($sformatf("cycle %0d: header flag low with a header on its way in", cycle));
    end
    lead_seen_q <= lead && !link_reset && !u0_entry;
  end

  // expectations and observations

  lnh_rx_hdr_t exp_hdr[$];
  lnh_lc_info_t exp_lc[$];
  tb_stream_t exp_stream[$];
  int unsigned exp_lcmd_drop = 0;
  int unsigned exp_dpp_bad = 0;
  int unsigned old_dpp_bad = 0;
  int unsigned exp_tag = 0;

  // receiver model: waiting for LRTY after a header that failed a check, and the verdict on the last header
  bit rx_waiting = 1'b0;
  bit hdr_accepted = 1'b0;
  bit seq_error_next = 1'b0;

  // the count before the bind rule (old_dpp_bad) is kept to show which cases tell the two rules apart
  function automatic void expect_bad_ending();
    old_dpp_bad++;
    if (hdr_accepted) exp_dpp_bad++;
  endfunction

  function automatic void expect_drop();
    old_dpp_bad++;
    if (!rx_waiting) exp_dpp_bad++;
  endfunction

  function automatic void note_header(bit checks_ok);
    tb_verdict_t v;
    hdr_accepted = checks_ok && !rx_waiting && !seq_error_next;
    v = '{accept: hdr_accepted, ignore: seq_error_next};
    verdict_q.push_back(v);
    seq_error_next = 1'b0;
    if (!checks_ok) rx_waiting = 1'b1;
  endfunction

  lnh_rx_hdr_t got_hdr[$];
  lnh_lc_info_t got_lc[$];
  tb_stream_t got_stream[$];
  int unsigned got_lcmd_drop = 0;
  int unsigned got_dpp_bad = 0;
  int unsigned dph_records = 0;
  int unsigned streams_started = 0;
  int unsigned dph_tags[$];
  tb_stream_t open_stream;
  bit stream_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hdr_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "%0d hdr tag %0d dph %0d crc %0d%0d k %0d rep %0d/%0d",
              cycle,
              hdr.tag,
              hdr.dph,
              hdr.crc16_ok,
              hdr.crc5_ok,
              hdr.k_err,
              hdr.replica_ok,
              hdr.replica_len
          );
        got_hdr.push_back(hdr);
        if (hdr.dph) begin
          dph_records++;
          dph_tags.push_back(int'(hdr.tag));
        end
      end
      if (lc_valid) got_lc.push_back(lc);
      if (lcmd_drop) got_lcmd_drop++;
      if (dpp_bad) got_dpp_bad++;
      if (dpp_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "%0d beat f%0d l%0d b%0d n%0d tag %0d",
              cycle,
              dpp.first,
              dpp.last,
              dpp.bad,
              dpp.count,
              dpp.tag
          );
        if (dpp.first) begin
          if (stream_open) fail("stream began before the previous one ended");
          if (streams_started >= dph_records) fail("stream without a dph record before it");
          else if (int'(dpp.tag) != dph_tags[streams_started])
            fail("stream tag differs from record");
          streams_started++;
          open_stream.data.delete();
          open_stream.tag = int'(dpp.tag);
          stream_open = 1'b1;
        end else if (!stream_open) begin
          fail("beat outside a stream");
        end
        if (dpp.count > 4 || (!dpp.last && dpp.count != 4)) fail("beat count out of range");
        for (int i = 0; i < int'(dpp.count) && i < 4; i++) open_stream.data.push_back(dpp.data[i]);
        if (dpp.last) begin
          open_stream.bad = dpp.bad;
          got_stream.push_back(open_stream);
          stream_open = 1'b0;
        end
      end
    end
  end

  // encoder

  function automatic void put_set(lnh_kind_e lead, int corrupt_lane);
    for (int i = 0; i < 4; i++) begin
      tb_sym_t s;
      s.kind = (i == 3) ? LNH_K_EPF : lead;
      s.data = 8'h00;
      if (i == corrupt_lane) begin
        s.kind = LNH_K_DATA;
        s.data = 8'(($urandom));
      end
      line_q.push_back(s);
    end
  endfunction

  function automatic void put_byte(byte unsigned value, lnh_kind_e kind = LNH_K_DATA);
    tb_sym_t s;
    s.kind = kind;
    s.data = value;
    line_q.push_back(s);
  endfunction

  function automatic void put_word16(logic [15:0] word);
    put_byte(word[7:0]);
    put_byte(word[15:8]);
  endfunction

  // functional coverage
  covergroup lnh_link_tb_copies_cg with function sample (int copies);
    cp_copies: coverpoint copies {bins agree = {0}; bins one_good = {1}; bins disagree = {2}; bins neither = {3};}
  endgroup

  // gen 2 dph: 1 length field hit under an intact replica, 2 replica hit
  covergroup lnh_link_tb_replica_cg with function sample (int outcome);
    cp_replica: coverpoint outcome {bins length_hit_replica_intact = {1}; bins replica_hit = {2};}
  endgroup

  lnh_link_tb_copies_cg copies_cg = new();
  lnh_link_tb_replica_cg replica_cg = new();

  // link command, flip = bit to invert in copy a (0..15) and copy b (16..31), -1 for none
  function automatic void send_lcmd(logic [10:0] info_a, logic [10:0] info_b, int flip_a,
                                    int flip_b, int k_lane = -1);
    logic [15:0] a;
    logic [15:0] b;
    bit ok_a;
    bit ok_b;
    a = tb_word5(info_a);
    b = tb_word5(info_b);
    if (flip_a >= 0) a[flip_a] = !a[flip_a];
    if (flip_b >= 0) b[flip_b] = !b[flip_b];
    put_set(LNH_K_SLC, $urandom_range(9) == 0 ? int'($urandom_range(3)) : -1);
    for (int i = 0; i < 4; i++) begin
      logic [15:0] w;
      w = (i < 2) ? a : b;
      put_byte(w[8*(i%2)+:8], (i == k_lane) ? LNH_K_EDB : LNH_K_DATA);
    end
    ok_a = (a[15:11] == tb_crc5(a[10:0])) && !(k_lane inside {0, 1});
    ok_b = (b[15:11] == tb_crc5(b[10:0])) && !(k_lane inside {2, 3});
    copies_cg.sample((ok_a && ok_b) ? (a == b ? 0 : 2) : (ok_a || ok_b) ? 1 : 3);
    if (ok_a && ok_b && a == b) exp_lc.push_back(a[10:0]);
    else if (ok_a && !ok_b) exp_lc.push_back(a[10:0]);
    else if (!ok_a && ok_b) exp_lc.push_back(b[10:0]);
    else exp_lcmd_drop++;
    if ((ok_a || ok_b) && exp_lc[$] == LNH_LC_LRTY) rx_waiting = 1'b0;
  endfunction

  function automatic void send_lrty();
    send_lcmd(LNH_LC_LRTY, LNH_LC_LRTY, -1, -1);
  endfunction

  typedef struct {
    bit dph_start;
    bit is_dph;
    lnh_type_e type_field;
    int len_field;
    int corrupt_set;
    int flip_bit;
    int k_byte;
    int replica_flip;
    bit replica_differ;
    bit deferred;
    bit replica;
  } tb_hdr_opts_t;

  function automatic tb_hdr_opts_t clean_opts(bit is_dph, bit dph_start, int len);
    tb_hdr_opts_t o;
    o.dph_start = dph_start;
    o.is_dph = is_dph;
    o.type_field = is_dph ? LNH_TYPE_DPH : LNH_TYPE_TP;
    o.len_field = len;
    o.corrupt_set = -1;
    o.flip_bit = -1;
    o.k_byte = -1;
    o.replica_flip = -1;
    o.replica_differ = 1'b0;
    o.deferred = 1'b0;
    o.replica = dph_start;
    return o;
  endfunction

  // header packet, returns the expected record
  function automatic lnh_rx_hdr_t send_hdr(tb_hdr_opts_t o);
    byte unsigned bytes[16];
    byte unsigned body[12];
    logic [15:0] crc;
    logic [10:0] lcw;
    logic [15:0] rep_a;
    logic [15:0] rep_b;
    lnh_rx_hdr_t r;
    for (int i = 0; i < 12; i++) body[i] = 8'(($urandom));
    body[0][4:0] = o.type_field;
    if (o.is_dph) begin
      body[6] = 8'(o.len_field);
      body[7] = 8'(o.len_field >> 8);
    end
    crc = tb_crc16(body);
    lcw = 11'(($urandom));
    lcw[10] = o.deferred;
    for (int i = 0; i < 12; i++) bytes[i] = body[i];
    bytes[12] = crc[7:0];
    bytes[13] = crc[15:8];
    bytes[14] = lcw[7:0];
    bytes[15] = {tb_crc5(lcw), lcw[10:8]};
    if (o.flip_bit >= 0) bytes[o.flip_bit/8][o.flip_bit%8] = !bytes[o.flip_bit/8][o.flip_bit%8];

    put_set(o.dph_start ? LNH_K_DPHP : LNH_K_SHP, o.corrupt_set);
    for (int i = 0; i < 16; i++) put_byte(bytes[i], (i == o.k_byte) ? LNH_K_END : LNH_K_DATA);

    // a gen 1 receiver takes dphstart as hpstart, so replica bytes sent after it are stray data
    for (int i = 0; i < 16; i++) r.hdr[i/4][8*(i%4)+:8] = bytes[i];
    r.dph_start = o.dph_start && speed == LNH_GEN2;
    r.dph = r.dph_start || (bytes[0][4:0] == LNH_TYPE_DPH && bytes[15][2] == 1'b0);
    r.k_err = (o.k_byte >= 0);
    r.crc16_ok = ({bytes[13], bytes[12]} == tb_crc16(bytes[0:11]));
    r.crc5_ok = (bytes[15][7:3] == tb_crc5({bytes[15][2:0], bytes[14]}));
    r.replica_ok = 1'b0;
    r.replica_len = '0;
    r.tag = LNH_TAG_W'(exp_tag);
    exp_tag++;
    note_header(r.crc16_ok && r.crc5_ok && !r.k_err);
    if (o.dph_start && o.replica) begin
      rep_a = tb_word5(11'(o.len_field));
      rep_b = rep_a;
      if (o.replica_flip >= 0) rep_a[o.replica_flip] = !rep_a[o.replica_flip];
      if (o.replica_differ) rep_b = tb_word5(11'(o.len_field + 1));
      put_word16(rep_a);
      put_word16(rep_b);
      if (r.dph_start) begin
        r.replica_len = rep_a[10:0];
        r.replica_ok  = rep_a == rep_b && rep_a[15:11] == tb_crc5(rep_a[10:0]);
        if (!r.replica_ok) replica_cg.sample(2);
        else if (o.is_dph && o.flip_bit >= 48 && o.flip_bit <= 58) replica_cg.sample(1);
      end
    end
    if ($test$plusargs("trace")) begin
      $display(
          "tx hdr %0d dph %0d start %0d len %0d set %0d flip %0d k %0d repflip %0d differ %0d def %0d",
          exp_hdr.size(), r.dph, o.dph_start, o.len_field, o.corrupt_set, o.flip_bit, o.k_byte,
          o.replica_flip, o.replica_differ, o.deferred);
    end
    exp_hdr.push_back(r);
    return r;
  endfunction

  typedef enum {
    DppClean,
    DppFlip,
    DppKind,
    DppAbort
  } tb_dpp_fault_e;

  // data packet payload after a dph, bad = what the deframer must report
  function automatic void send_dpp(int len, tb_dpp_fault_e fault, int corrupt_set,
                                   bit expect_stream, bit skip_expected);
    byte unsigned data[$];
    logic [31:0] crc;
    tb_stream_t e;
    int hit;
    for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
    crc = tb_crc32(data);
    hit = (len > 0) ? int'($urandom_range(len - 1)) : 0;
    if ($test$plusargs("trace")) begin
      $display("tx dpp len %0d fault %s set %0d stream %0d skip %0d hit %0d", len, fault.name(),
               corrupt_set, expect_stream, skip_expected, hit);
    end
    put_set(LNH_K_SDP, corrupt_set);
    for (int i = 0; i < len; i++) begin
      byte unsigned v;
      v = data[i];
      if (fault == DppFlip && i == hit) v = v ^ 8'h10;
      put_byte(v, (fault == DppKind && i == hit) ? LNH_K_SLC : LNH_K_DATA);
      if (fault == DppFlip && i == hit) data[i] = v;
    end
    for (int i = 0; i < 4; i++) put_byte(crc[8*i+:8]);
    put_set((fault == DppAbort) ? LNH_K_EDB : LNH_K_END, corrupt_set >= 0 ? 3 - corrupt_set : -1);
    if (!expect_stream) begin
      expect_drop();
      return;
    end
    if (skip_expected) e.data.delete();
    else e.data = data;
    e.bad = skip_expected || (fault != DppClean);
    e.check_data = (fault != DppKind);
    e.tag = 0;
    // the dpp of a header that failed is skipped and not counted
    if (e.bad && !skip_expected) expect_bad_ending();
    exp_stream.push_back(e);
  endfunction

  function automatic void expect_empty_bad();
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b1;
    e.tag = 0;
    exp_stream.push_back(e);
    expect_bad_ending();
  endfunction

  // the skip after a header that failed with a valid replica gives an empty bad stream and no count
  function automatic void expect_empty_skipped();
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b1;
    e.tag = 0;
    exp_stream.push_back(e);
  endfunction

  task automatic wait_line_empty();
    while (line_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // framer and a lane packer for the loopback

  lnh_lc_info_t lc_in[4];
  logic [3:0] lc_in_valid;
  logic [3:0] lc_in_ready;
  lnh_tx_hdr_t tx_hdr;
  logic tx_hdr_valid;
  logic tx_hdr_ready;
  lnh_rd_beat_t rd_beat;
  logic rd_valid;
  logic rd_ready;
  lnh_rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready;
  logic rd_abort;
  logic sym_ready;
  lnh_tx_sym_t tx_sym;
  logic hdr_start;
  logic hdr_sent;
  lnh_lc_info_t pm_sent_lc;
  logic pm_sent;
  logic tx_edb;
  logic [15:0] idle_us = 16'd3;
  logic rx_busy = 1'b0;

  localparam int unsigned HoldLimit = 48;

  function automatic bit start_set_offered();
    for (int lane = 0; lane < int'(tx_sym.count); lane++) begin
      if (tx_sym.word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) return 1'b1;
    end
    return 1'b0;
  endfunction

  lnh_tx_framer #(
      .UPSTREAM_FACING(1'b0)
  ) u_framer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_reset_i  (link_reset),
      .u0_entry_i    (1'b0),
      .tick_i        (tick),
      .link_state_i  (link_state),
      .ack_lc_i      (lc_in[0]),
      .ack_valid_i   (lc_in_valid[0]),
      .ack_ready_o   (lc_in_ready[0]),
      .rty_lc_i      (lc_in[1]),
      .rty_valid_i   (lc_in_valid[1]),
      .rty_ready_o   (lc_in_ready[1]),
      .crd_lc_i      (lc_in[2]),
      .crd_valid_i   (lc_in_valid[2]),
      .crd_ready_o   (lc_in_ready[2]),
      .pm_lc_i       (lc_in[3]),
      .pm_valid_i    (lc_in_valid[3]),
      .pm_ready_o    (lc_in_ready[3]),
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
      .idle_us_i     (idle_us),
      .rx_busy_i     (rx_busy),
      .sym_o         (tx_sym),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .tx_edb_o      (tx_edb)
  );

  int unsigned ready_percent = 70;

  // the framer must report a header or pm channel command in the cycle in which the word holding its last
  // symbol is taken, found here by parsing what was taken
  typedef enum {
    WireHunt,
    WireSet,
    WireHdr,
    WireCmd,
    WireDpp
  } wire_state_e;

  wire_state_e wire_state = WireHunt;
  lnh_kind_e wire_set_kind;
  int wire_count = 0;
  logic [31:0] wire_cmd;
  int unsigned hdr_ends_seen = 0;
  int unsigned pm_ends_seen = 0;

  // LDN must start a word of its own after idle_us ticks with nothing taken
  int unsigned ticks_seen = 0;
  int unsigned last_word_ticks = 0;
  int unsigned set_gap;
  int set_lane;
  int unsigned ldn_taken = 0;

  always @(posedge clk) begin
    bit hdr_end;
    bit pm_end;
    logic [10:0] pm_info;
    hdr_end = 1'b0;
    pm_end  = 1'b0;
    pm_info = '0;
    if (!rst_n || link_reset) begin
      wire_state = WireHunt;
    end else if (tx_sym.valid && sym_ready) begin
      int unsigned word_gap;
      word_gap = ticks_seen - last_word_ticks;
      last_word_ticks = ticks_seen;
      for (int lane = 0; lane < int'(tx_sym.count); lane++) begin
        lnh_kind_e k;
        k = tx_sym.word.kind[lane];
        unique case (wire_state)
          WireHunt, WireDpp: begin
            if (k != LNH_K_DATA) begin
              wire_set_kind = k;
              wire_count = 1;
              wire_state = WireSet;
              set_gap = word_gap;
              set_lane = lane;
            end
          end
          WireSet: begin
            wire_count++;
            if (wire_count == 4) begin
              wire_count = 0;
              unique case (wire_set_kind)
                LNH_K_SHP, LNH_K_DPHP: wire_state = WireHdr;
                LNH_K_SLC:             wire_state = WireCmd;
                LNH_K_SDP:             wire_state = WireDpp;
                default:               wire_state = WireHunt;
              endcase
            end
          end
          WireHdr: begin
            wire_count++;
            if (wire_count == 16) begin
              hdr_end = 1'b1;
              wire_state = WireHunt;
            end
          end
          WireCmd: begin
            wire_cmd[8*wire_count+:8] = tx_sym.word.data[lane];
            wire_count++;
            if (wire_count == 4) begin
              wire_state = WireHunt;
              if (wire_cmd[10:0] == LNH_LC_LDN) begin
                ldn_taken++;
                if (set_lane != 0 || set_gap < int'(idle_us))
                  fail($sformatf(
                       "cycle %0d: LDN %0d ticks after the word before, in lane %0d",
                       cycle,
                       set_gap,
                       set_lane
                       ));
              end
              if (wire_cmd[10:9] == 2'd3) begin
                pm_end  = 1'b1;
                pm_info = wire_cmd[10:0];
              end
            end
          end
          default: wire_state = WireHunt;
        endcase
      end
    end
    if (tick) ticks_seen++;
    if (loopback && rst_n && !link_reset) begin
      if (hdr_sent != hdr_end)
        fail($sformatf(
             "cycle %0d: header end reported %0d, on the wire %0d", cycle, hdr_sent, hdr_end));
      if (pm_sent != pm_end)
        fail($sformatf(
             "cycle %0d: pm command end reported %0d, on the wire %0d", cycle, pm_sent, pm_end));
      else if (pm_end && pm_sent_lc != pm_info)
        fail($sformatf("cycle %0d: pm command %03h reported as %03h", cycle, pm_info, pm_sent_lc));
      if (hdr_end) hdr_ends_seen++;
      if (pm_end) pm_ends_seen++;
    end
  end

  always @(posedge clk) begin
    if (loopback && rst_n && tx_sym.valid && sym_ready) begin
      for (int lane = 0; lane < int'(tx_sym.count); lane++) begin
        tb_sym_t s;
        s.kind = tx_sym.word.kind[lane];
        s.data = tx_sym.word.data[lane];
        line_q.push_back(s);
      end
    end
    sym_ready <= ($urandom_range(99) < ready_percent);
  end

  // pool reader model, stall_read makes it stop after the first beat of the next read
  byte unsigned pool_data[$][$];
  byte unsigned active_data[$];
  int unsigned read_pos;
  bit read_busy = 1'b0;
  bit stall_read = 1'b0;
  bit stalled_now = 1'b0;
  int unsigned beats_sent;
  int unsigned aborts_seen = 0;
  int unsigned withdrawn_reads = 0;
  int unsigned edb_seen = 0;

  always @(posedge clk) begin
    bit v;
    if (!rst_n || link_reset) begin
      read_busy = 1'b0;
      rd_valid <= 1'b0;
    end else begin
      v = rd_valid && !rd_ready;
      if (rd_valid && rd_ready && rd_beat.last) read_busy = 1'b0;
      // an abort without DPPABORT gives back the read of a withdrawn header, which is asked for again
      if (rd_abort) begin
        if (tx_edb) begin
          aborts_seen++;
        end else begin
          withdrawn_reads++;
          pool_data.push_front(active_data);
          // the read asked for again must stall too, because its packet is expected to end with DPPABORT
          if (stalled_now) stall_read = 1'b1;
        end
        read_busy = 1'b0;
        v = 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        if (pool_data.size() == 0) fail("read request with no data queued");
        else active_data = pool_data.pop_front();
        if (int'(rd_req.len) != active_data.size()) fail("read request length differs");
        read_pos = 0;
        read_busy = 1'b1;
        beats_sent = 0;
        stalled_now = stall_read;
        stall_read = 1'b0;
      end
      if (read_busy && !v && !(stalled_now && beats_sent >= 1) &&
          (int'(read_pos) < active_data.size() || (active_data.size() == 0 && beats_sent == 0))) begin
        lnh_rd_beat_t b;
        int n;
        b = '0;
        n = active_data.size() - int'(read_pos);
        if (n > 4) n = 4;
        for (int i = 0; i < n; i++) b.data[i] = active_data[read_pos+i];
        b.count = 4'(n);
        b.last  = (int'(read_pos) + n == active_data.size());
        read_pos += 4;
        beats_sent++;
        rd_beat <= b;
        v = 1'b1;
      end
      rd_valid <= v;
      if (tx_edb) begin
        edb_seen++;
        if ($test$plusargs("trace")) begin
          $display("%0d edb, stalled %0d beats %0d busy %0d", cycle, stalled_now, beats_sent,
                   read_busy);
        end
      end
    end
  end

  // at most one cycle goes by unready
  always @(posedge clk) rd_req_ready <= !rd_req_ready || ($urandom_range(3) != 0);

  // loopback stimulus

  lnh_tx_hdr_t hdr_queue[$];
  logic [10:0] lc_queue[4][$];
  bit lc_eager = 1'b0;

  // the header the framer holds and has not begun, which an LRTY withdraws
  lnh_tx_hdr_t held_hdr;
  bit held_valid = 1'b0;
  int unsigned withdrawn = 0;

  always @(posedge clk) begin
    bit v;
    if (!rst_n) begin
      tx_hdr_valid <= 1'b0;
      lc_in_valid  <= '0;
      held_valid = 1'b0;
    end else begin
      if (hdr_start) held_valid = 1'b0;
      v = tx_hdr_valid && !tx_hdr_ready;
      if (lc_in_valid[1] && lc_in_ready[1] && held_valid) begin
        if (v) hdr_queue.push_front(tx_hdr);
        hdr_queue.push_front(held_hdr);
        held_valid = 1'b0;
        withdrawn++;
        v = 1'b0;
      end
      if (tx_hdr_valid && tx_hdr_ready) begin
        held_hdr   = tx_hdr;
        held_valid = 1'b1;
      end
      if (!v && hdr_queue.size() != 0 && $urandom_range(3) == 0) begin
        tx_hdr <= hdr_queue.pop_front();
        v = 1'b1;
      end
      tx_hdr_valid <= v;
      for (int ch = 0; ch < 4; ch++) begin
        v = lc_in_valid[ch] && !lc_in_ready[ch];
        if (!v && lc_queue[ch].size() != 0 && (lc_eager || $urandom_range(15) == 0)) begin
          lc_in[ch] <= lc_queue[ch].pop_front();
          v = 1'b1;
        end
        lc_in_valid[ch] <= v;
      end
    end
  end

  // one loopback packet with its expectation
  function automatic void queue_packet(int len, bit has_dpp, bit dph_start, bit stall);
    lnh_tx_hdr_t h;
    lnh_rx_hdr_t r;
    byte unsigned data[$];
    tb_stream_t e;
    byte unsigned body[12];
    logic [10:0] lcw;
    logic [15:0] crc;
    h = '0;
    for (int i = 0; i < 3; i++) h.hdr[i] = $urandom;
    h.hdr[0][4:0] = has_dpp ? LNH_TYPE_DPH : LNH_TYPE_TP;
    lcw = 11'(($urandom));
    if (has_dpp) lcw[10] = 1'b0;
    h.hdr[3] = {5'(($urandom)), lcw, 16'(($urandom))};
    h.has_dpp = has_dpp;
    h.dph_start = dph_start;
    h.len = LNH_LEN_W'(len);
    h.slot = LNH_SLOT_W'(($urandom));
    hdr_queue.push_back(h);
    for (int i = 0; i < 12; i++) body[i] = h.hdr[i/4][8*(i%4)+:8];
    crc = tb_crc16(body);
    r.hdr = {tb_crc5(lcw), lcw, crc, h.hdr[2], h.hdr[1], h.hdr[0]};
    r.dph = has_dpp;
    r.k_err = 1'b0;
    r.crc16_ok = 1'b1;
    r.crc5_ok = 1'b1;
    r.dph_start = dph_start;
    r.replica_ok = dph_start;
    r.replica_len = dph_start ? LNH_LEN_W'(len) : '0;
    r.tag = LNH_TAG_W'(exp_tag);
    exp_tag++;
    note_header(1'b1);
    exp_hdr.push_back(r);
    if (has_dpp) begin
      for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
      pool_data.push_back(data);
      e.data = data;
      e.bad = stall && len > 4;
      e.check_data = !e.bad;
      e.tag = 0;
      if (e.bad) expect_bad_ending();
      exp_stream.push_back(e);
    end
  endfunction

  // comparison

  task automatic compare_all();
    if ($test$plusargs("stats")) begin
      $display(
          "stats %s: %0d records, %0d link commands, %0d streams, %0d drops, %0d bad events (%0d by the old rule), cycle %0d",
          section, got_hdr.size(), got_lc.size(), got_stream.size(), got_lcmd_drop, got_dpp_bad,
          old_dpp_bad, cycle);
    end
    if (got_hdr.size() != exp_hdr.size()) begin
      fail($sformatf("%0d header records, expected %0d", got_hdr.size(), exp_hdr.size()));
    end
    for (int i = 0; i < got_hdr.size() && i < exp_hdr.size(); i++) begin
      lnh_rx_hdr_t g;
      lnh_rx_hdr_t e;
      g = got_hdr[i];
      e = exp_hdr[i];
      if (!e.dph_start) g.replica_len = '0;
      if (g != e) begin
        if ($test$plusargs("trace"))
          $display(
              "record %0d got tag %0d dph %0d/%0d crc %0d%0d rep %0d/%0d exp tag %0d dph %0d/%0d crc %0d%0d rep %0d/%0d hdr %0d",
              i,
              g.tag,
              g.dph,
              g.dph_start,
              g.crc16_ok,
              g.crc5_ok,
              g.replica_ok,
              g.replica_len,
              e.tag,
              e.dph,
              e.dph_start,
              e.crc16_ok,
              e.crc5_ok,
              e.replica_ok,
              e.replica_len,
              g.hdr == e.hdr
          );
        fail($sformatf("record %0d: got %h expected %h", i, g, e));
      end
    end
    if (got_lc.size() != exp_lc.size()) begin
      fail($sformatf("%0d link commands, expected %0d", got_lc.size(), exp_lc.size()));
    end
    for (int i = 0; i < got_lc.size() && i < exp_lc.size(); i++) begin
      if (got_lc[i] != exp_lc[i])
        fail($sformatf("link command %0d: %h expected %h", i, got_lc[i], exp_lc[i]));
    end
    if (got_stream.size() != exp_stream.size()) begin
      fail($sformatf("%0d streams, expected %0d", got_stream.size(), exp_stream.size()));
    end
    for (int i = 0; i < got_stream.size() && i < exp_stream.size(); i++) begin
      if (got_stream[i].bad != exp_stream[i].bad) begin
        fail($sformatf("stream %0d: bad %0d expected %0d", i, got_stream[i].bad, exp_stream[i].bad
             ));
      end
      if (got_stream[i].data.size() > LNH_MAX_DPP) fail($sformatf("stream %0d too long", i));
      if (exp_stream[i].check_data && got_stream[i].data != exp_stream[i].data) begin
        fail($sformatf(
             "stream %0d: data differs (%0d bytes, expected %0d)",
             i,
             got_stream[i].data.size(),
             exp_stream[i].data.size()
             ));
      end
    end
    if (got_lcmd_drop != exp_lcmd_drop) begin
      fail($sformatf("lcmd_drop %0d expected %0d", got_lcmd_drop, exp_lcmd_drop));
    end
    if (got_dpp_bad != exp_dpp_bad) begin
      fail($sformatf("dpp_bad %0d expected %0d", got_dpp_bad, exp_dpp_bad));
    end
  endtask

  task automatic clear_all();
    exp_hdr.delete();
    exp_lc.delete();
    exp_stream.delete();
    got_hdr.delete();
    got_lc.delete();
    got_stream.delete();
    dph_tags.delete();
    verdict_q.delete();
    exp_lcmd_drop = 0;
    exp_dpp_bad = 0;
    old_dpp_bad = 0;
    got_lcmd_drop = 0;
    got_dpp_bad = 0;
    dph_records = 0;
    streams_started = 0;
  endtask

  `include "lnh_link_tb_tests.svh"

  // watchdog and result

  always @(posedge clk) begin
    cycle++;
    tick <= (cycle % 50 == 0);
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("name=%s", test_name)) test_name = "deframer_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    loopback = (test_name == "link_loopback");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (loopback) run_loopback();
    else run_directed();
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
