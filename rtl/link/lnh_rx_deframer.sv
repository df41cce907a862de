module lnh_rx_deframer
  import lnh_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          link_reset_i,
    input  logic          u0_entry_i,
    input  lnh_speed_e    speed_i,
    input  logic          tick_i,
    input  lnh_rx_sym_t   sym_i,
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

  localparam int unsigned NumSets = 6;
  localparam int unsigned SetShp = 0;
  localparam int unsigned SetDphp = 1;
  localparam int unsigned SetSdp = 2;
  localparam int unsigned SetEnd = 3;
  localparam int unsigned SetEdb = 4;
  localparam int unsigned SetSlc = 5;

  // seven slots hold the worst case of three leftover symbols plus a full word
  localparam int unsigned BufSlots = 7;
  localparam int unsigned CountW = 3;
  localparam int unsigned ByteCountW = 11;
  localparam int unsigned SkipW = 12;
  localparam int unsigned LcwDfBit = 26;
  localparam logic [ByteCountW-1:0] MaxDppBytes = ByteCountW'(LNH_MAX_DPP + 4);

  typedef struct packed {
    logic [7:0]         data;
    logic               is_data;
    logic               is_epf;
    logic [NumSets-1:0] lead;
  } sym_t;

  typedef enum logic [2:0] {
    StHunt,
    StHdr,
    StReplica,
    StLcmd,
    StDpp,
    StDrop,
    StSkip
  } state_e;

  function automatic sym_t classify(logic [7:0] data, lnh_kind_e kind);
    sym_t sym;
    sym.data = data;
    sym.is_data = (kind == LNH_K_DATA);
    sym.is_epf = (kind == LNH_K_EPF);
    sym.lead[SetShp] = (kind == LNH_K_SHP);
    sym.lead[SetDphp] = (kind == LNH_K_DPHP);
    sym.lead[SetSdp] = (kind == LNH_K_SDP);
    sym.lead[SetEnd] = (kind == LNH_K_END);
    sym.lead[SetEdb] = (kind == LNH_K_EDB);
    sym.lead[SetSlc] = (kind == LNH_K_SLC);
    return sym;
  endfunction

  function automatic logic three_of_four(logic a, logic b, logic c, logic d);
    return (a && b && c) || (a && b && d) || (a && c && d) || (b && c && d);
  endfunction

  // common port signals this unit has no use for
  logic unused_inputs;
  assign unused_inputs = tick_i;

  // nothing arrives outside U0, so a packet cut off by the exit from U0 is dropped at the next entry
  logic restart;
  assign restart = link_reset_i || u0_entry_i;

  // skp removal

  sym_t [LNH_LANES-1:0] in_sym;
  logic [LNH_LANES-1:0] in_keep;
  sym_t [LNH_LANES-1:0] packed_sym;
  logic [CountW-1:0] packed_count;

  always_comb begin
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      in_sym[lane]  = classify(sym_i.word.data[lane], sym_i.word.kind[lane]);
      in_keep[lane] = sym_i.valid && (sym_i.word.kind[lane] != LNH_K_SKP);
    end
  end

  always_comb begin
    packed_sym   = '0;
    packed_count = '0;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      if (in_keep[lane]) begin
        packed_sym[packed_count[1:0]] = in_sym[lane];
        packed_count = packed_count + 1'b1;
      end
    end
  end

  sym_t [LNH_LANES-1:0] pack_q;
  logic [CountW-1:0] pack_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q <= '0;
    end else if (link_reset_i) begin
      pack_count_q <= '0;
    end else begin
      pack_count_q <= packed_count;
    end
  end

  always_ff @(posedge clk_i) begin
    pack_q <= packed_sym;
  end

  // realignment buffer, slot 0 always holds the next unparsed symbol

  sym_t [BufSlots-1:0] buf_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] consume;
  sym_t [BufSlots-1:0] buf_next;
  logic [CountW-1:0] count_next;
  logic [CountW:0] kept;

  always_comb begin
    kept = {1'b0, count_q} - {1'b0, consume};
    count_next = CountW'(kept + {1'b0, pack_count_q});
    for (int slot = 0; slot < BufSlots; slot++) begin
      buf_next[slot] = '0;
      if (slot + int'(consume) < int'(count_q)) begin
        buf_next[slot] = buf_q[slot+int'(consume)];
      end else begin
        for (int lane = 0; lane < LNH_LANES; lane++) begin
          if (slot == int'(kept) + lane && lane < int'(pack_count_q)) begin
            buf_next[slot] = pack_q[lane];
          end
        end
      end
    end
  end

  // framing sets at the four offsets

  logic [LNH_LANES-1:0][NumSets-1:0] set_hit;
  logic [LNH_LANES-1:0] offset_hit;
  logic set_found;
  logic [1:0] set_offset;
  logic [NumSets-1:0] set_found_kind;
  logic [2:0] safe_bytes;
  logic [SkipW-1:0] skip_left_q;
  logic [LNH_LANES-1:0] skip_mask;
  logic skip_found;
  logic [1:0] skip_offset;

  always_comb begin
    for (int offset = 0; offset < LNH_LANES; offset++) begin
      for (int kind = 0; kind < NumSets; kind++) begin
        set_hit[offset][kind] = (offset + 4 <= int'(count_q)) && three_of_four(
          buf_q[offset].lead[kind],
          buf_q[offset+1].lead[kind],
          buf_q[offset+2].lead[kind],
          buf_q[offset+3].is_epf
        );
      end
      offset_hit[offset] = |set_hit[offset];
    end
    set_found  = |offset_hit;
    set_offset = 2'd0;
    for (int offset = LNH_LANES - 1; offset >= 0; offset--) begin
      if (offset_hit[offset]) set_offset = 2'(offset);
    end
    set_found_kind = set_hit[set_offset];

    skip_mask = '1;
    for (int offset = 0; offset < LNH_LANES; offset++) begin
      if (offset < int'(skip_left_q[1:0])) skip_mask[offset] = 1'b0;
    end
    skip_found  = |(offset_hit & skip_mask);
    skip_offset = 2'd0;
    for (int offset = LNH_LANES - 1; offset >= 0; offset--) begin
      if (offset_hit[offset] && skip_mask[offset]) skip_offset = 2'(offset);
    end
    if (count_q >= 3'd7) begin
      safe_bytes = 3'd4;
    end else if (count_q > 3'd3) begin
      safe_bytes = count_q - 3'd3;
    end else begin
      safe_bytes = 3'd0;
    end
  end

  // word at the front of the buffer

  logic [31:0] front_word;
  logic [LNH_LANES-1:0] front_kerr;
  logic front_full;
  logic front_df;

  always_comb begin
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      front_word[8*lane+:8] = buf_q[lane].data;
      front_kerr[lane] = !buf_q[lane].is_data;
    end
    front_full = (count_q >= 3'd4);
    front_df   = front_word[LcwDfBit];
  end

  // header checks

  logic [2:0][31:0] hdr_words_q;
  logic hdr_kerr_q;
  logic dph_start_q;
  logic [1:0] hdr_index_q;
  logic [LNH_TAG_W-1:0] tag_q;
  lnh_rx_hdr_t held_q;
  lnh_rx_hdr_t word3_record;
  logic [15:0] replica_a;
  logic [15:0] replica_b;
  logic replica_good;

  always_comb begin
    word3_record.hdr = {front_word, hdr_words_q[2], hdr_words_q[1], hdr_words_q[0]};
    word3_record.k_err = hdr_kerr_q || (|front_kerr);
    word3_record.crc16_ok = (front_word[15:0] ==
                             lnh_crc16({hdr_words_q[2], hdr_words_q[1], hdr_words_q[0]}));
    word3_record.crc5_ok = (front_word[31:27] == lnh_crc5(front_word[26:16]));
    word3_record.dph_start = dph_start_q;
    word3_record.dph = dph_start_q ||
        (hdr_words_q[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_DPH && !front_df);
    word3_record.replica_ok = 1'b0;
    word3_record.replica_len = '0;
    word3_record.tag = tag_q;

    replica_a = front_word[15:0];
    replica_b = front_word[31:16];
    replica_good = (speed_i == LNH_GEN2) && !(|front_kerr) && (replica_a == replica_b) &&
        lnh_lc_word_ok(replica_a);
  end

  // parser

  state_e state_q;
  state_e state_d;
  logic owed_q;
  logic owed_d;
  logic owed_skip_q;
  logic owed_skip_d;
  logic [LNH_LEN_W-1:0] owed_len_q;
  logic [LNH_LEN_W-1:0] owed_len_d;
  logic [LNH_TAG_W-1:0] owed_tag_q;
  logic [LNH_TAG_W-1:0] owed_tag_d;
  logic [ByteCountW-1:0] byte_count_q;
  logic [ByteCountW-1:0] byte_count_d;
  logic [SkipW-1:0] skip_left_d;
  logic [1:0] hdr_index_d;
  logic hdr_kerr_d;
  logic dph_start_d;
  logic [LNH_TAG_W-1:0] tag_d;
  logic store_word;

  logic take_set;
  logic [NumSets-1:0] set_kind;
  logic [2:0] data_bytes;
  logic feed_dpp;
  logic stream_open;
  logic [ByteCountW:0] byte_sum;
  logic [SkipW-1:0] skip_take;

  logic rec_issue;
  lnh_rx_hdr_t rec_next;
  logic hold_record;
  logic lc_issue;
  logic lc_drop;
  lnh_lc_info_t lc_next;

  logic ev_valid_d;
  logic [2:0] ev_count_d;
  logic ev_kerr_d;
  logic ev_start_d;
  logic ev_stop_d;
  logic ev_check_d;
  logic ev_quiet_d;
  logic ev_drop_d;

  always_comb begin
    state_d = state_q;
    owed_d = owed_q;
    owed_skip_d = owed_skip_q;
    owed_len_d = owed_len_q;
    owed_tag_d = owed_tag_q;
    byte_count_d = byte_count_q;
    skip_left_d = skip_left_q;
    hdr_index_d = hdr_index_q;
    hdr_kerr_d = hdr_kerr_q;
    dph_start_d = dph_start_q;
    tag_d = tag_q;
    store_word = 1'b0;
    consume = '0;
    take_set = 1'b0;
    set_kind = '0;
    data_bytes = '0;
    feed_dpp = 1'b0;
    byte_sum = '0;
    skip_take = '0;
    rec_issue = 1'b0;
    rec_next = word3_record;
    hold_record = 1'b0;
    lc_issue = 1'b0;
    lc_drop = 1'b0;
    lc_next = '0;
    ev_count_d = '0;
    ev_kerr_d = 1'b0;
    ev_start_d = 1'b0;
    ev_stop_d = 1'b0;
    ev_check_d = 1'b0;
    ev_quiet_d = 1'b0;
    ev_drop_d = 1'b0;

    unique case (state_q)
      StHunt, StDpp, StDrop: begin
        if (set_found) begin
          take_set   = 1'b1;
          set_kind   = set_found_kind;
          data_bytes = {1'b0, set_offset};
        end else begin
          data_bytes = safe_bytes;
        end
        feed_dpp = (state_q == StDpp);
        consume  = data_bytes + (take_set ? 3'd4 : 3'd0);
      end

      StSkip: begin
        // the last skipped bytes are followed by a normal hunt, which keeps the buffer from growing
        if (skip_left_q < SkipW'(4) && SkipW'(count_q) >= skip_left_q) begin
          state_d = StHunt;
          if (skip_found) begin
            take_set = 1'b1;
            set_kind = set_hit[skip_offset];
            consume  = {1'b0, skip_offset} + 3'd4;
          end else if (safe_bytes > CountW'(skip_left_q)) begin
            consume = safe_bytes;
          end else begin
            consume = CountW'(skip_left_q);
          end
        end else begin
          skip_take = SkipW'(count_q);
          if (skip_take > skip_left_q) skip_take = skip_left_q;
          if (skip_take > SkipW'(4)) skip_take = SkipW'(4);
          consume = CountW'(skip_take);
          skip_left_d = skip_left_q - skip_take;
          if (skip_left_d == '0) state_d = StHunt;
        end
      end

      StHdr: begin
        if (front_full) begin
          consume = 3'd4;
          store_word = 1'b1;
          hdr_kerr_d = hdr_kerr_q || (|front_kerr);
          hdr_index_d = hdr_index_q + 1'b1;
          if (hdr_index_q == 2'd3) begin
            if (dph_start_q) begin
              hold_record = 1'b1;
              state_d = StReplica;
            end else begin
              rec_issue = 1'b1;
              state_d   = StHunt;
            end
          end
        end
      end

      StReplica: begin
        if (front_full) begin
          consume = 3'd4;
          rec_next = held_q;
          rec_next.replica_ok = replica_good;
          rec_next.replica_len = replica_a[LNH_LEN_W-1:0];
          rec_issue = 1'b1;
          state_d = StHunt;
        end
      end

      StLcmd: begin
        if (front_full) begin
          consume = 3'd4;
          state_d = StHunt;
          if (!(|front_kerr[1:0]) && lnh_lc_word_ok(replica_a)) begin
            lc_issue = 1'b1;
            lc_next  = replica_a[10:0];
            if (!(|front_kerr[3:2]) && lnh_lc_word_ok(replica_b) && replica_b != replica_a) begin
              lc_issue = 1'b0;
              lc_drop  = 1'b1;
            end
          end else if (!(|front_kerr[3:2]) && lnh_lc_word_ok(replica_b)) begin
            lc_issue = 1'b1;
            lc_next  = replica_b[10:0];
          end else begin
            lc_drop = 1'b1;
          end
        end
      end

      default: state_d = StHunt;
    endcase

    // header record, the stream it owes follows the next sdp
    if (rec_issue) begin
      tag_d = tag_q + 1'b1;
      owed_d = rec_next.dph;
      owed_tag_d = tag_q;
      owed_skip_d = rec_next.replica_ok &&
          (!rec_next.crc16_ok || !rec_next.crc5_ok || rec_next.k_err);
      owed_len_d = rec_next.replica_len;
    end

    // dpp data ahead of any framing set
    stream_open = (state_q == StDpp);
    if (feed_dpp && data_bytes != '0) begin
      byte_sum = {1'b0, byte_count_q} + (ByteCountW + 1)'(data_bytes);
      if (byte_sum > {1'b0, MaxDppBytes}) begin
        stream_open = 1'b0;
        ev_stop_d = 1'b1;
        state_d = StDrop;
      end else begin
        byte_count_d = byte_sum[ByteCountW-1:0];
        ev_count_d   = data_bytes;
        for (int lane = 0; lane < LNH_LANES; lane++) begin
          if (lane < int'(data_bytes) && front_kerr[lane]) ev_kerr_d = 1'b1;
        end
      end
    end

    // framing set
    if (take_set) begin
      if (stream_open) begin
        ev_stop_d  = 1'b1;
        ev_check_d = set_kind[SetEnd];
      end
      if (owed_q && !set_kind[SetSdp]) begin
        ev_start_d = 1'b1;
        ev_stop_d  = 1'b1;
        owed_d     = 1'b0;
      end
      if (set_kind[SetShp] || set_kind[SetDphp]) begin
        state_d = StHdr;
        hdr_index_d = '0;
        hdr_kerr_d = 1'b0;
        dph_start_d = set_kind[SetDphp] && speed_i == LNH_GEN2;
      end else if (set_kind[SetSlc]) begin
        state_d = StLcmd;
      end else if (set_kind[SetSdp]) begin
        if (owed_q) begin
          owed_d = 1'b0;
          ev_start_d = 1'b1;
          if (owed_skip_q) begin
            ev_stop_d = 1'b1;
            skip_left_d = SkipW'(owed_len_q) + SkipW'(4);
            state_d = StSkip;
          end else begin
            byte_count_d = '0;
            state_d = StDpp;
          end
        end else begin
          ev_drop_d = 1'b1;
          state_d   = StDrop;
        end
      end else begin
        state_d = StHunt;
      end
    end

    // a restart closes whatever stream is owed or open
    if (restart) begin
      rec_issue = 1'b0;
      lc_issue = 1'b0;
      lc_drop = 1'b0;
      ev_count_d = '0;
      ev_kerr_d = 1'b0;
      ev_start_d = owed_q;
      ev_stop_d = owed_q || (state_q == StDpp);
      ev_check_d = 1'b0;
      ev_quiet_d = link_reset_i;
      ev_drop_d = 1'b0;
    end

    ev_valid_d = (ev_count_d != '0) || ev_start_d || ev_stop_d || ev_drop_d;
  end

  // parser state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StHunt;
      count_q      <= '0;
      owed_q       <= 1'b0;
      owed_skip_q  <= 1'b0;
      owed_len_q   <= '0;
      owed_tag_q   <= '0;
      byte_count_q <= '0;
      skip_left_q  <= '0;
      hdr_index_q  <= '0;
      hdr_kerr_q   <= 1'b0;
      dph_start_q  <= 1'b0;
      tag_q        <= '0;
    end else if (restart) begin
      state_q      <= StHunt;
      count_q      <= '0;
      owed_q       <= 1'b0;
      owed_skip_q  <= 1'b0;
      owed_len_q   <= '0;
      owed_tag_q   <= '0;
      byte_count_q <= '0;
      skip_left_q  <= '0;
      hdr_index_q  <= '0;
      hdr_kerr_q   <= 1'b0;
      dph_start_q  <= 1'b0;
      if (link_reset_i) tag_q <= '0;
    end else begin
      state_q      <= state_d;
      count_q      <= count_next;
      owed_q       <= owed_d;
      owed_skip_q  <= owed_skip_d;
      owed_len_q   <= owed_len_d;
      owed_tag_q   <= owed_tag_d;
      byte_count_q <= byte_count_d;
      skip_left_q  <= skip_left_d;
      hdr_index_q  <= hdr_index_d;
      hdr_kerr_q   <= hdr_kerr_d;
      dph_start_q  <= dph_start_d;
      tag_q        <= tag_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_next;
    if (store_word && hdr_index_q != 2'd3) begin
      hdr_words_q[hdr_index_q] <= front_word;
    end
    if (hold_record) begin
      held_q <= word3_record;
    end
  end

  // records and link commands

  logic hdr_valid_q;
  lnh_rx_hdr_t hdr_q;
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
    if (rec_issue) hdr_q <= rec_next;
    if (lc_issue) lc_q <= lc_next;
  end

  assign hdr_o       = hdr_q;
  assign hdr_valid_o = hdr_valid_q;
  assign lc_o        = lc_q;
  assign lc_valid_o  = lc_valid_q;
  assign lcmd_drop_o = lcmd_drop_q;

  // header on its way in

  // A start symbol raises the flag two cycles before the parser can see its set, so the framer learns of a
  // header early enough to hold a start that would otherwise leave ahead of its acknowledgment.
  logic lead_in;
  logic lead_pack_q;
  logic lead_buf;
  logic hdr_busy_q;

  always_comb begin
    lead_in  = 1'b0;
    lead_buf = 1'b0;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      if (in_keep[lane] && (in_sym[lane].lead[SetShp] || in_sym[lane].lead[SetDphp])) begin
        lead_in = 1'b1;
      end
    end
    for (int slot = 0; slot < BufSlots; slot++) begin
      if (slot < int'(count_q) && (buf_q[slot].lead[SetShp] || buf_q[slot].lead[SetDphp])) begin
        lead_buf = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_pack_q <= 1'b0;
      hdr_busy_q  <= 1'b0;
    end else if (restart) begin
      lead_pack_q <= 1'b0;
      hdr_busy_q  <= 1'b0;
    end else begin
      lead_pack_q <= lead_in;
      hdr_busy_q <= lead_in || lead_pack_q || lead_buf || rec_issue ||
          (state_d inside {StHdr, StReplica});
    end
  end

  assign hdr_busy_o = hdr_busy_q;

  // stream events

  logic ev_valid_q;
  logic [LNH_LANES-1:0][7:0] ev_data_q;
  logic [2:0] ev_count_q;
  logic ev_kerr_q;
  logic ev_start_q;
  logic ev_stop_q;
  logic ev_check_q;
  logic ev_quiet_q;
  logic ev_drop_q;
  logic [LNH_TAG_W-1:0] ev_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_valid_d) begin
      for (int lane = 0; lane < LNH_LANES; lane++) ev_data_q[lane] <= buf_q[lane].data;
      ev_count_q <= ev_count_d;
      ev_kerr_q  <= ev_kerr_d;
      ev_start_q <= ev_start_d;
      ev_stop_q  <= ev_stop_d;
      ev_check_q <= ev_check_d;
      ev_quiet_q <= ev_quiet_d;
      ev_drop_q  <= ev_drop_d;
      ev_tag_q   <= owed_tag_q;
    end
  end

  lnh_rx_dpp_strip u_strip (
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
      .ev_tag_i   (ev_tag_q),
      .dpp_o      (dpp_o),
      .dpp_valid_o(dpp_valid_o),
      .dpp_bad_o  (dpp_bad_o)
  );

`ifndef LNH_NO_SVA
  // buffer bounds
  a_consume_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume <= count_q);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, kept} + {1'b0, pack_count_q} <= (CountW + 2)'(BufSlots));
  a_pack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_count_q <= 3'd4);

  // one output kind per cycle
  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hdr_valid_o && lc_valid_o));
  a_no_lcmd_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lc_issue |-> !owed_q && state_q == StLcmd);

  // a stream is owed only to a dph record
  a_owed_from_dph :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_issue && !restart |=> owed_q == $past(
      rec_next.dph
  ));
  a_stream_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_start_d |-> owed_q);
  a_no_record_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_issue |-> !owed_q);
  a_dpp_bytes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) byte_count_q <= MaxDppBytes);

  // entry to U0 starts from an empty buffer
  a_restart_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u0_entry_i |=> state_q == StHunt && count_q == '0 && !owed_q);

  a_skip_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_left_q <= SkipW'(2 ** LNH_LEN_W + 3));

  // record lag: every buffered symbol carries the cycle it was on sym_i, moved exactly as the symbol is, so
  // that a header record without a replica can be checked against the fixed lag that port 0's itp stamps use
  localparam int unsigned CycleW = 4;

  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] pack_cycle_q;
  logic [BufSlots-1:0][CycleW-1:0] buf_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    pack_cycle_q <= cycle_q;
    for (int slot = 0; slot < BufSlots; slot++) begin
      buf_cycle_q[slot] <= '0;
      if (slot + int'(consume) < int'(count_q)) begin
        buf_cycle_q[slot] <= buf_cycle_q[slot+int'(consume)];
      end else if (slot >= int'(kept) && slot < int'(kept) + int'(pack_count_q)) begin
        buf_cycle_q[slot] <= pack_cycle_q;
      end
    end
  end

  a_record_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart)
      rec_issue && state_q == StHdr |-> cycle_q - buf_cycle_q[3] == CycleW'(LNH_RX_RECORD_LAG - 1));
`endif

endmodule
