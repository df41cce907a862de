module lnh_tx_framer
  import lnh_pkg::*;
#(
    parameter bit UPSTREAM_FACING = 1'b0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   link_reset_i,
    input  logic                   u0_entry_i,
    input  lnh_speed_e             speed_i,
    input  logic                   tick_i,
    input  lnh_link_state_e        link_state_i,
    input  lnh_lc_info_t           ack_lc_i,
    input  logic                   ack_valid_i,
    output logic                   ack_ready_o,
    input  lnh_lc_info_t           rty_lc_i,
    input  logic                   rty_valid_i,
    output logic                   rty_ready_o,
    input  lnh_lc_info_t           crd_lc_i,
    input  logic                   crd_valid_i,
    output logic                   crd_ready_o,
    input  lnh_lc_info_t           pm_lc_i,
    input  logic                   pm_valid_i,
    output logic                   pm_ready_o,
    input  lnh_tx_hdr_t            hdr_i,
    input  logic                   hdr_valid_i,
    output logic                   hdr_ready_o,
    input  lnh_rd_beat_t           rd_i,
    input  logic                   rd_valid_i,
    output logic                   rd_ready_o,
    output lnh_rd_req_t            rd_req_o,
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_ready_i,
    output logic                   rd_abort_o,
    input  logic                   sym_ready_i,
    input  logic            [15:0] idle_us_i,
    input  logic                   rx_busy_i,
    output lnh_tx_sym_t            sym_o,
    output logic                   hdr_start_o,
    output logic                   hdr_sent_o,
    output lnh_lc_info_t           pm_sent_lc_o,
    output logic                   pm_sent_o,
    output lnh_tx_hdr_t            hdr_o,
    output logic                   tx_edb_o
);

  localparam int unsigned NumChannels = 4;
  localparam int unsigned RtyChannel = 1;
  localparam int unsigned IdleTimerW = 16;
  localparam int unsigned DrainCycles = 3;
  localparam int unsigned HoldLimit = 48;
  localparam int unsigned HoldW = 6;
  localparam lnh_lc_info_t IdleCommand = UPSTREAM_FACING ? LNH_LC_LUP : LNH_LC_LDN;

  typedef enum logic [2:0] {
    ItNone,
    ItPlain,
    ItSdp,
    ItData,
    ItLast,
    ItTail1,
    ItTail2
  } item_e;

  // the ends of headers and pm commands are marked so that their timers start as they leave
  typedef struct packed {
    logic hdr;
    logic pm;
  } end_mark_t;

  typedef struct packed {
    item_e                     kind;
    logic [LNH_LANES-1:0][7:0] data;
    lnh_kind_e [LNH_LANES-1:0] sym_kind;
    logic [2:0]                count;
    end_mark_t                 mark;
  } item_t;

  typedef enum logic [3:0] {
    GenIdle,
    GenLcmd,
    GenHdr,
    GenReplica,
    GenSdp,
    GenData,
    GenCrc,
    GenTail1,
    GenTail2
  } gen_e;

  typedef enum logic [2:0] {
    RdIdle,
    RdReq,
    RdActive,
    RdAbortWait,
    RdDrain
  } rd_phase_e;

  function automatic item_t set_item(lnh_kind_e lead);
    item_t item;
    item.kind  = ItPlain;
    item.data  = '0;
    item.count = 3'd4;
    item.mark  = '0;
    for (int lane = 0; lane < LNH_LANES - 1; lane++) item.sym_kind[lane] = lead;
    item.sym_kind[LNH_LANES-1] = LNH_K_EPF;
    return item;
  endfunction

  function automatic item_t word_item(logic [31:0] word);
    item_t item;
    item.kind  = ItPlain;
    item.data  = word;
    item.count = 3'd4;
    item.mark  = '0;
    for (int lane = 0; lane < LNH_LANES; lane++) item.sym_kind[lane] = LNH_K_DATA;
    return item;
  endfunction

  logic in_u0;
  logic flush;
  assign in_u0 = (link_state_i == LNH_LS_U0) && !link_reset_i;
  assign flush = !in_u0;

  logic advance;
  logic out_valid_q;
  assign advance = !out_valid_q || sym_ready_i;

  // link command holding registers, index order is the priority order

  lnh_lc_info_t [NumChannels-1:0] lc_in;
  logic [NumChannels-1:0] lc_valid_in;
  lnh_lc_info_t [NumChannels-1:0] lc_hold_q;
  logic [NumChannels-1:0] lc_full_q;
  logic [NumChannels-1:0] lc_ready_q;
  logic [NumChannels-1:0] lc_take;
  logic [NumChannels-1:0] lc_full_d;

  assign lc_in = {pm_lc_i, crd_lc_i, rty_lc_i, ack_lc_i};
  assign lc_valid_in = {pm_valid_i, crd_valid_i, rty_valid_i, ack_valid_i};
  assign ack_ready_o = lc_ready_q[0];
  assign rty_ready_o = lc_ready_q[1];
  assign crd_ready_o = lc_ready_q[2];
  assign pm_ready_o = lc_ready_q[3];

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      lc_full_d[ch] = (lc_full_q[ch] && !lc_take[ch]) || (lc_valid_in[ch] && lc_ready_q[ch]);
      if (flush) lc_full_d[ch] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_full_q  <= '0;
      lc_ready_q <= '0;
    end else begin
      lc_full_q  <= lc_full_d;
      lc_ready_q <= ~lc_full_d & {NumChannels{in_u0}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (lc_valid_in[ch] && lc_ready_q[ch]) lc_hold_q[ch] <= lc_in[ch];
    end
  end

  // header holding register and its crcs

  lnh_tx_hdr_t hdr_q;
  logic hdr_full_q;
  logic hdr_ready_q;
  logic hdr_done;
  logic hdr_full_d;
  logic hdr_accept;
  logic hdr_begin;
  logic hdr_start_q;
  logic rty_take;
  logic withdraw;
  logic [31:0] crc_word_q;

  // resend is already folded into dl by the replay buffer
  logic unused_inputs;
  assign unused_inputs = speed_i ^ hdr_q.resend;

  assign hdr_accept = hdr_valid_i && hdr_ready_q;
  assign hdr_ready_o = hdr_ready_q;
  assign hdr_start_o = hdr_start_q;
  // the header in progress for the itp patch, held until its start set has left
  assign hdr_o = hdr_q;

  always_comb begin
    hdr_full_d = (hdr_full_q && !hdr_done && !withdraw) || hdr_accept;
    if (flush) hdr_full_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_full_q  <= 1'b0;
      hdr_ready_q <= 1'b0;
      hdr_start_q <= 1'b0;
    end else begin
      hdr_full_q  <= hdr_full_d;
      hdr_ready_q <= !hdr_full_d && in_u0;
      hdr_start_q <= hdr_begin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_accept) hdr_q <= hdr_i;
    crc_word_q <= {
      lnh_crc5(hdr_q.hdr[3][26:16]),
      hdr_q.hdr[3][26:16],
      lnh_crc16({hdr_q.hdr[2], hdr_q.hdr[1], hdr_q.hdr[0]})
    };
  end

  // pool reader input

  lnh_rd_beat_t beat;
  logic beat_valid;
  logic beat_pop;
  logic beat_ready;

  lnh_skid #(
      .T(lnh_rd_beat_t)
  ) u_rd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_valid_i),
      .in_ready_o (rd_ready_o),
      .in_data_i  (rd_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat)
  );

  // idle timer for lup and ldn

  logic idle_expired;
  logic idle_running;
  logic idle_pending_q;
  logic idle_taken;
  logic sent;

  assign sent = out_valid_q && sym_ready_i;

  // the interval also restarts when an item is taken, although the drop of a due LUP or LDN on the next word
  // taken already keeps them from leaving right behind the item
  lnh_tick_timer #(
      .WIDTH(IdleTimerW)
  ) u_idle_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (sent || idle_taken || u0_entry_i || (in_u0 && !idle_running && !idle_pending_q)),
      .stop_i   (flush),
      .limit_i  (idle_us_i),
      .running_o(idle_running),
      .expired_o(idle_expired)
  );

  // start hold

  // A header is held back while the receiver checks a header, so that the acknowledgment leaves first.
  // The hold of one header is cut off after HoldLimit cycles to bound its cost to the transmit side.
  logic hdr_startable;
  logic start_hold;
  logic start_held;
  logic [HoldW-1:0] hold_count_q;

  assign start_hold = rx_busy_i && (hold_count_q != HoldW'(HoldLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else if (flush || hdr_done || !hdr_full_q) begin
      hold_count_q <= '0;
    end else if (start_held) begin
      hold_count_q <= hold_count_q + 1'b1;
    end
  end

  // packet generator

  gen_e gen_q;
  gen_e gen_d;
  logic [1:0] word_index_q;
  logic [1:0] word_index_d;
  lnh_lc_info_t lcmd_q;
  lnh_lc_info_t lcmd_d;
  logic lcmd_pm_q;
  logic lcmd_pm_d;
  logic pkt_dpp_q;
  logic pkt_dpp_d;
  logic pkt_replica_q;
  logic pkt_replica_d;
  logic [LNH_LEN_W-1:0] pkt_len_q;
  logic [LNH_LEN_W-1:0] pkt_len_d;
  logic [LNH_LEN_W-1:0] left_q;
  logic [LNH_LEN_W-1:0] left_d;
  logic [2:0] tail_bytes_q;
  logic [2:0] tail_bytes_d;
  item_t item_q;
  item_t item_d;
  logic req_issue;
  logic read_abort;
  logic edb;
  rd_phase_e rd_phase_q;
  logic [15:0] lcmd_word;
  logic [15:0] replica_word;
  logic beat_usable;
  logic beat_error;
  logic first_beat_ready;
  logic [NumChannels-1:0] lc_ready_to_send;
  logic rd_held_q;

  // LRTY withdraws a held header that has not begun, and no header begins in that cycle, so the replay
  // buffer's count of started headers is exact when it rewinds
  assign rty_take  = rty_valid_i && lc_ready_q[RtyChannel];
  assign withdraw  = rty_take && hdr_full_q && (gen_q != GenHdr);
  assign hdr_begin = (gen_q == GenIdle) && (gen_d == GenHdr);

  always_comb begin
    lcmd_word = lnh_lc_word(lcmd_q);
    replica_word = lnh_replica_word(pkt_len_q);
    beat_usable = beat_valid && (rd_phase_q == RdActive);
    first_beat_ready = beat_usable;

    lc_ready_to_send = lc_full_q;
    hdr_startable = hdr_full_q && !rty_take && (!hdr_q.has_dpp || first_beat_ready);
    start_held = advance && !flush && (gen_q == GenIdle) && (lc_ready_to_send == '0) && hdr_startable &&
        start_hold;

    // only a dpp announced by a replica has a length to keep, otherwise the reader's last beat ends it
    if (beat.last) begin
      beat_error = beat.bad || (pkt_replica_q && (LNH_LEN_W'(beat.count) != left_q));
    end else begin
      beat_error = beat.bad || (beat.count != 3'd4) || (pkt_replica_q && (left_q <= LNH_LEN_W'(4)));
    end
  end

  always_comb begin
    gen_d = gen_q;
    word_index_d = word_index_q;
    lcmd_d = lcmd_q;
    lcmd_pm_d = lcmd_pm_q;
    pkt_dpp_d = pkt_dpp_q;
    pkt_replica_d = pkt_replica_q;
    pkt_len_d = pkt_len_q;
    left_d = left_q;
    tail_bytes_d = tail_bytes_q;
    item_d = '0;
    lc_take = '0;
    hdr_done = 1'b0;
    idle_taken = 1'b0;
    req_issue = hdr_full_q && hdr_q.has_dpp && (rd_phase_q == RdIdle);
    read_abort = 1'b0;
    edb = 1'b0;
    beat_pop = 1'b0;

    if (advance) begin
      unique case (gen_q)
        GenIdle: begin
          if (lc_ready_to_send != '0) begin
            for (int ch = NumChannels - 1; ch >= 0; ch--) begin
              if (lc_ready_to_send[ch]) begin
                lc_take = '0;
                lc_take[ch] = 1'b1;
                lcmd_d = lc_hold_q[ch];
                lcmd_pm_d = ch == NumChannels - 1;
              end
            end
            item_d = set_item(LNH_K_SLC);
            idle_taken = 1'b1;
            gen_d = GenLcmd;
          end else if (hdr_startable && !start_hold) begin
            item_d = set_item(hdr_q.dph_start ? LNH_K_DPHP : LNH_K_SHP);
            word_index_d = '0;
            pkt_dpp_d = hdr_q.has_dpp;
            pkt_replica_d = hdr_q.dph_start;
            pkt_len_d = hdr_q.len;
            idle_taken = 1'b1;
            gen_d = GenHdr;
          end else if (idle_pending_q && !sent) begin
            item_d = set_item(LNH_K_SLC);
            lcmd_d = IdleCommand;
            lcmd_pm_d = 1'b0;
            idle_taken = 1'b1;
            gen_d = GenLcmd;
          end
        end

        GenLcmd: begin
          item_d = word_item({lcmd_word, lcmd_word});
          item_d.mark.pm = lcmd_pm_q;
          gen_d = GenIdle;
        end

        GenHdr: begin
          item_d = word_item((word_index_q == 2'd3) ? crc_word_q : hdr_q.hdr[word_index_q]);
          word_index_d = word_index_q + 1'b1;
          if (word_index_q == 2'd3) begin
            hdr_done = 1'b1;
            item_d.mark.hdr = 1'b1;
            if (pkt_replica_q) begin
              gen_d = GenReplica;
            end else if (pkt_dpp_q) begin
              gen_d = GenSdp;
            end else begin
              gen_d = GenIdle;
            end
          end
        end

        GenReplica: begin
          item_d = word_item({replica_word, replica_word});
          gen_d  = pkt_dpp_q ? GenSdp : GenIdle;
        end

        GenSdp: begin
          item_d = set_item(LNH_K_SDP);
          item_d.kind = ItSdp;
          left_d = pkt_len_q;
          gen_d = GenData;
        end

        GenData: begin
          beat_pop = beat_usable;
          if (!beat_usable || beat_error) begin
            item_d = set_item(LNH_K_EDB);
            edb = 1'b1;
            read_abort = !beat_usable || !beat.last;
            gen_d = GenIdle;
          end else begin
            item_d = word_item(beat.data);
            item_d.kind = ItData;
            item_d.count = beat.count;
            left_d = left_q - LNH_LEN_W'(beat.count);
            if (beat.last && beat.count == 3'd4) begin
              gen_d = GenCrc;
            end else if (beat.last) begin
              item_d.kind = ItLast;
              tail_bytes_d = beat.count;
              gen_d = GenTail1;
            end
          end
        end

        GenCrc: begin
          item_d = word_item('0);
          item_d.kind = ItLast;
          item_d.count = '0;
          tail_bytes_d = '0;
          gen_d = GenTail1;
        end

        GenTail1: begin
          item_d.kind = ItTail1;
          item_d.count = 3'd4;
          gen_d = (tail_bytes_q != '0) ? GenTail2 : GenIdle;
        end

        GenTail2: begin
          item_d.kind = ItTail2;
          item_d.count = tail_bytes_q;
          gen_d = GenIdle;
        end

        default: gen_d = GenIdle;
      endcase
    end

    // the read of a withdrawn header is given back to the pool reader
    if (withdraw) begin
      req_issue = 1'b0;
      if (rd_held_q) read_abort = 1'b1;
    end

    if (flush) begin
      gen_d = GenIdle;
      item_d = '0;
      lc_take = '0;
      idle_taken = 1'b0;
      req_issue = 1'b0;
      edb = 1'b0;
      read_abort = (rd_phase_q == RdReq) || (rd_phase_q == RdActive);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q          <= GenIdle;
      word_index_q   <= '0;
      pkt_dpp_q      <= 1'b0;
      pkt_replica_q  <= 1'b0;
      pkt_len_q      <= '0;
      left_q         <= '0;
      tail_bytes_q   <= '0;
      item_q         <= '0;
      idle_pending_q <= 1'b0;
    end else begin
      gen_q         <= gen_d;
      word_index_q  <= word_index_d;
      pkt_dpp_q     <= pkt_dpp_d;
      pkt_replica_q <= pkt_replica_d;
      pkt_len_q     <= pkt_len_d;
      left_q        <= left_d;
      tail_bytes_q  <= tail_bytes_d;
      if (advance || flush) item_q <= item_d;
      idle_pending_q <= !flush && !idle_taken && !sent && (idle_pending_q || idle_expired);
    end
  end

  always_ff @(posedge clk_i) begin
    lcmd_q <= lcmd_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lcmd_pm_q <= 1'b0;
    else lcmd_pm_q <= lcmd_pm_d;
  end

  // read request and abort

  lnh_rd_req_t rd_req_q;
  logic [1:0] drain_q;
  logic rd_abort_q;
  logic tx_edb_q;
  rd_phase_e rd_phase_d;
  logic rd_abort_d;

  always_comb begin
    rd_phase_d = rd_phase_q;
    rd_abort_d = 1'b0;
    unique case (rd_phase_q)
      RdIdle:  if (req_issue) rd_phase_d = RdReq;
      RdReq: begin
        if (read_abort) begin
          rd_phase_d = RdAbortWait;
          if (rd_req_ready_i) begin
            rd_phase_d = RdDrain;
            rd_abort_d = 1'b1;
          end
        end else if (rd_req_ready_i) begin
          rd_phase_d = RdActive;
        end
      end
      RdActive: begin
        if (read_abort) begin
          rd_phase_d = RdDrain;
          rd_abort_d = 1'b1;
        end else if (beat_pop && beat.last) begin
          rd_phase_d = RdIdle;
        end
      end
      RdAbortWait: begin
        if (rd_req_ready_i) begin
          rd_phase_d = RdDrain;
          rd_abort_d = 1'b1;
        end
      end
      RdDrain: begin
        if (drain_q == '0 && !beat_valid) rd_phase_d = RdIdle;
      end
      default: rd_phase_d = RdIdle;
    endcase
    if (link_reset_i) begin
      rd_phase_d = RdIdle;
      rd_abort_d = 1'b0;
    end
  end

  // a read issued for the held header that has not begun
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_q <= 1'b0;
    end else if (flush || link_reset_i || withdraw || hdr_begin) begin
      rd_held_q <= 1'b0;
    end else if (req_issue) begin
      rd_held_q <= 1'b1;
    end
  end

  // beats left from an aborted read are thrown away
  assign beat_ready = beat_pop || (rd_phase_q == RdDrain) || link_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_phase_q <= RdIdle;
      drain_q    <= '0;
      rd_abort_q <= 1'b0;
      tx_edb_q   <= 1'b0;
    end else begin
      rd_phase_q <= rd_phase_d;
      rd_abort_q <= rd_abort_d;
      tx_edb_q   <= edb;
      if (rd_abort_d) begin
        drain_q <= 2'(DrainCycles);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_issue) rd_req_q <= '{slot: hdr_q.slot, len: hdr_q.len};
  end

  assign rd_req_o       = rd_req_q;
  assign rd_req_valid_o = (rd_phase_q == RdReq) || (rd_phase_q == RdAbortWait);
  assign rd_abort_o     = rd_abort_q;
  assign tx_edb_o       = tx_edb_q;

  // crc-32 and tail assembly

  logic [31:0] crc_q;
  logic [31:0] field_q;
  logic [2:0] tail_q;
  logic [31:0] crc_after;
  logic [31:0] field_now;
  logic [LNH_LANES-1:0][7:0] chunk_data;
  lnh_kind_e [LNH_LANES-1:0] chunk_kind;
  logic [2:0] chunk_count;
  logic [3:0] tail_base;

  // position of lane 0 within the crc and dppend symbols that are still to go
  assign tail_base = ((item_q.kind == ItTail2) ? 4'd8 : 4'd4) - 4'(tail_q);

  always_comb begin
    crc_after   = lnh_crc32_step(crc_q, item_q.data, item_q.count);
    field_now   = lnh_crc32_field(crc_after);
    chunk_data  = item_q.data;
    chunk_kind  = item_q.sym_kind;
    chunk_count = (item_q.kind == ItNone) ? 3'd0 : item_q.count;

    unique case (item_q.kind)
      ItLast: begin
        chunk_count = 3'd4;
        for (int lane = 0; lane < LNH_LANES; lane++) begin
          chunk_kind[lane] = LNH_K_DATA;
          if (lane >= int'(item_q.count)) begin
            chunk_data[lane] = field_now[8*(lane-int'(item_q.count))+:8];
          end
        end
      end
      ItTail1, ItTail2: begin
        for (int lane = 0; lane < LNH_LANES; lane++) begin
          if (lane + int'(tail_base) < 4) begin
            chunk_data[lane] = field_q[8*(lane+int'(tail_base))+:8];
            chunk_kind[lane] = LNH_K_DATA;
          end else begin
            chunk_data[lane] = '0;
            chunk_kind[lane] = (lane + int'(tail_base) == 7) ? LNH_K_EPF : LNH_K_END;
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (item_q.kind == ItSdp) crc_q <= LNH_CRC32_SEED;
      if (item_q.kind == ItData) crc_q <= crc_after;
      if (item_q.kind == ItLast) begin
        field_q <= field_now;
        tail_q  <= item_q.count;
      end
    end
  end

  // lane packer and output word

  localparam int unsigned JoinSyms = 7;

  logic [2:0][7:0] left_data_q;
  lnh_kind_e [2:0] left_kind_q;
  logic [1:0] left_count_q;
  logic [JoinSyms-1:0][7:0] join_data;
  lnh_kind_e [JoinSyms-1:0] join_kind;
  logic [2:0] join_count;
  lnh_tx_sym_t out_q;
  lnh_tx_sym_t out_d;
  logic [1:0] left_count_d;
  logic [2:0][7:0] left_data_d;
  lnh_kind_e [2:0] left_kind_d;
  end_mark_t left_mark_q;
  end_mark_t left_mark_d;
  end_mark_t out_mark_q;
  end_mark_t out_mark_d;
  logic chunk_end_out;
  lnh_lc_info_t left_lc_q;
  lnh_lc_info_t left_lc_d;
  lnh_lc_info_t out_lc_q;
  lnh_lc_info_t out_lc_d;

  always_comb begin
    join_count = 3'(left_count_q) + chunk_count;
    for (int i = 0; i < JoinSyms; i++) begin
      join_data[i] = '0;
      join_kind[i] = LNH_K_DATA;
      if (i < int'(left_count_q)) begin
        join_data[i] = left_data_q[i];
        join_kind[i] = left_kind_q[i];
      end else begin
        for (int lane = 0; lane < LNH_LANES; lane++) begin
          if (i == int'(left_count_q) + lane) begin
            join_data[i] = chunk_data[lane];
            join_kind[i] = chunk_kind[lane];
          end
        end
      end
    end

    out_d = out_q;
    left_count_d = left_count_q;
    left_data_d = left_data_q;
    left_kind_d = left_kind_q;
    out_mark_d = out_mark_q;
    left_mark_d = left_mark_q;
    out_lc_d = out_lc_q;
    left_lc_d = left_lc_q;
    chunk_end_out = 1'b0;
    if (advance) begin
      out_d.valid = 1'b0;
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        out_d.word.data[lane] = join_data[lane];
        out_d.word.kind[lane] = join_kind[lane];
      end
      for (int i = 0; i < 3; i++) begin
        left_data_d[i] = join_data[i+4];
        left_kind_d[i] = join_kind[i+4];
      end
      if (join_count >= 3'd4) begin
        out_d.valid  = 1'b1;
        out_d.count  = 3'd4;
        left_count_d = 2'(join_count - 3'd4);
      end else if (chunk_count == '0 && left_count_q != '0) begin
        // nothing follows, so the end of the last packet goes out short
        out_d.valid  = 1'b1;
        out_d.count  = join_count;
        left_count_d = '0;
      end else begin
        for (int i = 0; i < 3; i++) begin
          left_data_d[i] = join_data[i];
          left_kind_d[i] = join_kind[i];
        end
        left_count_d = 2'(join_count);
      end

      // a mark follows the last symbol of its item, into the output word or into the symbols left over
      chunk_end_out = out_d.valid && (join_count <= 3'd4);
      out_mark_d = '0;
      if (out_d.valid) out_mark_d = left_mark_q;
      left_mark_d = out_d.valid ? '0 : left_mark_q;
      if (chunk_end_out) begin
        out_mark_d = out_mark_d | item_q.mark;
      end else begin
        left_mark_d = left_mark_d | item_q.mark;
      end
      if (out_d.valid && left_mark_q.pm) out_lc_d = left_lc_q;
      if (item_q.mark.pm && chunk_end_out) out_lc_d = lcmd_q;
      if (item_q.mark.pm && !chunk_end_out) left_lc_d = lcmd_q;
    end
    if (flush) begin
      out_d.valid  = 1'b0;
      left_count_d = '0;
      out_mark_d   = '0;
      left_mark_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      left_count_q <= '0;
    end else begin
      out_valid_q  <= out_d.valid;
      left_count_q <= left_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_mark_q  <= '0;
      left_mark_q <= '0;
    end else begin
      out_mark_q  <= out_mark_d;
      left_mark_q <= left_mark_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_lc_q  <= out_lc_d;
    left_lc_q <= left_lc_d;
  end

  assign hdr_sent_o   = sent && out_mark_q.hdr;
  assign pm_sent_o    = sent && out_mark_q.pm;
  assign pm_sent_lc_o = out_lc_q;

  always_ff @(posedge clk_i) begin
    out_q       <= out_d;
    left_data_q <= left_data_d;
    left_kind_q <= left_kind_d;
  end

  always_comb begin
    sym_o = out_q;
    sym_o.valid = out_valid_q;
  end

`ifndef LNH_NO_SVA
  // handshakes
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && rd_req_o == $past(
      rd_req_o
  ));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_o.valid && !sym_ready_i && in_u0 |=> sym_o.valid && sym_o.word == $past(
      sym_o.word
  ));
  a_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_o.valid |-> sym_o.count >= 3'd1 && sym_o.count <= 3'd4);
  logic out_has_skp;
  always_comb begin
    out_has_skp = 1'b0;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      if (lane < int'(sym_o.count) && sym_o.word.kind[lane] == LNH_K_SKP) out_has_skp = 1'b1;
    end
  end
  a_never_skp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_o.valid |-> !out_has_skp);
  a_only_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_o.valid |-> $past(in_u0));

  // link commands only between packets
  a_lcmd_between_packets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lc_take != '0 |-> gen_q == GenIdle);
  a_one_lcmd_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lc_take));

  // a short word is the end of a packet
  a_short_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && out_d.valid && out_d.count != 3'd4 |-> gen_q == GenIdle);
  a_no_gap_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && !flush && !(gen_q inside {GenIdle}) |-> item_d.kind != ItNone);
  a_data_from_active_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop |-> rd_phase_q == RdActive);

  // withdrawal on LRTY
  a_no_begin_with_lrty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rty_take |-> !hdr_begin);
  a_held_read_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
      withdraw && rd_held_q |=> rd_phase_q inside {RdAbortWait, RdDrain});
`endif

endmodule
