module lnh_tx_replay
  import lnh_pkg::*;
#(
    // only assertion messages name the port, so it is unused with LNH_NO_SVA
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned HDRS = LNH_TX_HDRS
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  link_reset_i,
    input  logic                                  u0_entry_i,
    input  lnh_speed_e                            speed_i,
    input  logic                                  x2_i,
    input  lnh_link_state_e                       link_state_i,
    input  logic                                  tick_i,
    input  lnh_tx_pkt_t                           pkt_i,
    input  logic                                  pkt_valid_i,
    output logic                                  pkt_ready_o,
    input  lnh_lc_info_t                          rx_lc_i,
    input  logic                                  rx_lc_valid_i,
    input  logic            [           1:0]      wait_credit_i,
    input  logic                                  hdr_start_i,
    input  logic                                  hdr_sent_i,
    output logic            [           1:0][2:0] credit_o,
    output lnh_tx_hdr_t                           hdr_o,
    output logic                                  hdr_valid_o,
    input  logic                                  hdr_ready_i,
    output lnh_lc_info_t                          rty_lc_o,
    output logic                                  rty_valid_o,
    input  logic                                  rty_ready_i,
    output logic            [LNH_DESC_W-1:0]      release_o,
    output logic                                  release_valid_o,
    output logic                                  recovery_o,
    output logic                                  replay_o,
    output logic                                  idle_o,
    output logic                                  handed_over_o,
    output logic                                  local_ack_o,
    input  lnh_corr_wr_t                          corr_wr_i,
    input  logic                                  corr_wr_valid_i,
    output logic                                  ecc_corr_o,
    output logic                                  ecc_uncorr_o
);

  localparam int unsigned Depth = HDRS;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned SeqW = 4;
  localparam int unsigned Classes = 2;
  localparam int unsigned PendingW = $clog2(LNH_PENDING_HP_US + 2);
  localparam int unsigned WindowGen2 = 15;
  localparam int unsigned WindowGen1 = 7;
  localparam int unsigned CapacityGen2 = (Depth < WindowGen2) ? Depth : WindowGen2;
  localparam int unsigned CapacityGen1 = (Depth < WindowGen1) ? Depth : WindowGen1;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SeqW-1:0] seq_t;

  // the formal harness names these codes
  typedef enum logic [2:0] {
    StateDrain   = 3'd0,
    StateOff     = 3'd1,
    StateAdvWait = 3'd2,
    StateAdvDrop = 3'd3,
    StateNormal  = 3'd4,
    StateLrty    = 3'd6,
    StateReplay  = 3'd7
  } state_e;

  // link mode

  logic gen2;
  logic in_u0;
  seq_t seq_mask;
  ptr_t capacity;
  logic drain_mode;
  logic flush;
  logic table_enable;
  logic act_enable;

  assign gen2 = (speed_i == LNH_GEN2);
  assign in_u0 = (link_state_i == LNH_LS_U0);
  assign seq_mask = gen2 ? seq_t'(4'hf) : seq_t'(4'h7);
  // The window is one short of the sequence space, so that the number before the oldest stays outside
  // it and the advertisement after Recovery is never ambiguous. Credits alone do not bound the count,
  // because a lost LGOOD_n can be followed by the LCRD_x of the same buffer.
  assign capacity = gen2 ? ptr_t'(CapacityGen2) : ptr_t'(CapacityGen1);

  state_e state_q;
  state_e state_d;

  assign drain_mode = link_reset_i || (state_q == StateDrain);
  assign flush = drain_mode || !in_u0 || u0_entry_i;
  assign act_enable = !drain_mode && !u0_entry_i;
  assign table_enable = act_enable && in_u0;

  // buffer pointers

  ptr_t oldest_q;
  ptr_t started_q;
  ptr_t cursor_q;
  ptr_t paid_q;
  ptr_t replay_end_q;
  ptr_t write_q;
  ptr_t drop_end_q;
  ptr_t oldest_d;
  ptr_t started_d;
  ptr_t cursor_d;
  ptr_t paid_d;
  ptr_t replay_end_d;
  ptr_t write_d;
  ptr_t drop_end_d;
  seq_t oldest_seq_q;
  seq_t next_seq_q;
  seq_t oldest_seq_d;
  seq_t next_seq_d;

  logic [IndexW-1:0] oldest_index;
  logic [IndexW-1:0] cursor_index;
  logic [IndexW-1:0] write_index;
  ptr_t used;
  ptr_t cursor_offset;
  ptr_t end_offset;

  assign oldest_index = oldest_q[IndexW-1:0];
  assign cursor_index = cursor_q[IndexW-1:0];
  assign write_index = write_q[IndexW-1:0];
  assign used = write_q - oldest_q;
  assign cursor_offset = cursor_q - oldest_q;
  assign end_offset = replay_end_q - oldest_q;

  // credits

  logic [Classes-1:0][2:0] credit_q;
  logic [Classes-1:0] ready_q;

  // new header

  lnh_class_e pkt_class;
  logic accept;

  assign pkt_class = gen2 ? pkt_i.entry.cls : LNH_CLS_T1;
  assign pkt_ready_o = ready_q[pkt_class];
  assign accept = pkt_valid_i && pkt_ready_o;

  // link command capture

  logic lc_lgood_q;
  logic lc_lbad_q;
  logic lc_lcrd_q;
  logic [SeqW-1:0] lc_low_q;
  lnh_lc_kind_e rx_kind;

  assign rx_kind = lnh_lc_kind(rx_lc_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_lgood_q <= 1'b0;
      lc_lbad_q  <= 1'b0;
      lc_lcrd_q  <= 1'b0;
      lc_low_q   <= '0;
    end else begin
      lc_lgood_q <= rx_lc_valid_i && !link_reset_i && !u0_entry_i && (rx_kind == LNH_LC_K_LGOOD);
      lc_lbad_q  <= rx_lc_valid_i && !drain_mode && !u0_entry_i && (rx_kind == LNH_LC_K_LBAD);
      lc_lcrd_q  <= rx_lc_valid_i && !link_reset_i && !u0_entry_i && (rx_kind == LNH_LC_K_LCRD);
      if (rx_lc_valid_i) begin
        lc_low_q <= rx_lc_i[SeqW-1:0];
      end
    end
  end

  // link command act

  seq_t lc_seq;
  logic lgood_act;
  logic advert;
  logic lgood_ok;
  logic lgood_bad;
  logic lbad_act;
  logic lcrd_act;
  logic lcrd_bad;
  seq_t advert_distance;
  logic advert_drops;
  logic drain_open;
  logic drain_adv_q;
  logic drain_adv_d;

  // A U0 entry can come while the drain after a link reset still runs. The partner's advertisement and
  // LCRD_x are taken during the rest of the drain, because they do not come again. The buffer is empty
  // when the drain ends, so the advertisement acknowledges nothing.
  assign drain_open = (state_q == StateDrain) && !link_reset_i && !u0_entry_i;
  assign drain_adv_d = drain_open && (drain_adv_q || lc_lgood_q);

  assign lc_seq = lc_low_q;
  assign lgood_act = lc_lgood_q && act_enable;
  assign advert = lgood_act && (state_q == StateAdvWait);
  assign lgood_ok = lgood_act && !advert && (started_q != oldest_q) && (lc_seq == oldest_seq_q);
  assign lgood_bad = (lgood_act && !advert && !lgood_ok) || (lc_lgood_q && drain_open && drain_adv_q);
  assign lbad_act = lc_lbad_q && table_enable &&
      ((state_q == StateNormal) || (state_q == StateReplay));

  assign lcrd_act = lc_lcrd_q && (act_enable || drain_open);

  assign advert_distance = (lc_seq - oldest_seq_q) & seq_mask;
  assign advert_drops = (ptr_t'(advert_distance) < used);

  // read-out

  logic need_credit;
  logic cursor_class;
  logic read_hold;
  logic read_issue;
  logic read_resend;
  logic read_pending;
  logic hdr_valid_d;
  logic ecc_stop;
  logic ecc_stop_d;

  assign need_credit = (cursor_q == paid_q) && (paid_q != write_q);
  // No read starts while an LBAD arrives or acts, so every header counted as read out when it acts has been
  // offered on hdr_o.
  assign read_hold = lc_lbad_q || (rx_lc_valid_i && (rx_kind == LNH_LC_K_LBAD));
  assign read_issue = ((state_q == StateNormal) || (state_q == StateReplay)) && in_u0 && !read_hold &&
      act_enable && (cursor_q != write_q) && !read_pending && !hdr_valid_o && !ecc_stop &&
      (!need_credit || (credit_q[cursor_class] != '0));
  assign read_resend = (cursor_offset < end_offset);

  // retry and drop steps

  logic rty_valid_q;
  logic retry_done;
  logic drop_step;
  logic drain_step;
  logic advance;
  logic started_step;

  assign retry_done = (state_q == StateLrty) && table_enable && rty_valid_q && rty_ready_i;
  assign drop_step = (state_q == StateAdvDrop) && table_enable;
  assign drain_step = drain_mode && (oldest_q != write_q);
  assign advance = lgood_ok || drop_step || drain_step;
  assign started_step = hdr_start_i && (started_q != cursor_q);

  // pointer next state

  always_comb begin
    oldest_d = oldest_q + ptr_t'(advance);
    write_d = write_q + ptr_t'(accept);
    drop_end_d = drop_end_q;
    started_d = started_q + ptr_t'(started_step);
    cursor_d = cursor_q + ptr_t'(read_issue);
    paid_d = paid_q + ptr_t'(accept) + ptr_t'(read_issue && need_credit);
    // the replay end follows the cursor in normal operation, so after an LBAD it marks every header
    // already read out, withdrawn or begun, and a second LBAD during the replay keeps it
    replay_end_d = (state_q == StateNormal) ? cursor_d : replay_end_q;

    if (drain_mode) begin
      started_d = oldest_d;
      cursor_d = oldest_d;
      paid_d = oldest_d;
      replay_end_d = oldest_d;
    end else if (u0_entry_i) begin
      started_d = oldest_q;
      cursor_d = oldest_q;
      paid_d = oldest_q;
      replay_end_d = write_q;
    end else if (retry_done) begin
      // restart after an LGOOD of the same cycle
      started_d = oldest_d;
      cursor_d  = oldest_d;
    end else if (drop_step) begin
      started_d = oldest_d;
      cursor_d = oldest_d;
      paid_d = oldest_d;
    end

    if (advert && table_enable) begin
      drop_end_d = oldest_q + ptr_t'(advert_distance) + ptr_t'(1);
    end
  end

  always_comb begin
    if (drain_mode) begin
      oldest_seq_d = '0;
      next_seq_d   = '0;
    end else begin
      oldest_seq_d = (oldest_seq_q + seq_t'(advance)) & seq_mask;
      next_seq_d   = (next_seq_q + seq_t'(accept)) & seq_mask;
    end
  end

  // state

  logic u0_pending_q;

  always_comb begin
    state_d = state_q;
    if (drain_mode) begin
      if (!link_reset_i && (oldest_d == write_q)) begin
        if (drain_adv_d) begin
          state_d = StateNormal;
        end else begin
          state_d = (u0_entry_i || u0_pending_q) ? StateAdvWait : StateOff;
        end
      end else begin
        state_d = StateDrain;
      end
    end else if (u0_entry_i) begin
      state_d = StateAdvWait;
    end else if (!in_u0) begin
      state_d = StateOff;
    end else begin
      unique case (state_q)
        StateAdvWait: begin
          if (advert) begin
            if (advert_drops) begin
              state_d = StateAdvDrop;
            end else begin
              state_d = (oldest_q == write_q) ? StateNormal : StateReplay;
            end
          end
        end
        StateAdvDrop: begin
          if (oldest_d == drop_end_q) begin
            state_d = (oldest_d == write_q) ? StateNormal : StateReplay;
          end
        end
        StateNormal: begin
          if (lbad_act) begin
            state_d = StateLrty;
          end
        end
        StateReplay: begin
          if (lbad_act) begin
            state_d = StateLrty;
          end else if ((cursor_offset >= end_offset) && (paid_q == write_q)) begin
            state_d = StateNormal;
          end
        end
        StateLrty: begin
          if (retry_done) begin
            if ((oldest_d != replay_end_q) || (paid_q != write_q)) begin
              state_d = StateReplay;
            end else begin
              state_d = StateNormal;
            end
          end
        end
        default: begin
          state_d = state_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StateOff;
      u0_pending_q <= 1'b0;
      drain_adv_q  <= 1'b0;
      oldest_q     <= '0;
      started_q    <= '0;
      cursor_q     <= '0;
      paid_q       <= '0;
      replay_end_q <= '0;
      write_q      <= '0;
      drop_end_q   <= '0;
      oldest_seq_q <= '0;
      next_seq_q   <= '0;
    end else begin
      state_q      <= state_d;
      u0_pending_q <= (state_d == StateDrain) && (u0_pending_q || u0_entry_i);
      drain_adv_q  <= drain_adv_d;
      oldest_q     <= oldest_d;
      started_q    <= started_d;
      cursor_q     <= cursor_d;
      paid_q       <= paid_d;
      replay_end_q <= replay_end_d;
      write_q      <= write_d;
      drop_end_q   <= drop_end_d;
      oldest_seq_q <= oldest_seq_d;
      next_seq_q   <= next_seq_d;
    end
  end

  // remote credits and acceptance

  logic [Classes-1:0] credit_expired;
  logic accept_open;
  logic pay_wait;
  logic pay_hold_q;
  logic pay_hold_class_q;
  logic pay_wait_class;

  // A resend that found no credit keeps waiting while an LBAD sends the replay back to O, so that
  // CREDIT_HP_TIMER runs on from the first wait. The wait ends when the entry at P is paid.
  assign pay_wait = (state_q == StateReplay) && need_credit;
  assign pay_wait_class = pay_hold_q ? pay_hold_class_q : cursor_class;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_hold_q       <= 1'b0;
      pay_hold_class_q <= 1'b0;
    end else if (flush || (read_issue && need_credit)) begin
      pay_hold_q <= 1'b0;
    end else if (pay_wait) begin
      pay_hold_q       <= 1'b1;
      pay_hold_class_q <= cursor_class;
    end
  end

  assign accept_open = (state_d == StateNormal) && in_u0 && !link_reset_i && !u0_entry_i &&
      !ecc_stop_d && ((write_d - oldest_d) < capacity);

  lnh_tx_credit #(
      .PORT(PORT)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (link_reset_i || u0_entry_i),
      .x2_i         (x2_i),
      .gen2_i       (gen2),
      .tick_i       (tick_i),
      .lcrd_i       (lcrd_act),
      .lcrd_code_i  (lc_low_q),
      .take_i       (accept),
      .take_class_i (pkt_class == LNH_CLS_T2),
      .pay_i        (read_issue && need_credit),
      .pay_class_i  (cursor_class),
      .open_i       (accept_open),
      .watch_i      (in_u0 && !drain_mode && (state_q != StateOff)),
      .pay_wait_i   (pay_wait || pay_hold_q),
      .wait_class_i (pay_wait_class),
      .wait_credit_i(wait_credit_i),
      .ready_o      (ready_q),
      .credit_o     (credit_o),
      .count_o      (credit_q),
      .lcrd_bad_o   (lcrd_bad),
      .expired_o    (credit_expired)
  );

  // header buffer

  logic [LNH_DESC_W-1:0] oldest_desc;
  logic oldest_local;
  logic oldest_itp;

  lnh_tx_hdr_buf #(
      .HDRS(HDRS)
  ) u_hdr_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_reset_i    (link_reset_i),
      .gen2_i          (gen2),
      .drain_i         (drain_mode),
      .flush_i         (flush),
      .write_i         (accept),
      .write_index_i   (write_index),
      .pkt_i           (pkt_i),
      .pkt_class_i     (pkt_class),
      .seq_i           (next_seq_q),
      .read_i          (read_issue),
      .read_index_i    (cursor_index),
      .resend_i        (read_resend),
      .withdraw_i      (lbad_act),
      .oldest_index_i  (oldest_index),
      .oldest_seq_i    (oldest_seq_q),
      .seq_mask_i      (seq_mask),
      .used_i          (used),
      .corr_wr_i       (corr_wr_i),
      .corr_wr_valid_i (corr_wr_valid_i),
      .read_class_o    (cursor_class),
      .read_pending_o  (read_pending),
      .hdr_o           (hdr_o),
      .hdr_valid_o     (hdr_valid_o),
      .hdr_valid_next_o(hdr_valid_d),
      .hdr_ready_i     (hdr_ready_i),
      .oldest_desc_o   (oldest_desc),
      .oldest_local_o  (oldest_local),
      .oldest_itp_o    (oldest_itp),
      .ecc_stop_o      (ecc_stop),
      .ecc_stop_next_o (ecc_stop_d),
      .ecc_corr_o      (ecc_corr_o),
      .ecc_uncorr_o    (ecc_uncorr_o)
  );

  // lrty

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rty_valid_q <= 1'b0;
    end else if (flush || retry_done) begin
      rty_valid_q <= 1'b0;
    end else if (lbad_act) begin
      rty_valid_q <= 1'b1;
    end
  end

  assign rty_lc_o = LNH_LC_LRTY;
  assign rty_valid_o = rty_valid_q;

  // headers that have begun and whose last symbol has not yet left, in order. Those still there when LRTY
  // is passed on began before the LRTY and are stale, so they start no timer.

  localparam int unsigned UnsentW = 2;

  logic [UnsentW-1:0] unsent_q;
  logic [UnsentW-1:0] unsent_d;
  logic [UnsentW-1:0] stale_q;
  logic [UnsentW-1:0] stale_d;
  logic               sent_step;
  logic               sent_fresh;
  logic [UnsentW-1:0] fresh_unsent;
  logic               left_outstanding;

  assign sent_step  = hdr_sent_i && (unsent_q != '0 || started_step);
  assign sent_fresh = sent_step && stale_q == '0;

  always_comb begin
    unsent_d = unsent_q + UnsentW'(started_step) - UnsentW'(sent_step);
    stale_d  = stale_q - UnsentW'(sent_step && !sent_fresh);
    if (flush) begin
      unsent_d = '0;
      stale_d  = '0;
    end else if (retry_done) begin
      stale_d = unsent_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
      stale_q  <= '0;
    end else begin
      unsent_q <= unsent_d;
      stale_q  <= stale_d;
    end
  end

  // a header outstanding after this cycle that has left
  assign fresh_unsent = unsent_d - stale_d;
  assign left_outstanding = (started_d - oldest_d) > ptr_t'(fresh_unsent);

  // pending_hp_timer

  logic pending_start;
  logic pending_stop;
  logic pending_running;
  logic pending_expired;
  logic sending_state;

  assign sending_state = (state_q == StateNormal) || (state_q == StateReplay);

  always_comb begin
    pending_start = 1'b0;
    pending_stop  = 1'b0;
    if (u0_entry_i) begin
      pending_start = 1'b1;
    end else if (link_reset_i || !in_u0) begin
      pending_stop = 1'b1;
    end else if (drain_open) begin
      pending_stop = lc_lgood_q;
    end else if (lbad_act || (advert && table_enable)) begin
      pending_stop = 1'b1;
    end else if (lgood_ok && sending_state) begin
      pending_start = left_outstanding;
      pending_stop  = !left_outstanding;
    end else if (sent_fresh && !pending_running && sending_state) begin
      pending_start = 1'b1;
    end
  end

  lnh_tick_timer #(
      .WIDTH(PendingW)
  ) u_pending_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (pending_start),
      .stop_i   (pending_stop),
      .limit_i  (PendingW'(LNH_PENDING_HP_US)),
      .running_o(pending_running),
      .expired_o(pending_expired)
  );

  // events and release

  logic recovery_q;
  logic replay_q;
  logic idle_q;
  logic release_valid_q;
  logic [LNH_DESC_W-1:0] release_q;
  logic local_ack_q;
  logic busy_state;

  assign busy_state = (state_d == StateLrty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q      <= 1'b0;
      replay_q        <= 1'b0;
      idle_q          <= 1'b1;
      release_valid_q <= 1'b0;
      release_q       <= '0;
      local_ack_q     <= 1'b0;
    end else begin
      recovery_q <= lgood_bad || lcrd_bad || pending_expired || (|credit_expired);
      replay_q <= retry_done;
      idle_q <= (oldest_d == write_d) && !read_issue && !hdr_valid_d && !busy_state;
      // a local header holds no descriptor, and only an lmp's acknowledgment is reported
      release_valid_q <= advance && !oldest_local;
      local_ack_q <= (lgood_ok || drop_step) && oldest_local && !oldest_itp;
      if (advance) begin
        release_q <= oldest_desc;
      end
    end
  end

  // handed over

  // Nothing waits for the framer once the cursor has reached the newest header with no read or output
  // register in use and no LBAD captured. Outside normal operation only an empty buffer counts, because
  // the other states restart the cursor for a replay. An uncorrectable read withholds its header, so it
  // never counts.
  assign handed_over_o = (cursor_q == write_q) && !read_pending && !hdr_valid_o && !ecc_stop &&
      !lc_lbad_q && ((state_q == StateNormal) || ((oldest_q == write_q) && (state_q != StateLrty)));

  assign recovery_o = recovery_q;
  assign replay_o = replay_q;
  assign idle_o = idle_q;
  assign release_valid_o = release_valid_q;
  assign release_o = release_q;
  assign local_ack_o = local_ack_q;

`ifndef LNH_NO_SVA
  // pointer order, as offsets from the oldest entry
  ptr_t started_offset;
  ptr_t paid_offset;
  assign started_offset = started_q - oldest_q;
  assign paid_offset = paid_q - oldest_q;

  a_buffer_bound :
  assert property (@(posedge clk_i) !rst_ni || used <= ptr_t'(Depth));
  a_pointer_order :
  assert property (@(posedge clk_i) !rst_ni || (started_offset <= cursor_offset &&
      cursor_offset <= paid_offset && paid_offset <= used));
  a_replay_end_order :
  assert property (@(posedge clk_i) !rst_ni || end_offset <= used);
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_mode |-> used <= ptr_t'(gen2 ? WindowGen2 : WindowGen1));
  a_cursor_after_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lgood_ok |-> oldest_q != cursor_q);
  a_started_has_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_start_i && in_u0 && !flush |->
      started_q != cursor_q);
  a_sent_was_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_sent_i && !flush |-> unsent_q != '0 || started_step);
  a_unsent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unsent_q <= UnsentW'(2) && stale_q <= unsent_q);
  a_rty_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rty_valid_o && !rty_ready_i && !flush |=> rty_valid_o);
  a_handed_over_offsets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handed_over_o |->
      cursor_offset == used && paid_offset == used && !read_resend && !rty_valid_o &&
      (used == '0 || state_q == StateNormal));
  a_handed_over_stays_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handed_over_o |=> !hdr_valid_o && !read_pending);
  a_one_release_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lgood_ok, drop_step, drain_step}
  ));

  // every buffered descriptor is released exactly once
  localparam int unsigned DescCount = 2 ** LNH_DESC_W;
  logic [DescCount-1:0] live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (release_valid_o) begin
        live_q[release_o] <= 1'b0;
      end
      if (accept && !pkt_i.local_hdr) begin
        live_q[pkt_i.desc] <= 1'b1;
      end
    end
  end
  a_buffered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !pkt_i.local_hdr |-> !live_q[pkt_i.desc] || (release_valid_o && release_o == pkt_i.desc));
  a_release_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o |-> live_q[release_o]);
  a_local_is_type1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && pkt_i.local_hdr |-> pkt_class == LNH_CLS_T1 && !pkt_i.entry.has_dpp);
  a_itp_is_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && pkt_i.itp |-> pkt_i.local_hdr);
  a_empty_none_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      oldest_q == write_q && !release_valid_o |-> live_q == '0);

  // headers leave in sequence order from each restart point
  logic hdr_take;
  seq_t out_seq_q;
  seq_t out_seq;
  assign hdr_take = hdr_valid_o && hdr_ready_i;
  assign out_seq  = hdr_o.hdr[3][16+:SeqW];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seq_q <= '0;
    end else if (retry_done || drain_mode || u0_entry_i || (state_q != state_d &&
        (state_q == StateAdvWait || state_q == StateAdvDrop))) begin
      out_seq_q <= oldest_seq_d;
    end else if (hdr_take) begin
      out_seq_q <= (out_seq + seq_t'(1)) & seq_mask;
    end
  end
  a_sequence_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_take |-> out_seq == out_seq_q)
  else $error("port %0d: header sequence %0d, expected %0d", PORT, out_seq, out_seq_q);
  a_first_not_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_take && !hdr_o.resend |-> state_q != StateAdvWait && state_q != StateAdvDrop);

  // ecc
  a_ecc_stop_no_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_stop |-> !pkt_ready_o);
`endif

endmodule
