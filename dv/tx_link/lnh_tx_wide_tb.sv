module lnh_tx_wide_tb
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_UP_LANES
);

  localparam int unsigned CountW = $clog2(LANES + 1);
  localparam longint Watchdog = 2000000;
  localparam int unsigned RandomPackets = 1500;
  localparam int unsigned GapPackets = 24;
  localparam int unsigned GapLimitSlots = 2 * LANES;
  localparam real ClockHz = 450.0e6;
  localparam real BulkTargetGBps = 2.20;
  localparam int unsigned RateWords = 1210;
  localparam int unsigned RateCycles = 1800;

  typedef struct packed {
    logic [LANES-1:0][7:0] data;
    lnh_kind_e [LANES-1:0] kind;
  } word_t;

  typedef struct packed {
    word_t             word;
    logic [CountW-1:0] count;
    logic              valid;
  } wide_sym_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  logic link_reset = 1'b0;
  logic u0_entry = 1'b0;
  lnh_link_state_e link_state = LNH_LS_U0;
  logic tick = 1'b0;
  logic [15:0] idle_us = 16'hffff;
  lnh_lc_info_t [3:0] lc_in = '0;
  logic [3:0] lc_valid = '0;
  logic [3:0] lc_ready;
  lnh_tx_hdr_t hdr = '0;
  logic hdr_valid = 1'b0;
  logic hdr_ready;
  lnh_rd_beat_t rd_beat = '0;
  logic rd_valid = 1'b0;
  logic rd_ready;
  lnh_rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready = 1'b1;
  logic rd_abort;
  logic sym_ready = 1'b0;
  wide_sym_t tx_sym;
  logic hdr_start;
  logic hdr_sent;
  lnh_lc_info_t pm_sent_lc;
  logic pm_sent;
  lnh_tx_hdr_t framer_hdr;
  logic tx_edb;

  lnh_tx_framer #(
      .UPSTREAM_FACING(1'b1),
      .LANES          (LANES),
      .sym_t          (wide_sym_t)
  ) u_framer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_reset_i  (link_reset),
      .u0_entry_i    (u0_entry),
      .tick_i        (tick),
      .link_state_i  (link_state),
      .ack_lc_i      (lc_in[0]),
      .ack_valid_i   (lc_valid[0]),
      .ack_ready_o   (lc_ready[0]),
      .rty_lc_i      (lc_in[1]),
      .rty_valid_i   (lc_valid[1]),
      .rty_ready_o   (lc_ready[1]),
      .crd_lc_i      (lc_in[2]),
      .crd_valid_i   (lc_valid[2]),
      .crd_ready_o   (lc_ready[2]),
      .pm_lc_i       (lc_in[3]),
      .pm_valid_i    (lc_valid[3]),
      .pm_ready_o    (lc_ready[3]),
      .hdr_i         (hdr),
      .hdr_valid_i   (hdr_valid),
      .hdr_ready_o   (hdr_ready),
      .rd_i          (rd_beat),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready),
      .rd_req_o      (rd_req),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_abort_o    (rd_abort),
      .sym_ready_i   (sym_ready),
      .idle_us_i     (idle_us),
      .rx_busy_i     (1'b0),
      .sym_o         (tx_sym),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .hdr_o         (framer_hdr),
      .tx_edb_o      (tx_edb)
  );

  string test_name = "tx_wide";
  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycle, reason);
  endfunction

  // bit-serial crc models, data least significant bit first, field inverted and bit reversed

  function automatic logic [15:0] serial_crc16(logic [95:0] data);
    logic [15:0] crc;
    logic [15:0] field;
    crc = 16'hffff;
    for (int i = 0; i < 96; i++) crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? 16'h100b : 16'h0000);
    for (int i = 0; i < 16; i++) field[i] = ~crc[15-i];
    return field;
  endfunction

  function automatic logic [4:0] serial_crc5(logic [10:0] data);
    logic [4:0] crc;
    logic [4:0] field;
    crc = 5'b11111;
    for (int i = 0; i < 11; i++) crc = {crc[3:0], 1'b0} ^ ((crc[4] ^ data[i]) ? 5'b00101 : 5'b00000);
    for (int i = 0; i < 5; i++) field[i] = ~crc[4-i];
    return field;
  endfunction

  function automatic logic [31:0] serial_crc32(byte unsigned data[$]);
    logic [31:0] crc;
    logic [31:0] field;
    crc = 32'hffff_ffff;
    foreach (data[n]) begin
      for (int i = 0; i < 8; i++)
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ data[n][i]) ? 32'h04c1_1db7 : 32'h0000_0000);
    end
    for (int i = 0; i < 32; i++) field[i] = ~crc[31-i];
    return field;
  endfunction

  // packets, reads and link commands

  typedef enum {
    PlanGood,
    PlanStall,
    PlanBad,
    PlanShort
  } plan_e;

  typedef struct {
    lnh_tx_hdr_t  hdr;
    plan_e        plan;
    int           fault_beat;
    byte unsigned data[$];
  } packet_t;

  typedef struct {
    int           id;
    byte unsigned data[$];
    plan_e        plan;
    int           fault_beat;
    int           delay;
    int           pos;
    int           beats;
    int           taken;
  } read_t;

  packet_t packets[$];
  int offer_q[$];
  int expect_q[$];
  int slot_owner[int];
  read_t reads[$];
  lnh_lc_info_t lc_offer[4][$];
  lnh_lc_info_t lc_expect[4][$];
  int next_slot = 0;
  int withdrawn = 0;
  int aborts_expected = 0;
  int edb_wire = 0;
  int edb_pulses = 0;
  int ends_good = 0;
  int hdr_starts = 0;
  int headers_seen = 0;
  int lcmds_seen = 0;
  int idle_cmds = 0;
  int read_aborts = 0;
  int two_reads_open = 0;
  int lane_hdr[LANES];
  int lane_lcmd[LANES];
  int lane_sdp[LANES];
  int lane_end[LANES];
  int count_seen[LANES+1];
  int held_words = 0;
  int exits = 0;
  int withdraw_rounds = 0;
  int withdrawn_before;
  bit hold_ready = 1'b0;
  bit exit_soon = 1'b0;
  int exits_two_reads = 0;
  int dpp_gaps = 0;

  // mode switches of the two tests
  bit random_ready = 1'b1;
  bit paced_ready = 1'b0;
  int ready_percent = 70;
  int max_delay = 8;
  int gap_delay = 0;
  bit traffic = 1'b0;

  function automatic int make_packet(bit dpp, bit replica, int len, plan_e plan);
    packet_t p;
    int id;
    logic [15:0] lcw;
    id = packets.size();
    p.hdr = '0;
    p.hdr.hdr[0] = {$urandom} & 32'hffff_ffe0 | (dpp ? 32'h08 : 32'h04);
    p.hdr.hdr[1] = $urandom;
    p.hdr.hdr[2] = $urandom;
    lcw = 16'($urandom) & 16'h07ff;
    p.hdr.hdr[3] = {5'b0, lcw[10:0], 16'h0000};
    p.hdr.has_dpp = dpp;
    p.hdr.dph_start = dpp && replica;
    p.hdr.len = LNH_LEN_W'(len);
    p.hdr.slot = LNH_SLOT_W'(next_slot);
    slot_owner[next_slot] = id;
    next_slot = (next_slot + 1) % (1 << LNH_SLOT_W);
    p.plan = dpp ? plan : PlanGood;
    p.fault_beat = 0;
    for (int i = 0; i < len; i++) p.data.push_back(8'($urandom));
    if (p.plan == PlanStall) p.fault_beat = $urandom_range(1, (len + LANES - 1) / LANES - 1);
    if (p.plan == PlanBad) p.fault_beat = $urandom_range(0, (len + LANES - 1) / LANES - 1);
    if (p.plan == PlanShort) p.fault_beat = $urandom_range(1, len - 1);
    packets.push_back(p);
    offer_q.push_back(id);
    return id;
  endfunction

  function automatic void make_random_packet();
    int len;
    int pick;
    plan_e plan;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      void'(make_packet(1'b0, 1'b0, 0, PlanGood));
      return;
    end
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4: len = $urandom_range(0, 3 * LANES);
      5, 6, 7: len = $urandom_range(3 * LANES, 200);
      8: len = $urandom_range(200, LNH_MAX_DPP);
      default: len = LNH_MAX_DPP - $urandom_range(0, LANES);
    endcase
    plan = PlanGood;
    pick = $urandom_range(0, 99);
    if (pick < 6 && len > LANES) plan = PlanStall;
    else if (pick < 12 && len > 0) plan = PlanBad;
    else if (pick < 16 && len > 1) plan = PlanShort;
    pick = $urandom_range(0, 1);
    void'(make_packet(1'b1, plan == PlanShort || pick == 1, len, plan));
  endfunction

  function automatic lnh_lc_info_t random_command(int channel);
    case (channel)
      0: begin
        int pick = $urandom_range(0, 7);
        logic [3:0] seq = 4'($urandom);
        return (pick == 0) ? LNH_LC_LBAD : lnh_lc_lgood(seq);
      end
      1: return LNH_LC_LRTY;
      2: return lnh_lc_lcrd(1'($urandom), 3'($urandom_range(0, 6)));
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0: return LNH_LC_LGO_U1;
          1: return LNH_LC_LAU;
          2: return LNH_LC_LXU;
          default: return LNH_LC_LPMA;
        endcase
      end
    endcase
  endfunction

  function automatic int command_channel(lnh_lc_info_t info);
    unique case (lnh_lc_kind(
        info
    ))
      LNH_LC_K_LGOOD, LNH_LC_K_LBAD: return 0;
      LNH_LC_K_LRTY: return 1;
      LNH_LC_K_LCRD: return 2;
      LNH_LC_K_LUP, LNH_LC_K_LDN: return 4;
      default: return 3;
    endcase
  endfunction

  // pool reader: reads in request order, two may be open, the first delay of the second runs while the
  // first still delivers, and rd_abort ends every accepted read

  always @(posedge clk) begin
    bit v;
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      v = rd_valid && !rd_ready;
      if (rd_valid && rd_ready) begin
        if (reads.size() == 0) fail("beat taken with no read");
        else if (rd_beat.last) void'(reads.pop_front());
        else reads[0].taken++;
      end
      if (rd_abort) begin
        read_aborts++;
        reads.delete();
        v = 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        int id;
        if (!slot_owner.exists(int'(rd_req.slot))) begin
          fail($sformatf("read of slot %0d, which holds no DPP", rd_req.slot));
        end else begin
          id = slot_owner[int'(rd_req.slot)];
          r.id = id;
          r.data = packets[id].data;
          r.plan = packets[id].plan;
          r.fault_beat = packets[id].fault_beat;
          r.delay = $urandom_range(0, max_delay);
          if (gap_delay > 0) r.delay = gap_delay;
          r.pos   = 0;
          r.beats = 0;
          r.taken = 0;
          if (int'(rd_req.len) != r.data.size()) fail("read length differs from the DPP");
          reads.push_back(r);
          if (reads.size() > 1) two_reads_open++;
        end
      end
      foreach (reads[i]) if (reads[i].delay > 0) reads[i].delay--;
      if (!v && reads.size() != 0 && reads[0].delay == 0) begin
        read_t r;
        int n;
        int total;
        r = reads[0];
        total = r.data.size();
        if (r.plan == PlanShort) total = r.fault_beat;
        if (!(r.plan == PlanStall && r.beats >= r.fault_beat)) begin
          lnh_rd_beat_t b;
          b = '0;
          n = total - r.pos;
          if (n > int'(LANES)) n = LANES;
          for (int i = 0; i < n; i++) b.data[i] = r.data[r.pos+i];
          b.count = 4'(n);
          b.last = (r.pos + n == total);
          b.bad = (r.plan == PlanBad) && (r.beats == r.fault_beat);
          reads[0].pos = r.pos + n;
          reads[0].beats = r.beats + 1;
          rd_beat <= b;
          v = 1'b1;
        end
      end
      rd_valid <= v;
    end
  end

  // header and link command sources

  int draw_command;
  int draw_channel;
  int draw_lrty;
  int draw_offer;
  int draw_ready;
  int draw_request;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_framer.withdraw) begin
        if (expect_q.size() == 0) fail("withdrawal with no header held");
        else begin
          void'(expect_q.pop_back());
          withdrawn++;
        end
      end
      if (hdr_valid && hdr_ready) begin
        expect_q.push_back(offer_q.pop_front());
      end
      for (int ch = 0; ch < 4; ch++) begin
        if (lc_valid[ch] && lc_ready[ch]) lc_expect[ch].push_back(lc_offer[ch].pop_front());
      end
      // everything the framer has taken is lost when the link leaves U0
      if (link_state != LNH_LS_U0) begin
        expect_q.delete();
        for (int ch = 0; ch < 4; ch++) lc_expect[ch].delete();
      end
      // every draw is a statement of its own, so that builds with and without coverage draw alike
      draw_command = $urandom_range(0, 99);
      draw_channel = $urandom_range(0, 3);
      draw_lrty = $urandom_range(0, 299);
      draw_offer = $urandom_range(0, 3);
      draw_ready = $urandom_range(0, 99);
      draw_request = $urandom_range(0, 3);
      if (traffic && random_ready && draw_command < 2 && draw_channel != 1)
        lc_offer[draw_channel].push_back(random_command(draw_channel));

      // LRTY is aimed at headers that wait behind a packet, some with their read under way
      if (traffic && random_ready && u_framer.hdr_full_q && !u_framer.hdr_open && lc_offer[1].size() == 0 &&
          draw_lrty == 0)
        lc_offer[1].push_back(LNH_LC_LRTY);

      if (offer_q.size() != 0 && (!random_ready || draw_offer != 0)) begin
        hdr <= packets[offer_q[0]].hdr;
        hdr_valid <= 1'b1;
      end else begin
        hdr_valid <= 1'b0;
      end
      for (int ch = 0; ch < 4; ch++) begin
        lc_valid[ch] <= lc_offer[ch].size() != 0;
        if (lc_offer[ch].size() != 0) lc_in[ch] <= lc_offer[ch][0];
      end
      if (link_state != LNH_LS_U0 || exit_soon || hold_ready) sym_ready <= 1'b0;
      else if (paced_ready)
        sym_ready <= ((cycle + 1) * RateWords / RateCycles) != (cycle * RateWords / RateCycles);
      else if (random_ready) sym_ready <= draw_ready < ready_percent;
      else sym_ready <= 1'b1;
      rd_req_ready <= !random_ready || draw_request != 0;
      if (hdr_start) hdr_starts++;
      if (tx_edb) edb_pulses++;
    end
  end

  // wire parser

  typedef enum {
    WireHunt,
    WireSet,
    WireLcmd,
    WireHdr,
    WireReplica,
    WireSdp,
    WireData,
    WireEnd
  } wire_e;

  wire_e wire_state = WireHunt;
  lnh_kind_e set_kind;
  int set_count = 0;
  byte unsigned body[$];
  int cur_id = -1;
  longint last_dpp_end = -1;
  int start_lane;
  bit in_dpp = 1'b0;
  int gap_count = 0;
  int gap_max_slots = 0;
  longint gap_slots_total = 0;
  int lost_slots = 0;
  longint paced_first = -1;
  longint paced_last = -1;
  longint paced_bytes = 0;
  bit gap_measure = 1'b0;
  bit gap_paced = 1'b0;
  int gap_max_slots_paced = 0;

  function automatic void finish_header();
    packet_t p;
    logic [95:0] dw;
    logic [31:0] dw3;
    headers_seen++;
    if (expect_q.size() == 0) begin
      fail("header on the wire with none expected");
      cur_id = -1;
      return;
    end
    cur_id = expect_q.pop_front();
    p = packets[cur_id];
    for (int b = 0; b < 12; b++) dw[8*b+:8] = body[b];
    for (int b = 0; b < 4; b++) dw3[8*b+:8] = body[12+b];
    if (dw != {p.hdr.hdr[2], p.hdr.hdr[1], p.hdr.hdr[0]}) fail($sformatf("header %0d words differ", cur_id));
    if (dw3[26:16] != p.hdr.hdr[3][26:16]) fail($sformatf("header %0d LCW differs", cur_id));
    if (dw3[15:0] != serial_crc16(dw)) fail($sformatf("header %0d CRC-16 wrong", cur_id));
    if (dw3[31:27] != serial_crc5(dw3[26:16])) fail($sformatf("header %0d LCW CRC-5 wrong", cur_id));
    if ((set_kind == LNH_K_DPHP) != p.hdr.dph_start) fail($sformatf("header %0d start set wrong", cur_id));
  endfunction

  function automatic bit check_command(logic [15:0] word);
    int ch;
    if (word[15:11] != serial_crc5(word[10:0])) fail("link command CRC-5 wrong");
    ch = command_channel(word[10:0]);
    lcmds_seen++;
    if (ch == 4) begin
      idle_cmds++;
      if (word[10:0] != LNH_LC_LUP) fail("LDN from an upstream-facing port");
      return 1'b0;
    end
    if (lc_expect[ch].size() == 0) begin
      fail($sformatf("link command %h with none expected on channel %0d", word[10:0], ch));
      return 1'b0;
    end
    if (lc_expect[ch][0] != word[10:0])
      fail($sformatf("link command %h, expected %h", word[10:0], lc_expect[ch][0]));
    void'(lc_expect[ch].pop_front());
    if (ch == 3) begin
      if (pm_sent_lc != word[10:0]) fail("pm_sent_lc_o names another command");
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void finish_dpp(bit aborted);
    packet_t p;
    byte unsigned data[$];
    logic [31:0] field;
    if (cur_id < 0) return;
    p = packets[cur_id];
    if (aborted) begin
      edb_wire++;
      if (p.plan == PlanGood) fail($sformatf("DPP of header %0d ended with DPPABORT", cur_id));
      return;
    end
    if (p.plan != PlanGood) fail($sformatf("DPP of header %0d with a fault ended with DPPEND", cur_id));
    if (body.size() < 4) begin
      fail("DPP shorter than its CRC-32");
      return;
    end
    for (int b = 0; b < body.size() - 4; b++) data.push_back(body[b]);
    for (int b = 0; b < 4; b++) field[8*b+:8] = body[body.size()-4+b];
    if (field != serial_crc32(data)) fail($sformatf("DPP of header %0d CRC-32 wrong", cur_id));
    if (data != p.data) begin
      fail($sformatf("DPP of header %0d data differs", cur_id));
      $display("  len %0d got %0d replica %b", p.data.size(), data.size(), p.hdr.dph_start);
      foreach (data[i])
      if (i < p.data.size() && data[i] != p.data[i]) begin
        $display("  first difference at byte %0d: %h expected %h", i, data[i], p.data[i]);
        break;
      end
    end
    ends_good++;
    if (gap_paced) paced_bytes += data.size();
  endfunction

  always @(posedge clk) begin
    bit hdr_mark;
    bit pm_mark;
    bit word_taken;
    int used;
    cycle++;
    hdr_mark = 1'b0;
    pm_mark = 1'b0;
    word_taken = rst_n && tx_sym.valid && sym_ready;
    if (rst_n && tx_sym.valid && !sym_ready) held_words++;
    if (rst_n && in_dpp && sym_ready && !tx_sym.valid) dpp_gaps++;
    if (word_taken) begin
      if (tx_sym.count < 1 || tx_sym.count > CountW'(LANES)) fail("word count out of range");
      else count_seen[tx_sym.count]++;
    end
    used = word_taken ? int'(tx_sym.count) : 0;
    if (link_state != LNH_LS_U0) begin
      if (word_taken) fail("word taken outside U0");
      wire_state = WireHunt;
      in_dpp = 1'b0;
      cur_id = -1;
      body.delete();
    end

    for (int lane = 0; lane < used; lane++) begin
      logic [7:0] d;
      lnh_kind_e k;
      d = tx_sym.word.data[lane];
      k = tx_sym.word.kind[lane];
      unique case (wire_state)
        WireHunt: begin
          if (k == LNH_K_DATA) fail("data symbol between packets");
          set_kind   = k;
          set_count  = 1;
          start_lane = lane;
          wire_state = WireSet;
        end
        WireSet, WireSdp, WireEnd: begin
          if (set_count == 0) begin
            set_kind   = k;
            start_lane = lane;
          end
          if (set_count < 3 && k != set_kind) fail($sformatf("framing set broken by %s", k.name()));
          if (set_count == 3 && k != LNH_K_EPF) fail("framing set without EPF");
          set_count++;
          if (set_count == 4) begin
            if (wire_state == WireEnd) begin
              in_dpp = 1'b0;
              finish_dpp(set_kind == LNH_K_EDB);
              body.delete();
              last_dpp_end = cycle;
              lost_slots   = LANES - used;
              wire_state   = WireHunt;
            end else if (wire_state == WireSdp) begin
              body.delete();
              if (set_kind != LNH_K_SDP) fail("DPH without SDPSTART");
              lane_sdp[start_lane]++;
              in_dpp = 1'b1;
              wire_state = WireData;
            end else begin
              body.delete();
              unique case (set_kind)
                LNH_K_SLC: begin
                  lane_lcmd[start_lane]++;
                  wire_state = WireLcmd;
                end
                LNH_K_SHP, LNH_K_DPHP: begin
                  lane_hdr[start_lane]++;
                  if (gap_measure && last_dpp_end >= 0) begin
                    int slots;
                    slots = (cycle == last_dpp_end) ? 0 : lost_slots;
                    gap_count++;
                    gap_slots_total += slots;
                    if (gap_paced) begin
                      if (slots > gap_max_slots_paced) gap_max_slots_paced = slots;
                    end else if (slots > gap_max_slots) gap_max_slots = slots;
                  end
                  wire_state = WireHdr;
                end
                default: begin
                  fail($sformatf("framing set %s between packets", set_kind.name()));
                  wire_state = WireHunt;
                end
              endcase
            end
          end
        end
        WireLcmd: begin
          if (k != LNH_K_DATA) fail("control symbol in a link command");
          body.push_back(d);
          if (body.size() == 4) begin
            if ({body[1], body[0]} != {body[3], body[2]}) fail("link command copies differ");
            pm_mark = check_command({body[1], body[0]}) || pm_mark;
            wire_state = WireHunt;
          end
        end
        WireHdr: begin
          if (k != LNH_K_DATA) fail("control symbol in a header");
          body.push_back(d);
          if (body.size() == 16) begin
            finish_header();
            hdr_mark = 1'b1;
            body.delete();
            if (cur_id < 0) wire_state = WireHunt;
            else if (packets[cur_id].hdr.dph_start) wire_state = WireReplica;
            else if (packets[cur_id].hdr.has_dpp) begin
              wire_state = WireSdp;
              set_count  = 0;
            end else wire_state = WireHunt;
          end
        end
        WireReplica: begin
          if (k != LNH_K_DATA) fail("control symbol in the Length replica");
          body.push_back(d);
          if (body.size() == 4) begin
            logic [15:0] rep;
            rep = {body[1], body[0]};
            if (rep != {body[3], body[2]}) fail("replica copies differ");
            if (rep[10:0] != packets[cur_id].hdr.len) fail("replica length differs");
            if (rep[15:11] != serial_crc5(rep[10:0])) fail("replica CRC-5 wrong");
            body.delete();
            wire_state = WireSdp;
            set_count  = 0;
          end
        end
        WireData: begin
          if (k == LNH_K_DATA) begin
            body.push_back(d);
          end else begin
            if (k != LNH_K_END && k != LNH_K_EDB) fail($sformatf("%s inside a DPP", k.name()));
            lane_end[lane]++;
            set_kind   = k;
            set_count  = 1;
            wire_state = WireEnd;
          end
        end
        default: wire_state = WireHunt;
      endcase
    end

    // symbol slots the link offered between a DPP and the next DPH that went unused
    if (rst_n && gap_measure && last_dpp_end >= 0 && sym_ready && cycle > last_dpp_end)
      lost_slots += LANES - used;

    if (rst_n) begin
      if (hdr_sent != hdr_mark)
        fail($sformatf("hdr_sent_o %0d, last header symbol taken %0d", hdr_sent, hdr_mark));
      if (pm_sent != pm_mark)
        fail($sformatf("pm_sent_o %0d, last pm command symbol taken %0d", pm_sent, pm_mark));
      if (gap_paced && word_taken) begin
        if (paced_first < 0) paced_first = cycle;
        paced_last = cycle;
      end
    end
  end

  // tests

  task automatic settle();
    int quiet = 0;
    while (quiet < 200 && cycle < Watchdog) begin
      @(posedge clk);
      if (offer_q.size() == 0 && !tx_sym.valid && !u_framer.hdr_full_q && reads.size() == 0 &&
          lc_offer[0].size() + lc_offer[1].size() + lc_offer[2].size() + lc_offer[3].size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  // Recovery for a few cycles in mid-traffic, often with two reads open
  task automatic leave_u0();
    // the PCS takes nothing from the cycle the link leaves U0
    exit_soon <= 1'b1;
    @(posedge clk);
    exit_soon  <= 1'b0;
    link_state <= LNH_LS_RECOVERY;
    exits++;
    if (reads.size() > 1) exits_two_reads++;
    repeat ($urandom_range(2, 20)) @(posedge clk);
    link_state <= LNH_LS_U0;
    u0_entry   <= 1'b1;
    @(posedge clk);
    u0_entry <= 1'b0;
  endtask

  // A DPH is withdrawn while the DPP ahead of it still leaves and its own read has begun to deliver, so that
  // beats of the ended read wait in the buffer behind the DPP. The next DPH must not start on them.
  task automatic withdraw_behind(int round);
    int ahead;
    int behind;
    int wait_cycles = 0;
    ready_percent = 10;
    gap_delay = 12;
    ahead = make_packet(1'b1, 1'b1, LNH_MAX_DPP, PlanGood);
    behind = make_packet(1'b1, round % 2 == 0, 64, PlanGood);
    while (!(reads.size() != 0 && reads[0].id == behind && reads[0].taken >= 1) && wait_cycles < 4000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 4000) fail("the read behind the DPP never began");
    // The link stops until the next DPH has its read requested, so that the DPP ahead cannot drain the
    // buffer first. That read is slow and the link then runs at full rate, so a header that started on a
    // left-over beat would run dry.
    hold_ready <= 1'b1;
    withdrawn_before = withdrawn;
    lc_offer[1].push_back(LNH_LC_LRTY);
    void'(make_packet(1'b1, round % 2 == 1, 64, PlanGood));
    gap_delay   = 40;
    wait_cycles = 0;
    while (!(withdrawn > withdrawn_before && u_framer.u_read.held_q) && wait_cycles < 200) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 200) fail("no read for the DPH after the withdrawn one");
    ready_percent = 100;
    hold_ready <= 1'b0;
    settle();
    if (packets[behind].hdr.slot == packets[ahead].hdr.slot) fail("slots reused in the withdrawal round");
    gap_delay = 0;
    withdraw_rounds++;
  endtask

  task automatic run_random();
    traffic = 1'b1;
    for (int n = 0; n < RandomPackets && cycle < Watchdog; n++) begin
      if (n % 300 == 0) begin
        ready_percent = 25 + $urandom_range(0, 50);
        if (n / 300 % 2 == 0) ready_percent = 100;
      end
      if (n % 50 == 25) begin
        int wait_cycles = 0;
        while (reads.size() < 2 && wait_cycles < 400) begin
          @(posedge clk);
          wait_cycles++;
        end
        leave_u0();
      end
      make_random_packet();
      while (offer_q.size() > 2 && cycle < Watchdog) @(posedge clk);
      if ($urandom_range(0, 15) == 0) repeat ($urandom_range(1, 40)) @(posedge clk);
    end
    traffic = 1'b0;
    settle();
    for (int round = 0; round < 6; round++) withdraw_behind(round);

    // LUP after the idle interval, with the ticks fast
    idle_us = 16'd3;
    repeat (400) begin
      @(posedge clk);
      tick <= (cycle % 10) == 0;
    end
    tick <= 1'b0;
    idle_us = 16'hffff;
    settle();
  endtask

  task automatic run_gap();
    random_ready = 1'b0;
    gap_delay = 12;
    rd_req_ready = 1'b1;
    for (int half = 0; half < 2; half++) begin
      gap_paced = half == 1;
      paced_ready = half == 1;
      last_dpp_end = -1;
      gap_measure = 1'b1;
      for (int n = 0; n < GapPackets; n++) begin
        void'(make_packet(1'b1, 1'b1, LNH_MAX_DPP, PlanGood));
      end
      // the LGOOD_n and LCRD_x of the host's ACK TP go out once per DP
      while (offer_q.size() != 0 && cycle < Watchdog) begin
        @(posedge clk);
        if (hdr_start) begin
          lc_offer[0].push_back(lnh_lc_lgood(4'($urandom)));
          lc_offer[2].push_back(lnh_lc_lcrd(1'b1, 3'($urandom_range(0, 6))));
        end
      end
      settle();
      gap_measure = 1'b0;
    end
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    u0_entry <= 1'b1;
    @(posedge clk);
    u0_entry <= 1'b0;
    repeat (4) @(posedge clk);

    if (test_name == "tx_wide_gap") run_gap();
    else run_random();

    if (cycle >= Watchdog) fail("watchdog");
    if (expect_q.size() != 0) fail($sformatf("%0d headers never sent", expect_q.size()));
    for (int ch = 0; ch < 4; ch++) begin
      if (lc_expect[ch].size() != 0) fail($sformatf("link commands of channel %0d never sent", ch));
    end
    // a DPPABORT or a header that the exit from U0 cut off was begun but never seen whole
    if (edb_pulses < edb_wire || edb_pulses > edb_wire + exits)
      fail($sformatf("tx_edb_o %0d times for %0d DPPABORT", edb_pulses, edb_wire));
    if (hdr_starts < headers_seen || hdr_starts > headers_seen + exits)
      fail($sformatf("hdr_start_o %0d times for %0d headers", hdr_starts, headers_seen));

    if (test_name == "tx_wide_gap") begin
      real cycles;
      real rate;
      cycles = real'(paced_last - paced_first + 1);
      rate   = real'(paced_bytes) * ClockHz / cycles / 1.0e9;
      $display("%s: %0d gaps, largest %0d symbol slots at full rate and %0d at the Gen 2x2 rate, mean %0.2f",
               test_name, gap_count, gap_max_slots, gap_max_slots_paced,
               real'(gap_slots_total) / real'(gap_count));
      $display("%s: %0d bytes of DPP data in %0.0f cycles at the Gen 2x2 rate, %0.3f GB/s at 450 MHz",
               test_name, paced_bytes, cycles, rate);
      if (gap_count < 2 * (GapPackets - 1)) fail("too few gaps measured");
      if (gap_max_slots > GapLimitSlots || gap_max_slots_paced > GapLimitSlots)
        fail($sformatf("a gap between DPs above %0d symbol slots", GapLimitSlots));
      if (rate < BulkTargetGBps) fail($sformatf("%0.3f GB/s below %0.2f GB/s", rate, BulkTargetGBps));
      if (two_reads_open == 0) fail("the next read never overlapped the one before");
    end else begin
      string lanes_line;
      $display("%s: %0d headers, %0d link commands, %0d LUP, %0d DPPEND, %0d DPPABORT, %0d withdrawn",
               test_name, headers_seen, lcmds_seen, idle_cmds, ends_good, edb_wire, withdrawn);
      $display("%s: %0d words held by tx_ready_i, %0d read aborts, %0d cycles with two reads open",
               test_name, held_words, read_aborts, two_reads_open);
      $display("%s: %0d exits from U0, %0d of them with two reads open", test_name, exits, exits_two_reads);
      if (LANES > LNH_LANES && exits_two_reads == 0) fail("no exit from U0 with two reads open");
      for (int lane = 0; lane < LANES; lane++) begin
        lanes_line = $sformatf("%s %0d/%0d/%0d/%0d", lanes_line, lane_hdr[lane], lane_lcmd[lane],
                               lane_sdp[lane], lane_end[lane]);
        if (lane_hdr[lane] == 0) fail($sformatf("no header started in lane %0d", lane));
        if (lane_lcmd[lane] == 0) fail($sformatf("no link command started in lane %0d", lane));
        if (lane_sdp[lane] == 0) fail($sformatf("no SDPSTART in lane %0d", lane));
        if (lane_end[lane] == 0) fail($sformatf("no DPPEND or DPPABORT in lane %0d", lane));
      end
      $display("%s: starts per lane (header/command/SDPSTART/end):%s", test_name, lanes_line);
      for (int c = 1; c <= int'(LANES); c++) begin
        if (count_seen[c] == 0) fail($sformatf("no word of %0d symbols", c));
      end
      if (idle_cmds == 0) fail("no LUP after the idle interval");
      if (withdrawn == 0) fail("no header withdrawn by LRTY");
      if (held_words == 0) fail("no word held by tx_ready_i");
      foreach (packets[i]) begin
        if (packets[i].plan == PlanStall) aborts_expected++;
      end
      if (aborts_expected == 0 || edb_wire <= aborts_expected) fail("the mix missed stalled or bad reads");
    end

    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
