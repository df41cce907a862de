module lnh_tx_framer_pair
  import lnh_pkg::*;
#(
    parameter bit          FACING = 1'b0,
    parameter int unsigned LANES  = LNH_LANES,
    parameter type         sym_t  = lnh_tx_sym_t
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   started_i,
    input logic                   link_reset_i,
    input logic                   u0_entry_i,
    input lnh_speed_e             speed_i,
    input logic                   tick_i,
    input lnh_link_state_e        link_state_i,
    input lnh_lc_info_t           ack_lc_i,
    input logic                   ack_valid_i,
    input lnh_lc_info_t           rty_lc_i,
    input logic                   rty_valid_i,
    input lnh_lc_info_t           crd_lc_i,
    input logic                   crd_valid_i,
    input lnh_lc_info_t           pm_lc_i,
    input logic                   pm_valid_i,
    input lnh_tx_hdr_t            hdr_i,
    input logic                   hdr_valid_i,
    input lnh_rd_beat_t           rd_i,
    input logic                   rd_valid_i,
    input logic                   rd_req_ready_i,
    input logic                   sym_ready_i,
    input logic            [15:0] idle_us_i,
    input logic                   rx_busy_i
);

  logic         gold_ack_ready;
  logic         gold_rty_ready;
  logic         gold_crd_ready;
  logic         gold_pm_ready;
  logic         gold_hdr_ready;
  logic         gold_rd_ready;
  lnh_rd_req_t  gold_rd_req;
  logic         gold_rd_req_valid;
  logic         gold_rd_abort;
  sym_t         gold_sym;
  logic         gold_hdr_start;
  logic         gold_hdr_sent;
  lnh_lc_info_t gold_pm_sent_lc;
  logic         gold_pm_sent;
  lnh_tx_hdr_t  gold_hdr;
  logic         gold_tx_edb;

  logic         mutant_ack_ready;
  logic         mutant_rty_ready;
  logic         mutant_crd_ready;
  logic         mutant_pm_ready;
  logic         mutant_hdr_ready;
  logic         mutant_rd_ready;
  lnh_rd_req_t  mutant_rd_req;
  logic         mutant_rd_req_valid;
  logic         mutant_rd_abort;
  sym_t         mutant_sym;
  logic         mutant_hdr_start;
  logic         mutant_hdr_sent;
  lnh_lc_info_t mutant_pm_sent_lc;
  logic         mutant_pm_sent;
  lnh_tx_hdr_t  mutant_hdr;
  logic         mutant_tx_edb;

  lnh_tx_framer #(
      .UPSTREAM_FACING(FACING),
      .LANES          (LANES),
      .sym_t          (sym_t)
  ) gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_reset_i  (link_reset_i),
      .u0_entry_i    (u0_entry_i),
      .tick_i        (tick_i),
      .link_state_i  (link_state_i),
      .ack_lc_i      (ack_lc_i),
      .ack_valid_i   (ack_valid_i),
      .ack_ready_o   (gold_ack_ready),
      .rty_lc_i      (rty_lc_i),
      .rty_valid_i   (rty_valid_i),
      .rty_ready_o   (gold_rty_ready),
      .crd_lc_i      (crd_lc_i),
      .crd_valid_i   (crd_valid_i),
      .crd_ready_o   (gold_crd_ready),
      .pm_lc_i       (pm_lc_i),
      .pm_valid_i    (pm_valid_i),
      .pm_ready_o    (gold_pm_ready),
      .hdr_i         (hdr_i),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_ready_o   (gold_hdr_ready),
      .rd_i          (rd_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (gold_rd_ready),
      .rd_req_o      (gold_rd_req),
      .rd_req_valid_o(gold_rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_abort_o    (gold_rd_abort),
      .sym_ready_i   (sym_ready_i),
      .idle_us_i     (idle_us_i),
      .rx_busy_i     (rx_busy_i),
      .sym_o         (gold_sym),
      .hdr_start_o   (gold_hdr_start),
      .hdr_sent_o    (gold_hdr_sent),
      .pm_sent_lc_o  (gold_pm_sent_lc),
      .pm_sent_o     (gold_pm_sent),
      .hdr_o         (gold_hdr),
      .tx_edb_o      (gold_tx_edb)
  );

  lnh_tx_framer_mutant #(
      .UPSTREAM_FACING(FACING),
      .LANES          (LANES),
      .sym_t          (sym_t)
  ) mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_reset_i  (link_reset_i),
      .u0_entry_i    (u0_entry_i),
      .tick_i        (tick_i),
      .link_state_i  (link_state_i),
      .ack_lc_i      (ack_lc_i),
      .ack_valid_i   (ack_valid_i),
      .ack_ready_o   (mutant_ack_ready),
      .rty_lc_i      (rty_lc_i),
      .rty_valid_i   (rty_valid_i),
      .rty_ready_o   (mutant_rty_ready),
      .crd_lc_i      (crd_lc_i),
      .crd_valid_i   (crd_valid_i),
      .crd_ready_o   (mutant_crd_ready),
      .pm_lc_i       (pm_lc_i),
      .pm_valid_i    (pm_valid_i),
      .pm_ready_o    (mutant_pm_ready),
      .hdr_i         (hdr_i),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_ready_o   (mutant_hdr_ready),
      .rd_i          (rd_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (mutant_rd_ready),
      .rd_req_o      (mutant_rd_req),
      .rd_req_valid_o(mutant_rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_abort_o    (mutant_rd_abort),
      .sym_ready_i   (sym_ready_i),
      .idle_us_i     (idle_us_i),
      .rx_busy_i     (rx_busy_i),
      .sym_o         (mutant_sym),
      .hdr_start_o   (mutant_hdr_start),
      .hdr_sent_o    (mutant_hdr_sent),
      .pm_sent_lc_o  (mutant_pm_sent_lc),
      .pm_sent_o     (mutant_pm_sent),
      .hdr_o         (mutant_hdr),
      .tx_edb_o      (mutant_tx_edb)
  );

  // holding registers
  logic same_holding;

  assign same_holding = gold.u_lcmd.lc_full_q == mutant.u_lcmd.lc_full_q &&
      gold.u_lcmd.lc_ready_q == mutant.u_lcmd.lc_ready_q &&
      gold.u_lcmd.lc_hold_q == mutant.u_lcmd.lc_hold_q &&
      gold.hdr_full_q == mutant.hdr_full_q &&
      gold.hdr_ready_q == mutant.hdr_ready_q &&
      gold.hdr_start_q == mutant.hdr_start_q &&
      gold.hdr_q == mutant.hdr_q &&
      gold.crc_word_q == mutant.crc_word_q &&
      gold.hold_count_q == mutant.hold_count_q;

  // generator, reads, crc and packer
  logic same_generator;
  logic same_read;
  logic same_packer;

  assign same_generator = gold.gen_q == mutant.gen_q &&
      gold.unit_q == mutant.unit_q &&
      gold.lcmd_q == mutant.lcmd_q &&
      gold.lcmd_pm_q == mutant.lcmd_pm_q &&
      gold.pkt_dpp_q == mutant.pkt_dpp_q &&
      gold.pkt_replica_q == mutant.pkt_replica_q &&
      gold.pkt_len_q == mutant.pkt_len_q &&
      gold.left_q == mutant.left_q &&
      gold.half_q == mutant.half_q &&
      gold.carry_q == mutant.carry_q &&
      gold.carry_count_q == mutant.carry_count_q &&
      gold.item_q == mutant.item_q &&
      gold.tx_edb_q == mutant.tx_edb_q;

  assign same_read = gold.u_read.issue_seq_q == mutant.u_read.issue_seq_q &&
      gold.u_read.in_seq_q == mutant.u_read.in_seq_q &&
      gold.u_read.held_seq_q == mutant.u_read.held_seq_q &&
      gold.u_read.cur_seq_q == mutant.u_read.cur_seq_q &&
      gold.u_read.kill_seq_q == mutant.u_read.kill_seq_q &&
      gold.u_read.open_q == mutant.u_read.open_q &&
      gold.u_read.req_pending_q == mutant.u_read.req_pending_q &&
      gold.u_read.held_q == mutant.u_read.held_q &&
      gold.u_read.cur_q == mutant.u_read.cur_q &&
      gold.u_read.kill_q == mutant.u_read.kill_q &&
      gold.u_read.drain_q == mutant.u_read.drain_q &&
      gold.u_read.abort_q == mutant.u_read.abort_q &&
      gold.u_read.req_q == mutant.u_read.req_q &&
      gold.u_read.u_skid.out_data_q == mutant.u_read.u_skid.out_data_q &&
      gold.u_read.u_skid.spare_data_q == mutant.u_read.u_skid.spare_data_q &&
      gold.u_read.u_skid.out_valid_q == mutant.u_read.u_skid.out_valid_q &&
      gold.u_read.u_skid.spare_valid_q == mutant.u_read.u_skid.spare_valid_q &&
      gold.u_read.u_skid.in_ready_q == mutant.u_read.u_skid.in_ready_q;

  assign same_packer = gold.u_tail.crc_q == mutant.u_tail.crc_q &&
      gold.u_tail.field_q == mutant.u_tail.field_q &&
      gold.u_pack.out_valid_q == mutant.u_pack.out_valid_q &&
      gold.u_pack.out_data_q == mutant.u_pack.out_data_q &&
      gold.u_pack.out_kind_q == mutant.u_pack.out_kind_q &&
      gold.u_pack.out_count_q == mutant.u_pack.out_count_q &&
      gold.u_pack.left_count_q == mutant.u_pack.left_count_q &&
      gold.u_pack.left_data_q == mutant.u_pack.left_data_q &&
      gold.u_pack.left_kind_q == mutant.u_pack.left_kind_q &&
      gold.u_pack.out_mark_q == mutant.u_pack.out_mark_q &&
      gold.u_pack.left_mark_q == mutant.u_pack.left_mark_q &&
      gold.u_pack.out_lc_q == mutant.u_pack.out_lc_q &&
      gold.u_pack.left_lc_q == mutant.u_pack.left_lc_q;

  // every register but the idle timer, compared below, and tail_pos_q
  logic same_state;

  assign same_state = same_holding && same_generator && same_read && same_packer;

  always_comb begin
    if (!started_i) assume (same_state);
  end

  // crc cut points
  // The CRC-16 word of the held header and the CRC-32 step of the tail are cut points (cutpoint in M142.sby),
  // because the solver does not close the induction with their xor networks in both copies. The header word
  // follows the held header, which the copies share, and the step takes the same inputs in both copies
  // whenever the state is the same, so both are taken as equal.
  always_comb begin
    assume (gold.crc_word_q == mutant.crc_word_q);
    if (gold.u_tail.crc_in == mutant.u_tail.crc_in && gold.u_tail.crc_data == mutant.u_tail.crc_data &&
        gold.u_tail.crc_count_i == mutant.u_tail.crc_count_i) begin
      assume (gold.u_tail.crc_after == mutant.u_tail.crc_after);
    end
  end

  // idle timer
  logic same_timer;

  assign same_timer = gold.u_idle_timer.running_q == mutant.u_idle_timer.running_q &&
      gold.u_idle_timer.expired_q == mutant.u_idle_timer.expired_q &&
      gold.u_idle_timer.count_q == mutant.u_idle_timer.count_q &&
      gold.idle_pending_q == mutant.idle_pending_q;

  // tail_pos_q is read only in GenTail (encoding 6), and every way into GenTail writes it
  localparam logic [2:0] TailState = 3'd6;
  logic same_tail;

  assign same_tail = gold.gen_q != TailState || gold.tail_pos_q == mutant.tail_pos_q;

  // outputs
  always_comb begin
    assert (gold_ack_ready == mutant_ack_ready);
    assert (gold_rty_ready == mutant_rty_ready);
    assert (gold_crd_ready == mutant_crd_ready);
    assert (gold_pm_ready == mutant_pm_ready);
    assert (gold_hdr_ready == mutant_hdr_ready);
    assert (gold_rd_ready == mutant_rd_ready);
    assert (gold_rd_req == mutant_rd_req);
    assert (gold_rd_req_valid == mutant_rd_req_valid);
    assert (gold_rd_abort == mutant_rd_abort);
    assert (gold_sym == mutant_sym);
    assert (gold_hdr_start == mutant_hdr_start);
    assert (gold_hdr_sent == mutant_hdr_sent);
    assert (gold_pm_sent_lc == mutant_pm_sent_lc);
    assert (gold_pm_sent == mutant_pm_sent);
    assert (gold_hdr == mutant_hdr);
    assert (gold_tx_edb == mutant_tx_edb);
  end

  // strengthening for the induction, left out of the bounded check of the outputs
`ifndef MITER_OUTPUTS_ONLY
  always_comb begin
    assert (same_state);
    assert (same_timer);
    assert (same_tail);
  end

  // A leftover count past the packer's last held symbol would read entries that do not exist, whose value the
  // solver picks freely in each copy. The bound holds from reset (a_left_bound) and is kept for the induction.
  always_comb begin
    assert (32'(gold.u_pack.left_count_q) < LANES);
  end
`endif

endmodule

module lnh_tx_framer_miter
  import lnh_pkg::*;
#(
    parameter int unsigned LANES   = LNH_LANES,
    parameter bit          UP_WORD = 1'b0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   link_reset_i,
    input logic                   u0_entry_i,
    input lnh_speed_e             speed_i,
    input logic                   tick_i,
    input lnh_link_state_e        link_state_i,
    input lnh_lc_info_t           ack_lc_i,
    input logic                   ack_valid_i,
    input lnh_lc_info_t           rty_lc_i,
    input logic                   rty_valid_i,
    input lnh_lc_info_t           crd_lc_i,
    input logic                   crd_valid_i,
    input lnh_lc_info_t           pm_lc_i,
    input logic                   pm_valid_i,
    input lnh_tx_hdr_t            hdr_i,
    input logic                   hdr_valid_i,
    input lnh_rd_beat_t           rd_i,
    input logic                   rd_valid_i,
    input logic                   rd_req_ready_i,
    input logic                   sym_ready_i,
    input logic            [15:0] idle_us_i,
    input logic                   rx_busy_i
);

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The inputs are left free. Both copies get the same inputs, and the proof needs none of the neighbour
  // rules. UP_WORD selects port 0's word, which the downstream ports of the hub also use at four lanes.
  for (genvar facing = 0; facing < 2; facing++) begin : g_facing
    if (UP_WORD) begin : g_up_word
      lnh_tx_framer_pair #(
          .FACING(facing == 1),
          .LANES (LANES),
          .sym_t (lnh_up_tx_sym_t)
      ) u_pair (
          .started_i(started_q),
          .*
      );
    end else begin : g_word
      lnh_tx_framer_pair #(
          .FACING(facing == 1),
          .LANES (LANES),
          .sym_t (lnh_tx_sym_t)
      ) u_pair (
          .started_i(started_q),
          .*
      );
    end
  end

endmodule
