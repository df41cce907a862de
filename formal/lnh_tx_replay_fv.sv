module lnh_tx_replay_fv
  import lnh_pkg::*;
#(
    parameter int unsigned PORT  = 1,
    // 0 Gen 1, 1 Gen 2, 2 either, chosen while the link is down
    parameter int unsigned SPEED = 2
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
    input logic        lc_choice_i,
    input logic [ 1:0] lc_kind_choice_i,
    input logic [ 3:0] lgood_offset_i,
    input logic        lcrd_type2_i,
    input logic [ 1:0] lcrd_letter_i,
    input logic [10:0] lc_other_i,
    input logic [ 1:0] wait_credit_i,
    input logic        tick_choice_i,
    input logic        hdr_ready_choice_i,
    input logic        start_choice_i,
    input logic        rty_ready_choice_i
);

  localparam logic [1:0] LinkStay = 2'd0;
  localparam logic [1:0] LinkDown = 2'd1;
  localparam logic [1:0] LinkUp = 2'd2;
  localparam logic [1:0] LinkRecover = 2'd3;

  logic link_reset;
  logic u0_entry;
  lnh_speed_e speed;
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
  logic [LNH_DESC_W-1:0] release_desc;
  logic release_valid;
  logic recovery;
  logic replay;
  logic idle;
  // the environment sends no local headers and no write-backs
  logic local_ack;

  // link: DOWN, RECOVERY or U0, and never leaves U0 while a received link command is still to act
  lnh_link_state_e state_q;
  lnh_link_state_e state_prev_q;
  lnh_speed_e speed_q;

  assign link_state = state_q;
  assign link_reset = !lnh_link_up(state_q);
  assign u0_entry = state_q == LNH_LS_U0 && state_prev_q != LNH_LS_U0;
  assign speed = SPEED == 2 ? speed_q : lnh_speed_e'(SPEED == 1);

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

  // scheduler: descriptors in sequence, stamped into DW2
  logic [LNH_DESC_W-1:0] accept_count_q;
  logic [3:0] seq_next_q;
  logic [3:0] seq_mask;

  assign seq_mask = speed == LNH_GEN2 ? 4'hf : 4'h7;

  always_comb begin
    pkt = '0;
    pkt.desc = accept_count_q;
    pkt.entry.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] = dpp_choice_i ? LNH_TYPE_DPH : LNH_TYPE_TP;
    pkt.entry.hdr[2][LNH_DESC_W-1:0] = accept_count_q;
    pkt.entry.hdr[2][LNH_DESC_W] = class_choice_i;
    pkt.entry.hdr[2][LNH_DESC_W+1] = dl_choice_i;
    pkt.entry.dl = dl_choice_i;
    pkt.entry.df = df_choice_i;
    pkt.entry.has_dpp = dpp_choice_i && !df_choice_i;
    pkt.entry.cls = lnh_class_e'(class_choice_i);
    pkt.entry.src = LNH_EP_W'(PORT);
  end
  assign pkt_valid = pkt_choice_i;

  // the partner acknowledges only headers the framer has started, so an LGOOD_n names the
  // sequence number of a started entry or the one before the oldest entry
  logic [LNH_DESC_W-1:0] release_count_q;
  logic [LNH_DESC_W-1:0] outstanding;
  logic [3:0] started_ahead_q;
  logic taken_valid_q;
  logic [LNH_DESC_W-1:0] taken_id_q;
  logic [LNH_DESC_W-1:0] taken_offset;
  logic [3:0] oldest_seq;
  logic lgood_ok;

  assign outstanding = accept_count_q - release_count_q;
  assign taken_offset = taken_id_q - release_count_q;
  assign oldest_seq = (seq_next_q - 4'(outstanding)) & seq_mask;
  assign lgood_ok = lgood_offset_i <= started_ahead_q;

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

  // framer: takes a header when it holds none, starts it later, drops it outside U0
  assign hdr_ready = hdr_ready_choice_i && !taken_valid_q && state_q == LNH_LS_U0;
  assign hdr_start = start_choice_i && taken_valid_q && state_q == LNH_LS_U0;
  assign rty_ready = rty_ready_choice_i && state_q == LNH_LS_U0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_count_q <= '0;
      release_count_q <= '0;
      seq_next_q <= '0;
      started_ahead_q <= '0;
      taken_valid_q <= 1'b0;
      taken_id_q <= '0;
    end else begin
      accept_count_q  <= accept_count_q + LNH_DESC_W'(pkt_valid && pkt_ready);
      release_count_q <= release_count_q + LNH_DESC_W'(release_valid);
      if (link_reset) seq_next_q <= '0;
      else if (pkt_valid && pkt_ready) seq_next_q <= (seq_next_q + 4'd1) & seq_mask;

      begin
        logic [3:0] ahead;
        ahead = started_ahead_q;
        if (hdr_start && taken_valid_q && 4'(taken_offset) >= ahead)
          ahead = 4'(taken_offset) + 4'd1;
        if (release_valid && ahead != 4'd0) ahead = ahead - 4'd1;
        started_ahead_q <= ahead;
      end

      if (hdr_valid && hdr_ready) begin
        taken_valid_q <= 1'b1;
        taken_id_q <= hdr.hdr[2][LNH_DESC_W-1:0];
      end else if (hdr_start || state_q != LNH_LS_U0 || u0_entry) begin
        taken_valid_q <= 1'b0;
      end
    end
  end

  lnh_tx_replay #(
      .PORT(PORT)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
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
      .corr_wr_i      ('0),
      .corr_wr_valid_i(1'b0)
  );

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // no local header is ever buffered, so none is acknowledged
  always_comb begin
    if (rst_ni) assert (!local_ack);
  end

  lnh_tx_replay_sva #(
      .PORT(PORT)
  ) u_sva (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .link_state_i   (link_state),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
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
      .idle_o         (idle)
  );
`endif

endmodule
