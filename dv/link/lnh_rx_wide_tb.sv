module lnh_rx_wide_tb;
  import lnh_pkg::*;

  localparam int unsigned LANES = LNH_UP_LANES;
  localparam int unsigned WatchdogCycles = 400_000;

  typedef struct packed {
    lnh_kind_e  kind;
    logic [7:0] data;
    logic [1:0] mark;
  } tb_sym_t;

  // a header's last symbol is marked, with the lag of its record checked or not
  localparam logic [1:0] MarkNone = 2'd0;
  localparam logic [1:0] MarkLag = 2'd1;
  localparam logic [1:0] MarkRecord = 2'd2;

  typedef struct {
    byte unsigned data[$];
    bit           bad;
    bit           check_data;
  } tb_stream_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b0;
  logic u0_entry = 1'b0;
  lnh_speed_e speed = LNH_GEN2;
  logic tick = 1'b0;
  string test_name;
  int unsigned cycle = 0;
  int unsigned edge_count = 0;
  int unsigned errors = 0;
  string first_error;

  always #1 clk = !clk;

  task automatic fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endtask

  // bit-serial crc models, independent of the package functions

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

  // line model
  //
  // In full rate every lane takes the next queued symbol in every cycle, so a symbol's lane is its place in the
  // queue after the line was empty, and SKP symbols put in the queue go out as they are. Otherwise random SKP
  // and idle cycles are added.

  tb_sym_t line_q[$];
  bit full_rate = 1'b1;
  int unsigned skp_percent = 0;
  int unsigned gap_percent = 0;
  lnh_up_rx_sym_t rx_sym = '0;
  int expect_at[$];

  always @(posedge clk) begin
    lnh_up_rx_sym_t word;
    bit any;
    int draw;
    word = '0;
    any  = 1'b0;
    draw = int'($urandom_range(99));
    if (rst_n && (full_rate || draw >= int'(gap_percent))) begin
      for (int lane = 0; lane < LANES; lane++) begin
        word.word.kind[lane] = LNH_K_SKP;
        word.word.data[lane] = 8'(($urandom));
        draw = int'($urandom_range(99));
        if (line_q.size() != 0 && (full_rate || draw >= int'(skp_percent))) begin
          tb_sym_t s;
          s = line_q.pop_front();
          word.word.kind[lane] = s.kind;
          if (s.kind != LNH_K_SKP) word.word.data[lane] = s.data;
          any = 1'b1;
          // the deframer samples this word at the next edge, its record is due LNH_RX_RECORD_LAG edges later
          if (s.mark == MarkLag)
            expect_at.push_back(int'(edge_count) + 1 + int'(LNH_RX_RECORD_LAG));
          if (s.mark == MarkRecord) expect_at.push_back(-1);
        end
      end
      draw = int'($urandom_range(3));
      word.valid = any || full_rate || (draw == 0);
    end
    rx_sym <= word;
  end

  always @(posedge clk) edge_count <= edge_count + 1;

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

  lnh_rx_deframer #(
      .LANES(LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) u_deframer (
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
    for (int lane = 0; lane < LANES; lane++) begin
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
  int unsigned got_hdr_at[$];
  lnh_lc_info_t got_lc[$];
  int unsigned got_lc_at[$];
  tb_stream_t got_stream[$];
  int unsigned got_lcmd_drop = 0;
  int unsigned got_dpp_bad = 0;
  int unsigned dph_records = 0;
  int unsigned streams_started = 0;
  int unsigned dph_tags[$];
  tb_stream_t open_stream;
  bit stream_open = 1'b0;
  int unsigned lag_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hdr_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "%0d hdr tag %0d dph %0d crc %0d%0d k %0d rep %0d/%0d",
              edge_count,
              hdr.tag,
              hdr.dph,
              hdr.crc16_ok,
              hdr.crc5_ok,
              hdr.k_err,
              hdr.replica_ok,
              hdr.replica_len
          );
        got_hdr.push_back(hdr);
        got_hdr_at.push_back(edge_count);
        if (expect_at.size() == 0) begin
          fail($sformatf("cycle %0d: record with no header end on the line", edge_count));
        end else begin
          int due;
          due = expect_at.pop_front();
          if (due >= 0) begin
            lag_checked++;
            if (int'(edge_count) != due)
              fail($sformatf("cycle %0d: record due in cycle %0d", edge_count, due));
          end
        end
        if (hdr.dph) begin
          dph_records++;
          dph_tags.push_back(int'(hdr.tag));
        end
      end
      if (lc_valid) begin
        got_lc.push_back(lc);
        got_lc_at.push_back(edge_count);
      end
      if (lcmd_drop) got_lcmd_drop++;
      if (dpp_bad) got_dpp_bad++;
      if (dpp_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "%0d beat f%0d l%0d b%0d n%0d tag %0d",
              edge_count,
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
          stream_open = 1'b1;
        end else if (!stream_open) begin
          fail("beat outside a stream");
        end
        if (dpp.count > 4'(LANES) || (!dpp.last && dpp.count != 4'(LANES)))
          fail("beat count out of range");
        for (int i = 0; i < int'(dpp.count) && i < int'(LANES); i++)
        open_stream.data.push_back(dpp.data[i]);
        if (dpp.last) begin
          open_stream.bad = dpp.bad;
          got_stream.push_back(open_stream);
          stream_open = 1'b0;
        end
      end
    end
  end

  // encoder

  int unsigned skp_after = 0;
  int unsigned skp_run = 0;
  int unsigned skp_insert_percent = 0;

  // a run of SKP goes into the line after the next skp_after symbols, and random runs when enabled
  function automatic void push_line(tb_sym_t s);
    int draw;
    line_q.push_back(s);
    draw = int'($urandom_range(99));
    if (draw < int'(skp_insert_percent)) begin
      int run;
      run = int'($urandom_range(1, 20));
      for (int i = 0; i < run; i++) line_q.push_back('{LNH_K_SKP, 8'h00, MarkNone});
    end
    if (skp_run != 0) begin
      if (skp_after == 0) begin
        for (int i = 0; i < int'(skp_run); i++) line_q.push_back('{LNH_K_SKP, 8'h00, MarkNone});
        skp_run = 0;
      end else begin
        skp_after--;
      end
    end
  endfunction

  function automatic void arm_skp(int unsigned after, int unsigned run);
    skp_after = after;
    skp_run   = run;
  endfunction

  function automatic void put_skp(int unsigned run);
    for (int i = 0; i < int'(run); i++) line_q.push_back('{LNH_K_SKP, 8'h00, MarkNone});
  endfunction

  function automatic void put_set(lnh_kind_e lead, int corrupt_lane);
    for (int i = 0; i < 4; i++) begin
      tb_sym_t s;
      s.kind = (i == 3) ? LNH_K_EPF : lead;
      s.data = 8'h00;
      s.mark = MarkNone;
      if (i == corrupt_lane) begin
        s.kind = LNH_K_DATA;
        s.data = 8'(($urandom));
      end
      push_line(s);
    end
  endfunction

  function automatic void put_byte(byte unsigned value, lnh_kind_e kind = LNH_K_DATA,
                                   logic [1:0] mark = MarkNone);
    tb_sym_t s;
    s.kind = kind;
    s.data = value;
    s.mark = mark;
    push_line(s);
  endfunction

  function automatic void put_word16(logic [15:0] word);
    put_byte(word[7:0]);
    put_byte(word[15:8]);
  endfunction

  // link command, flip = bit to invert in copy a and in copy b, -1 for none
  function automatic void send_lcmd(logic [10:0] info_a, logic [10:0] info_b, int flip_a,
                                    int flip_b, int k_lane = -1, int corrupt_set = -1);
    logic [15:0] a;
    logic [15:0] b;
    bit ok_a;
    bit ok_b;
    a = tb_word5(info_a);
    b = tb_word5(info_b);
    if (flip_a >= 0) a[flip_a] = !a[flip_a];
    if (flip_b >= 0) b[flip_b] = !b[flip_b];
    put_set(LNH_K_SLC, corrupt_set);
    for (int i = 0; i < 4; i++) begin
      logic [15:0] w;
      w = (i < 2) ? a : b;
      put_byte(w[8*(i%2)+:8], (i == k_lane) ? LNH_K_EDB : LNH_K_DATA);
    end
    ok_a = (a[15:11] == tb_crc5(a[10:0])) && !(k_lane inside {0, 1});
    ok_b = (b[15:11] == tb_crc5(b[10:0])) && !(k_lane inside {2, 3});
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
    bit with_replica;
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

    // a gen 1 receiver takes dphstart as hpstart, so replica bytes sent after it are stray data
    with_replica = o.dph_start && speed == LNH_GEN2;
    put_set(o.dph_start ? LNH_K_DPHP : LNH_K_SHP, o.corrupt_set);
    for (int i = 0; i < 16; i++) begin
      put_byte(bytes[i], (i == o.k_byte) ? LNH_K_END : LNH_K_DATA,
               (i == 15) ? (with_replica ? MarkRecord : MarkLag) : MarkNone);
    end

    for (int i = 0; i < 16; i++) r.hdr[i/4][8*(i%4)+:8] = bytes[i];
    r.dph_start = with_replica;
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
      end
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

  // data packet payload after a dph
  function automatic void send_dpp(int len, tb_dpp_fault_e fault, int corrupt_set,
                                   bit expect_stream, bit skip_expected);
    byte unsigned data[$];
    logic [31:0] crc;
    tb_stream_t e;
    int hit;
    for (int i = 0; i < len; i++) data.push_back(8'(($urandom)));
    crc = tb_crc32(data);
    hit = (len > 0) ? int'($urandom_range(len - 1)) : 0;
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
    // the dpp of a header that failed is skipped and not counted
    if (e.bad && !skip_expected) expect_bad_ending();
    exp_stream.push_back(e);
  endfunction

  function automatic void expect_empty_bad();
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b1;
    exp_stream.push_back(e);
    expect_bad_ending();
  endfunction

  // the skip after a header that failed with a valid replica gives an empty bad stream and no count
  function automatic void expect_empty_skipped();
    tb_stream_t e;
    e.data.delete();
    e.bad = 1'b1;
    e.check_data = 1'b1;
    exp_stream.push_back(e);
  endfunction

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
    exp_stream.push_back(e);
    expect_bad_ending();
  endfunction

  // a header plus whatever follows it, with the expectation the deframer owes
  function automatic void packet(tb_hdr_opts_t o, int len, tb_dpp_fault_e fault,
                                 int set_fault = -1);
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
  endfunction

  task automatic wait_line_empty();
    while (line_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // comparison

  task automatic compare_all(string section);
    if ($test$plusargs("stats")) begin
      $display(
          "stats %s: %0d records, %0d link commands, %0d streams, %0d drops, %0d bad events (%0d by the old rule), %0d lags",
          section, got_hdr.size(), got_lc.size(), got_stream.size(), got_lcmd_drop, got_dpp_bad,
          old_dpp_bad, lag_checked);
    end
    if (got_hdr.size() != exp_hdr.size())
      fail($sformatf("%s: %0d header records, expected %0d", section, got_hdr.size(), exp_hdr.size()
           ));
    for (int i = 0; i < got_hdr.size() && i < exp_hdr.size(); i++) begin
      lnh_rx_hdr_t g;
      lnh_rx_hdr_t e;
      g = got_hdr[i];
      e = exp_hdr[i];
      if (!e.dph_start) g.replica_len = '0;
      if (g != e) fail($sformatf("%s: record %0d: got %h expected %h", section, i, g, e));
    end
    if (got_lc.size() != exp_lc.size())
      fail($sformatf("%s: %0d link commands, expected %0d", section, got_lc.size(), exp_lc.size()));
    for (int i = 0; i < got_lc.size() && i < exp_lc.size(); i++) begin
      if (got_lc[i] != exp_lc[i])
        fail($sformatf("%s: link command %0d: %h expected %h", section, i, got_lc[i], exp_lc[i]));
    end
    if (got_stream.size() != exp_stream.size())
      fail($sformatf("%s: %0d streams, expected %0d", section, got_stream.size(), exp_stream.size()
           ));
    for (int i = 0; i < got_stream.size() && i < exp_stream.size(); i++) begin
      if (got_stream[i].bad != exp_stream[i].bad)
        fail(
            $sformatf(
            "%s: stream %0d: bad %0d expected %0d", section, i, got_stream[i].bad, exp_stream[i].bad
            ));
      if (got_stream[i].data.size() > LNH_MAX_DPP)
        fail($sformatf("%s: stream %0d too long", section, i));
      if (exp_stream[i].check_data && got_stream[i].data != exp_stream[i].data)
        fail($sformatf(
             "%s: stream %0d: data differs (%0d bytes, expected %0d)",
             section,
             i,
             got_stream[i].data.size(),
             exp_stream[i].data.size()
             ));
    end
    if (got_lcmd_drop != exp_lcmd_drop)
      fail($sformatf("%s: lcmd_drop %0d expected %0d", section, got_lcmd_drop, exp_lcmd_drop));
    if (got_dpp_bad != exp_dpp_bad)
      fail($sformatf("%s: dpp_bad %0d expected %0d", section, got_dpp_bad, exp_dpp_bad));
    if (expect_at.size() != 0)
      fail($sformatf("%s: %0d header ends without a record", section, expect_at.size()));
  endtask

  task automatic clear_all();
    exp_hdr.delete();
    exp_lc.delete();
    exp_stream.delete();
    got_hdr.delete();
    got_hdr_at.delete();
    got_lc.delete();
    got_lc_at.delete();
    got_stream.delete();
    dph_tags.delete();
    expect_at.delete();
    verdict_q.delete();
    exp_lcmd_drop = 0;
    exp_dpp_bad = 0;
    old_dpp_bad = 0;
    got_lcmd_drop = 0;
    got_dpp_bad = 0;
    dph_records = 0;
    streams_started = 0;
  endtask

  task automatic check_section(string section, bit rules_differ = 1'b0);
    wait_line_empty();
    compare_all(section);
    if (rules_differ && old_dpp_bad == exp_dpp_bad)
      fail($sformatf("%s: dpp_bad %0d by either rule, the case does not tell them apart", section,
                     exp_dpp_bad));
    clear_all();
  endtask

  `include "lnh_rx_wide_tb_tests.svh"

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
    if (!$value$plusargs("name=%s", test_name)) test_name = "deframer_wide_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (test_name == "deframer_wide_random") run_random();
    else run_directed();
    if (lag_checked == 0) fail("no record lag was checked");
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
