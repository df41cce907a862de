module lnh_rx_deframer
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_LANES,
    parameter type sym_t = lnh_rx_sym_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          link_reset_i,
    input  logic          u0_entry_i,
    input  lnh_speed_e    speed_i,
    input  sym_t          sym_i,
    input  logic          bind_valid_i,
    input  logic [LNH_TAG_W-1:0] bind_tag_i,
    input  logic          bind_accept_i,
    input  logic          ignore_set_i,
    output lnh_rx_hdr_t   hdr_o,
    output logic          hdr_valid_o,
    output lnh_lc_info_t  lc_o,
    output logic          lc_valid_o,
    output lnh_dpp_beat_t dpp_o,
    output logic          dpp_valid_o,
    output logic          lcmd_drop_o,
    output logic          dpp_bad_o,
    output logic          hdr_busy_o
);

  // the buffer keeps at most three symbols that could still start a set, plus a full word
  localparam int unsigned Slots = LANES + 3;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned PosW = CountW + 2;
  localparam int unsigned HdrBytes = 16;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned BeatCountW = 4;
  localparam int unsigned ByteCountW = 11;
  localparam int unsigned SkipW = 12;
  localparam int unsigned LcwDfBit = 26;
  localparam logic [ByteCountW-1:0] MaxDppBytes = ByteCountW'(LNH_MAX_DPP + 4);

  // a byte as parsed, with its K flag on top
  typedef logic [8:0] byte_t;

  typedef enum logic [2:0] {
    StHunt,
    StHdr,
    StReplica,
    StLcmd,
    StDpp,
    StDrop,
    StSkip
  } state_e;

  function automatic logic [PosW-1:0] min_pos(logic [PosW-1:0] a, logic [PosW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // nothing arrives outside U0, so a packet cut off by the exit from U0 is dropped at the next entry
  logic restart;
  assign restart = link_reset_i || u0_entry_i;

  // skp removal and realignment

  logic [Slots-1:0][7:0] buf_data;
  lnh_kind_e [Slots-1:0] buf_kind;
  logic [CountW-1:0] count;
  logic [CountW-1:0] consume;
  logic lead_in;
  logic lead_held;

  lnh_rx_align #(
      .LANES(LANES),
      .sym_t(sym_t)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .restart_i   (restart),
      .sym_i       (sym_i),
      .consume_i   (consume),
      .data_o      (buf_data),
      .kind_o      (buf_kind),
      .count_o     (count),
      .lead_in_o   (lead_in),
      .lead_o      (lead_held)
  );

  // bytes with their K flag

  byte_t [Slots-1:0] slot;
  logic  [ PosW-1:0] count_pos;

  always_comb begin
    for (int s = 0; s < Slots; s++) slot[s] = {buf_kind[s] != LNH_K_DATA, buf_data[s]};
    count_pos = PosW'(count);
  end

  // bytes taken into a header, replica or link command register, first byte at buffer position at

  function automatic byte_t [HdrBytes-1:0] take(byte_t [HdrBytes-1:0] current,
                                                byte_t [Slots-1:0] slots, logic [PosW-1:0] at,
                                                logic [PosW-1:0] from, logic [PosW-1:0] bytes);
    byte_t [HdrBytes-1:0] result;
    result = current;
    for (int j = 0; j < HdrBytes; j++) begin
      for (int s = 0; s < Slots; s++) begin
        if (j >= int'(from) && j < int'(from) + int'(bytes) && s == int'(at) + j - int'(from)) begin
          result[j] = slots[s];
        end
      end
    end
    return result;
  endfunction

  function automatic byte_t [WordBytes-1:0] take_word(
      byte_t [WordBytes-1:0] current, byte_t [Slots-1:0] slots, logic [PosW-1:0] at,
      logic [PosW-1:0] from, logic [PosW-1:0] bytes);
    byte_t [WordBytes-1:0] result;
    result = current;
    for (int j = 0; j < WordBytes; j++) begin
      for (int s = 0; s < Slots; s++) begin
        if (j >= int'(from) && j < int'(from) + int'(bytes) && s == int'(at) + j - int'(from)) begin
          result[j] = slots[s];
        end
      end
    end
    return result;
  endfunction

  function automatic logic any_k(byte_t [HdrBytes-1:0] bytes);
    logic k;
    k = 1'b0;
    for (int j = 0; j < HdrBytes; j++) k = k || bytes[j][8];
    return k;
  endfunction

  // parser

  state_e state_q;
  logic [PosW-1:0] index_q;
  logic [SkipW-1:0] skip_left_q;
  logic owed_q;
  logic owed_skip_q;
  logic [LNH_LEN_W-1:0] owed_len_q;
  logic [LNH_TAG_W-1:0] owed_tag_q;
  logic [ByteCountW-1:0] byte_count_q;
  logic dph_start_q;
  logic [LNH_TAG_W-1:0] tag_q;
  byte_t [HdrBytes-1:0] hdr_q;
  byte_t [WordBytes-1:0] replica_q;
  byte_t [WordBytes-1:0] lcmd_q;

  // positions of this cycle's parse

  logic item_done;
  logic [PosW-1:0] item_left;
  logic [PosW-1:0] front_end;
  logic hunt_front;
  logic [1:0] round_found;
  lnh_kind_e [1:0] round_kind;
  logic [1:0][PosW-1:0] round_from;
  logic [1:0][PosW-1:0] round_after;
  logic [1:0][PosW-1:0] round_limit;
  logic first_cut;
  logic first_bare;
  logic [PosW-1:0] end_pos;

  lnh_rx_scan #(
      .LANES(LANES)
  ) u_scan (
      .kind_i      (buf_kind),
      .count_i     (count),
      .hdr_i       (state_q == StHdr),
      .replica_i   (state_q == StReplica),
      .lcmd_i      (state_q == StLcmd),
      .skip_i      (state_q == StSkip),
      .index_i     (index_q),
      .dph_start_i (dph_start_q),
      .skip_left_i (skip_left_q),
      .owed_i      (owed_q),
      .owed_skip_i (owed_skip_q),
      .owed_len_i  (owed_len_q),
      .item_done_o (item_done),
      .item_left_o (item_left),
      .front_end_o (front_end),
      .hunt_front_o(hunt_front),
      .found_o     (round_found),
      .kind_o      (round_kind),
      .from_o      (round_from),
      .after_o     (round_after),
      .limit_o     (round_limit),
      .first_cut_o (first_cut),
      .first_bare_o(first_bare),
      .end_o       (end_pos)
  );

  assign consume = CountW'(end_pos);

  // effects of the parse

  state_e state;
  logic [PosW-1:0] index;
  logic [SkipW-1:0] skip_left;
  logic owed;
  logic owed_skip;
  logic [LNH_LEN_W-1:0] owed_len;
  logic [LNH_TAG_W-1:0] owed_tag;
  logic [ByteCountW-1:0] byte_count;
  logic dph_start;
  logic [LNH_TAG_W-1:0] tag;

  logic [PosW-1:0] hdr_left;
  logic [PosW-1:0] take_bytes;
  logic [PosW-1:0] pos;
  logic hunt_on;
  lnh_kind_e set_kind;
  logic [ByteCountW:0] byte_sum;

  byte_t [HdrBytes-1:0] hdr_done;
  byte_t [HdrBytes-1:0] hdr_d;
  byte_t [WordBytes-1:0] replica_d;
  byte_t [WordBytes-1:0] lcmd_done;
  byte_t [WordBytes-1:0] lcmd_d;
  logic [PosW-1:0] hdr_last_pos;
  logic hdr_done_plain;

  logic rec_issue;
  logic lc_early;
  logic lc_late;
  lnh_rx_hdr_t rec_next;
  logic [31:0] hdr_word3;
  logic [15:0] replica_a;
  logic [15:0] replica_b;
  logic [31:0] lcmd_word;
  logic [3:0] lcmd_kerr;
  logic lc_issue;
  logic lc_drop;
  lnh_lc_info_t lc_next;

  logic [PosW-1:0] data_at;
  logic [PosW-1:0] data_from;
  logic [PosW-1:0] data_bytes;
  logic ev_valid_d;
  logic ev_start_d;
  logic ev_stop_d;
  logic ev_check_d;
  logic ev_quiet_d;
  logic ev_drop_d;
  logic ev_extra_d;
  logic [LANES-1:0] ev_kerr_d;
  logic [LNH_TAG_W-1:0] ev_tag_d;
  logic [LANES-1:0][7:0] ev_data_d;
  logic [1:0] drop_set;
  logic [1:0] drop_count;
  logic pulse_first;
  logic ignore_q;
  logic ignore;
  logic rec_failed;
  logic lrty_seen;

  always_comb begin
    state = state_q;
    index = index_q;
    skip_left = skip_left_q;
    owed = owed_q;
    owed_skip = owed_skip_q;
    owed_len = owed_len_q;
    owed_tag = owed_tag_q;
    byte_count = byte_count_q;
    dph_start = dph_start_q;
    tag = tag_q;
    hdr_left = PosW'(HdrBytes) - index_q;
    take_bytes = '0;
    pos = '0;
    hunt_on = 1'b0;
    set_kind = LNH_K_DATA;
    byte_sum = '0;
    hdr_done = hdr_q;
    hdr_d = hdr_q;
    replica_d = replica_q;
    lcmd_done = lcmd_q;
    lcmd_d = lcmd_q;
    hdr_last_pos = '0;
    hdr_done_plain = 1'b0;
    rec_issue = 1'b0;
    rec_next = '0;
    lc_early = 1'b0;
    lc_late = 1'b0;
    // a stream open at the start takes data from the front, one opened by the first set right after it
    data_at = (state_q == StDpp) ? '0 : round_after[0];
    data_from = '0;
    data_bytes = '0;
    ev_start_d = 1'b0;
    ev_stop_d = 1'b0;
    ev_check_d = 1'b0;
    ev_quiet_d = 1'b0;
    ev_tag_d = owed_tag_q;
    drop_set = '0;
    pulse_first = 1'b0;

    // the item in progress takes the front of the buffer

    unique case (state_q)
      StHdr: begin
        hdr_done = take(hdr_q, slot, '0, index_q, min_pos(hdr_left, count_pos));
        hdr_d = hdr_done;
        if (count_pos < hdr_left) begin
          index = index_q + count_pos;
        end else begin
          index = '0;
          hdr_last_pos = hdr_left - 1'b1;
          if (dph_start_q) begin
            take_bytes = min_pos(PosW'(WordBytes), count_pos - hdr_left);
            replica_d  = take_word(replica_q, slot, hdr_left, '0, take_bytes);
            if (take_bytes == PosW'(WordBytes)) begin
              rec_issue = 1'b1;
              state = StHunt;
            end else begin
              index = take_bytes;
              state = StReplica;
            end
          end else begin
            rec_issue = 1'b1;
            hdr_done_plain = 1'b1;
            state = StHunt;
          end
        end
      end
      StReplica: begin
        replica_d = take_word(replica_q, slot, '0, index_q, min_pos(item_left, count_pos));
        if (item_done) begin
          index = '0;
          rec_issue = 1'b1;
          state = StHunt;
        end else begin
          index = index_q + count_pos;
        end
      end
      StLcmd: begin
        lcmd_done = take_word(lcmd_q, slot, '0, index_q, min_pos(item_left, count_pos));
        lcmd_d = lcmd_done;
        if (item_done) begin
          index = '0;
          lc_early = 1'b1;
          state = StHunt;
        end else begin
          index = index_q + count_pos;
        end
      end
      StSkip: begin
        skip_left = skip_left_q - SkipW'(front_end);
        if (item_done) state = StHunt;
      end
      default: ;
    endcase

    // header record, the stream it owes follows the next sdp

    hdr_word3 = {hdr_done[15][7:0], hdr_done[14][7:0], hdr_done[13][7:0], hdr_done[12][7:0]};
    for (int j = 0; j < HdrBytes; j++) rec_next.hdr[j/4][8*(j%4)+:8] = hdr_done[j][7:0];
    rec_next.k_err = any_k(hdr_done);
    rec_next.crc16_ok = (hdr_word3[15:0] == lnh_crc16(rec_next.hdr[2:0]));
    rec_next.crc5_ok = (hdr_word3[31:27] == lnh_crc5(hdr_word3[26:16]));
    rec_next.dph_start = dph_start_q;
    rec_next.dph = dph_start_q ||
        (rec_next.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_DPH && !hdr_word3[LcwDfBit]);
    replica_a = {replica_d[1][7:0], replica_d[0][7:0]};
    replica_b = {replica_d[3][7:0], replica_d[2][7:0]};
    rec_next.replica_ok = dph_start_q && !(|{replica_d[3][8], replica_d[2][8], replica_d[1][8], replica_d[0][8]}) &&
        (speed_i == LNH_GEN2) && (replica_a == replica_b) && lnh_lc_word_ok(replica_a);
    rec_next.replica_len = dph_start_q ? replica_a[LNH_LEN_W-1:0] : '0;
    rec_next.tag = tag_q;

    // a header that fails its check starts the wait for LRTY at once, rx_ack reports the other causes later
    rec_failed = !rec_next.crc16_ok || !rec_next.crc5_ok || rec_next.k_err;
    ignore = ignore_q || ignore_set_i || (rec_issue && rec_failed);

    if (rec_issue) begin
      tag = tag_q + 1'b1;
      owed = rec_next.dph;
      owed_tag = tag_q;
      ev_tag_d = tag_q;
      owed_skip = rec_next.replica_ok &&
          (!rec_next.crc16_ok || !rec_next.crc5_ok || rec_next.k_err);
      owed_len = rec_next.replica_len;
    end

    // up to two framing sets

    hunt_on = hunt_front;
    for (int round = 0; round < 2; round++) begin
      if (hunt_on) begin
        pos = round_from[round];

        // data ahead of the set
        if (state == StDpp && round_limit[round] != pos) begin
          byte_sum = {1'b0, byte_count} + (ByteCountW + 1)'(round_limit[round] - pos);
          if (byte_sum > {1'b0, MaxDppBytes}) begin
            ev_stop_d = 1'b1;
            state = StDrop;
          end else begin
            byte_count = byte_sum[ByteCountW-1:0];
            data_bytes = round_limit[round] - pos;
            data_from  = pos;
          end
        end
        hunt_on = 1'b0;

        if (round_found[round]) begin
          set_kind = round_kind[round];
          pos = round_after[round];
          if (state == StDpp) begin
            ev_stop_d  = 1'b1;
            ev_check_d = (set_kind == LNH_K_END);
          end
          if (owed && set_kind != LNH_K_SDP) begin
            ev_start_d = 1'b1;
            ev_stop_d = 1'b1;
            owed = 1'b0;
          end
          if (set_kind inside {LNH_K_SHP, LNH_K_DPHP}) begin
            state = StHdr;
            dph_start = (set_kind == LNH_K_DPHP) && speed_i == LNH_GEN2;
          end else if (set_kind == LNH_K_SLC) begin
            state = StLcmd;
          end else if (set_kind == LNH_K_SDP) begin
            if (owed) begin
              owed = 1'b0;
              ev_start_d = 1'b1;
              // the dpp of a header that failed is not counted, whatever it holds
              if (owed_skip) begin
                ev_stop_d = 1'b1;
                ev_quiet_d = 1'b1;
                skip_left = SkipW'(owed_len) + SkipW'(4);
                state = StSkip;
              end else begin
                byte_count = '0;
                state = StDpp;
              end
            end else begin
              drop_set[round] = 1'b1;
              state = StDrop;
            end
          end else begin
            state = StHunt;
          end
          if (round == 0) pulse_first = ev_stop_d || drop_set[0];
          hunt_on = (round == 0) && first_bare;

          // the item that the set starts, unless the set ends the cycle
          index   = '0;
          if (!(round == 0 && first_cut)) begin
            if (state == StHdr) begin
              take_bytes = count_pos - pos;
              hdr_d = take(hdr_done, slot, pos, '0, take_bytes);
              index = take_bytes;
            end
            if (state == StLcmd) begin
              take_bytes = min_pos(PosW'(WordBytes), count_pos - pos);
              lcmd_d = take_word(lcmd_done, slot, pos, '0, take_bytes);
              index = take_bytes;
              if (take_bytes == PosW'(WordBytes)) begin
                index   = '0;
                lc_late = 1'b1;
                state   = StHunt;
              end
            end
            if (state == StSkip) begin
              skip_left = skip_left - SkipW'(end_pos - pos);
              if (skip_left == '0) state = StHunt;
            end
          end
        end
      end
    end

    // link command copies
    lcmd_word = '0;
    lcmd_kerr = '0;
    for (int j = 0; j < WordBytes; j++) begin
      lcmd_word[8*j+:8] = lc_late ? lcmd_d[j][7:0] : lcmd_done[j][7:0];
      lcmd_kerr[j] = lc_late ? lcmd_d[j][8] : lcmd_done[j][8];
    end
    lc_issue = 1'b0;
    lc_drop  = 1'b0;
    lc_next  = '0;
    if (lc_early || lc_late) begin
      if (!(|lcmd_kerr[1:0]) && lnh_lc_word_ok(lcmd_word[15:0])) begin
        lc_issue = 1'b1;
        lc_next  = lcmd_word[10:0];
        if (!(|lcmd_kerr[3:2]) && lnh_lc_word_ok(
                lcmd_word[31:16]
            ) && lcmd_word[31:16] != lcmd_word[15:0]) begin
          lc_issue = 1'b0;
          lc_drop  = 1'b1;
        end
      end else if (!(|lcmd_kerr[3:2]) && lnh_lc_word_ok(lcmd_word[31:16])) begin
        lc_issue = 1'b1;
        lc_next  = lcmd_word[26:16];
      end else begin
        lc_drop = 1'b1;
      end
    end

    // stream data
    ev_data_d = '0;
    ev_kerr_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < Slots; s++) begin
        if (s == int'(data_at) + lane) {ev_kerr_d[lane], ev_data_d[lane]} = slot[s];
      end
    end

    // no dpp is counted while the receiver ignores headers and dpps until LRTY
    lrty_seen = lc_issue && (lnh_lc_kind(lc_next) == LNH_LC_K_LRTY);
    drop_count = (ignore && !lrty_seen) ? 2'b00 : drop_set;

    // a drop in the set that also ends a stream gives one pulse with it, a drop in another set its own
    ev_drop_d  = |drop_count;
    ev_extra_d = pulse_first && drop_count[1];
    if (ev_extra_d) ev_drop_d = drop_count[0];

    // a restart closes whatever stream is owed or open
    if (restart) begin
      rec_issue = 1'b0;
      lc_issue = 1'b0;
      lc_drop = 1'b0;
      data_bytes = '0;
      ev_kerr_d = '0;
      ev_start_d = owed_q;
      ev_stop_d = owed_q || (state_q == StDpp);
      ev_check_d = 1'b0;
      ev_quiet_d = link_reset_i;
      ev_drop_d = 1'b0;
      ev_extra_d = 1'b0;
      ev_tag_d = owed_tag_q;
    end

    ev_valid_d = (data_bytes != '0) || ev_start_d || ev_stop_d || ev_drop_d || ev_extra_d;
  end

  // parser state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StHunt;
      index_q      <= '0;
      skip_left_q  <= '0;
      owed_q       <= 1'b0;
      owed_skip_q  <= 1'b0;
      owed_len_q   <= '0;
      owed_tag_q   <= '0;
      byte_count_q <= '0;
      dph_start_q  <= 1'b0;
      tag_q        <= '0;
      ignore_q     <= 1'b0;
    end else if (restart) begin
      state_q      <= StHunt;
      index_q      <= '0;
      skip_left_q  <= '0;
      owed_q       <= 1'b0;
      owed_skip_q  <= 1'b0;
      owed_len_q   <= '0;
      owed_tag_q   <= '0;
      byte_count_q <= '0;
      dph_start_q  <= 1'b0;
      ignore_q     <= 1'b0;
      if (link_reset_i) tag_q <= '0;
    end else begin
      state_q      <= state;
      index_q      <= index;
      skip_left_q  <= skip_left;
      owed_q       <= owed;
      owed_skip_q  <= owed_skip;
      owed_len_q   <= owed_len;
      owed_tag_q   <= owed_tag;
      byte_count_q <= byte_count;
      dph_start_q  <= dph_start;
      tag_q        <= tag;
      ignore_q     <= ignore && !lrty_seen;
    end
  end

  always_ff @(posedge clk_i) begin
    hdr_q     <= hdr_d;
    replica_q <= replica_d;
    lcmd_q    <= lcmd_d;
  end

  // records and link commands

  logic hdr_valid_q;
  lnh_rx_hdr_t rec_q;
  logic lc_valid_q;
  lnh_lc_info_t lc_q;
  logic lcmd_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      lc_valid_q  <= 1'b0;
      lcmd_drop_q <= 1'b0;
    end else begin
      hdr_valid_q <= rec_issue;
      lc_valid_q  <= lc_issue;
      lcmd_drop_q <= lc_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_issue) rec_q <= rec_next;
    // the copy checks come too late for an enable, and a dropped command leaves lc_valid_o low
    if (lc_early || lc_late) lc_q <= lc_next;
  end

  assign hdr_o       = rec_q;
  assign hdr_valid_o = hdr_valid_q;
  assign lc_o        = lc_q;
  assign lc_valid_o  = lc_valid_q;
  assign lcmd_drop_o = lcmd_drop_q;

  // header on its way in

  // A start symbol raises the flag two cycles before the parser can see its set, so the framer learns of a
  // header early enough to hold a start that would otherwise leave ahead of its acknowledgment.
  logic hdr_busy_q;
  logic hdr_parse;

  // a header in progress, its record in this cycle, or a header set found in this cycle, taken from the scan
  // rather than from the parser's next state, which comes later
  assign hdr_parse = (state_q inside {StHdr, StReplica}) ||
      (round_found[0] && (round_kind[0] inside {LNH_K_SHP, LNH_K_DPHP})) ||
      (round_found[1] && (round_kind[1] inside {LNH_K_SHP, LNH_K_DPHP}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_busy_q <= 1'b0;
    end else if (restart) begin
      hdr_busy_q <= 1'b0;
    end else begin
      hdr_busy_q <= lead_in || lead_held || hdr_parse;
    end
  end

  assign hdr_busy_o = hdr_busy_q;

  // stream events

  logic ev_valid_q;
  logic [LANES-1:0][7:0] ev_data_q;
  logic [BeatCountW-1:0] ev_count_q;
  logic [LANES-1:0] ev_kerr_q;
  logic ev_start_q;
  logic ev_stop_q;
  logic ev_check_q;
  logic ev_quiet_q;
  logic ev_drop_q;
  logic ev_extra_q;
  logic [LNH_TAG_W-1:0] ev_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    // no enable, because whether an event is due waits for the record checks
    ev_data_q  <= ev_data_d;
    ev_count_q <= BeatCountW'(data_bytes);
    ev_kerr_q  <= ev_kerr_d;
    ev_start_q <= ev_start_d;
    ev_stop_q  <= ev_stop_d;
    ev_check_q <= ev_check_d;
    ev_quiet_q <= ev_quiet_d;
    ev_drop_q  <= ev_drop_d;
    ev_extra_q <= ev_extra_d;
    ev_tag_q   <= ev_tag_d;
  end

  lnh_rx_dpp_strip #(
      .LANES(LANES)
  ) u_strip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid_q),
      .ev_data_i  (ev_data_q),
      .ev_count_i (ev_count_q),
      .ev_kerr_i  (ev_kerr_q),
      .ev_start_i (ev_start_q),
      .ev_stop_i  (ev_stop_q),
      .ev_check_i (ev_check_q),
      .ev_quiet_i (ev_quiet_q),
      .ev_drop_i  (ev_drop_q),
      .ev_extra_i (ev_extra_q),
      .ev_tag_i   (ev_tag_q),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .dpp_o      (dpp_o),
      .dpp_valid_o(dpp_valid_o),
      .dpp_bad_o  (dpp_bad_o)
  );

`ifndef LNH_NO_SVA
  // one output kind per cycle
  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hdr_valid_o && lc_valid_o));
  a_one_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rec_issue && (lc_early || lc_late)));
  a_no_lcmd_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lc_late |-> !owed);

  // a header or link command in progress has taken everything before, so at most one word is buffered
  a_hdr_parse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restart |-> hdr_parse == (rec_issue || (state inside {StHdr, StReplica})));
  a_item_front :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StHdr, StReplica, StLcmd} |-> int'(count) <= LANES);

  // a header cannot complete in the cycle its set is found, and nothing can start after a second set
  a_hdr_after_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_found[0] && (round_kind[0] inside {LNH_K_SHP, LNH_K_DPHP}) |->
      count_pos < round_after[0] + PosW'(HdrBytes));
  a_two_sets_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_found[1] |-> round_after[1] >= PosW'(LANES) && state != StSkip);
  a_end_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart |-> end_pos <= count_pos);
  a_data_at :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_bytes != '0 |-> data_at == data_from);

  a_stream_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_start_d && !restart |-> owed_q || (rec_issue && rec_next.dph));
  a_no_record_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_issue |-> !owed_q);
  a_dpp_bytes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) byte_count_q <= MaxDppBytes);

  // entry to U0 starts from an empty buffer
  a_restart_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u0_entry_i |=> state_q == StHunt && count == '0 && !owed_q);

  // the verdict on a bad stream reads the bind of the stream's own record
  logic [2**LNH_TAG_W-1:0] bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      if (rec_issue) bound_q[tag_q] <= 1'b0;
      if (bind_valid_i) bound_q[bind_tag_i] <= 1'b1;
    end
  end

  a_verdict_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_strip.verdict_q[u_strip.VerdictLag-1] |-> bound_q[u_strip.verdict_tag_q[u_strip.VerdictLag-1]]);

  a_skip_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_left_q <= SkipW'(2 ** LNH_LEN_W + 3));
  a_index_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) index_q < PosW'(HdrBytes));

  // a header record without a replica follows its last symbol on sym_i by the lag that port 0's itp
  // stamps rely on
  a_record_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart)
      hdr_done_plain |-> u_align.cycle_q - u_align.cycle_of_q[hdr_last_pos] ==
      4'(LNH_RX_RECORD_LAG - 1));
`endif

endmodule
