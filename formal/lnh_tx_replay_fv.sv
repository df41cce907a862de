module lnh_tx_replay_fv
  import lnh_pkg::*;
  import lnh_tx_replay_fv_pkg::*;
#(
    parameter int unsigned PORT  = 1,
    // 0 Gen 1, 1 Gen 2, 2 either, chosen while the link is down
    parameter int unsigned SPEED = 2,
    // read errors: 0 none, 1 at most one flipped bit per code word, 2 at most two
    parameter int unsigned ERRORS = 0,
    // seven credits per class while the link runs Gen 2
    parameter bit X2 = 1'b0,
    parameter int unsigned HDRS = LNH_TX_HDRS
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 1:0] link_choice_i,
    input logic        speed_choice_i,
    input logic        pkt_choice_i,
    input logic        class_choice_i,
    input logic        dl_choice_i,
    input logic        df_choice_i,
    input logic        dpp_choice_i,
    input logic        local_choice_i,
    input logic        itp_choice_i,
    input logic        lc_choice_i,
    input logic [ 1:0] lc_kind_choice_i,
    input logic [ 3:0] lgood_offset_i,
    input logic        lcrd_type2_i,
    input logic [ 2:0] lcrd_letter_i,
    input logic [10:0] lc_other_i,
    input logic [ 1:0] wait_credit_i,
    input logic        tick_choice_i,
    input logic        hdr_ready_choice_i,
    input logic        start_choice_i,
    input logic        rty_ready_choice_i,
    input logic        symbol_choice_i,
    input logic        stale_corr_choice_i,
    input logic [156:0] word_flip_i,
    input logic [ 18:0] corr_flip_i
);

  localparam logic [1:0] LinkStay = 2'd0;
  localparam logic [1:0] LinkDown = 2'd1;
  localparam logic [1:0] LinkUp = 2'd2;
  localparam logic [1:0] LinkRecover = 2'd3;

  localparam int unsigned IndexW = $clog2(HDRS);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned CapacityGen2 = HDRS < 15 ? HDRS : 15;
  localparam int unsigned CapacityGen1 = HDRS < 7 ? HDRS : 7;

  typedef logic [LNH_DESC_W-1:0] id_t;

  logic link_reset;
  logic u0_entry;
  lnh_speed_e speed;
  logic x2;
  lnh_link_state_e link_state;
  lnh_tx_pkt_t pkt;
  logic pkt_valid;
  logic pkt_ready;
  lnh_lc_info_t rx_lc;
  logic rx_lc_valid;
  logic hdr_start;
  logic [1:0][2:0] credit;
  lnh_tx_hdr_t hdr;
  logic hdr_valid;
  logic hdr_ready;
  lnh_lc_info_t rty_lc;
  logic rty_valid;
  logic rty_ready;
  id_t release_desc;
  logic release_valid;
  logic recovery;
  logic replay;
  logic idle;
  logic local_ack;
  lnh_corr_wr_t corr_wr;
  logic corr_wr_valid;

  // link: DOWN, RECOVERY or U0, and never leaves U0 while a received link command is still to act
  lnh_link_state_e state_q;
  lnh_link_state_e state_prev_q;
  lnh_speed_e speed_q;

  assign link_state = state_q;
  assign link_reset = !lnh_link_up(state_q);
  assign u0_entry = state_q == LNH_LS_U0 && state_prev_q != LNH_LS_U0;
  assign speed = SPEED == 2 ? speed_q : lnh_speed_e'(SPEED == 1);
  assign x2 = X2 && speed == LNH_GEN2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LNH_LS_DOWN;
      state_prev_q <= LNH_LS_DOWN;
      speed_q <= LNH_GEN1;
    end else begin
      state_prev_q <= state_q;
      speed_q <= state_q == LNH_LS_DOWN ? lnh_speed_e'(speed_choice_i) : speed_q;
      if (!(state_q == LNH_LS_U0 && rx_lc_valid)) begin
        case (link_choice_i)
          LinkDown: state_q <= LNH_LS_DOWN;
          LinkUp: state_q <= LNH_LS_U0;
          LinkRecover: state_q <= state_q == LNH_LS_U0 ? LNH_LS_RECOVERY : state_q;
          default: state_q <= state_q;
        endcase
      end
    end
  end

  // acknowledgment as the unit pages give it, so that the partner knows its window
  id_t accepted;
  id_t acked;
  logic [3:0] oldest_seq;
  logic advance;
  logic model_drain;
  logic unused_drain_open;
  logic unused_adv;
  logic unused_release_valid;
  id_t unused_release;
  logic unused_local_ack;
  logic [HDRS-1:0] unused_local;
  logic [HDRS-1:0] unused_itp;
  logic [HDRS-1:0] unused_fixed;

  lnh_tx_replay_ref #(
      .HDRS(HDRS)
  ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .link_state_i   (link_state),
      .accept_i       (pkt_valid && pkt_ready),
      .local_i        (pkt.local_hdr),
      .itp_i          (pkt.itp),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
      .hdr_start_i    (hdr_start),
      .rty_take_i     (rty_valid && rty_ready),
      .corr_seq_i     (corr_wr.seq),
      .corr_valid_i   (corr_wr_valid),
      .accepted_o     (accepted),
      .acked_o        (acked),
      .oldest_seq_o   (oldest_seq),
      .drain_o        (model_drain),
      .drain_open_o   (unused_drain_open),
      .adv_o          (unused_adv),
      .advance_o      (advance),
      .release_valid_o(unused_release_valid),
      .release_o      (unused_release),
      .local_ack_o    (unused_local_ack),
      .local_o        (unused_local),
      .itp_o          (unused_itp),
      .fixed_o        (unused_fixed)
  );

  // scheduler: headers in sequence, each made from its stamp. A local header is a Type 1 LMP or ITP
  // copy without a DPP.
  stamp_t stamp;
  logic [3:0] seq_mask;

  assign seq_mask = speed == LNH_GEN2 ? 4'hf : 4'h7;

  always_comb begin
    stamp = '0;
    stamp.id = accepted;
    stamp.local_hdr = local_choice_i;
    stamp.itp = local_choice_i && itp_choice_i;
    stamp.type2 = class_choice_i && !local_choice_i;
    stamp.dl = dl_choice_i;
    stamp.dpp = dpp_choice_i && !local_choice_i;
    stamp.df = df_choice_i && !local_choice_i;

    pkt = '0;
    pkt.desc = accepted;
    pkt.entry = header_entry(stamp, PORT);
    pkt.local_hdr = stamp.local_hdr;
    pkt.itp = stamp.itp;
    pkt.stamp = time_stamp(accepted);
  end
  assign pkt_valid = pkt_choice_i;

  // the partner acknowledges only headers whose start set has begun to leave, so an LGOOD_n names
  // the sequence number of such an entry or the one before the oldest entry. During the drain after a
  // link reset the partner has lost its window, so it names only the one before the oldest.
  logic [3:0] wire_ahead_q;
  logic taken_valid_q;
  id_t taken_id_q;
  logic taken_patch_q;
  logic [3:0] taken_seq_q;
  logic lgood_ok;

  assign lgood_ok = lgood_offset_i <= (model_drain ? 4'd0 : wire_ahead_q);

  always_comb begin
    case (lc_kind_choice_i)
      2'd0: rx_lc = lnh_lc_lgood((oldest_seq + lgood_offset_i - 4'd1) & seq_mask);
      2'd1: rx_lc = LNH_LC_LBAD;
      2'd2: rx_lc = lnh_lc_lcrd(speed == LNH_GEN2 && lcrd_type2_i, lcrd_letter_i);
      default: begin
        rx_lc = lc_other_i;
        if (lnh_lc_kind(
                lc_other_i
            ) inside {LNH_LC_K_LGOOD, LNH_LC_K_LCRD, LNH_LC_K_LRTY, LNH_LC_K_LBAD}) begin
          rx_lc = LNH_LC_LXU;
        end
      end
    endcase
  end
  assign rx_lc_valid = lc_choice_i && state_q == LNH_LS_U0 && state_prev_q == LNH_LS_U0 &&
      (lc_kind_choice_i != 2'd0 || lgood_ok);

  // framer: takes a header when it holds none and starts it later. The first symbol of its start set
  // leaves in the cycle of the start or later, and the next header is taken no earlier than three
  // cycles after that symbol. LRTY is taken at any time and withdraws a held header that does not start
  // in that cycle. Everything held is dropped outside U0.
  logic pending_q;
  id_t pending_id_q;
  logic pending_patch_q;
  logic [3:0] pending_seq_q;
  logic [1:0] cool_q;
  logic withdraw;
  logic busy;
  logic symbol;
  id_t symbol_id;
  logic symbol_patch;
  logic [3:0] symbol_seq;

  assign busy = taken_valid_q || pending_q || cool_q != 2'd0;
  assign hdr_ready = hdr_ready_choice_i && !busy && state_q == LNH_LS_U0;
  assign hdr_start = start_choice_i && taken_valid_q && state_q == LNH_LS_U0;
  assign rty_ready = rty_ready_choice_i && state_q == LNH_LS_U0;
  assign withdraw = rty_valid && rty_ready && taken_valid_q && !hdr_start;
  assign symbol = symbol_choice_i && (pending_q || hdr_start) && state_q == LNH_LS_U0;
  assign symbol_id = pending_q ? pending_id_q : taken_id_q;
  assign symbol_patch = pending_q ? pending_patch_q : taken_patch_q;
  assign symbol_seq = pending_q ? pending_seq_q : taken_seq_q;

  // patch stage: the Correction of an ITP copy that starts without one comes back two cycles after
  // the first symbol. Now and then it also names the entry just acknowledged, which must change nothing.
  logic [1:0] patch_valid_q;
  logic [1:0][3:0] patch_seq_q;
  id_t [1:0] patch_id_q;

  always_comb begin
    corr_wr = '0;
    corr_wr_valid = 1'b0;
    if (patch_valid_q[1]) begin
      corr_wr_valid = 1'b1;
      corr_wr.seq   = patch_seq_q[1];
      corr_wr.corr  = corr_written(patch_id_q[1]);
    end else if (stale_corr_choice_i) begin
      corr_wr_valid = 1'b1;
      corr_wr.seq   = (oldest_seq - 4'd1) & seq_mask;
      corr_wr.corr  = corr_written(acked - id_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_ahead_q <= '0;
      taken_valid_q <= 1'b0;
      taken_id_q <= '0;
      taken_patch_q <= 1'b0;
      taken_seq_q <= '0;
      pending_q <= 1'b0;
      pending_id_q <= '0;
      pending_patch_q <= 1'b0;
      pending_seq_q <= '0;
      cool_q <= '0;
      patch_valid_q <= '0;
      patch_seq_q <= '0;
      patch_id_q <= '0;
    end else begin
      begin
        logic [3:0] ahead;
        ahead = wire_ahead_q;
        if (symbol && symbol_id - acked < accepted - acked && 4'(symbol_id - acked) >= ahead) begin
          ahead = 4'(symbol_id - acked) + 4'd1;
        end
        if (advance && ahead != 4'd0) ahead = ahead - 4'd1;
        wire_ahead_q <= ahead;
      end

      if (hdr_valid && hdr_ready) begin
        taken_valid_q <= 1'b1;
        taken_id_q <= hdr.hdr[2][LNH_DESC_W-1:0];
        taken_patch_q <= hdr.itp && !hdr.corr_fixed;
        taken_seq_q <= lnh_lcw(hdr.hdr).seq;
      end else if (hdr_start || withdraw || state_q != LNH_LS_U0 || u0_entry) begin
        taken_valid_q <= 1'b0;
      end

      if (hdr_start && !symbol) begin
        pending_q <= 1'b1;
        pending_id_q <= taken_id_q;
        pending_patch_q <= taken_patch_q;
        pending_seq_q <= taken_seq_q;
      end else if (symbol || state_q != LNH_LS_U0 || u0_entry) begin
        pending_q <= 1'b0;
      end
      if (symbol) cool_q <= 2'd2;
      else if (cool_q != 2'd0) cool_q <= cool_q - 2'd1;

      patch_valid_q <= {patch_valid_q[0], symbol && symbol_patch};
      patch_seq_q <= {patch_seq_q[0], symbol_seq};
      patch_id_q <= {patch_id_q[0], symbol_id};
    end
  end

  logic ecc_corr;
  logic ecc_uncorr;

  lnh_tx_replay #(
      .PORT(PORT),
      .HDRS(HDRS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .x2_i           (x2),
      .link_state_i   (link_state),
      .tick_i         (tick_choice_i),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
      .wait_credit_i  (wait_credit_i),
      .hdr_start_i    (hdr_start),
      .hdr_sent_i     (hdr_start),
      .credit_o       (credit),
      .hdr_o          (hdr),
      .hdr_valid_o    (hdr_valid),
      .hdr_ready_i    (hdr_ready),
      .rty_lc_o       (rty_lc),
      .rty_valid_o    (rty_valid),
      .rty_ready_i    (rty_ready),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .recovery_o     (recovery),
      .replay_o       (replay),
      .idle_o         (idle),
      .local_ack_o    (local_ack),
      .corr_wr_i      (corr_wr),
      .corr_wr_valid_i(corr_wr_valid),
      .ecc_corr_o     (ecc_corr),
      .ecc_uncorr_o   (ecc_uncorr)
  );

  // strengthening invariants
  // They tie the unit's state to the model's and the checker's so that k-induction closes. The checker
  // is bound into the unit in the Verilator test, hence two paths to it.

`ifdef LNH_FORMAL
  `define LNH_TX_CHECKER u_sva
`else
  `define LNH_TX_CHECKER u_dut.u_sva
`endif

  localparam logic [2:0] StDrain = 3'd0;
  localparam logic [2:0] StOff = 3'd1;
  localparam logic [2:0] StAdvWait = 3'd2;
  localparam logic [2:0] StAdvDrop = 3'd3;
  localparam logic [2:0] StNormal = 3'd4;
  localparam logic [2:0] StLrty = 3'd6;
  localparam logic [2:0] StReplay = 3'd7;

  typedef struct packed {
    lnh_hentry_t               entry;
    logic [3:0]                seq;
    logic                      itp;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  logic [2:0] unit_state;
  logic [PtrW-1:0] oldest_ptr;
  logic [PtrW-1:0] used;
  logic [PtrW-1:0] started_offset;
  logic [PtrW-1:0] cursor_offset;
  logic [PtrW-1:0] paid_offset;
  logic [PtrW-1:0] end_offset;
  logic [PtrW-1:0] drop_offset;
  logic in_flight;
  logic held;
  logic lost;
  logic stopped;
  logic flight_resend;
  logic [IndexW-1:0] flight_index;
  logic gen2;
  logic sending;
  logic reading;
  word_t [HDRS-1:0] word;
  stamp_t [HDRS-1:0] word_stamp;
  logic [HDRS-1:0] live;
  id_t [HDRS-1:0] live_id;

  assign unit_state = u_dut.state_q;
  assign oldest_ptr = u_dut.oldest_q;
  assign used = u_dut.write_q - u_dut.oldest_q;
  assign started_offset = u_dut.started_q - u_dut.oldest_q;
  assign cursor_offset = u_dut.cursor_q - u_dut.oldest_q;
  assign paid_offset = u_dut.paid_q - u_dut.oldest_q;
  assign end_offset = u_dut.replay_end_q - u_dut.oldest_q;
  assign drop_offset = u_dut.drop_end_q - u_dut.oldest_q;
  assign in_flight = u_dut.u_hdr_buf.rd_pending_q || u_dut.u_hdr_buf.hdr_valid_q;
  assign held = in_flight || lost;
  assign flight_resend = u_dut.u_hdr_buf.rd_pending_q ? u_dut.u_hdr_buf.rd_resend_q : u_dut.u_hdr_buf.hdr_q.resend;
  assign flight_index = u_dut.u_hdr_buf.rd_pending_q ? u_dut.u_hdr_buf.rd_index_q : u_dut.u_hdr_buf.hdr_index_q;
  assign gen2 = speed == LNH_GEN2;
  assign sending = unit_state inside {StNormal, StLrty, StReplay};
  assign reading = unit_state inside {StNormal, StReplay};

  for (genvar k = 0; k < HDRS; k++) begin : g_word
    assign word[k] = word_t'(u_dut.u_hdr_buf.u_buffer.g_array.mem[k][WordW-1:0]);
    assign word_stamp[k] = stamp_t'(word[k].entry.hdr[2][StampW-1:0]);
    assign live[k] = PtrW'(IndexW'(k - oldest_ptr[IndexW-1:0])) < used;
    assign live_id[k] = acked + id_t'(IndexW'(k - oldest_ptr[IndexW-1:0]));
  end

  // a buffered entry as the scheduler gave it
  function automatic logic entry_ok(word_t w, id_t id, logic [3:0] seq);
    stamp_t st;
    st = stamp_t'(w.entry.hdr[2][StampW-1:0]);
    return st.id == id && stamp_ok(
        st
    ) && w.entry == header_entry(
        st, PORT
    ) && w.seq == seq && w.itp == st.itp && w.stamp == time_stamp(
        id
    );
  endfunction

  // credits consumed since U0 entry by headers not yet taken in this U0 period
  function automatic logic [PtrW-1:0] owed(logic [HDRS-1:0] cls_bits, logic [PtrW-1:0] from,
                                           logic [PtrW-1:0] upto, logic [IndexW-1:0] base, logic cls);
    logic [PtrW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < HDRS; i++) begin
      if (PtrW'(i) >= from && PtrW'(i) < upto && cls_bits[IndexW'(base+IndexW'(i))] == cls) count = count + 1'b1;
    end
    return count;
  endfunction

  logic inv_model_copy;
  logic inv_window;
  logic inv_mode;
  logic inv_pointers;
  logic inv_state_pointers;
  logic inv_entries;
  logic inv_flight;
  logic inv_sent;
  logic inv_credit;
  logic inv_framer;
  logic inv_patch;
  logic inv_history;
  logic inv_watch;
  logic inv_offer;
  logic inv_ecc;

  assign inv_model_copy = u_ref.mode_q == `LNH_TX_CHECKER.u_ref.mode_q &&
      u_ref.accepted_q == `LNH_TX_CHECKER.u_ref.accepted_q && u_ref.acked_q == `LNH_TX_CHECKER.u_ref.acked_q &&
      u_ref.drop_end_q == `LNH_TX_CHECKER.u_ref.drop_end_q &&
      u_ref.oldest_seq_q == `LNH_TX_CHECKER.u_ref.oldest_seq_q &&
      u_ref.started_q == `LNH_TX_CHECKER.u_ref.started_q &&
      u_ref.u0_pending_q == `LNH_TX_CHECKER.u_ref.u0_pending_q &&
      u_ref.drain_adv_q == `LNH_TX_CHECKER.u_ref.drain_adv_q &&
      u_ref.lgood_q == `LNH_TX_CHECKER.u_ref.lgood_q && u_ref.lc_seq_q == `LNH_TX_CHECKER.u_ref.lc_seq_q &&
      u_ref.release_valid_q == `LNH_TX_CHECKER.u_ref.release_valid_q &&
      u_ref.release_q == `LNH_TX_CHECKER.u_ref.release_q &&
      u_ref.local_ack_q == `LNH_TX_CHECKER.u_ref.local_ack_q &&
      u_ref.local_q == `LNH_TX_CHECKER.u_ref.local_q && u_ref.itp_q == `LNH_TX_CHECKER.u_ref.itp_q &&
      u_ref.fixed_q == `LNH_TX_CHECKER.u_ref.fixed_q &&
      wire_ahead_q <= `LNH_TX_CHECKER.started_ahead_q &&
      taken_valid_q == `LNH_TX_CHECKER.taken_valid_q &&
      (!taken_valid_q || taken_id_q == `LNH_TX_CHECKER.taken_id_q);

  assign inv_window = oldest_ptr == acked[PtrW-1:0] && u_dut.write_q == accepted[PtrW-1:0] &&
      accepted - acked <= id_t'(CapacityGen2) &&
      (gen2 || unit_state == StDrain || accepted - acked <= id_t'(CapacityGen1)) &&
      u_dut.oldest_seq_q == oldest_seq &&
      u_dut.next_seq_q == `LNH_TX_CHECKER.seq_next_q &&
      (unit_state == StDrain || u_dut.next_seq_q == ((oldest_seq + used) & seq_mask)) &&
      u_dut.lc_lgood_q == u_ref.lgood_q && u_dut.lc_low_q == u_ref.lc_seq_q &&
      u_dut.release_valid_q == u_ref.release_valid_q &&
      (!u_dut.release_valid_q || u_dut.release_q == u_ref.release_q) &&
      u_dut.local_ack_q == u_ref.local_ack_q;

  // code 5 is unused
  assign inv_mode = unit_state != 3'd5 && (unit_state != StOff || state_prev_q != LNH_LS_U0) &&
      (state_prev_q != LNH_LS_DOWN || unit_state inside {StDrain, StOff}) &&
      (unit_state != StDrain || state_prev_q == LNH_LS_DOWN || u_dut.u0_pending_q) &&
      (unit_state != StDrain || !u_dut.lc_lbad_q) &&
      (unit_state != StDrain || u_dut.u0_pending_q || (!u_dut.lc_lgood_q && !u_dut.lc_lcrd_q)) &&
      u_dut.drain_adv_q == u_ref.drain_adv_q && (unit_state != StDrain || !u_dut.drain_adv_q || u_dut.u0_pending_q) &&
      (unit_state == StDrain) == (u_ref.mode_q == 2'd1) &&
      (unit_state == StAdvWait) == (u_ref.mode_q == 2'd2) && (unit_state == StAdvDrop) == (u_ref.mode_q == 2'd3) &&
      u_dut.u0_pending_q == u_ref.u0_pending_q && 4'(u_ref.started_q) == started_offset &&
      (unit_state != StAdvDrop ||
       (drop_offset == 4'(u_ref.drop_end_q - acked) && u_ref.drop_end_q - acked >= id_t'(1) &&
        u_ref.drop_end_q - acked <= accepted - acked && 4'(u_ref.drop_end_q - acked) <= wire_ahead_q)) &&
      started_offset <= `LNH_TX_CHECKER.started_ahead_q &&
      (!u_ref.lgood_q || unit_state != StAdvWait || ((u_ref.lc_seq_q - oldest_seq) & seq_mask) == seq_mask ||
       ((u_ref.lc_seq_q - oldest_seq) & seq_mask) < wire_ahead_q);

  assign inv_pointers = used <= PtrW'(CapacityGen2) && started_offset <= cursor_offset && cursor_offset <= paid_offset &&
      paid_offset <= used && end_offset <= used && !(u_dut.u_hdr_buf.rd_pending_q && u_dut.u_hdr_buf.hdr_valid_q) &&
      (u_dut.rty_valid_q == (unit_state == StLrty)) &&
      (unit_state != StLrty || `LNH_TX_CHECKER.lbad_pending_q) &&
      (!`LNH_TX_CHECKER.lbad_pending_q || unit_state inside {StLrty, StOff});

  assign inv_state_pointers =
      (unit_state != StDrain || (cursor_offset == 4'd0 && end_offset == 4'd0 && !in_flight)) &&
      (!(unit_state inside {StAdvWait, StAdvDrop}) ||
       (cursor_offset == 4'd0 && paid_offset == 4'd0 && end_offset == used && !in_flight)) &&
      (unit_state != StNormal || (paid_offset == used && end_offset <= cursor_offset)) &&
      (!(unit_state inside {StReplay, StLrty}) || cursor_offset <= end_offset) &&
      (unit_state != StLrty || !in_flight) &&
      (!sending || paid_offset == used ||
       end_offset == used);

  logic [HDRS-1:0] entries_ok;
  for (genvar k = 0; k < HDRS; k++) begin : g_entry_ok
    // sequence numbers restart and the speed can change during the drain
    assign entries_ok[k] = !live[k] ||
        (u_dut.u_hdr_buf.desc_q[k] == live_id[k] && u_dut.u_hdr_buf.local_q[k] == word_stamp[k].local_hdr &&
         u_dut.u_hdr_buf.itp_q[k] == word_stamp[k].itp && u_ref.local_q[k] == word_stamp[k].local_hdr &&
         u_ref.itp_q[k] == word_stamp[k].itp && u_dut.u_hdr_buf.corr_fixed_q[k] == u_ref.fixed_q[k] &&
         (!u_dut.u_hdr_buf.corr_fixed_q[k] || (word_stamp[k].itp &&
         u_dut.u_hdr_buf.corr_q[k][LNH_CORR_W-1:0] == corr_written(live_id[k]) &&
         PtrW'(IndexW'(k - oldest_ptr[IndexW-1:0])) < wire_ahead_q)) &&
        (unit_state == StDrain || !word_stamp[k].itp || PtrW'(IndexW'(k - oldest_ptr[IndexW-1:0])) >= wire_ahead_q
         || u_dut.u_hdr_buf.corr_fixed_q[k] || (patch_valid_q[0] && patch_id_q[0] == live_id[k]) ||
         (patch_valid_q[1] && patch_id_q[1] == live_id[k])) && (unit_state == StDrain || (entry_ok(
        word[k], live_id[k], (oldest_seq + PtrW'(IndexW'(k - oldest_ptr[IndexW-1:0]))) & seq_mask
    ) && u_dut.u_hdr_buf.class_q[k] == (gen2 && word_stamp[k].type2))));
  end
  assign inv_entries = &entries_ok;

  word_t flight_word;
  lnh_tx_hdr_t flight_hdr;
  assign flight_word = word[flight_index];

  always_comb begin
    lnh_lcw_t lcw;
    lcw = '0;
    lcw.df = flight_word.entry.df;
    lcw.dl = flight_word.entry.dl || flight_resend;
    lcw.depth = flight_word.entry.depth;
    lcw.seq = flight_word.seq;
    flight_hdr = '0;
    flight_hdr.hdr = {
      lcw,
      16'h0000,
      header_body(stamp_t'(flight_word.entry.hdr[2][StampW-1:0]), u_dut.u_hdr_buf.corr_fixed_q[flight_index])
    };
    flight_hdr.has_dpp = flight_word.entry.has_dpp;
    flight_hdr.dph_start = gen2 && !flight_word.entry.df &&
        flight_word.entry.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_DPH;
    flight_hdr.len = flight_word.entry.len;
    flight_hdr.slot = u_dut.u_hdr_buf.desc_q[flight_index][LNH_DESC_W-1:1];
    flight_hdr.resend = flight_resend;
    flight_hdr.itp = flight_word.itp;
    flight_hdr.corr_fixed = u_dut.u_hdr_buf.corr_fixed_q[flight_index];
    flight_hdr.stamp = flight_word.stamp;
  end

  assign inv_flight = !in_flight || (sending && state_prev_q == LNH_LS_U0 && cursor_offset != 4'd0 &&
      flight_index == IndexW'(u_dut.cursor_q - 1'b1) && started_offset < cursor_offset &&
      (!u_dut.u_hdr_buf.rd_pending_q || (u_dut.u_hdr_buf.u_buffer.g_array.rdata_q == u_dut.u_hdr_buf.u_buffer.g_array.mem[flight_index] &&
                               u_dut.u_hdr_buf.rd_slot_q == u_dut.u_hdr_buf.desc_q[flight_index][LNH_DESC_W-1:1] &&
                               u_dut.u_hdr_buf.rd_fixed_q == u_dut.u_hdr_buf.corr_fixed_q[flight_index] &&
                               (!u_dut.u_hdr_buf.rd_fixed_q || u_dut.u_hdr_buf.rd_corr_code_q == u_dut.u_hdr_buf.corr_q[flight_index]))) &&
      (!u_dut.u_hdr_buf.hdr_valid_q || u_dut.u_hdr_buf.hdr_q == flight_hdr));

  // the checker's count of headers ever offered, against the replay end and the cursor
  logic [3:0] sent;
  assign sent = `LNH_TX_CHECKER.sent_ahead_q;
  // the replay end marks the entries offered before, withdrawn ones included, and those buffered at the
  // last entry to U0
  logic [3:0] offered_before;
  logic [3:0] buffered_at_entry;
  logic [3:0] resend_end;
  logic [3:0] flight_offset;
  logic fresh_offer;
  assign offered_before = `LNH_TX_CHECKER.offered_ahead_q;
  assign buffered_at_entry = `LNH_TX_CHECKER.entry_ahead_q;
  assign resend_end = offered_before > buffered_at_entry ? offered_before : buffered_at_entry;
  assign flight_offset = 4'(IndexW'(flight_index - oldest_ptr[IndexW-1:0]));
  assign fresh_offer = u_dut.u_hdr_buf.hdr_valid_q && !`LNH_TX_CHECKER.offer_pending_q;
  assign inv_sent = sent <= offered_before && offered_before <= used &&
      `LNH_TX_CHECKER.started_ahead_q <= sent && buffered_at_entry <= used &&
      (unit_state != StNormal ||
       ((offered_before == cursor_offset || (held && offered_before + 4'd1 == cursor_offset)) &&
        buffered_at_entry <= cursor_offset)) &&
      (!(unit_state inside {StLrty, StReplay}) || end_offset == resend_end ||
       (stopped && end_offset == resend_end + 4'd1)) &&
      (!(unit_state inside {StAdvWait, StAdvDrop}) || buffered_at_entry == used) &&
      (!(u_dut.u_hdr_buf.rd_pending_q || fresh_offer) ||
       flight_resend == (flight_offset < offered_before || flight_offset < buffered_at_entry)) &&
      (!u_dut.u_hdr_buf.hdr_valid_q || fresh_offer || flight_resend == `LNH_TX_CHECKER.offer_due_q) &&
      (!in_flight || !(flight_offset < sent) || flight_resend);

  // credit granted since U0 entry, less the headers taken, against the unit's count and what it owes
  logic [3:0] session;
  logic [1:0] credit_sum_ok;
  assign session = `LNH_TX_CHECKER.session_ahead_q;
  for (genvar c = 0; c < 2; c++) begin : g_credit_sum
    assign credit_sum_ok[c] = `LNH_TX_CHECKER.advance_q[c] == $signed(
        {3'b000, u_dut.u_credit.credit_q[c]}
    ) + $signed(
        6'(owed(u_dut.u_hdr_buf.class_q, PtrW'(session), paid_offset, oldest_ptr[IndexW-1:0], 1'(c)))
    );
  end
  assign inv_credit = `LNH_TX_CHECKER.letter_q[0] == u_dut.u_credit.letter_q[0] &&
      `LNH_TX_CHECKER.letter_q[1] == u_dut.u_credit.letter_q[1] &&
      (link_reset || u0_entry || x2 == `LNH_TX_CHECKER.x2_q) &&
      session <= used && session <= sent &&
      started_offset <= session && (!reading || cursor_offset - 4'(held) <= session) &&
      (!taken_valid_q || 4'(taken_id_q - acked) < session) &&
      (unit_state == StDrain ||
       (session <= paid_offset && credit_sum_ok == 2'b11)) &&
      (unit_state != StDrain ||
       (`LNH_TX_CHECKER.advance_q[0] == $signed({3'b000, u_dut.u_credit.credit_q[0]}) &&
        `LNH_TX_CHECKER.advance_q[1] == $signed({3'b000, u_dut.u_credit.credit_q[1]}) &&
        (u_dut.u0_pending_q || u_dut.u_credit.credit_q == '0))) &&
      (gen2 || (u_dut.u_credit.credit_q[1] == '0 && `LNH_TX_CHECKER.advance_q[1] == '0 && u_dut.u_credit.letter_q[1] == '0 &&
                u_dut.ready_q[1] == u_dut.ready_q[0])) &&
      (!u_dut.ready_q[0] || (u_dut.u_credit.credit_q[0] != '0 && unit_state == StNormal && used < (gen2 ? PtrW'(CapacityGen2) : PtrW'(CapacityGen1)))) &&
      (!u_dut.ready_q[1] || (u_dut.u_credit.credit_q[gen2] != '0 && unit_state == StNormal && used < (gen2 ? PtrW'(CapacityGen2) : PtrW'(CapacityGen1))));

  // the framer holds the header after the in-flight one, read out and not yet started
  assign inv_framer = (!taken_valid_q || (state_prev_q == LNH_LS_U0 && sending && taken_id_q - acked < accepted - acked &&
                                          4'(taken_id_q - acked) == started_offset &&
                                          4'(taken_id_q - acked) < `LNH_TX_CHECKER.sent_ahead_q &&
                                          (!taken_patch_q || 4'(taken_id_q - acked) >= wire_ahead_q) &&
                                          4'(taken_id_q - acked) <= wire_ahead_q &&
                                          taken_patch_q == (u_dut.u_hdr_buf.itp_q[taken_id_q[IndexW-1:0]] &&
                                                            !u_dut.u_hdr_buf.corr_fixed_q[taken_id_q[IndexW-1:0]]) &&
                                          taken_seq_q == ((oldest_seq + started_offset) & seq_mask) &&
                                          (!taken_patch_q || u_ref.itp_q[taken_id_q[IndexW-1:0]]))) &&
      (!reading || cursor_offset - started_offset == 4'(held) + 4'(taken_valid_q)) &&
      (unit_state != StLrty || cursor_offset - started_offset >= 4'(taken_valid_q) + 4'(lost)) &&
      // a resend can be acknowledged before its own start set leaves, never a first transmission
      (!pending_q || (state_prev_q == LNH_LS_U0 && !taken_valid_q && cool_q == 2'd0 &&
                      (!pending_patch_q || pending_id_q - acked < accepted - acked) &&
                      ((pending_id_q == acked - id_t'(1) && started_offset == 4'd0) ||
                       (pending_id_q - acked < accepted - acked && pending_seq_q == ((oldest_seq + 4'(pending_id_q - acked)) & seq_mask) &&
                        pending_patch_q == (u_dut.u_hdr_buf.itp_q[pending_id_q[IndexW-1:0]] && !u_dut.u_hdr_buf.corr_fixed_q[pending_id_q[IndexW-1:0]]) &&
                        (!pending_patch_q || 4'(pending_id_q - acked) >= wire_ahead_q) &&
                        4'(pending_id_q - acked) < `LNH_TX_CHECKER.started_ahead_q &&
                        4'(pending_id_q - acked) <= wire_ahead_q &&
                        started_offset <= 4'(pending_id_q - acked) + 4'd1)))) &&
      (started_offset <= wire_ahead_q + 4'd1) && (!sending || started_offset <= wire_ahead_q + 4'(pending_q)) &&
      (cool_q == 2'd0 || !taken_valid_q);

  logic [1:0] patch_ok;
  for (genvar j = 0; j < 2; j++) begin : g_patch
    assign patch_ok[j] = !patch_valid_q[j] || u_ref.mode_q == 2'd1 || u_dut.link_reset_i ||
        (patch_id_q[j] - acked < accepted - acked && 4'(patch_id_q[j] - acked) < wire_ahead_q &&
         patch_seq_q[j] == ((oldest_seq + 4'(patch_id_q[j] - acked)) & seq_mask) &&
         u_ref.itp_q[patch_id_q[j][IndexW-1:0]] && !(taken_valid_q && taken_id_q == patch_id_q[j]) &&
         !(pending_q && pending_id_q == patch_id_q[j]));
  end
  assign inv_patch = patch_ok == 2'b11 && (!patch_valid_q[0] || cool_q == 2'd2) &&
      (!patch_valid_q[1] || cool_q == 2'd1) && (!patch_valid_q[1] || !patch_valid_q[0] || patch_id_q[1] != patch_id_q[0]);

  assign inv_history = `LNH_TX_CHECKER.in_u0_q == (state_prev_q == LNH_LS_U0) &&
      (!`LNH_TX_CHECKER.withdraw_q || !in_flight) &&
      (!(unit_state inside {StDrain, StAdvWait, StAdvDrop}) ||
       (`LNH_TX_CHECKER.restart_q && !taken_valid_q && !pending_q)) &&
      (unit_state != StDrain || !`LNH_TX_CHECKER.lbad_pending_q) &&
      (!`LNH_TX_CHECKER.offer_pending_q || state_prev_q == LNH_LS_U0) &&
      (!`LNH_TX_CHECKER.offer_pending_q || state_q != LNH_LS_U0 || u0_entry ||
       `LNH_TX_CHECKER.withdraw_q || (u_dut.u_hdr_buf.hdr_valid_q && `LNH_TX_CHECKER.offer == `LNH_TX_CHECKER.offer_q)) &&
      (!`LNH_TX_CHECKER.rty_pending_q || state_q != LNH_LS_U0 || u0_entry || u_dut.rty_valid_q) &&
      (`LNH_TX_CHECKER.restart_q || `LNH_TX_CHECKER.last_id_q + id_t'(1) - acked <= accepted - acked) &&
      (!reading || (`LNH_TX_CHECKER.restart_q ? cursor_offset - 4'(held) == 4'd0 :
                    cursor_offset - 4'(held) == 4'(`LNH_TX_CHECKER.last_id_q + id_t'(1) - acked))) &&
      (unit_state != StLrty || (`LNH_TX_CHECKER.restart_q ? started_offset == 4'd0 && !taken_valid_q :
                                started_offset + 4'(taken_valid_q) ==
                                4'(`LNH_TX_CHECKER.last_id_q + id_t'(1) - acked)));

  // the checker's count of entries offered since the last restart, against the cursor
  logic [3:0] offered;
  assign offered = `LNH_TX_CHECKER.offer_ahead_q;
  assign inv_offer = offered <= used &&
      (!reading || offered == cursor_offset - 4'(u_dut.u_hdr_buf.rd_pending_q) - 4'(lost) -
                               4'(u_dut.u_hdr_buf.hdr_valid_q && !`LNH_TX_CHECKER.offer_pending_q)) &&
      (!(unit_state inside {StDrain, StAdvWait, StAdvDrop}) || offered == 4'd0) &&
      (unit_state != StLrty || offered <= cursor_offset);

  // read errors and the events they are due to raise

  localparam int unsigned WordCodeW = $bits(word_flip_i);
  localparam int unsigned CorrCodeW = $bits(corr_flip_i);

  logic decode;
  logic corr_read;
  logic [7:0] word_weight;
  logic [4:0] corr_weight;
  logic single_due;
  logic double_due;
  logic corr_due_q;
  logic uncorr_due_q;
  logic halt_q;
  logic lost_q;

  // The stored Correction is decoded when the entry had one written back before the read and no write-back
  // supplies it in the cycle of the decode.
  assign decode = u_dut.u_hdr_buf.rd_pending_q && !link_reset;
  assign corr_read = u_ref.fixed_q[flight_index] && !(u_ref.corr_hit && u_ref.corr_id[IndexW-1:0] == flight_index);
  assign word_weight = 8'($countones(word_flip_i));
  assign corr_weight = corr_read ? 5'($countones(corr_flip_i)) : 5'd0;
  assign double_due = decode && (word_weight == 8'd2 || corr_weight == 5'd2);
  assign single_due = decode && !double_due && (word_weight == 8'd1 || corr_weight == 5'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_due_q <= 1'b0;
      uncorr_due_q <= 1'b0;
      halt_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      corr_due_q <= single_due;
      uncorr_due_q <= double_due;
      halt_q <= !link_reset && (halt_q || double_due);
      // the dropped read stays counted in the cursor until the next restart
      lost_q <= !link_reset && !u0_entry && (double_due || (lost_q && !(rty_valid && rty_ready)));
    end
  end

  assign stopped = ERRORS == 2 && u_dut.u_hdr_buf.ecc_stop_q;
  assign lost = ERRORS == 2 && lost_q;

  // every buffered word and written Correction is a code word
  logic [HDRS-1:0] word_code_ok;
  logic [HDRS-1:0] corr_code_ok;
  for (genvar k = 0; k < HDRS; k++) begin : g_code
    logic [WordCodeW-1:0] word_code;
    logic [CorrCodeW-1:0] corr_code;
    lnh_secded_enc #(
        .DATA_WIDTH(WordW)
    ) u_word_enc (
        .data_i(u_dut.u_hdr_buf.u_buffer.g_array.mem[k][WordW-1:0]),
        .code_o(word_code)
    );
    lnh_secded_enc #(
        .DATA_WIDTH(LNH_CORR_W)
    ) u_corr_enc (
        .data_i(u_dut.u_hdr_buf.corr_q[k][LNH_CORR_W-1:0]),
        .code_o(corr_code)
    );
    assign word_code_ok[k] = !live[k] || u_dut.u_hdr_buf.u_buffer.g_array.mem[k] == word_code;
    assign corr_code_ok[k] = !live[k] || !u_dut.u_hdr_buf.corr_fixed_q[k] || u_dut.u_hdr_buf.corr_q[k] == corr_code;
  end

  logic inv_code;
  assign inv_code = &word_code_ok && &corr_code_ok;

  // the word and Correction in the read stage as stored, before the harness flips any bit
  logic [WordCodeW-1:0] read_word_code;
  logic [CorrCodeW-1:0] read_corr_code;
  logic read_clean;

  lnh_secded_enc #(
      .DATA_WIDTH(WordW)
  ) u_read_word_enc (
      .data_i(u_dut.u_hdr_buf.rd_code[WordW-1:0]),
      .code_o(read_word_code)
  );
  lnh_secded_enc #(
      .DATA_WIDTH(LNH_CORR_W)
  ) u_read_corr_enc (
      .data_i(u_dut.u_hdr_buf.rd_corr_code_q[LNH_CORR_W-1:0]),
      .code_o(read_corr_code)
  );
  assign read_clean = u_dut.u_hdr_buf.rd_code == read_word_code && (!u_dut.u_hdr_buf.rd_fixed_q || u_dut.u_hdr_buf.rd_corr_code_q == read_corr_code);

  if (ERRORS == 2) begin : g_ecc_stop
    assign inv_ecc = u_dut.u_hdr_buf.ecc_stop_q == halt_q && ecc_uncorr == uncorr_due_q &&
        (!lost_q || (halt_q && unit_state inside {StNormal, StLrty, StReplay, StOff} &&
                     started_offset < cursor_offset)) &&
        (!halt_q || (unit_state != StDrain && !in_flight && u_dut.ready_q == 2'b00 && !ecc_corr &&
                     (ecc_uncorr || !`LNH_TX_CHECKER.watch_q))) &&
        ecc_corr == corr_due_q;
  end else if (ERRORS == 1) begin : g_ecc_single
    assign inv_ecc = !u_dut.u_hdr_buf.ecc_stop_q && !ecc_uncorr && !halt_q && !lost_q && ecc_corr == corr_due_q;
  end else begin : g_ecc_none
    assign inv_ecc = !u_dut.u_hdr_buf.ecc_stop_q && !ecc_corr && !ecc_uncorr;
  end

  // the watched header and the ready cycles it still needs
  logic [3:0] watch_offset;
  logic [3:0] watch_left;
  assign watch_offset = 4'(`LNH_TX_CHECKER.watch_id_q - acked);
  always_comb begin
    if (in_flight && flight_index == IndexW'(oldest_ptr[IndexW-1:0] + watch_offset[IndexW-1:0]) && cursor_offset == watch_offset + 4'd1)
      watch_left = u_dut.u_hdr_buf.rd_pending_q ? 4'd1 : 4'd0;
    else if (u_dut.u_hdr_buf.rd_pending_q) watch_left = 4'd3;
    else if (u_dut.u_hdr_buf.hdr_valid_q) watch_left = 4'd2;
    else if (busy) watch_left = 4'd1;
    else watch_left = 4'd2;
  end
  assign inv_watch = !`LNH_TX_CHECKER.watch_q || (stopped && ecc_uncorr) ||
      (unit_state == StNormal && state_prev_q == LNH_LS_U0 && `LNH_TX_CHECKER.watch_id_q - acked < accepted - acked &&
       (cursor_offset == watch_offset + 4'(in_flight && flight_index == IndexW'(oldest_ptr[IndexW-1:0] + watch_offset[IndexW-1:0])) ||
        cursor_offset == watch_offset) &&
       `LNH_TX_CHECKER.watch_wait_q + watch_left <= 4'd3);

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // The check bits are left out of the error-free proof, which would otherwise have to carry the code of every
  // buffered word through the induction. Every read is taken as error free, and the decoder then passes the
  // data bits.
  if (ERRORS == 0) begin : g_clean
    always_comb begin
      assume (!u_dut.u_hdr_buf.read_single && !u_dut.u_hdr_buf.read_double);
    end
  end else begin : g_flip
    // As in the error-free jobs the check bits of the buffer are left out of the induction. Every word and
    // Correction is taken to be stored as a code word, so the harness's flips are the only errors.
    always_comb begin
      assume ($countones(word_flip_i) <= ERRORS && $countones(corr_flip_i) <= ERRORS);
      assume (!u_dut.u_hdr_buf.rd_pending_q || read_clean);
    end
    p_read_corrected :
    assert property (@(posedge clk_i) !rst_ni || ecc_corr == corr_due_q);
    p_read_uncorrectable :
    assert property (@(posedge clk_i) !rst_ni || ecc_uncorr == uncorr_due_q);
    p_read_offer :
    assert property (@(posedge clk_i) !rst_ni || !hdr_valid || (u_sva.body_ok && u_sva.seq_ok));
    p_read_halt :
    assert property (@(posedge clk_i) !rst_ni || !(halt_q || double_due) || !hdr_valid);
    p_read_halt_accept :
    assert property (@(posedge clk_i) !rst_ni || !halt_q || !pkt_ready);
  end

  i_model_copy :
  assert property (@(posedge clk_i) !rst_ni || inv_model_copy);
  i_window :
  assert property (@(posedge clk_i) !rst_ni || inv_window);
  i_mode :
  assert property (@(posedge clk_i) !rst_ni || inv_mode);
  i_pointers :
  assert property (@(posedge clk_i) !rst_ni || inv_pointers);
  i_state_pointers :
  assert property (@(posedge clk_i) !rst_ni || inv_state_pointers);
  i_entries :
  assert property (@(posedge clk_i) !rst_ni || inv_entries);
  i_flight :
  assert property (@(posedge clk_i) !rst_ni || inv_flight);
  i_sent :
  assert property (@(posedge clk_i) !rst_ni || inv_sent);
  i_credit :
  assert property (@(posedge clk_i) !rst_ni || inv_credit);
  i_framer :
  assert property (@(posedge clk_i) !rst_ni || inv_framer);
  i_patch :
  assert property (@(posedge clk_i) !rst_ni || inv_patch);
  i_history :
  assert property (@(posedge clk_i) !rst_ni || inv_history);
  i_watch :
  assert property (@(posedge clk_i) !rst_ni || inv_watch);
  i_offer :
  assert property (@(posedge clk_i) !rst_ni || inv_offer);
  i_ecc :
  assert property (@(posedge clk_i) !rst_ni || inv_ecc);

  lnh_tx_replay_sva #(
      .PORT(PORT),
      .HDRS(HDRS)
  ) u_sva (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .x2_i           (x2),
      .link_state_i   (link_state),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
      .hdr_start_i    (hdr_start),
      .credit_o       (credit),
      .hdr_o          (hdr),
      .hdr_valid_o    (hdr_valid),
      .hdr_ready_i    (hdr_ready),
      .rty_lc_o       (rty_lc),
      .rty_valid_o    (rty_valid),
      .rty_ready_i    (rty_ready),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .idle_o         (idle),
      .local_ack_o    (local_ack),
      .corr_wr_i      (corr_wr),
      .corr_wr_valid_i(corr_wr_valid),
      .ecc_uncorr_o   (ecc_uncorr)
  );
`else
  a_model_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_model_copy);
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_window);
  a_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_mode);
  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_pointers);
  a_state_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_state_pointers);
  a_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_entries);
  a_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_flight);
  a_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_sent);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_credit);
  a_framer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_framer);
  a_patch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_patch);
  a_history :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_history);
  a_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch);
  a_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_offer);
  a_ecc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ecc);

  if (ERRORS == 0) begin : g_clean
    a_read_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.u_hdr_buf.read_single && !u_dut.u_hdr_buf.read_double);
  end else begin : g_flip
    a_code :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inv_code);
    a_read_corrected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) single_due |=> ecc_corr)
    else $error("no ecc_corr_o after a read with a single-bit error");
    a_read_corrected_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_corr |-> $past(single_due))
    else $error("ecc_corr_o without a read with a single-bit error");
    a_read_uncorrectable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) double_due |=> ecc_uncorr)
    else $error("no ecc_uncorr_o after a read with an uncorrectable error");
    a_read_uncorrectable_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_uncorr |-> $past(double_due))
    else $error("ecc_uncorr_o without a read with an uncorrectable error");
    a_read_offer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid |-> `LNH_TX_CHECKER.body_ok &&
                     `LNH_TX_CHECKER.seq_ok)
    else $error("header %0d offered with a wrong body or sequence number", `LNH_TX_CHECKER.hdr_id);
    a_read_halt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) double_due || halt_q |-> !hdr_valid)
    else $error("header %0d offered after an uncorrectable read", `LNH_TX_CHECKER.hdr_id);
    a_read_halt_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !pkt_ready)
    else $error("pkt_ready_o high after an uncorrectable read");
  end
`endif

  `undef LNH_TX_CHECKER

endmodule
