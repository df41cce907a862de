module lnh_tx_replay_ref
  import lnh_pkg::*;
#(
    parameter int unsigned HDRS = LNH_TX_HDRS
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             link_reset_i,
    input  logic                             u0_entry_i,
    input  lnh_speed_e                       speed_i,
    input  lnh_link_state_e                  link_state_i,
    input  logic                             accept_i,
    input  logic                             local_i,
    input  logic                             itp_i,
    input  lnh_lc_info_t                     rx_lc_i,
    input  logic                             rx_lc_valid_i,
    input  logic                             hdr_start_i,
    input  logic                             rty_take_i,
    input  logic            [           3:0] corr_seq_i,
    input  logic                             corr_valid_i,
    output logic            [LNH_DESC_W-1:0] accepted_o,
    output logic            [LNH_DESC_W-1:0] acked_o,
    output logic            [           3:0] oldest_seq_o,
    output logic                             drain_o,
    output logic                             drain_open_o,
    output logic                             adv_o,
    output logic                             advance_o,
    output logic                             release_valid_o,
    output logic            [LNH_DESC_W-1:0] release_o,
    output logic                             local_ack_o,
    output logic            [      HDRS-1:0] local_o,
    output logic            [      HDRS-1:0] itp_o,
    output logic            [      HDRS-1:0] fixed_o
);

  localparam int unsigned IndexW = $clog2(HDRS);

  typedef logic [LNH_DESC_W-1:0] id_t;

  typedef enum logic [1:0] {
    RefOther,
    RefDrain,
    RefAdvWait,
    RefAdvDrop
  } mode_e;

  logic gen2;
  logic in_u0;
  logic [3:0] seq_mask;

  assign gen2 = speed_i == LNH_GEN2;
  assign in_u0 = link_state_i == LNH_LS_U0;
  assign seq_mask = gen2 ? 4'hf : 4'h7;

  mode_e mode_q;
  mode_e mode_d;
  id_t accepted_q;
  id_t acked_q;
  id_t drop_end_q;
  logic [3:0] oldest_seq_q;
  logic [3:0] started_q;
  logic u0_pending_q;
  logic drain_adv_q;
  logic lgood_q;
  logic [3:0] lc_seq_q;
  logic release_valid_q;
  id_t release_q;
  logic local_ack_q;
  logic [HDRS-1:0] local_q;
  logic [HDRS-1:0] itp_q;
  logic [HDRS-1:0] fixed_q;

  // acknowledgment step

  id_t buffered;
  logic drain_mode;
  logic drain_open;
  logic drain_adv_d;
  logic act_enable;
  logic table_enable;
  logic lgood_act;
  logic advert;
  logic lgood_ok;
  logic drop_step;
  logic drain_step;
  logic advance;
  logic restart;
  id_t acked_d;
  logic [3:0] distance;
  logic [IndexW-1:0] oldest_index;

  assign buffered = accepted_q - acked_q;
  assign drain_mode = link_reset_i || mode_q == RefDrain;
  // after a U0 entry during the drain the advertisement and LCRD_x are taken, and the drain ends in
  // the normal state once the advertisement has come
  assign drain_open = mode_q == RefDrain && !link_reset_i && !u0_entry_i;
  assign drain_adv_d = drain_open && (drain_adv_q || lgood_q);
  assign act_enable = !drain_mode && !u0_entry_i;
  assign table_enable = act_enable && in_u0;
  assign lgood_act = lgood_q && act_enable;
  assign advert = lgood_act && mode_q == RefAdvWait;
  assign lgood_ok = lgood_act && !advert && started_q != 4'd0 && lc_seq_q == oldest_seq_q;
  assign drop_step = mode_q == RefAdvDrop && table_enable;
  assign drain_step = drain_mode && buffered != '0;
  assign advance = lgood_ok || drop_step || drain_step;
  assign acked_d = acked_q + id_t'(advance);
  assign distance = (lc_seq_q - oldest_seq_q) & seq_mask;
  assign oldest_index = acked_q[IndexW-1:0];
  assign restart = drain_mode || u0_entry_i || drop_step || (rty_take_i && table_enable);

  always_comb begin
    mode_d = mode_q;
    if (drain_mode) begin
      if (!link_reset_i && acked_d == accepted_q) begin
        mode_d = (u0_entry_i || u0_pending_q) && !drain_adv_d ? RefAdvWait : RefOther;
      end else begin
        mode_d = RefDrain;
      end
    end else if (u0_entry_i) begin
      mode_d = RefAdvWait;
    end else if (!in_u0) begin
      mode_d = RefOther;
    end else if (mode_q == RefAdvWait && advert) begin
      mode_d = (id_t'(distance) < buffered) ? RefAdvDrop : RefOther;
    end else if (mode_q == RefAdvDrop && acked_d == drop_end_q) begin
      mode_d = RefOther;
    end
  end

  // write-back target
  logic [3:0] corr_offset;
  logic corr_hit;
  id_t corr_id;

  assign corr_offset = (corr_seq_i - oldest_seq_q) & seq_mask;
  assign corr_hit = corr_valid_i && !drain_mode && id_t'(corr_offset) < buffered;
  assign corr_id = acked_q + id_t'(corr_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= RefOther;
      accepted_q <= '0;
      acked_q <= '0;
      drop_end_q <= '0;
      oldest_seq_q <= '0;
      started_q <= '0;
      u0_pending_q <= 1'b0;
      drain_adv_q <= 1'b0;
      lgood_q <= 1'b0;
      lc_seq_q <= '0;
      release_valid_q <= 1'b0;
      release_q <= '0;
      local_ack_q <= 1'b0;
      local_q <= '0;
      itp_q <= '0;
      fixed_q <= '0;
    end else begin
      mode_q <= mode_d;
      accepted_q <= accepted_q + id_t'(accept_i);
      acked_q <= acked_d;
      if (advert && table_enable) drop_end_q <= acked_q + id_t'(distance) + id_t'(1);
      oldest_seq_q <= drain_mode ? 4'd0 : (oldest_seq_q + 4'(advance)) & seq_mask;
      started_q <= restart ? 4'd0 : started_q + 4'(hdr_start_i) - 4'(lgood_ok);
      u0_pending_q <= mode_d == RefDrain && (u0_pending_q || u0_entry_i);
      drain_adv_q <= drain_adv_d;
      lgood_q <= rx_lc_valid_i && !link_reset_i && !u0_entry_i && lnh_lc_kind(
          rx_lc_i
      ) == LNH_LC_K_LGOOD;
      if (rx_lc_valid_i) lc_seq_q <= rx_lc_i[3:0];

      // a local header holds no descriptor, and only an LMP's acknowledgment is reported
      release_valid_q <= advance && !local_q[oldest_index];
      if (advance) release_q <= acked_q;
      local_ack_q <= (lgood_ok || drop_step) && local_q[oldest_index] && !itp_q[oldest_index];

      if (accept_i) begin
        local_q[accepted_q[IndexW-1:0]] <= local_i;
        itp_q[accepted_q[IndexW-1:0]]   <= itp_i;
        fixed_q[accepted_q[IndexW-1:0]] <= 1'b0;
      end
      if (corr_hit) fixed_q[corr_id[IndexW-1:0]] <= 1'b1;
    end
  end

  assign accepted_o = accepted_q;
  assign acked_o = acked_q;
  assign oldest_seq_o = oldest_seq_q;
  assign drain_o = drain_mode;
  assign drain_open_o = drain_open;
  assign adv_o = mode_q == RefAdvWait || mode_q == RefAdvDrop;
  assign advance_o = advance;
  assign release_valid_o = release_valid_q;
  assign release_o = release_q;
  assign local_ack_o = local_ack_q;
  assign local_o = local_q;
  assign itp_o = itp_q;
  assign fixed_o = fixed_q;

endmodule
