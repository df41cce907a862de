module lnh_rx_ack_miter
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t    CFG          = LNH_CFG_SMALL,
    parameter int unsigned PORT         = 1,
    parameter bit          QUALIFY_BIND = 1'b0,
    localparam int unsigned Slots       = lnh_port_slots(CFG, PORT)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     link_reset_i,
    input logic                     u0_entry_i,
    input lnh_speed_e               speed_i,
    input logic                     x2_i,
    input lnh_rx_hdr_t              hdr_i,
    input logic                     hdr_valid_i,
    input lnh_lc_info_t             lc_i,
    input logic                     lc_valid_i,
    input logic         [Slots-1:0] slot_free_i,
    input logic         [      7:0] periodic_tt_i,
    input logic                     pkt_ready_i,
    input logic                     ack_ready_i,
    input logic                     crd_ready_i
);

  typedef struct packed {
    lnh_rx_pkt_t  pkt;
    logic         pkt_valid;
    lnh_lc_info_t ack_lc;
    logic         ack_valid;
    lnh_lc_info_t crd_lc;
    logic         crd_valid;
    logic         recovery;
    logic         hdr_err;
    logic         seq_err;
    logic         lbad_sent;
    logic         no_credit;
    logic         check_busy;
  } rx_ack_out_t;

  rx_ack_out_t gold_out;
  rx_ack_out_t mutant_out;
  lnh_lc_info_t gold_rx_lc;
  logic gold_rx_lc_valid;
  lnh_lc_info_t mutant_rx_lc;
  logic mutant_rx_lc_valid;
  lnh_bind_t gold_bind;
  logic gold_bind_valid;
  lnh_bind_t mutant_bind;
  logic mutant_bind_valid;

  lnh_rx_ack #(
      .CFG (CFG),
      .PORT(PORT)
  ) gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset_i),
      .u0_entry_i   (u0_entry_i),
      .speed_i      (speed_i),
      .x2_i         (x2_i),
      .hdr_i        (hdr_i),
      .hdr_valid_i  (hdr_valid_i),
      .lc_i         (lc_i),
      .lc_valid_i   (lc_valid_i),
      .slot_free_i  (slot_free_i),
      .periodic_tt_i(periodic_tt_i),
      .bind_o       (gold_bind),
      .bind_valid_o (gold_bind_valid),
      .pkt_o        (gold_out.pkt),
      .pkt_valid_o  (gold_out.pkt_valid),
      .pkt_ready_i  (pkt_ready_i),
      .ack_lc_o     (gold_out.ack_lc),
      .ack_valid_o  (gold_out.ack_valid),
      .ack_ready_i  (ack_ready_i),
      .crd_lc_o     (gold_out.crd_lc),
      .crd_valid_o  (gold_out.crd_valid),
      .crd_ready_i  (crd_ready_i),
      .rx_lc_o      (gold_rx_lc),
      .rx_lc_valid_o(gold_rx_lc_valid),
      .recovery_o   (gold_out.recovery),
      .hdr_err_o    (gold_out.hdr_err),
      .seq_err_o    (gold_out.seq_err),
      .lbad_sent_o  (gold_out.lbad_sent),
      .no_credit_o  (gold_out.no_credit),
      .check_busy_o (gold_out.check_busy)
  );

  lnh_rx_ack_mutant #(
      .CFG (CFG),
      .PORT(PORT)
  ) mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset_i),
      .u0_entry_i   (u0_entry_i),
      .speed_i      (speed_i),
      .x2_i         (x2_i),
      .hdr_i        (hdr_i),
      .hdr_valid_i  (hdr_valid_i),
      .lc_i         (lc_i),
      .lc_valid_i   (lc_valid_i),
      .slot_free_i  (slot_free_i),
      .periodic_tt_i(periodic_tt_i),
      .bind_o       (mutant_bind),
      .bind_valid_o (mutant_bind_valid),
      .pkt_o        (mutant_out.pkt),
      .pkt_valid_o  (mutant_out.pkt_valid),
      .pkt_ready_i  (pkt_ready_i),
      .ack_lc_o     (mutant_out.ack_lc),
      .ack_valid_o  (mutant_out.ack_valid),
      .ack_ready_i  (ack_ready_i),
      .crd_lc_o     (mutant_out.crd_lc),
      .crd_valid_o  (mutant_out.crd_valid),
      .crd_ready_i  (crd_ready_i),
      .rx_lc_o      (mutant_rx_lc),
      .rx_lc_valid_o(mutant_rx_lc_valid),
      .recovery_o   (mutant_out.recovery),
      .hdr_err_o    (mutant_out.hdr_err),
      .seq_err_o    (mutant_out.seq_err),
      .lbad_sent_o  (mutant_out.lbad_sent),
      .no_credit_o  (mutant_out.no_credit),
      .check_busy_o (mutant_out.check_busy)
  );

  // header buffer and acknowledgment queue
  logic same_queues;

  always_comb begin
    same_queues = gold.u_rx_buffer.write_ptr_q == mutant.u_rx_buffer.write_ptr_q &&
        gold.u_rx_buffer.read_ptr_q == mutant.u_rx_buffer.read_ptr_q &&
        gold.u_rx_buffer.count_q == mutant.u_rx_buffer.count_q &&
        gold.u_rx_buffer.in_ready_q == mutant.u_rx_buffer.in_ready_q &&
        gold.u_rx_buffer.out_valid_q == mutant.u_rx_buffer.out_valid_q &&
        gold.ack_wr_q == mutant.ack_wr_q &&
        gold.ack_rd_q == mutant.ack_rd_q &&
        gold.ack_count_q == mutant.ack_count_q;
    for (int entry = 0; entry < Slots; entry++) begin
      if (gold.u_rx_buffer.storage[entry] != mutant.u_rx_buffer.storage[entry]) same_queues = 1'b0;
    end
    for (int entry = 0; entry <= Slots; entry++) begin
      if (gold.ack_mem_q[entry] != mutant.ack_mem_q[entry]) same_queues = 1'b0;
    end
  end

  // every register but the one whose reset value is mutated
  logic same_state;

  assign same_state = same_queues &&
      gold.rec_s1_q == mutant.rec_s1_q &&
      gold.rec_valid_s1_q == mutant.rec_valid_s1_q &&
      gold.drop_s1_q == mutant.drop_s1_q &&
      gold.lrty_s1_q == mutant.lrty_s1_q &&
      gold.rec_valid_s2_q == mutant.rec_valid_s2_q &&
      gold.drop_s2_q == mutant.drop_s2_q &&
      gold.lrty_s2_q == mutant.lrty_s2_q &&
      gold.hdr_ok_s2_q == mutant.hdr_ok_s2_q &&
      gold.fatal_s2_q == mutant.fatal_s2_q &&
      gold.seq_s2_q == mutant.seq_s2_q &&
      gold.dph_s2_q == mutant.dph_s2_q &&
      gold.tag_s2_q == mutant.tag_s2_q &&
      gold.credit_mask_s2_q == mutant.credit_mask_s2_q &&
      gold.entry_s2_q == mutant.entry_s2_q &&
      gold.ignore_q == mutant.ignore_q &&
      gold.fail_q == mutant.fail_q &&
      gold.expected_q == mutant.expected_q &&
      (QUALIFY_BIND || gold.bind_q == mutant.bind_q) &&
      (!QUALIFY_BIND || gold.rx_lc_q == mutant.rx_lc_q) &&
      gold.bind_valid_q == mutant.bind_valid_q &&
      gold.recovery_q == mutant.recovery_q &&
      gold.hdr_err_q == mutant.hdr_err_q &&
      gold.seq_err_q == mutant.seq_err_q &&
      gold.lbad_sent_q == mutant.lbad_sent_q &&
      gold.no_credit_q == mutant.no_credit_q &&
      gold.active_q == mutant.active_q &&
      gold.held_q == mutant.held_q &&
      gold.advertised_q == mutant.advertised_q &&
      gold.letter_q == mutant.letter_q &&
      gold.crd_valid_q == mutant.crd_valid_q &&
      gold.crd_slot_q == mutant.crd_slot_q &&
      gold.crd_lc_q == mutant.crd_lc_q &&
      gold.rx_lc_valid_q == mutant.rx_lc_valid_q;

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a reset start equal.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
    end
  end

  // outputs and state
  // The unit page defines rx_lc_o only for a command passed with rx_lc_valid_o (Link commands) and bind_o
  // only for a bind issued with bind_valid_o (Header decision). The cycle that sets either valid also writes
  // the whole data register, so the output of the mutated register is compared only while its valid is set.
  always_comb begin
    assert (gold_out == mutant_out);
    assert (gold_rx_lc_valid == mutant_rx_lc_valid);
    assert (gold_bind_valid == mutant_bind_valid);
    if (QUALIFY_BIND) begin
      assert (gold_rx_lc == mutant_rx_lc);
      assert (!gold_bind_valid || gold_bind == mutant_bind);
    end else begin
      assert (!gold_rx_lc_valid || gold_rx_lc == mutant_rx_lc);
      assert (gold_bind == mutant_bind);
    end
    assert (same_state);
  end

  // A credit slot or queue pointer past the last entry reads an entry that does not exist, whose value the
  // solver picks freely in each copy. The bounds hold from reset and are kept as invariants for the induction.
  always_comb begin
    assert (32'(gold.crd_slot_q) < Slots);
    assert (32'(gold.u_rx_buffer.write_ptr_q) < Slots);
    assert (32'(gold.u_rx_buffer.read_ptr_q) < Slots);
    assert (32'(gold.ack_wr_q) <= Slots);
    assert (32'(gold.ack_rd_q) <= Slots);
  end

endmodule
