module lnh_hubctl_mbx_miter
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           access_i,
    input logic                           write_i,
    input logic           [          3:0] word_i,
    input logic           [         31:0] wdata_i,
    input logic           [          7:0] periodic_tt_i,
    input logic                           ctl_pkt_ready_i,
    input logic                           slot_free_i,
    input lnh_enq_t                       enq_i,
    input logic                           enq_valid_i,
    input lnh_slot_stat_t [NUM_SLOTS-1:0] slot_stat_i,
    input logic                           hs_req_ready_i,
    input lnh_hs_rsp_t                    hs_rsp_i,
    input logic                           hs_rsp_valid_i,
    input logic                           rd_req_ready_i,
    input lnh_rd_beat_t                   rd_i,
    input logic                           rd_valid_i
);

  typedef struct packed {
    logic                  hit;
    logic [31:0]           rdata;
    logic                  tx_done;
    logic                  rx_waiting;
    logic                  rx_data_busy;
    logic                  hs_bad;
    lnh_rx_pkt_t           ctl_pkt;
    logic                  ctl_pkt_valid;
    lnh_bind_t             binding;
    logic                  binding_valid;
    lnh_dpp_beat_t         dpp;
    logic                  dpp_valid;
    logic [LNH_DESC_W-1:0] hs_req;
    logic                  hs_req_valid;
    lnh_rd_req_t           rd_req;
    logic                  rd_req_valid;
    logic                  rd_ready;
    logic                  rd_abort;
    logic [LNH_DESC_W-1:0] release_desc;
    logic                  release_valid;
  } mbx_out_t;

  mbx_out_t gold_out;
  mbx_out_t mutant_out;

  lnh_hubctl_mbx #(
      .CFG(CFG)
  ) gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .access_i       (access_i),
      .write_i        (write_i),
      .word_i         (word_i),
      .wdata_i        (wdata_i),
      .hit_o          (gold_out.hit),
      .rdata_o        (gold_out.rdata),
      .periodic_tt_i  (periodic_tt_i),
      .tx_done_o      (gold_out.tx_done),
      .rx_waiting_o   (gold_out.rx_waiting),
      .rx_data_busy_o (gold_out.rx_data_busy),
      .hs_bad_o       (gold_out.hs_bad),
      .ctl_pkt_o      (gold_out.ctl_pkt),
      .ctl_pkt_valid_o(gold_out.ctl_pkt_valid),
      .ctl_pkt_ready_i(ctl_pkt_ready_i),
      .bind_o         (gold_out.binding),
      .bind_valid_o   (gold_out.binding_valid),
      .dpp_o          (gold_out.dpp),
      .dpp_valid_o    (gold_out.dpp_valid),
      .slot_free_i    (slot_free_i),
      .enq_i          (enq_i),
      .enq_valid_i    (enq_valid_i),
      .slot_stat_i    (slot_stat_i),
      .hs_req_o       (gold_out.hs_req),
      .hs_req_valid_o (gold_out.hs_req_valid),
      .hs_req_ready_i (hs_req_ready_i),
      .hs_rsp_i       (hs_rsp_i),
      .hs_rsp_valid_i (hs_rsp_valid_i),
      .rd_req_o       (gold_out.rd_req),
      .rd_req_valid_o (gold_out.rd_req_valid),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_i           (rd_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (gold_out.rd_ready),
      .rd_abort_o     (gold_out.rd_abort),
      .release_o      (gold_out.release_desc),
      .release_valid_o(gold_out.release_valid)
  );

  lnh_hubctl_mbx_mutant #(
      .CFG(CFG)
  ) mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .access_i       (access_i),
      .write_i        (write_i),
      .word_i         (word_i),
      .wdata_i        (wdata_i),
      .hit_o          (mutant_out.hit),
      .rdata_o        (mutant_out.rdata),
      .periodic_tt_i  (periodic_tt_i),
      .tx_done_o      (mutant_out.tx_done),
      .rx_waiting_o   (mutant_out.rx_waiting),
      .rx_data_busy_o (mutant_out.rx_data_busy),
      .hs_bad_o       (mutant_out.hs_bad),
      .ctl_pkt_o      (mutant_out.ctl_pkt),
      .ctl_pkt_valid_o(mutant_out.ctl_pkt_valid),
      .ctl_pkt_ready_i(ctl_pkt_ready_i),
      .bind_o         (mutant_out.binding),
      .bind_valid_o   (mutant_out.binding_valid),
      .dpp_o          (mutant_out.dpp),
      .dpp_valid_o    (mutant_out.dpp_valid),
      .slot_free_i    (slot_free_i),
      .enq_i          (enq_i),
      .enq_valid_i    (enq_valid_i),
      .slot_stat_i    (slot_stat_i),
      .hs_req_o       (mutant_out.hs_req),
      .hs_req_valid_o (mutant_out.hs_req_valid),
      .hs_req_ready_i (hs_req_ready_i),
      .hs_rsp_i       (hs_rsp_i),
      .hs_rsp_valid_i (hs_rsp_valid_i),
      .rd_req_o       (mutant_out.rd_req),
      .rd_req_valid_o (mutant_out.rd_req_valid),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_i           (rd_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (mutant_out.rd_ready),
      .rd_abort_o     (mutant_out.rd_abort),
      .release_o      (mutant_out.release_desc),
      .release_valid_o(mutant_out.release_valid)
  );

  // receive queue
  logic same_queue;

  always_comb begin
    same_queue = gold.u_rx_queue.write_ptr_q == mutant.u_rx_queue.write_ptr_q &&
        gold.u_rx_queue.read_ptr_q == mutant.u_rx_queue.read_ptr_q &&
        gold.u_rx_queue.count_q == mutant.u_rx_queue.count_q &&
        gold.u_rx_queue.in_ready_q == mutant.u_rx_queue.in_ready_q &&
        gold.u_rx_queue.out_valid_q == mutant.u_rx_queue.out_valid_q;
    for (int entry = 0; entry < 4; entry++) begin
      if (gold.u_rx_queue.storage[entry] != mutant.u_rx_queue.storage[entry]) same_queue = 1'b0;
    end
  end

  // every register but rx_bad_q
  logic same_state;

  assign same_state = same_queue &&
      gold.tx_hdr_q == mutant.tx_hdr_q &&
      gold.tx_len_q == mutant.tx_len_q &&
      gold.tx_has_dpp_q == mutant.tx_has_dpp_q &&
      gold.tx_state_q == mutant.tx_state_q &&
      gold.tx_bytes_q == mutant.tx_bytes_q &&
      gold.tx_open_q == mutant.tx_open_q &&
      gold.tx_tag_q == mutant.tx_tag_q &&
      gold.rx_state_q == mutant.rx_state_q &&
      gold.rx_desc_q == mutant.rx_desc_q &&
      gold.rx_hdr_q == mutant.rx_hdr_q &&
      gold.rx_has_dpp_q == mutant.rx_has_dpp_q &&
      gold.rx_len_q == mutant.rx_len_q &&
      gold.rx_done_q == mutant.rx_done_q &&
      gold.rx_pop_q == mutant.rx_pop_q;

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

  // A descriptor past the last slot reads a status that does not exist, whose value the solver picks freely
  // in each copy. Both copies read the same index, which is asserted through rx_desc_q, so the status they
  // read is taken as equal.
  always_comb assume (gold.rx_stat == mutant.rx_stat);

  // outputs and state
  // rx_bad_q is shown only in RX_VALID, and every way there passes RX_HS_WAIT, which clears it. It is
  // compared from RX_DPP_WAIT (3) to RX_VALID (6).
  logic rx_bad_read;

  assign rx_bad_read = gold.rx_state_q inside {3'd3, 3'd4, 3'd5, 3'd6};

  always_comb begin
    assert (gold_out == mutant_out);
    assert (same_state);
    assert (!rx_bad_read || gold.rx_bad_q == mutant.rx_bad_q);
  end

endmodule
