module lnh_rx_ack_fv
  import lnh_pkg::*;
#(
    parameter int unsigned PORT  = 1,
    // 0 Gen 1, 1 Gen 2, 2 either, chosen at each link-up
    parameter int unsigned SPEED = 2
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        go_down_i,
    input logic        go_up_i,
    input logic        enter_u0_i,
    input logic        leave_u0_i,
    input logic        speed_choice_i,
    input logic [ 7:0] periodic_tt_choice_i,
    input logic        hdr_choice_i,
    input logic [ 1:0] type_choice_i,
    input logic [ 2:0] tt_choice_i,
    input logic [ 3:0] seq_choice_i,
    input logic        dl_choice_i,
    input logic        df_choice_i,
    input logic [ 2:0] depth_choice_i,
    input logic        crc16_ok_i,
    input logic        crc5_ok_i,
    input logic        k_err_i,
    input logic        dph_start_choice_i,
    input logic        replica_ok_choice_i,
    input logic [10:0] replica_len_i,
    input logic        lc_choice_i,
    input logic [10:0] lc_info_i,
    input logic        gap_i,
    input logic [ 2:0] free_choice_i,
    input logic        pkt_ready_choice_i,
    input logic        tick_choice_i
);

  localparam logic [LNH_SLOT_W-1:0] FirstSlot = LNH_SLOT_W'(3 * PORT);
  localparam logic [4:0] TypeCodes[4] = '{LNH_TYPE_LMP, LNH_TYPE_TP, LNH_TYPE_DPH, LNH_TYPE_ITP};

  logic link_reset;
  logic u0_entry;
  lnh_speed_e speed;
  lnh_rx_hdr_t hdr;
  logic hdr_valid;
  lnh_lc_info_t lc;
  logic lc_valid;
  logic [LNH_SLOTS_PER_PORT-1:0] slot_free;
  logic [7:0] periodic_tt;
  lnh_bind_t bind_rec;
  logic bind_valid;
  lnh_rx_pkt_t pkt;
  logic pkt_valid;
  logic pkt_ready;
  lnh_lc_info_t ack_lc;
  logic ack_valid;
  logic ack_ready;
  lnh_lc_info_t crd_lc;
  logic crd_valid;
  logic crd_ready;
  lnh_lc_info_t rx_lc;
  logic rx_lc_valid;
  logic recovery;
  logic hdr_err;
  logic seq_err;
  logic lbad_sent;
  logic no_credit;

  // link: down for at least three cycles, out of U0 for at least four before each entry
  logic down_q;
  logic [1:0] down_count_q;
  logic in_u0_q;
  logic [2:0] out_count_q;
  lnh_speed_e speed_q;

  assign link_reset = down_q;
  assign u0_entry = enter_u0_i && !go_down_i && !down_q && !in_u0_q && out_count_q == 3'd4;
  assign speed = SPEED == 2 ? speed_q : lnh_speed_e'(SPEED == 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= 1'b1;
      down_count_q <= '0;
      in_u0_q <= 1'b0;
      out_count_q <= '0;
      speed_q <= LNH_GEN1;
    end else begin
      if (down_q) begin
        if (down_count_q != 2'd3) down_count_q <= down_count_q + 2'd1;
        speed_q <= lnh_speed_e'(speed_choice_i);
        if (go_up_i && down_count_q == 2'd3) begin
          down_q <= 1'b0;
          out_count_q <= '0;
        end
      end else if (go_down_i) begin
        down_q <= 1'b1;
        down_count_q <= '0;
        in_u0_q <= 1'b0;
      end else if (u0_entry) begin
        in_u0_q <= 1'b1;
      end else if (in_u0_q && leave_u0_i) begin
        in_u0_q <= 1'b0;
        out_count_q <= '0;
      end else if (!in_u0_q && out_count_q != 3'd4) begin
        out_count_q <= out_count_q + 3'd1;
      end
    end
  end

  // TT_PERIODIC is static configuration
  logic [7:0] periodic_tt_q;
  always_ff @(posedge clk_i) periodic_tt_q <= rst_ni ? periodic_tt_q : periodic_tt_choice_i;
  assign periodic_tt = periodic_tt_q;

  // header records, stamped with a running identity in DW2 and the tag
  logic [3:0] record_count_q;
  logic [4:0] type_code;
  logic bad;
  logic dph_start;
  lnh_lcw_t lcw;

  assign type_code = TypeCodes[type_choice_i];
  assign bad = !crc16_ok_i || !crc5_ok_i || k_err_i;
  assign dph_start = speed == LNH_GEN2 && dph_start_choice_i &&
      (bad || (type_code == LNH_TYPE_DPH && !df_choice_i));

  always_comb begin
    lcw = '0;
    lcw.seq = speed == LNH_GEN2 ? seq_choice_i : {1'b0, seq_choice_i[2:0]};
    lcw.dl = dl_choice_i;
    lcw.df = df_choice_i;
    lcw.depth = depth_choice_i;
    hdr = '0;
    hdr.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] = type_code;
    hdr.hdr[1][LNH_TT_LSB+:LNH_TT_W] = tt_choice_i;
    hdr.hdr[2][3:0] = record_count_q;
    hdr.hdr[3][31:16] = lcw;
    hdr.dph = dph_start || (type_code == LNH_TYPE_DPH && !df_choice_i);
    hdr.k_err = k_err_i;
    hdr.crc16_ok = crc16_ok_i;
    hdr.crc5_ok = crc5_ok_i;
    hdr.dph_start = dph_start;
    hdr.replica_ok = dph_start && replica_ok_choice_i;
    hdr.replica_len = replica_len_i;
    hdr.tag = record_count_q[1:0];
  end

  // the partner sends LRTY only after it has received an LBAD, and headers and link commands
  // come one per cycle and only in U0
  logic lbad_taken_q;
  logic lc_is_lrty;

  assign lc = lc_info_i;
  assign lc_is_lrty = lnh_lc_kind(lc_info_i) == LNH_LC_K_LRTY;
  assign hdr_valid = hdr_choice_i && in_u0_q && !down_q;
  assign lc_valid = lc_choice_i && !hdr_choice_i && in_u0_q && !down_q && (!lc_is_lrty || lbad_taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q <= '0;
      lbad_taken_q   <= 1'b0;
    end else begin
      if (hdr_valid) record_count_q <= record_count_q + 4'd1;
      if (ack_valid && ack_ready && ack_lc == LNH_LC_LBAD) lbad_taken_q <= 1'b1;
      if (lc_valid && lc_is_lrty) lbad_taken_q <= 1'b0;
      if (u0_entry || link_reset) lbad_taken_q <= 1'b0;
    end
  end

  // framer: link commands go out between packets, acknowledgments first. No LCRD_x is taken in
  // the cycle a header is decided, so a credit is never used in the cycle it is handed out.
  logic [1:0] hdr_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hdr_delay_q <= '0;
    else hdr_delay_q <= {hdr_delay_q[0], hdr_valid};
  end

  assign ack_ready = gap_i;
  assign crd_ready = gap_i && !ack_valid && !hdr_delay_q[1];

  // pool: a slot is freed only after its header has left for the router
  logic [LNH_SLOTS_PER_PORT-1:0] router_held_q;
  logic [LNH_SLOTS_PER_PORT-1:0] pkt_slot_onehot;

  always_comb begin
    pkt_slot_onehot = '0;
    for (int unsigned k = 0; k < LNH_SLOTS_PER_PORT; k++) begin
      if (pkt.slot == FirstSlot + LNH_SLOT_W'(k)) pkt_slot_onehot[k] = 1'b1;
    end
  end

  assign slot_free = free_choice_i & router_held_q;
  assign pkt_ready = pkt_ready_choice_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) router_held_q <= '0;
    else
      router_held_q <= (router_held_q & ~slot_free) | (pkt_valid && pkt_ready ? pkt_slot_onehot : '0);
  end

  lnh_rx_ack #(
      .CFG (LNH_CFG_SMALL),
      .PORT(PORT)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (speed),
      .x2_i         (1'b0),
      .tick_i       (tick_choice_i),
      .hdr_i        (hdr),
      .hdr_valid_i  (hdr_valid),
      .lc_i         (lc),
      .lc_valid_i   (lc_valid),
      .slot_free_i  (slot_free),
      .periodic_tt_i(periodic_tt),
      .bind_o       (bind_rec),
      .bind_valid_o (bind_valid),
      .pkt_o        (pkt),
      .pkt_valid_o  (pkt_valid),
      .pkt_ready_i  (pkt_ready),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (rx_lc),
      .rx_lc_valid_o(rx_lc_valid),
      .recovery_o   (recovery),
      .hdr_err_o    (hdr_err),
      .seq_err_o    (seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (no_credit)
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

  lnh_rx_ack_sva #(
      .PORT(PORT)
  ) u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (speed),
      .hdr_i        (hdr),
      .hdr_valid_i  (hdr_valid),
      .lc_i         (lc),
      .lc_valid_i   (lc_valid),
      .slot_free_i  (slot_free),
      .periodic_tt_i(periodic_tt),
      .bind_o       (bind_rec),
      .bind_valid_o (bind_valid),
      .pkt_o        (pkt),
      .pkt_valid_o  (pkt_valid),
      .pkt_ready_i  (pkt_ready),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (rx_lc),
      .rx_lc_valid_o(rx_lc_valid),
      .recovery_o   (recovery),
      .hdr_err_o    (hdr_err),
      .seq_err_o    (seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (no_credit)
  );
`endif

endmodule
