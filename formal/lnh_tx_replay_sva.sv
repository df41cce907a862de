module lnh_tx_replay_sva
  import lnh_pkg::*;
  import lnh_tx_replay_fv_pkg::*;
#(
    parameter int unsigned PORT = 1,
    parameter int unsigned HEADER_WAIT = 3,
    parameter int unsigned HDRS = LNH_TX_HDRS
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  link_reset_i,
    input logic                                  u0_entry_i,
    input lnh_speed_e                            speed_i,
    input logic                                  x2_i,
    input lnh_link_state_e                       link_state_i,
    input lnh_tx_pkt_t                           pkt_i,
    input logic                                  pkt_valid_i,
    input logic                                  pkt_ready_o,
    input lnh_lc_info_t                          rx_lc_i,
    input logic                                  rx_lc_valid_i,
    input logic                                  hdr_start_i,
    input logic            [           1:0][2:0] credit_o,
    input lnh_tx_hdr_t                           hdr_o,
    input logic                                  hdr_valid_o,
    input logic                                  hdr_ready_i,
    input lnh_lc_info_t                          rty_lc_o,
    input logic                                  rty_valid_o,
    input logic                                  rty_ready_i,
    input logic            [LNH_DESC_W-1:0]      release_o,
    input logic                                  release_valid_o,
    input logic                                  idle_o,
    input logic                                  local_ack_o,
    input lnh_corr_wr_t                          corr_wr_i,
    input logic                                  corr_wr_valid_i,
    input logic                                  ecc_uncorr_o
);

  // the environment hands out descriptors 0, 1, 2 and so on to every header, local or not, and
  // builds each header from its stamp in DW2, so every check below is on counters
  localparam int unsigned IdW = LNH_DESC_W;
  localparam int unsigned IndexW = $clog2(HDRS);
  localparam int unsigned CapacityGen2 = HDRS < 15 ? HDRS : 15;
  localparam int unsigned CapacityGen1 = HDRS < 7 ? HDRS : 7;

  typedef logic [IdW-1:0] id_t;
  typedef logic signed [5:0] credit_t;

  logic gen2;
  logic [3:0] seq_mask;
  logic in_u0;
  logic [2:0] max_credit;
  logic x2_q;
  assign gen2 = speed_i == LNH_GEN2;
  assign max_credit = x2_q ? 3'(LNH_MAX_CREDITS_X2) : 3'(LNH_MAX_CREDITS);

  // the credit maximum is taken at each entry to U0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_q <= 1'b0;
    end else if (u0_entry_i) begin
      x2_q <= x2_i;
    end
  end
  assign seq_mask = gen2 ? 4'hf : 4'h7;
  assign in_u0 = link_state_i == LNH_LS_U0;

  // handshakes and identities

  logic pkt_take;
  logic pkt_class;
  logic hdr_take;
  stamp_t hdr_stamp;
  id_t hdr_id;
  logic hdr_class;
  logic hdr_entry_dl;
  lnh_lcw_t hdr_lcw;
  logic rty_take;

  assign pkt_take = pkt_valid_i && pkt_ready_o;
  assign pkt_class = gen2 && pkt_i.entry.cls == LNH_CLS_T2;
  assign hdr_take = hdr_valid_o && hdr_ready_i;
  assign hdr_stamp = stamp_t'(hdr_o.hdr[2][StampW-1:0]);
  assign hdr_id = hdr_stamp.id;
  assign hdr_class = gen2 && hdr_stamp.type2;
  assign hdr_entry_dl = hdr_stamp.dl;
  assign hdr_lcw = lnh_lcw(hdr_o.hdr);
  assign rty_take = rty_valid_o && rty_ready_i;

  // acknowledgment, release and write-back as the unit pages give them

  id_t accept_count;
  id_t ack_count;
  logic [3:0] oldest_seq;
  logic draining;
  logic drain_open;
  logic adv_mode;
  logic advance;
  logic release_expected;
  id_t release_id;
  logic local_ack_expected;
  logic [HDRS-1:0] unused_local;
  logic [HDRS-1:0] unused_itp;
  logic [HDRS-1:0] fixed;

  lnh_tx_replay_ref #(
      .HDRS(HDRS)
  ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset_i),
      .u0_entry_i     (u0_entry_i),
      .speed_i        (speed_i),
      .link_state_i   (link_state_i),
      .accept_i       (pkt_take),
      .local_i        (pkt_i.local_hdr),
      .itp_i          (pkt_i.itp),
      .rx_lc_i        (rx_lc_i),
      .rx_lc_valid_i  (rx_lc_valid_i),
      .hdr_start_i    (hdr_start_i),
      .rty_take_i     (rty_take),
      .corr_seq_i     (corr_wr_i.seq),
      .corr_valid_i   (corr_wr_valid_i),
      .accepted_o     (accept_count),
      .acked_o        (ack_count),
      .oldest_seq_o   (oldest_seq),
      .drain_o        (draining),
      .drain_open_o   (drain_open),
      .adv_o          (adv_mode),
      .advance_o      (advance),
      .release_valid_o(release_expected),
      .release_o      (release_id),
      .local_ack_o    (local_ack_expected),
      .local_o        (unused_local),
      .itp_o          (unused_itp),
      .fixed_o        (fixed)
  );

  // buffer window, counted in entries from the oldest

  id_t outstanding;
  id_t hdr_offset;
  assign outstanding = accept_count - ack_count;
  assign hdr_offset  = hdr_id - ack_count;

  logic [3:0] seq_next_q;
  logic [3:0] started_ahead_q;
  logic [3:0] sent_ahead_q;
  logic [3:0] entry_ahead_q;
  logic [3:0] offered_ahead_q;
  logic [3:0] session_ahead_q;
  logic taken_valid_q;
  id_t taken_id_q;
  logic restart_q;
  id_t last_id_q;

  // received link commands act one cycle after they arrive, and those that arrive or would act during
  // the drain or in the cycle of U0 entry are discarded. LCRD_x is also taken in the drain after a U0
  // entry.

  lnh_lc_info_t act_lc_q;
  logic act_valid_q;
  logic act_credit_q;
  logic act_enable;
  logic act_lbad;
  logic act_lcrd;
  logic act_class;
  logic lbad_withdraw;
  assign act_enable = act_valid_q && !draining && !u0_entry_i;
  assign act_lbad   = act_enable && lnh_lc_kind(act_lc_q) == LNH_LC_K_LBAD;
  // an LBAD is ignored while the advertisement is awaited or applied, and otherwise withdraws every offer
  assign lbad_withdraw = act_lbad && in_u0 && !adv_mode;
  assign act_lcrd   = act_credit_q && !u0_entry_i && (!draining || drain_open) &&
      lnh_lc_kind(act_lc_q) == LNH_LC_K_LCRD;
  assign act_class  = gen2 && act_lc_q[3];

  logic [1:0][2:0] letter_q;
  credit_t [1:0] advance_q;
  logic [1:0] lcrd_good;
  logic lbad_pending_q;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      lcrd_good[c] = act_lcrd && act_class == c[0] && act_lc_q[2:0] == letter_q[c] &&
          credit_o[c] < max_credit;
    end
  end

  function automatic logic [3:0] ahead_after(logic [3:0] ahead, logic bump, id_t offset,
                                             logic drop);
    logic [3:0] next;
    next = ahead;
    if (bump && 4'(offset) >= ahead) next = 4'(offset) + 4'd1;
    if (drop && next != 4'd0) next = next - 4'd1;
    return next;
  endfunction

  logic session_new;
  assign session_new = hdr_take && 4'(hdr_offset) >= session_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_next_q <= '0;
      started_ahead_q <= '0;
      sent_ahead_q <= '0;
      entry_ahead_q <= '0;
      offered_ahead_q <= '0;
      session_ahead_q <= '0;
      taken_valid_q <= 1'b0;
      taken_id_q <= '0;
      restart_q <= 1'b1;
      last_id_q <= '0;
      act_lc_q <= '0;
      act_valid_q <= 1'b0;
      act_credit_q <= 1'b0;
      letter_q <= '0;
      advance_q <= '0;
      lbad_pending_q <= 1'b0;
    end else begin
      if (link_reset_i) seq_next_q <= '0;
      else if (pkt_take) seq_next_q <= (seq_next_q + 4'd1) & seq_mask;

      started_ahead_q <= ahead_after(
          started_ahead_q, hdr_start_i && taken_valid_q, taken_id_q - ack_count, advance
      );
      sent_ahead_q <= ahead_after(sent_ahead_q, hdr_take, hdr_offset, advance);
      offered_ahead_q <= ahead_after(offered_ahead_q, hdr_valid_o, hdr_offset, advance);
      // entries buffered at the last entry to U0
      if (link_reset_i) entry_ahead_q <= '0;
      else if (u0_entry_i) entry_ahead_q <= 4'(outstanding) - 4'(advance);
      else entry_ahead_q <= ahead_after(entry_ahead_q, 1'b0, '0, advance);
      session_ahead_q <= u0_entry_i ? 4'd0 : ahead_after(
          session_ahead_q, hdr_take, hdr_offset, advance
      );

      // the framer holds at most one header, withdraws it when it takes LRTY and drops it outside U0
      if (hdr_take) begin
        taken_valid_q <= 1'b1;
        taken_id_q <= hdr_id;
      end else if (hdr_start_i || rty_take || !in_u0 || u0_entry_i) begin
        taken_valid_q <= 1'b0;
      end

      if (hdr_take) begin
        restart_q <= 1'b0;
        last_id_q <= hdr_id;
      end
      if (rty_take || u0_entry_i || link_reset_i) restart_q <= 1'b1;

      act_lc_q <= rx_lc_i;
      act_valid_q <= rx_lc_valid_i && !draining && !u0_entry_i;
      act_credit_q <= rx_lc_valid_i && !link_reset_i && !u0_entry_i;

      for (int unsigned c = 0; c < 2; c++) begin
        advance_q[c] <= advance_q[c] + credit_t'(lcrd_good[c]) - credit_t'(session_new && hdr_class == c[0]);
        if (lcrd_good[c]) letter_q[c] <= (letter_q[c] == max_credit - 3'd1) ? 3'd0 : letter_q[c] + 3'd1;
      end
      if (u0_entry_i || link_reset_i) begin
        advance_q <= '0;
        letter_q  <= '0;
      end

      if (lbad_withdraw) lbad_pending_q <= 1'b1;
      if (rty_take || u0_entry_i || link_reset_i) lbad_pending_q <= 1'b0;
    end
  end

  // offered header and LRTY history

  typedef struct packed {
    stamp_t                stamp;
    lnh_lcw_t              lcw;
    logic                  resend;
    logic [LNH_SLOT_W-1:0] slot;
    logic                  has_dpp;
    logic                  dph_start;
  } offer_t;

  offer_t offer;
  offer_t offer_q;
  logic   offer_pending_q;
  logic   offer_fresh;
  logic   withdraw_q;
  logic   rty_pending_q;
  logic   in_u0_q;
  logic [3:0] offer_ahead_q;
  logic   offer_due_q;
  logic   resend_due;

  assign offer = '{
          stamp: hdr_stamp,
          lcw: hdr_lcw,
          resend: hdr_o.resend,
          slot: hdr_o.slot,
          has_dpp: hdr_o.has_dpp,
          dph_start: hdr_o.dph_start
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
      in_u0_q <= 1'b0;
      offer_pending_q <= 1'b0;
      withdraw_q <= 1'b0;
      rty_pending_q <= 1'b0;
      offer_ahead_q <= '0;
      offer_due_q <= 1'b0;
    end else begin
      offer_q <= offer;
      in_u0_q <= in_u0;
      offer_pending_q <= hdr_valid_o && !hdr_ready_i && in_u0;
      withdraw_q <= lbad_withdraw;
      if (offer_fresh) offer_due_q <= resend_due;
      rty_pending_q <= rty_valid_o && !rty_ready_i && in_u0;
      offer_ahead_q <= (rty_take || u0_entry_i || link_reset_i) ? 4'd0 :
          ahead_after(offer_ahead_q, hdr_valid_o, hdr_offset, advance);
    end
  end

  // an offer not held over from the previous cycle
  assign offer_fresh = hdr_valid_o && !offer_pending_q;

  // one watched header, accepted when everything older has been offered and no replay is pending
  logic watch_q;
  id_t watch_id_q;
  logic [3:0] watch_wait_q;
  logic watch_start;
  logic watch_done;
  logic watch_abort;

  assign watch_start = pkt_take && in_u0 && !u0_entry_i && sent_ahead_q == 4'(outstanding) &&
      offer_ahead_q == 4'(outstanding) &&
      !lbad_pending_q && !lbad_withdraw && !rty_valid_o && !watch_q;
  assign watch_done = hdr_take && hdr_id == watch_id_q;
  // an uncorrectable read stops the headers until the link resets
  assign watch_abort = !in_u0 || u0_entry_i || lbad_withdraw || ecc_uncorr_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      watch_id_q <= '0;
      watch_wait_q <= '0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      watch_id_q <= accept_count;
      watch_wait_q <= '0;
    end else if (watch_q && (watch_done || watch_abort)) begin
      watch_q <= 1'b0;
    end else if (watch_q && hdr_ready_i && watch_wait_q != 4'hf) begin
      watch_wait_q <= watch_wait_q + 4'd1;
    end
  end

  // combined conditions

  logic release_ok;
  logic order_ok;
  logic seq_ok;
  logic first_ok;
  logic resend_ok;
  logic body_ok;
  logic credit_ok;
  logic offer_held;
  logic hdr_fixed;

  assign release_ok = release_valid_o == release_expected && (!release_valid_o || release_o == release_id);
  assign order_ok = 4'(hdr_offset) < 4'(outstanding) &&
      hdr_id == (restart_q ? ack_count : last_id_q + id_t'(1));
  assign seq_ok = hdr_lcw.seq == ((seq_next_q - 4'(accept_count - hdr_id)) & seq_mask);
  // a header is resent when it was offered before, withdrawn offers included, or was buffered at the last
  // entry to U0
  assign resend_due = 4'(hdr_offset) < offered_ahead_q || 4'(hdr_offset) < entry_ahead_q;
  assign first_ok = hdr_o.resend || 4'(hdr_offset) == offered_ahead_q;
  assign resend_ok = hdr_o.resend == resend_due &&
      hdr_lcw.dl == (hdr_entry_dl || hdr_o.resend) && hdr_o.slot == LNH_SLOT_W'(hdr_id >> 1);
  // the header as accepted, with only the Correction replaced once it has been written back
  assign hdr_fixed = fixed[hdr_id[IndexW-1:0]];
  assign body_ok = hdr_o.hdr[2:0] == header_body(
      hdr_stamp, hdr_fixed
  ) && hdr_o.corr_fixed == hdr_fixed && hdr_o.itp == hdr_stamp.itp && hdr_o.stamp == time_stamp(
      hdr_id
  ) && hdr_o.has_dpp == (hdr_stamp.dpp && !hdr_stamp.df) &&
      hdr_o.dph_start == (gen2 && hdr_stamp.dpp && !hdr_stamp.df);
  // advance counts the valid LCRD_x received less the headers sent since entry to U0
  logic [1:0] advance_ok;
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      advance_ok[c] = $signed(advance_q[c]) >= 6'sd0 &&
          (c == 1 && !gen2 || $signed({3'b000, credit_o[c]}) <= $signed(advance_q[c]));
    end
  end

  assign credit_ok = credit_o[0] <= max_credit && credit_o[1] <= max_credit && advance_ok == 2'b11 &&
      (gen2 || credit_o[1] == credit_o[0]);
  assign offer_held = hdr_valid_o && offer == offer_q;

`ifdef LNH_FORMAL

  p_release :
  assert property (@(posedge clk_i) !rst_ni || release_ok);
  p_local_ack :
  assert property (@(posedge clk_i) !rst_ni || local_ack_o == local_ack_expected);
  p_release_sent :
  assert property (@(posedge clk_i) !rst_ni || !advance || draining || started_ahead_q != '0);
  p_idle :
  assert property (@(posedge clk_i) !rst_ni || !idle_o || outstanding == '0);
  p_capacity :
  assert property (@(posedge clk_i) !rst_ni ||
                   (outstanding <= id_t'(CapacityGen2) && (!pkt_take || outstanding < (gen2 ? id_t'(CapacityGen2) : id_t'(CapacityGen1)))));
  p_hdr_order :
  assert property (@(posedge clk_i) !rst_ni || !hdr_take || order_ok);
  p_hdr_seq :
  assert property (@(posedge clk_i) !rst_ni || !hdr_take || seq_ok);
  p_first_in_order :
  assert property (@(posedge clk_i) !rst_ni || !offer_fresh || first_ok);
  p_resend_dl :
  assert property (@(posedge clk_i) !rst_ni || !offer_fresh || resend_ok);
  p_hdr_body :
  assert property (@(posedge clk_i) !rst_ni || !hdr_take || body_ok);
  p_corr_resend :
  assert property (@(posedge clk_i) !rst_ni || !hdr_valid_o || !hdr_o.corr_fixed || hdr_o.resend);
  p_credit :
  assert property (@(posedge clk_i) !rst_ni || credit_ok);
  p_accept_credit :
  assert property (@(posedge clk_i) !rst_ni || !pkt_take || credit_o[pkt_class] != 3'd0);
  p_u0_only :
  assert property (@(posedge clk_i) !rst_ni || !(hdr_valid_o || rty_valid_o) || (in_u0_q && !u0_entry_i));
  p_hdr_held :
  assert property (@(posedge clk_i) !rst_ni || !offer_pending_q || !in_u0 || u0_entry_i || withdraw_q || offer_held);
  p_withdraw :
  assert property (@(posedge clk_i) !rst_ni || !lbad_pending_q || !hdr_valid_o);
  p_rty_prompt :
  assert property (@(posedge clk_i) !rst_ni || !lbad_pending_q || !in_u0 || u0_entry_i || rty_valid_o);
  p_offer_oldest :
  assert property (@(posedge clk_i) !rst_ni || !offer_fresh || offer_ahead_q != 4'd0 || hdr_id == ack_count);
  p_offer_once :
  assert property (@(posedge clk_i) !rst_ni || !offer_fresh || 4'(hdr_offset) >= offer_ahead_q);
  p_rty_after_lbad :
  assert property (@(posedge clk_i) !rst_ni || !rty_valid_o || (rty_lc_o == LNH_LC_LRTY && lbad_pending_q));
  p_rty_held :
  assert property (@(posedge clk_i) !rst_ni || !rty_pending_q || !in_u0 || u0_entry_i || rty_valid_o);
  p_hdr_progress :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || watch_wait_q <= 4'(HEADER_WAIT));

`else

  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok)
  else
    $error(
        "release %0d of descriptor %0d, expected %0d of %0d",
        release_valid_o,
        release_o,
        release_expected,
        release_id
    );
  a_local_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_ack_o == local_ack_expected)
  else $error("local_ack_o %0d, expected %0d", local_ack_o, local_ack_expected);
  a_release_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance && !draining |-> started_ahead_q != '0)
  else $error("header %0d acknowledged before it was sent", ack_count);
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> outstanding == '0)
  else $error("idle_o with %0d headers buffered", outstanding);
  a_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= id_t'(CapacityGen2))
  else $error("buffer holds %0d headers", outstanding);
  a_capacity_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pkt_take |-> outstanding < (gen2 ? id_t'(CapacityGen2) : id_t'(CapacityGen1)))
  else $error("header accepted with %0d headers buffered", outstanding);
  a_hdr_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_take |-> order_ok)
  else $error("header %0d sent out of order", hdr_id);
  a_hdr_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_take |-> seq_ok)
  else $error("header %0d carries sequence number %0d", hdr_id, hdr_lcw.seq);
  a_first_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_fresh && !hdr_o.resend |-> first_ok)
  else $error("first transmission of header %0d out of order", hdr_id);
  a_resend_dl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_fresh |-> resend_ok)
  else $error("header %0d resent without DL or with the wrong slot", hdr_id);
  a_hdr_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_take |-> body_ok)
  else
    $error("header %0d differs from the accepted one, Correction written %0d", hdr_id, hdr_fixed);
  a_corr_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_o && hdr_o.corr_fixed |-> hdr_o.resend)
  else $error("header %0d offered with a written Correction and without the resend flag", hdr_id);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_ok)
  else
    $error(
        "credits %0d/%0d against advertised less sent %0d/%0d",
        credit_o[0],
        credit_o[1],
        advance_q[0],
        advance_q[1]
    );
  a_accept_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_take |-> credit_o[pkt_class] != 3'd0)
  else $error("header accepted without a credit");
  a_u0_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_o || rty_valid_o |-> in_u0_q && !u0_entry_i)
  else $error("header or LRTY offered outside U0");
  a_hdr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_valid_o && !hdr_ready_i && in_u0 && !lbad_withdraw ##1 in_u0 && !u0_entry_i |-> offer_held)
  else $error("offered header changed before it was taken");
  a_withdraw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbad_pending_q |-> !hdr_valid_o)
  else $error("header %0d offered between an LBAD and the LRTY taken for it", hdr_id);
  a_rty_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbad_pending_q && in_u0 && !u0_entry_i |-> rty_valid_o)
  else $error("LRTY not offered while an LBAD waits for it");
  a_offer_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_fresh && offer_ahead_q == 4'd0 |-> hdr_id == ack_count)
  else $error("header %0d offered first after a restart, oldest is %0d", hdr_id, ack_count);
  a_offer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_fresh |-> 4'(hdr_offset) >= offer_ahead_q)
  else $error("header %0d offered twice since the last LRTY or entry to U0", hdr_id);
  a_rty_after_lbad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rty_valid_o |-> rty_lc_o == LNH_LC_LRTY && lbad_pending_q)
  else $error("LRTY offered without an LBAD");
  a_rty_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rty_valid_o && !rty_ready_i && in_u0 ##1 in_u0 && !u0_entry_i |-> rty_valid_o)
  else $error("LRTY withdrawn before it was taken");
  a_hdr_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_q |-> watch_wait_q <= 4'(HEADER_WAIT))
  else $error("header %0d not offered within %0d cycles", watch_id_q, HEADER_WAIT);

`endif

endmodule
