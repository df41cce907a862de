// Sequence window and credit bounds of port 0's sixteen-entry buffer. Every input of the unit is free
// except the link, which changes speed and lane count only while down, as lnh_port guarantees.
module lnh_tx_replay_window_fv
  import lnh_pkg::*;
#(
    parameter int unsigned HDRS = LNH_UP_TX_HDRS
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic         [1:0] link_choice_i,
    input logic               speed_choice_i,
    input logic               x2_choice_i,
    input logic               tick_i,
    input lnh_tx_pkt_t        pkt_i,
    input logic               pkt_valid_i,
    input lnh_lc_info_t       rx_lc_i,
    input logic               rx_lc_valid_i,
    input logic         [1:0] wait_credit_i,
    input logic               hdr_start_i,
    input logic               hdr_sent_i,
    input logic               hdr_ready_i,
    input logic               rty_ready_i,
    input lnh_corr_wr_t       corr_wr_i,
    input logic               corr_wr_valid_i,
    input logic         [1:0] word_error_i,
    input logic         [1:0] corr_error_i
);

  localparam logic [1:0] LinkDown = 2'd1;
  localparam logic [1:0] LinkUp = 2'd2;
  localparam logic [1:0] LinkRecover = 2'd3;
  localparam int unsigned PtrW = $clog2(HDRS) + 1;
  localparam logic [2:0] StateNormal = 3'd4;

  typedef logic [PtrW-1:0] ptr_t;

  // link: DOWN, RECOVERY or U0, with the mode chosen while DOWN

  lnh_link_state_e state_q;
  lnh_link_state_e state_prev_q;
  lnh_speed_e speed_q;
  logic x2_q;
  logic link_reset;
  logic u0_entry;
  logic x2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LNH_LS_DOWN;
      state_prev_q <= LNH_LS_DOWN;
      speed_q <= LNH_GEN1;
      x2_q <= 1'b0;
    end else begin
      state_prev_q <= state_q;
      if (state_q == LNH_LS_DOWN) begin
        speed_q <= lnh_speed_e'(speed_choice_i);
        x2_q <= x2_choice_i;
      end
      case (link_choice_i)
        LinkDown: state_q <= LNH_LS_DOWN;
        LinkUp: state_q <= LNH_LS_U0;
        LinkRecover: state_q <= state_q == LNH_LS_U0 ? LNH_LS_RECOVERY : state_q;
        default: state_q <= state_q;
      endcase
    end
  end

  assign link_reset = !lnh_link_up(state_q);
  assign u0_entry = state_q == LNH_LS_U0 && state_prev_q != LNH_LS_U0;
  // Gen 1x2 is never reported while the link is up
  assign x2 = x2_q && speed_q == LNH_GEN2;

  logic pkt_ready;
  logic [1:0][2:0] unused_credit;
  lnh_tx_hdr_t unused_hdr;
  logic unused_hdr_valid;
  lnh_lc_info_t unused_rty_lc;
  logic unused_rty_valid;
  logic [LNH_DESC_W-1:0] unused_release;
  logic unused_release_valid;
  logic unused_recovery;
  logic unused_replay;
  logic unused_idle;
  logic unused_local_ack;
  logic unused_ecc_corr;
  logic unused_ecc_uncorr;

  lnh_tx_replay #(
      .PORT(0),
      .HDRS(HDRS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed_q),
      .x2_i           (x2),
      .link_state_i   (state_q),
      .tick_i         (tick_i),
      .pkt_i          (pkt_i),
      .pkt_valid_i    (pkt_valid_i),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc_i),
      .rx_lc_valid_i  (rx_lc_valid_i),
      .wait_credit_i  (wait_credit_i),
      .hdr_start_i    (hdr_start_i),
      .hdr_sent_i     (hdr_sent_i),
      .credit_o       (unused_credit),
      .hdr_o          (unused_hdr),
      .hdr_valid_o    (unused_hdr_valid),
      .hdr_ready_i    (hdr_ready_i),
      .rty_lc_o       (unused_rty_lc),
      .rty_valid_o    (unused_rty_valid),
      .rty_ready_i    (rty_ready_i),
      .release_o      (unused_release),
      .release_valid_o(unused_release_valid),
      .recovery_o     (unused_recovery),
      .replay_o       (unused_replay),
      .idle_o         (unused_idle),
      .local_ack_o    (unused_local_ack),
      .corr_wr_i      (corr_wr_i),
      .corr_wr_valid_i(corr_wr_valid_i),
      .ecc_corr_o     (unused_ecc_corr),
      .ecc_uncorr_o   (unused_ecc_uncorr)
  );

  // unacknowledged count against the window of the speed

  ptr_t used;
  ptr_t window;
  ptr_t capacity;
  logic accept;
  logic [2:0] max_credit;

  assign used = u_dut.write_q - u_dut.oldest_q;
  assign window = speed_q == LNH_GEN2 ? ptr_t'(15) : ptr_t'(7);
  assign capacity = window < ptr_t'(HDRS) ? window : ptr_t'(HDRS);
  assign accept = pkt_valid_i && pkt_ready;
  assign max_credit = x2 ? 3'(LNH_MAX_CREDITS_X2) : 3'(LNH_MAX_CREDITS);

  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  p_window :
  assert property (@(posedge clk_i) !rst_ni || u_dut.drain_mode || used <= capacity);
  p_accept_in_window :
  assert property (@(posedge clk_i) !rst_ni || !accept || used < window);
  p_credit_t1 :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_credit.credit_q[0] <= max_credit);
  p_credit_t2 :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_credit.credit_q[1] <= max_credit);
  p_letter :
  assert property (@(posedge clk_i) !rst_ni ||
                   (u_dut.u_credit.letter_q[0] < max_credit && u_dut.u_credit.letter_q[1] < max_credit));

  // pointer order from the oldest entry, as the unit page gives it
  ptr_t started_offset;
  ptr_t cursor_offset;
  ptr_t paid_offset;
  ptr_t end_offset;
  ptr_t drop_offset;
  assign started_offset = u_dut.started_q - u_dut.oldest_q;
  assign cursor_offset = u_dut.cursor_q - u_dut.oldest_q;
  assign paid_offset = u_dut.paid_q - u_dut.oldest_q;
  assign end_offset = u_dut.replay_end_q - u_dut.oldest_q;
  assign drop_offset = u_dut.drop_end_q - u_dut.oldest_q;

  i_pointers :
  assert property (@(posedge clk_i) !rst_ni ||
                   (started_offset <= cursor_offset && cursor_offset <= used && used <= ptr_t'(HDRS)));
  i_state :
  assert property (@(posedge clk_i) !rst_ni || u_dut.state_q != 3'd5);
  i_drop :
  assert property (@(posedge clk_i) !rst_ni || u_dut.state_q != 3'd3 ||
                   (drop_offset != '0 && drop_offset <= used));

  // the acceptance flags were set from the count and credits of the cycle before
  i_ready :
  assert property (@(posedge clk_i) !rst_ni || u_dut.ready_q == '0 ||
                   (u_dut.state_q == StateNormal && used < capacity &&
                    (!u_dut.ready_q[0] || u_dut.u_credit.credit_q[0] != '0)));
  i_ready_class :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.ready_q[1] ||
                   u_dut.u_credit.credit_q[speed_q == LNH_GEN2] != '0);

endmodule
