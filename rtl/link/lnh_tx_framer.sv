module lnh_tx_framer
  import lnh_pkg::*;
#(
    parameter bit          UPSTREAM_FACING = 1'b0,
    parameter int unsigned LANES           = LNH_LANES,
    parameter type         sym_t           = lnh_tx_sym_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   link_reset_i,
    input  logic                   u0_entry_i,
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
    output sym_t                   sym_o,
    output logic                   hdr_start_o,
    output logic                   hdr_sent_o,
    output lnh_lc_info_t           pm_sent_lc_o,
    output logic                   pm_sent_o,
    output lnh_tx_hdr_t            hdr_o,
    output logic                   tx_edb_o
);

  localparam int unsigned IdleTimerW = 16;
  localparam int unsigned HoldLimit = 48;
  localparam int unsigned HoldW = 6;
  localparam lnh_lc_info_t IdleCommand = UPSTREAM_FACING ? LNH_LC_LUP : LNH_LC_LDN;

  // a unit is one framing set or doubleword, and an item carries LANES / 4 of them
  localparam int unsigned UnitSyms = 4;
  localparam int unsigned Units = LANES / UnitSyms;
  localparam int unsigned CountW = $clog2(LANES + 1);
  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned UnitW = 4;
  localparam int unsigned TailSyms = 8;
  localparam int unsigned CrcUnit = 4;
  localparam int unsigned HdrUnits = 5;
  localparam int unsigned HalfBytes = LANES / 2;

  typedef enum logic [2:0] {
    ItNone,
    ItPlain,
    ItSdp,
    ItData,
    ItLast,
    ItTail
  } item_e;

  typedef struct packed {
    item_e                 kind;
    logic [LANES-1:0][7:0] data;
    lnh_kind_e [LANES-1:0] sym_kind;
    logic [CountW-1:0]     count;
    logic [3:0]            crc_count;
    logic                  crc_shift;
    logic [3:0]            tail_pos;
    logic                  mark_hdr;
    logic                  mark_pm;
    logic [LaneW-1:0]      mark_pos;
  } item_t;

  typedef struct packed {
    logic [UnitSyms-1:0][7:0] data;
    lnh_kind_e [UnitSyms-1:0] kind;
  } unit_t;

  typedef enum logic [2:0] {
    GenIdle,
    GenLcmd,
    GenHdr,
    GenPreData,
    GenData,
    GenCrc,
    GenTail
  } gen_e;

  function automatic unit_t set_unit(lnh_kind_e lead);
    unit_t unit;
    unit.data = '0;
    for (int lane = 0; lane < UnitSyms - 1; lane++) unit.kind[lane] = lead;
    unit.kind[UnitSyms-1] = LNH_K_EPF;
    return unit;
  endfunction

  function automatic unit_t word_unit(logic [31:0] word);
    unit_t unit;
    unit.data = word;
    for (int lane = 0; lane < UnitSyms; lane++) unit.kind[lane] = LNH_K_DATA;
    return unit;
  endfunction

  function automatic item_t empty_item();
    item_t item;
    item = '0;
    item.kind = ItNone;
    for (int lane = 0; lane < LANES; lane++) item.sym_kind[lane] = LNH_K_DATA;
    return item;
  endfunction

  function automatic item_t put_unit(item_t item, int slot, unit_t unit);
    item_t next;
    next = item;
    for (int lane = 0; lane < UnitSyms; lane++) begin
      next.data[slot*UnitSyms+lane] = unit.data[lane];
      next.sym_kind[slot*UnitSyms+lane] = unit.kind[lane];
    end
    return next;
  endfunction

  logic in_u0;
  logic flush;
  assign in_u0 = (link_state_i == LNH_LS_U0) && !link_reset_i;
  assign flush = !in_u0;

  logic advance;
  logic out_valid;
  logic sent;
  assign advance = !out_valid || sym_ready_i;
  assign sent = out_valid && sym_ready_i;

  // link command holding registers

  logic lc_take;
  logic lc_full;
  lnh_lc_info_t lc_next;
  logic lc_next_pm;
  logic rty_take;

  lnh_tx_fr_lcmd u_lcmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_u0_i    (in_u0),
      .ack_lc_i   (ack_lc_i),
      .ack_valid_i(ack_valid_i),
      .ack_ready_o(ack_ready_o),
      .rty_lc_i   (rty_lc_i),
      .rty_valid_i(rty_valid_i),
      .rty_ready_o(rty_ready_o),
      .crd_lc_i   (crd_lc_i),
      .crd_valid_i(crd_valid_i),
      .crd_ready_o(crd_ready_o),
      .pm_lc_i    (pm_lc_i),
      .pm_valid_i (pm_valid_i),
      .pm_ready_o (pm_ready_o),
      .take_i     (lc_take),
      .full_o     (lc_full),
      .next_o     (lc_next),
      .next_pm_o  (lc_next_pm),
      .rty_take_o (rty_take)
  );

  // header holding register and its crcs

  lnh_tx_hdr_t hdr_q;
  logic hdr_full_q;
  logic hdr_ready_q;
  logic hdr_done;
  logic hdr_full_d;
  logic hdr_accept;
  logic hdr_begin;
  logic hdr_start_q;
  logic withdraw;
  logic [31:0] crc_word_q;

  // resend is already folded into dl by the replay buffer
  logic unused_resend;
  assign unused_resend = hdr_q.resend;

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
  logic beat_usable;
  logic first_beat_ready;
  logic beat_pop;

  // idle timer for lup and ldn

  logic idle_expired;
  logic idle_running;
  logic idle_pending_q;
  logic idle_taken;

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

  // header units

  gen_e gen_q;
  gen_e gen_d;
  logic [UnitW-1:0] unit_q;
  logic [UnitW-1:0] unit_d;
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
  logic [3:0] tail_pos_q;
  logic [3:0] tail_pos_d;
  logic half_q;
  logic half_d;
  logic [HalfBytes-1:0][7:0] carry_q;
  logic [HalfBytes-1:0][7:0] carry_d;
  logic [3:0] carry_count_q;
  logic [3:0] carry_count_d;
  item_t item_q;
  item_t item_d;
  unit_t [6:0] hdr_units;
  logic [UnitW-1:0] unit_last;
  logic hdr_open;

  always_comb begin
    hdr_units[0] = set_unit(hdr_q.dph_start ? LNH_K_DPHP : LNH_K_SHP);
    hdr_units[1] = word_unit(hdr_q.hdr[0]);
    hdr_units[2] = word_unit(hdr_q.hdr[1]);
    hdr_units[3] = word_unit(hdr_q.hdr[2]);
    hdr_units[4] = word_unit(crc_word_q);
    hdr_units[5] = pkt_replica_q ? word_unit({2{lnh_replica_word(pkt_len_q)}}) : set_unit(LNH_K_SDP);
    hdr_units[6] = set_unit(LNH_K_SDP);
    unit_last = UnitW'(HdrUnits - 1) + UnitW'(pkt_replica_q) + UnitW'(pkt_dpp_q);
  end

  // the header proper is still going out, so LRTY must not withdraw it
  assign hdr_open = gen_q == GenHdr;

  // packet generator

  logic edb;
  logic [15:0] lcmd_word;
  logic [15:0] next_word;
  logic beat_error;
  lnh_lc_info_t next_lcmd;
  logic next_pm;
  logic beat_short;
  logic beat_over;
  logic hdr_go;
  logic [LNH_LEN_W-1:0] left_now;

  // LRTY withdraws a held header that has not begun, and no header begins in that cycle, so the replay
  // buffer's count of started headers is exact when it rewinds
  assign withdraw  = rty_take && hdr_full_q && !hdr_open;
  assign hdr_begin = (gen_q == GenIdle) && (gen_d == GenHdr);

  always_comb begin
    next_lcmd = lc_full ? lc_next : IdleCommand;
    next_pm = lc_full && lc_next_pm;
    lcmd_word = lnh_lc_word(lcmd_q);
    next_word = lnh_lc_word(next_lcmd);

    hdr_startable = hdr_full_q && !rty_take && (!hdr_q.has_dpp || first_beat_ready);
    hdr_go = hdr_startable && !start_hold;
    start_held = advance && !flush && (gen_q == GenIdle) && !lc_full && hdr_startable && start_hold;

    // the first beat of a split dpp is taken with the sdp set, before left_q is loaded
    left_now = (gen_q == GenData) ? left_q : pkt_len_q;
    beat_over = beat.count > 4'(LANES);
    beat_short = beat.count != 4'(LANES);

    // only a dpp announced by a replica has a length to keep, otherwise the reader's last beat ends it
    if (beat.last) begin
      beat_error = beat.bad || beat_over || (pkt_replica_q && (LNH_LEN_W'(beat.count) != left_now));
    end else begin
      beat_error = beat.bad || beat_short || (pkt_replica_q && (left_now <= LNH_LEN_W'(LANES)));
    end
  end

  always_comb begin
    gen_d = gen_q;
    unit_d = unit_q;
    lcmd_d = lcmd_q;
    lcmd_pm_d = lcmd_pm_q;
    pkt_dpp_d = pkt_dpp_q;
    pkt_replica_d = pkt_replica_q;
    pkt_len_d = pkt_len_q;
    left_d = left_q;
    tail_pos_d = tail_pos_q;
    half_d = half_q;
    carry_d = carry_q;
    carry_count_d = carry_count_q;
    item_d = empty_item();
    lc_take = 1'b0;
    hdr_done = 1'b0;
    idle_taken = 1'b0;
    edb = 1'b0;
    beat_pop = 1'b0;

    if (advance) begin
      unique case (gen_q)
        GenIdle: begin
          if (lc_full || (!hdr_go && idle_pending_q && !sent)) begin
            lc_take = lc_full;
            lcmd_d = next_lcmd;
            lcmd_pm_d = next_pm;
            item_d.kind = ItPlain;
            item_d.count = CountW'(LANES);
            item_d = put_unit(item_d, 0, set_unit(LNH_K_SLC));
            if (Units > 1) begin
              item_d = put_unit(item_d, 1, word_unit({next_word, next_word}));
              item_d.mark_pm = next_pm;
              item_d.mark_pos = LaneW'(LANES - 1);
            end else begin
              gen_d = GenLcmd;
            end
            idle_taken = 1'b1;
          end else if (hdr_go) begin
            item_d.kind  = ItPlain;
            item_d.count = CountW'(LANES);
            for (int slot = 0; slot < Units; slot++) item_d = put_unit(item_d, slot, hdr_units[slot]);
            unit_d = UnitW'(Units);
            pkt_dpp_d = hdr_q.has_dpp;
            pkt_replica_d = hdr_q.dph_start;
            pkt_len_d = hdr_q.len;
            half_d = 1'b0;
            idle_taken = 1'b1;
            gen_d = GenHdr;
          end
        end

        GenLcmd: begin
          item_d.kind = ItPlain;
          item_d.count = CountW'(LANES);
          item_d = put_unit(item_d, 0, word_unit({lcmd_word, lcmd_word}));
          item_d.mark_pm = lcmd_pm_q;
          item_d.mark_pos = LaneW'(LANES - 1);
          gen_d = GenIdle;
        end

        GenHdr, GenPreData: begin
          item_d.kind = ItPlain;
          for (int slot = 0; slot < Units; slot++) begin
            if (unit_q + UnitW'(slot) <= unit_last) begin
              item_d = put_unit(item_d, slot, hdr_units[unit_q+UnitW'(slot)]);
              item_d.count = CountW'((slot + 1) * UnitSyms);
              if (unit_q + UnitW'(slot) == UnitW'(CrcUnit)) begin
                hdr_done = 1'b1;
                item_d.mark_hdr = 1'b1;
                item_d.mark_pos = LaneW'(slot * UnitSyms + UnitSyms - 1);
              end
            end
          end
          unit_d = unit_q + UnitW'(Units);
          if (unit_d > UnitW'(CrcUnit)) gen_d = GenPreData;
          if (unit_q + UnitW'(Units) > unit_last) begin
            gen_d = pkt_dpp_q ? GenData : GenIdle;
            if (pkt_dpp_q) begin
              item_d.kind = ItSdp;
              item_d.crc_shift = 1'b1;
              left_d = pkt_len_q;
              carry_count_d = '0;
              half_d = 1'b0;
            end
          end

          // At eight lanes the seven units of a dph with replica leave the sdp set in the first half of an
          // item, so the first four data bytes fill the second half and every later beat is split in two.
          if (pkt_dpp_q && Units > 1 && unit_q == unit_last) begin
            beat_pop = beat_usable;
            if (!beat_usable || beat_error) begin
              item_d = put_unit(item_d, 1, set_unit(LNH_K_EDB));
              item_d.kind = ItPlain;
              item_d.count = CountW'(LANES);
              edb = 1'b1;
              gen_d = GenIdle;
            end else begin
              for (int lane = 0; lane < HalfBytes; lane++) begin
                item_d.data[HalfBytes+lane] = beat.data[lane];
                carry_d[lane] = beat.data[HalfBytes+lane];
              end
              if (!beat.last || beat.count >= 4'(HalfBytes)) begin
                item_d.count = CountW'(LANES);
                item_d.crc_count = 4'(HalfBytes);
              end else begin
                item_d.count = CountW'(HalfBytes) + CountW'(beat.count);
                item_d.crc_count = beat.count;
              end
              for (int lane = 0; lane < HalfBytes; lane++) begin
                item_d.sym_kind[HalfBytes+lane] = LNH_K_DATA;
              end
              left_d = pkt_len_q - LNH_LEN_W'(beat.count);
              half_d = 1'b1;
              if (beat.last) begin
                carry_count_d = (beat.count > 4'(HalfBytes)) ? beat.count - 4'(HalfBytes) : '0;
                gen_d = GenCrc;
              end
            end
          end
        end

        GenData: begin
          beat_pop = beat_usable;
          if (!beat_usable || beat_error) begin
            item_d.kind = ItPlain;
            item_d.count = CountW'(UnitSyms);
            item_d = put_unit(item_d, 0, set_unit(LNH_K_EDB));
            edb = 1'b1;
            gen_d = GenIdle;
          end else begin
            item_d.kind = ItData;
            item_d.count = CountW'(LANES);
            item_d.crc_count = 4'(LANES);
            left_d = left_q - LNH_LEN_W'(beat.count);
            if (half_q) begin
              for (int lane = 0; lane < HalfBytes; lane++) begin
                item_d.data[lane] = carry_q[lane];
                item_d.data[HalfBytes+lane] = beat.data[lane];
                carry_d[lane] = beat.data[HalfBytes+lane];
              end
              if (beat.last && beat.count >= 4'(HalfBytes)) begin
                carry_count_d = beat.count - 4'(HalfBytes);
                gen_d = GenCrc;
              end else if (beat.last) begin
                item_d.kind = ItLast;
                item_d.crc_count = 4'(HalfBytes) + beat.count;
                tail_pos_d = 4'(LANES) - item_d.crc_count;
                gen_d = GenTail;
              end
            end else begin
              item_d.data = beat.data[LANES-1:0];
              if (beat.last && beat.count == 4'(LANES)) begin
                carry_count_d = '0;
                gen_d = GenCrc;
              end else if (beat.last) begin
                item_d.kind = ItLast;
                item_d.crc_count = beat.count;
                tail_pos_d = 4'(LANES) - beat.count;
                gen_d = GenTail;
              end
            end
          end
        end

        GenCrc: begin
          item_d.kind = ItLast;
          for (int lane = 0; lane < HalfBytes; lane++) item_d.data[lane] = carry_q[lane];
          item_d.crc_count = carry_count_q;
          tail_pos_d = 4'(LANES) - carry_count_q;
          gen_d = GenTail;
        end

        GenTail: begin
          item_d.kind = ItTail;
          item_d.tail_pos = tail_pos_q;
          if (tail_pos_q + 4'(LANES) >= 4'(TailSyms)) begin
            item_d.count = CountW'(4'(TailSyms) - tail_pos_q);
          end else begin
            item_d.count = CountW'(LANES);
          end
          tail_pos_d = tail_pos_q + 4'(LANES);
          if (tail_pos_q + 4'(LANES) >= 4'(TailSyms)) gen_d = GenIdle;
        end

        default: gen_d = GenIdle;
      endcase
    end

    // an ItLast that already holds the whole tail ends the packet
    if (advance && gen_d == GenTail && tail_pos_d >= 4'(TailSyms)) gen_d = GenIdle;

    if (flush) begin
      gen_d = GenIdle;
      item_d = empty_item();
      lc_take = 1'b0;
      idle_taken = 1'b0;
      edb = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q          <= GenIdle;
      unit_q         <= '0;
      pkt_dpp_q      <= 1'b0;
      pkt_replica_q  <= 1'b0;
      pkt_len_q      <= '0;
      left_q         <= '0;
      tail_pos_q     <= '0;
      half_q         <= 1'b0;
      carry_count_q  <= '0;
      item_q         <= empty_item();
      idle_pending_q <= 1'b0;
      lcmd_pm_q      <= 1'b0;
    end else begin
      gen_q         <= gen_d;
      unit_q        <= unit_d;
      pkt_dpp_q     <= pkt_dpp_d;
      pkt_replica_q <= pkt_replica_d;
      pkt_len_q     <= pkt_len_d;
      left_q        <= left_d;
      tail_pos_q    <= tail_pos_d;
      half_q        <= half_d;
      carry_count_q <= carry_count_d;
      lcmd_pm_q     <= lcmd_pm_d;
      if (advance || flush) item_q <= item_d;
      idle_pending_q <= !flush && !idle_taken && !sent && (idle_pending_q || idle_expired);
    end
  end

  always_ff @(posedge clk_i) begin
    lcmd_q  <= lcmd_d;
    carry_q <= carry_d;
  end

  // pool reads, two at a time at eight lanes so that the next dpp is on its way before this one ends

  logic tx_edb_q;

  lnh_tx_fr_read #(
      .READS((LANES > LNH_LANES) ? 2 : 1)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_reset_i  (link_reset_i),
      .flush_i       (flush),
      .req_i         ('{slot: hdr_q.slot, len: hdr_q.len}),
      .want_i        (hdr_full_q && hdr_q.has_dpp && !hdr_open && !hdr_begin),
      .begin_i       (hdr_begin && hdr_q.has_dpp),
      .withdraw_i    (withdraw),
      .pop_i         (beat_pop),
      .end_i         (edb),
      .beat_o        (beat),
      .beat_valid_o  (beat_usable),
      .first_valid_o (first_beat_ready),
      .rd_i          (rd_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready_o),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_abort_o    (rd_abort_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tx_edb_q <= 1'b0;
    else tx_edb_q <= edb;
  end

  assign tx_edb_o = tx_edb_q;

  // crc-32, tail and lane packer

  logic [LANES-1:0][7:0] chunk_data;
  lnh_kind_e [LANES-1:0] chunk_kind;
  logic [CountW-1:0] chunk_count;

  lnh_tx_fr_tail #(
      .LANES (LANES),
      .COUNTW(CountW)
  ) u_tail (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .item_valid_i (item_q.kind != ItNone),
      .seed_i       (item_q.kind == ItSdp),
      .data_i       (item_q.kind == ItData),
      .last_i       (item_q.kind == ItLast),
      .tail_i       (item_q.kind == ItTail),
      .item_data_i  (item_q.data),
      .item_kind_i  (item_q.sym_kind),
      .item_count_i (item_q.count),
      .crc_count_i  (item_q.crc_count),
      .crc_shift_i  (item_q.crc_shift),
      .tail_pos_i   (item_q.tail_pos),
      .chunk_data_o (chunk_data),
      .chunk_kind_o (chunk_kind),
      .chunk_count_o(chunk_count)
  );

  lnh_tx_pack #(
      .LANES (LANES),
      .COUNTW(CountW),
      .LANEW (LaneW),
      .sym_t (sym_t)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .flush_i      (flush),
      .chunk_data_i (chunk_data),
      .chunk_kind_i (chunk_kind),
      .chunk_count_i(chunk_count),
      .mark_hdr_i   (item_q.mark_hdr),
      .mark_pm_i    (item_q.mark_pm),
      .mark_pos_i   (item_q.mark_pos),
      .mark_lc_i    (lcmd_q),
      .sym_ready_i  (sym_ready_i),
      .sym_o        (sym_o),
      .out_valid_o  (out_valid),
      .hdr_sent_o   (hdr_sent_o),
      .pm_sent_o    (pm_sent_o),
      .pm_sent_lc_o (pm_sent_lc_o)
  );

`ifndef LNH_NO_SVA
  initial begin
    if (LANES != 4 && LANES != 8) $error("lnh_tx_framer: LANES must be 4 or 8");
  end

  // handshakes
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && rd_req_o == $past(
      rd_req_o
  ));
  logic out_has_skp;
  always_comb begin
    out_has_skp = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(sym_o.count) && sym_o.word.kind[lane] == LNH_K_SKP) out_has_skp = 1'b1;
    end
  end
  a_never_skp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_o.valid |-> !out_has_skp);
  a_only_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_o.valid |-> $past(in_u0));

  // link commands only between packets
  a_lcmd_between_packets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lc_take |-> gen_q == GenIdle);

  // every item but the last of a packet fills the word, so a packet leaves without gaps
  a_full_data_items :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && !flush && gen_q == GenData && gen_d != GenIdle |-> item_d.count == CountW'(LANES));
  a_no_gap_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && !flush && !(gen_q inside {GenIdle}) |-> item_d.kind != ItNone);
  a_data_from_packet_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop |-> beat_usable);

  // withdrawal on LRTY
  a_no_begin_with_lrty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rty_take |-> !hdr_begin);
`endif

endmodule
