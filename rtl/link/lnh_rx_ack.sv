module lnh_rx_ack
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t    CFG  = LNH_CFG_SMALL,
    parameter int unsigned PORT = 0,
    localparam int unsigned Slots = lnh_port_slots(CFG, PORT)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     link_reset_i,
    input  logic                     u0_entry_i,
    input  lnh_speed_e               speed_i,
    input  logic                     x2_i,
    input  lnh_rx_hdr_t              hdr_i,
    input  logic                     hdr_valid_i,
    input  lnh_lc_info_t             lc_i,
    input  logic                     lc_valid_i,
    input  logic         [Slots-1:0] slot_free_i,
    input  logic         [      7:0] periodic_tt_i,
    output lnh_bind_t                bind_o,
    output logic                     bind_valid_o,
    output lnh_rx_pkt_t              pkt_o,
    output logic                     pkt_valid_o,
    input  logic                     pkt_ready_i,
    output lnh_lc_info_t             ack_lc_o,
    output logic                     ack_valid_o,
    input  logic                     ack_ready_i,
    output lnh_lc_info_t             crd_lc_o,
    output logic                     crd_valid_o,
    input  logic                     crd_ready_i,
    output lnh_lc_info_t             rx_lc_o,
    output logic                     rx_lc_valid_o,
    output logic                     recovery_o,
    output logic                     hdr_err_o,
    output logic                     seq_err_o,
    output logic                     lbad_sent_o,
    output logic                     no_credit_o,
    output logic                     check_busy_o
);

  localparam int unsigned SlotIndexW = $clog2(Slots);
  localparam logic [LNH_SLOT_W-1:0] BaseSlot = LNH_SLOT_W'(lnh_slot_base(CFG, PORT));
  localparam logic [Slots-1:0] Type1Slots = Slots'(1);
  localparam logic [Slots-1:0] Type2Slots = ~Type1Slots;
  localparam logic [Slots-1:0] Gen1Slots = Slots'((1 << LNH_SLOTS_PER_PORT) - 1);
  localparam int unsigned RxDepth = Slots;
  localparam int unsigned AckDepth = Slots + 1;
  localparam int unsigned AckPtrW = $clog2(AckDepth);
  localparam int unsigned AckCountW = $clog2(AckDepth + 1);
  localparam logic [AckCountW-1:0] AckFull = AckCountW'(AckDepth);
  localparam logic [AckPtrW-1:0] AckLast = AckPtrW'(AckDepth - 1);
  localparam int unsigned LetterW = 3;
  localparam logic [LetterW-1:0] X1LastLetter = LetterW'(LNH_MAX_CREDITS - 1);
  localparam logic [LetterW-1:0] X2LastLetter = LetterW'(LNH_MAX_CREDITS_X2 - 1);
  localparam logic [1:0] FailLimit = 2'd2;
  localparam logic [3:0] Gen1SeqMask = 4'h7;
  localparam logic [3:0] Gen2SeqMask = 4'hf;

  function automatic logic [SlotIndexW-1:0] lowest_slot(logic [Slots-1:0] slots);
    logic [SlotIndexW-1:0] index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (slots[i]) index = SlotIndexW'(i);
    end
    return index;
  endfunction

  // on gen 1 every slot draws on the one class, which uses the type 1 letters
  function automatic lnh_class_e slot_class(logic on_gen2, logic [SlotIndexW-1:0] index);
    return (on_gen2 && Type2Slots[index]) ? LNH_CLS_T2 : LNH_CLS_T1;
  endfunction

  // a gen 1 link uses the first three slots only, and the letters wrap after D, or after G at x2
  logic gen2;
  logic [3:0] seq_mask;
  logic [Slots-1:0] mode_slots;
  logic [LetterW-1:0] last_letter;

  assign gen2 = (speed_i == LNH_GEN2);
  assign seq_mask = gen2 ? Gen2SeqMask : Gen1SeqMask;
  assign mode_slots = gen2 ? '1 : Gen1Slots;
  assign last_letter = x2_i ? X2LastLetter : X1LastLetter;

  function automatic logic [LetterW-1:0] next_letter(logic [LetterW-1:0] letter,
                                                     logic [LetterW-1:0] last);
    return (letter == last) ? '0 : letter + 1'b1;
  endfunction

  // input capture

  lnh_rx_hdr_t rec_s1_q;
  logic rec_valid_s1_q;
  logic drop_s1_q;
  logic lrty_s1_q;
  lnh_lc_kind_e lc_kind;

  assign lc_kind = lnh_lc_kind(lc_i);

  // A record or link command still in these stages at U0 entry arrived before the link left U0. It is
  // discarded, because it would otherwise meet the new advertisement, and the partner resends the header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_s1_q <= 1'b0;
      drop_s1_q      <= 1'b0;
      lrty_s1_q      <= 1'b0;
    end else begin
      rec_valid_s1_q <= hdr_valid_i;
      drop_s1_q      <= link_reset_i || u0_entry_i;
      lrty_s1_q      <= lc_valid_i && (lc_kind == LNH_LC_K_LRTY) && !link_reset_i && !u0_entry_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      rec_s1_q <= hdr_i;
    end
  end

  // decode

  // crc-5 and the reserved bits were checked by the deframer
  /* verilator lint_off UNUSEDSIGNAL */
  lnh_lcw_t lcw_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LNH_TT_W-1:0] tt_s1;
  lnh_class_e class_s1;
  lnh_hentry_t entry_s1;
  logic [Slots-1:0] credit_mask_s1;

  assign lcw_s1 = lnh_lcw(rec_s1_q.hdr);
  assign tt_s1  = rec_s1_q.hdr[1][LNH_TT_LSB+:LNH_TT_W];

  // The class follows the header type and TT_PERIODIC at every speed, because it is used by the egress
  // link, which may run at Gen 2. A deferred dph without its dpp keeps the class of its TT.
  always_comb begin
    class_s1 = LNH_CLS_T1;
    if (lnh_hdr_type(rec_s1_q.hdr) == LNH_TYPE_DPH && !periodic_tt_i[tt_s1]) begin
      class_s1 = LNH_CLS_T2;
    end
  end

  always_comb begin
    credit_mask_s1 = Gen1Slots;
    if (gen2) begin
      credit_mask_s1 = (class_s1 == LNH_CLS_T2) ? Type2Slots : Type1Slots;
    end
  end

  always_comb begin
    entry_s1         = '0;
    entry_s1.hdr     = rec_s1_q.hdr[2:0];
    entry_s1.dl      = lcw_s1.dl;
    entry_s1.df      = lcw_s1.df;
    entry_s1.depth   = lcw_s1.depth;
    entry_s1.has_dpp = rec_s1_q.dph;
    entry_s1.len_ok  = rec_s1_q.replica_ok;
    entry_s1.len     = rec_s1_q.replica_ok ? rec_s1_q.replica_len : '0;
    entry_s1.cls     = class_s1;
    entry_s1.src     = LNH_EP_W'(PORT);
  end

  logic rec_valid_s2_q;
  logic drop_s2_q;
  logic lrty_s2_q;
  logic hdr_ok_s2_q;
  logic fatal_s2_q;
  logic [3:0] seq_s2_q;
  logic dph_s2_q;
  logic [LNH_TAG_W-1:0] tag_s2_q;
  logic [Slots-1:0] credit_mask_s2_q;
  lnh_hentry_t entry_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_s2_q <= 1'b0;
      drop_s2_q      <= 1'b0;
      lrty_s2_q      <= 1'b0;
    end else begin
      rec_valid_s2_q <= rec_valid_s1_q;
      drop_s2_q      <= drop_s1_q || link_reset_i || u0_entry_i;
      lrty_s2_q      <= lrty_s1_q && !link_reset_i && !u0_entry_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_s1_q) begin
      hdr_ok_s2_q      <= rec_s1_q.crc16_ok && rec_s1_q.crc5_ok && !rec_s1_q.k_err;
      fatal_s2_q       <= gen2 && rec_s1_q.dph_start && !rec_s1_q.replica_ok;
      seq_s2_q         <= lcw_s1.seq;
      dph_s2_q         <= rec_s1_q.dph;
      tag_s2_q         <= rec_s1_q.tag;
      credit_mask_s2_q <= credit_mask_s1;
      entry_s2_q       <= entry_s1;
    end
  end

  // checks and decision

  logic ignore_q;
  logic [1:0] fail_q;
  logic [3:0] expected_q;
  logic [Slots-1:0] held_q;
  logic [Slots-1:0] advertised_q;
  logic [AckCountW-1:0] ack_count_q;

  logic ignore_base;
  logic [1:0] fail_base;
  logic [Slots-1:0] eligible;
  logic [SlotIndexW-1:0] pick;
  logic ack_room;

  logic accept;
  logic reject;
  logic ack_push;
  lnh_lc_info_t ack_word;
  logic recovery;
  logic hdr_err;
  logic seq_err;
  logic lbad_sent;
  logic no_credit;
  logic ignore_next;
  logic [1:0] fail_next;
  logic [3:0] expected_next;

  assign ignore_base = ignore_q && !u0_entry_i;
  assign fail_base = u0_entry_i ? 2'd0 : fail_q;
  assign eligible = advertised_q & credit_mask_s2_q;
  assign pick = lowest_slot(eligible);
  assign ack_room = (ack_count_q != AckFull);

  always_comb begin
    accept        = 1'b0;
    reject        = 1'b0;
    ack_push      = 1'b0;
    ack_word      = LNH_LC_LBAD;
    recovery      = 1'b0;
    hdr_err       = 1'b0;
    seq_err       = 1'b0;
    lbad_sent     = 1'b0;
    no_credit     = 1'b0;
    ignore_next   = ignore_base;
    fail_next     = fail_base;
    expected_next = expected_q;

    if (rec_valid_s2_q) begin
      reject = dph_s2_q;

      if (drop_s2_q || link_reset_i || u0_entry_i || ignore_base) begin
        // discarded, a dph still gets its reject bind
      end else if (!hdr_ok_s2_q && fatal_s2_q) begin
        hdr_err     = 1'b1;
        recovery    = 1'b1;
        ignore_next = 1'b1;

      end else if (!hdr_ok_s2_q || (seq_s2_q != expected_q)) begin
        hdr_err     = !hdr_ok_s2_q;
        seq_err     = hdr_ok_s2_q;
        ignore_next = 1'b1;
        if (fail_base == FailLimit || !ack_room) begin
          recovery = 1'b1;
        end else begin
          ack_push  = 1'b1;
          lbad_sent = 1'b1;
          fail_next = fail_base + 2'd1;
        end

      end else if (eligible == '0) begin
        no_credit   = 1'b1;
        recovery    = 1'b1;
        ignore_next = 1'b1;

      end else if (!ack_room) begin
        // a partner that sends LRTY unprompted can outrun the framer, so a full queue escalates.
        recovery    = 1'b1;
        ignore_next = 1'b1;

      end else begin
        accept        = 1'b1;
        reject        = 1'b0;
        ack_push      = 1'b1;
        ack_word      = lnh_lc_lgood(seq_s2_q);
        fail_next     = 2'd0;
        expected_next = (expected_q + 4'd1) & seq_mask;
      end
    end

    // an LRTY in the same cycle arrived after the header
    if (lrty_s2_q) begin
      ignore_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ignore_q   <= 1'b0;
      fail_q     <= 2'd0;
      expected_q <= 4'd0;
    end else if (link_reset_i) begin
      ignore_q   <= 1'b0;
      fail_q     <= 2'd0;
      expected_q <= 4'd0;
    end else begin
      ignore_q   <= ignore_next;
      fail_q     <= fail_next;
      expected_q <= expected_next;
    end
  end

  // bind and events

  lnh_bind_t bind_q;
  logic bind_valid_q;
  logic recovery_q;
  logic hdr_err_q;
  logic seq_err_q;
  logic lbad_sent_q;
  logic no_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_valid_q <= 1'b0;
      bind_q       <= '0;
      recovery_q   <= 1'b0;
      hdr_err_q    <= 1'b0;
      seq_err_q    <= 1'b0;
      lbad_sent_q  <= 1'b0;
      no_credit_q  <= 1'b0;
    end else begin
      bind_valid_q <= accept || reject;
      if (accept || reject) begin
        bind_q.slot    <= accept ? BaseSlot + LNH_SLOT_W'(pick) : BaseSlot;
        bind_q.accept  <= accept;
        bind_q.has_dpp <= dph_s2_q;
        bind_q.tag     <= tag_s2_q;
      end
      recovery_q  <= recovery;
      hdr_err_q   <= hdr_err;
      seq_err_q   <= seq_err;
      lbad_sent_q <= lbad_sent;
      no_credit_q <= no_credit;
    end
  end

  assign bind_o       = bind_q;
  assign bind_valid_o = bind_valid_q;
  assign recovery_o   = recovery_q;
  assign hdr_err_o    = hdr_err_q;
  assign seq_err_o    = seq_err_q;
  assign lbad_sent_o  = lbad_sent_q;
  assign no_credit_o  = no_credit_q;

  // rx header buffer

  lnh_rx_pkt_t pkt_in;
  // every buffered header holds a slot, so there is always room and only the assertion reads this
  /* verilator lint_off UNUSEDSIGNAL */
  logic pkt_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pkt_in.entry = entry_s2_q;
  assign pkt_in.slot  = BaseSlot + LNH_SLOT_W'(pick);

  // accepted headers are never flushed, because their slots stay bound in the pool.
  lnh_fifo #(
      .T    (lnh_rx_pkt_t),
      .DEPTH(RxDepth)
  ) u_rx_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (pkt_in_ready),
      .in_data_i  (pkt_in),
      .out_valid_o(pkt_valid_o),
      .out_ready_i(pkt_ready_i),
      .out_data_o (pkt_o),
      // occupancy is bounded by the port's slots, so the count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // acknowledgment queue

  lnh_lc_info_t ack_mem_q[AckDepth];
  logic [AckPtrW-1:0] ack_wr_q;
  logic [AckPtrW-1:0] ack_rd_q;
  logic ack_pop;
  lnh_lc_info_t advert_word;

  assign advert_word = lnh_lc_lgood((expected_q - 4'd1) & seq_mask);

  // the framer may already see U0 in the entry cycle, so stale commands are masked for that one cycle.
  assign ack_valid_o = (ack_count_q != '0) && !u0_entry_i;
  assign ack_lc_o = ack_mem_q[ack_rd_q];
  assign ack_pop = ack_valid_o && ack_ready_i;

  // a header in the checks or an acknowledgment not yet taken holds the framer's next start
  assign check_busy_o = rec_valid_s1_q || rec_valid_s2_q || (ack_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_wr_q    <= '0;
      ack_rd_q    <= '0;
      ack_count_q <= '0;
    end else if (link_reset_i) begin
      ack_wr_q    <= '0;
      ack_rd_q    <= '0;
      ack_count_q <= '0;
    end else if (u0_entry_i) begin
      ack_wr_q    <= AckPtrW'(1);
      ack_rd_q    <= '0;
      ack_count_q <= AckCountW'(1);
    end else begin
      if (ack_push) begin
        ack_wr_q <= (ack_wr_q == AckLast) ? '0 : ack_wr_q + 1'b1;
      end
      if (ack_pop) begin
        ack_rd_q <= (ack_rd_q == AckLast) ? '0 : ack_rd_q + 1'b1;
      end
      ack_count_q <= ack_count_q + AckCountW'(ack_push) - AckCountW'(ack_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (u0_entry_i) begin
      ack_mem_q[0] <= advert_word;
    end else if (ack_push) begin
      ack_mem_q[ack_wr_q] <= ack_word;
    end
  end

  // slot state and credit return

  logic active_q;
  logic [1:0][LetterW-1:0] letter_q;
  logic crd_valid_q;
  logic [SlotIndexW-1:0] crd_slot_q;
  lnh_lc_info_t crd_lc_q;

  logic crd_take;
  lnh_class_e take_class;
  logic active_next;
  logic [Slots-1:0] held_next;
  logic [Slots-1:0] advertised_next;
  logic [Slots-1:0] claimed_next;
  logic [Slots-1:0] owed_next;
  logic [1:0][LetterW-1:0] letter_next;
  logic crd_keep;
  logic [SlotIndexW-1:0] crd_slot_next;
  lnh_class_e crd_class_next;

  assign crd_valid_o = crd_valid_q && !u0_entry_i;
  assign crd_lc_o = crd_lc_q;
  assign crd_take = crd_valid_o && crd_ready_i;
  assign take_class = slot_class(gen2, crd_slot_q);

  always_comb begin
    active_next     = active_q;
    held_next       = held_q & ~slot_free_i;
    advertised_next = advertised_q;
    letter_next     = letter_q;

    if (accept) begin
      held_next[pick]       = 1'b1;
      advertised_next[pick] = 1'b0;
    end

    if (crd_take) begin
      advertised_next[crd_slot_q] = 1'b1;
      letter_next[take_class]     = next_letter(letter_q[take_class], last_letter);
    end

    // credits restart from A on every entry to U0
    if (link_reset_i || u0_entry_i) begin
      active_next     = !link_reset_i;
      advertised_next = '0;
      letter_next     = '0;
    end
  end

  // an accepted header moves its slot from advertised to held, so the owed slots are found without
  // waiting for the header decision
  always_comb begin
    claimed_next = (held_q & ~slot_free_i) | advertised_q;
    if (crd_take) begin
      claimed_next[crd_slot_q] = 1'b1;
    end
    if (link_reset_i || u0_entry_i) begin
      claimed_next = held_q & ~slot_free_i;
    end
  end

  assign owed_next = {Slots{active_next}} & mode_slots & ~claimed_next;
  assign crd_keep = crd_valid_q && !crd_take && !u0_entry_i && !link_reset_i;
  assign crd_slot_next = crd_keep ? crd_slot_q : lowest_slot(owed_next);
  assign crd_class_next = slot_class(gen2, crd_slot_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      held_q       <= '0;
      advertised_q <= '0;
      letter_q     <= '0;
      crd_valid_q  <= 1'b0;
      crd_slot_q   <= '0;
      crd_lc_q     <= LNH_LC_LCRD;
    end else begin
      active_q     <= active_next;
      held_q       <= held_next;
      advertised_q <= advertised_next;
      letter_q     <= letter_next;
      crd_valid_q  <= crd_keep || (owed_next != '0);
      crd_slot_q   <= crd_slot_next;
      crd_lc_q     <= lnh_lc_lcrd(crd_class_next == LNH_CLS_T2, letter_next[crd_class_next]);
    end
  end

  // received link commands

  lnh_lc_info_t rx_lc_q;
  logic rx_lc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_lc_valid_q <= 1'b0;
      rx_lc_q       <= '0;
    end else begin
      rx_lc_valid_q <= lc_valid_i && !link_reset_i &&
          !u0_entry_i && !(lc_kind inside {LNH_LC_K_LRTY, LNH_LC_K_UNKNOWN});
      if (lc_valid_i) begin
        rx_lc_q <= lc_i;
      end
    end
  end

  assign rx_lc_o       = rx_lc_q;
  assign rx_lc_valid_o = rx_lc_valid_q;

`ifndef LNH_NO_SVA
  // credits outstanding, counted from the handshakes
  localparam int unsigned CountW = $clog2(Slots + 1);
  logic [1:0][CountW-1:0] outstanding_q;
  logic [1:0][LetterW-1:0] shadow_letter_q;
  logic [2:0] dph_record_q;
  logic [2:0][LNH_TAG_W-1:0] record_tag_q;
  lnh_class_e accept_class;
  logic [Slots-1:0] type1_mask;
  logic [Slots-1:0] type2_mask;
  logic type1_credit_ok;
  logic type2_credit_ok;
  logic letter_ok;
  logic lgood_push;
  logic header_good;
  logic dph_bind;
  logic ack_hold_q;
  logic crd_hold_q;
  lnh_lc_info_t ack_prev_q;
  lnh_lc_info_t crd_prev_q;
  logic ack_held_ok;
  logic crd_held_ok;

  assign accept_class = slot_class(gen2, pick);
  assign type1_mask   = gen2 ? Type1Slots : Gen1Slots;
  assign type2_mask   = gen2 ? Type2Slots : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q   <= '0;
      shadow_letter_q <= '0;
    end else if (link_reset_i || u0_entry_i) begin
      outstanding_q   <= '0;
      shadow_letter_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        outstanding_q[c] <= outstanding_q[c]
            + CountW'((crd_take && take_class == lnh_class_e'(c)) ? 1 : 0)
            - CountW'((accept && accept_class == lnh_class_e'(c)) ? 1 : 0);
      end
      if (crd_take) begin
        shadow_letter_q[take_class] <= (32'(shadow_letter_q[take_class]) + 1 == (x2_i ?
            LNH_MAX_CREDITS_X2 : LNH_MAX_CREDITS)) ? '0 : shadow_letter_q[take_class] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dph_record_q <= '0;
      record_tag_q <= '0;
      ack_hold_q   <= 1'b0;
      crd_hold_q   <= 1'b0;
      ack_prev_q   <= '0;
      crd_prev_q   <= '0;
    end else begin
      dph_record_q <= {dph_record_q[1:0], hdr_valid_i && hdr_i.dph};
      record_tag_q <= {record_tag_q[1:0], hdr_i.tag};
      ack_hold_q   <= ack_valid_o && !ack_ready_i && !link_reset_i;
      crd_hold_q   <= crd_valid_o && !crd_ready_i && !link_reset_i;
      ack_prev_q   <= ack_lc_o;
      crd_prev_q   <= crd_lc_o;
    end
  end

  assign type1_credit_ok = 32'(outstanding_q[LNH_CLS_T1]) <= $countones(
      type1_mask
  ) && 32'(outstanding_q[LNH_CLS_T1]) == $countones(
      advertised_q & type1_mask
  );
  assign type2_credit_ok = 32'(outstanding_q[LNH_CLS_T2]) <= $countones(
      type2_mask
  ) && 32'(outstanding_q[LNH_CLS_T2]) == $countones(
      advertised_q & type2_mask
  );
  assign letter_ok = crd_lc_o == lnh_lc_lcrd(take_class == LNH_CLS_T2, shadow_letter_q[take_class]);
  assign lgood_push = ack_push && lnh_lc_kind(ack_word) == LNH_LC_K_LGOOD;
  assign header_good = rec_valid_s2_q && hdr_ok_s2_q && !ignore_base
      && seq_s2_q == expected_q && eligible != '0;
  assign dph_bind = bind_valid_o && bind_o.has_dpp;
  assign ack_held_ok = ack_count_q != '0 && ack_lc_o == ack_prev_q;
  assign crd_held_ok = crd_valid_q && crd_lc_o == crd_prev_q;

  a_rx_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> pkt_in_ready);
  a_held_not_advertised :
  assert property (@(posedge clk_i) !rst_ni || (held_q & advertised_q) == '0);
  a_free_only_held :
  assert property (@(posedge clk_i) !rst_ni || (slot_free_i & ~held_q) == '0);
  a_lgood_only_good :
  assert property (@(posedge clk_i) !rst_ni || !lgood_push || header_good);
  a_dph_bind_has_record :
  assert property (@(posedge clk_i) !rst_ni || dph_bind == dph_record_q[2]);

  // The speed may change in the cycle that the link goes down, while the lane count and the slot state
  // are cleared or taken again only later.
  a_x2_on_gen2 :
  assert property (@(posedge clk_i) !rst_ni || link_reset_i || !active_q || !x2_i || gen2);
  a_advertised_in_mode :
  assert property (@(posedge clk_i) !rst_ni || link_reset_i || (advertised_q & ~mode_slots) == '0);
  a_credit_type1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) type1_credit_ok);
  a_credit_type2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) type2_credit_ok);
  a_letter_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) crd_take |-> letter_ok);
  a_dph_bind_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dph_bind |-> bind_o.tag == record_tag_q[2]);
  a_ack_stable :
  assert property (@(posedge clk_i) !rst_ni || !ack_hold_q || ack_held_ok);
  a_crd_stable :
  assert property (@(posedge clk_i) !rst_ni || !crd_hold_q || crd_held_ok);
`endif

endmodule
