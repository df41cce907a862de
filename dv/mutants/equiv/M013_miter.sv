module lnh_hubctl_mbx_miter
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG),
    localparam int unsigned NUM_PORTS = lnh_num_ports(CFG),
    localparam int unsigned BANKS = int'(CFG.pool_banks)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            access_i,
    input logic                            write_i,
    input logic           [           3:0] word_i,
    input logic           [          31:0] wdata_i,
    input logic           [           7:0] periodic_tt_i,
    input logic                            ctl_pkt_ready_i,
    input logic                            slot_free_i,
    input lnh_enq_t                        enq_i,
    input logic                            enq_valid_i,
    input lnh_slot_stat_t [ NUM_SLOTS-1:0] slot_stat_i,
    input logic                            hs_req_ready_i,
    input lnh_hs_rsp_t                     hs_rsp_i,
    input logic                            hs_rsp_valid_i,
    input logic                            rd_req_ready_i,
    input lnh_rd_beat_t                    rd_i,
    input logic                            rd_valid_i,
    input logic                            grant_i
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

  typedef struct packed {
    logic                       req_valid;
    logic [$clog2(BANKS)-1:0]   req_bank;
    logic [LNH_POOL_ADDR_W-1:0] req_addr;
    lnh_line_t                  wdata;
    logic                       commit_valid;
    lnh_buf_commit_t            commit;
    logic                       fill_valid;
    logic [LNH_SLOT_W-1:0]      fill_slot;
    logic [LNH_LEN_W-1:0]       fill_bytes;
    lnh_buf_win_t               win;
    logic                       first_valid;
    logic [LNH_SLOT_W-1:0]      first_slot;
    logic [$clog2(BANKS)-1:0]   first_bank;
  } writer_out_t;

  mbx_out_t gold_out;
  mbx_out_t mutant_out;
  writer_out_t gold_writer_out;
  writer_out_t mutant_writer_out;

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

  lnh_buf_writer #(
      .ENDPOINT (lnh_ctl_ep(CFG)),
      .NUM_PORTS(NUM_PORTS),
      .BANKS    (BANKS),
      .LINES     (lnh_writer_lines(CFG, lnh_ctl_ep(CFG))),
      .BEAT_BYTES(LNH_LANES),
      .FIRST_SLOT(lnh_slot_base(CFG, lnh_ctl_ep(CFG))),
      .OWN_SLOTS (1)
  ) gold_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (1'b0),
      .bind_i        (gold_out.binding),
      .bind_valid_i  (gold_out.binding_valid),
      .dpp_i         (gold_out.dpp),
      .dpp_valid_i   (gold_out.dpp_valid),
      .req_valid_o   (gold_writer_out.req_valid),
      .req_bank_o    (gold_writer_out.req_bank),
      .req_addr_o    (gold_writer_out.req_addr),
      .wdata_o       (gold_writer_out.wdata),
      .grant_i       (grant_i),
      .commit_valid_o(gold_writer_out.commit_valid),
      .commit_o      (gold_writer_out.commit),
      .fill_valid_o  (gold_writer_out.fill_valid),
      .fill_slot_o   (gold_writer_out.fill_slot),
      .fill_bytes_o  (gold_writer_out.fill_bytes),
      .first_valid_o (gold_writer_out.first_valid),
      .first_slot_o  (gold_writer_out.first_slot),
      .first_bank_o  (gold_writer_out.first_bank),
      .win_o         (gold_writer_out.win)
  );

  lnh_buf_writer #(
      .ENDPOINT (lnh_ctl_ep(CFG)),
      .NUM_PORTS(NUM_PORTS),
      .BANKS    (BANKS),
      .LINES     (lnh_writer_lines(CFG, lnh_ctl_ep(CFG))),
      .BEAT_BYTES(LNH_LANES),
      .FIRST_SLOT(lnh_slot_base(CFG, lnh_ctl_ep(CFG))),
      .OWN_SLOTS (1)
  ) mutant_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (1'b0),
      .bind_i        (mutant_out.binding),
      .bind_valid_i  (mutant_out.binding_valid),
      .dpp_i         (mutant_out.dpp),
      .dpp_valid_i   (mutant_out.dpp_valid),
      .req_valid_o   (mutant_writer_out.req_valid),
      .req_bank_o    (mutant_writer_out.req_bank),
      .req_addr_o    (mutant_writer_out.req_addr),
      .wdata_o       (mutant_writer_out.wdata),
      .grant_i       (grant_i),
      .commit_valid_o(mutant_writer_out.commit_valid),
      .commit_o      (mutant_writer_out.commit),
      .fill_valid_o  (mutant_writer_out.fill_valid),
      .fill_slot_o   (mutant_writer_out.fill_slot),
      .fill_bytes_o  (mutant_writer_out.fill_bytes),
      .first_valid_o (mutant_writer_out.first_valid),
      .first_slot_o  (mutant_writer_out.first_slot),
      .first_bank_o  (mutant_writer_out.first_bank),
      .win_o         (mutant_writer_out.win)
  );

  // tags cleared
  function automatic mbx_out_t untagged_out(mbx_out_t out);
    mbx_out_t result;
    result = out;
    result.binding.tag = '0;
    result.dpp.tag = '0;
    return result;
  endfunction

  function automatic lnh_dpp_beat_t untagged_beat(lnh_dpp_beat_t beat);
    lnh_dpp_beat_t result;
    result = beat;
    result.tag = '0;
    return result;
  endfunction

  // fifo state
  logic same_queues;

  always_comb begin
    same_queues = gold.u_rx_queue.write_ptr_q == mutant.u_rx_queue.write_ptr_q &&
        gold.u_rx_queue.read_ptr_q == mutant.u_rx_queue.read_ptr_q &&
        gold.u_rx_queue.count_q == mutant.u_rx_queue.count_q &&
        gold.u_rx_queue.in_ready_q == mutant.u_rx_queue.in_ready_q &&
        gold.u_rx_queue.out_valid_q == mutant.u_rx_queue.out_valid_q;
    for (int entry = 0; entry < 4; entry++) begin
      if (gold.u_rx_queue.storage[entry] != mutant.u_rx_queue.storage[entry]) same_queues = 1'b0;
    end

    if (gold_writer.u_stage.write_ptr_q != mutant_writer.u_stage.write_ptr_q ||
        gold_writer.u_stage.read_ptr_q != mutant_writer.u_stage.read_ptr_q ||
        gold_writer.u_stage.count_q != mutant_writer.u_stage.count_q ||
        gold_writer.u_stage.in_ready_q != mutant_writer.u_stage.in_ready_q ||
        gold_writer.u_stage.out_valid_q != mutant_writer.u_stage.out_valid_q) begin
      same_queues = 1'b0;
    end
    for (int entry = 0; entry < 8; entry++) begin
      if (untagged_beat(gold_writer.u_stage.storage[entry]) !=
          untagged_beat(mutant_writer.u_stage.storage[entry])) begin
        same_queues = 1'b0;
      end
    end

    if (gold_writer.u_binds.write_ptr_q != mutant_writer.u_binds.write_ptr_q ||
        gold_writer.u_binds.read_ptr_q != mutant_writer.u_binds.read_ptr_q ||
        gold_writer.u_binds.count_q != mutant_writer.u_binds.count_q ||
        gold_writer.u_binds.in_ready_q != mutant_writer.u_binds.in_ready_q ||
        gold_writer.u_binds.out_valid_q != mutant_writer.u_binds.out_valid_q) begin
      same_queues = 1'b0;
    end
    for (int entry = 0; entry < 4; entry++) begin
      if (gold_writer.u_binds.storage[entry].slot != mutant_writer.u_binds.storage[entry].slot ||
          gold_writer.u_binds.storage[entry].accept != mutant_writer.u_binds.storage[entry].accept) begin
        same_queues = 1'b0;
      end
    end

    if (gold_writer.u_lines.write_ptr_q != mutant_writer.u_lines.write_ptr_q ||
        gold_writer.u_lines.read_ptr_q != mutant_writer.u_lines.read_ptr_q ||
        gold_writer.u_lines.count_q != mutant_writer.u_lines.count_q ||
        gold_writer.u_lines.in_ready_q != mutant_writer.u_lines.in_ready_q ||
        gold_writer.u_lines.out_valid_q != mutant_writer.u_lines.out_valid_q) begin
      same_queues = 1'b0;
    end
    for (int entry = 0; entry < int'(lnh_writer_lines(CFG, lnh_ctl_ep(CFG))); entry++) begin
      if (gold_writer.u_lines.storage[entry] != mutant_writer.u_lines.storage[entry]) same_queues = 1'b0;
    end
  end

  // every register, with the tags left out
  logic same_state;

  assign same_state = same_queues &&
      gold.tx_hdr_q == mutant.tx_hdr_q &&
      gold.tx_len_q == mutant.tx_len_q &&
      gold.tx_has_dpp_q == mutant.tx_has_dpp_q &&
      gold.tx_state_q == mutant.tx_state_q &&
      gold.tx_bytes_q == mutant.tx_bytes_q &&
      gold.tx_open_q == mutant.tx_open_q &&
      gold.rx_state_q == mutant.rx_state_q &&
      gold.rx_desc_q == mutant.rx_desc_q &&
      gold.rx_hdr_q == mutant.rx_hdr_q &&
      gold.rx_has_dpp_q == mutant.rx_has_dpp_q &&
      gold.rx_bad_q == mutant.rx_bad_q &&
      gold.rx_len_q == mutant.rx_len_q &&
      gold.rx_done_q == mutant.rx_done_q &&
      gold.rx_pop_q == mutant.rx_pop_q &&
      gold_writer.down_q == mutant_writer.down_q &&
      gold_writer.bind_in_valid_q == mutant_writer.bind_in_valid_q &&
      gold_writer.bind_in_q.slot == mutant_writer.bind_in_q.slot &&
      gold_writer.bind_in_q.accept == mutant_writer.bind_in_q.accept &&
      gold_writer.beat_in_valid_q == mutant_writer.beat_in_valid_q &&
      untagged_beat(gold_writer.beat_in_q) == untagged_beat(mutant_writer.beat_in_q) &&
      gold_writer.in_stream_q == mutant_writer.in_stream_q &&
      gold_writer.accept_q == mutant_writer.accept_q &&
      gold_writer.slot_q == mutant_writer.slot_q &&
      gold_writer.count_q == mutant_writer.count_q &&
      gold_writer.overflow_q == mutant_writer.overflow_q &&
      gold_writer.line_q == mutant_writer.line_q &&
      gold_writer.next_bank_q == mutant_writer.next_bank_q &&
      gold_writer.first_valid_q == mutant_writer.first_valid_q &&
      gold_writer.first_slot_q == mutant_writer.first_slot_q &&
      gold_writer.first_bank_q == mutant_writer.first_bank_q &&
      gold_writer.draining_q == mutant_writer.draining_q &&
      gold_writer.drain_beats_q == mutant_writer.drain_beats_q &&
      gold_writer.drain_binds_q == mutant_writer.drain_binds_q &&
      gold_writer.commit_valid_q == mutant_writer.commit_valid_q &&
      gold_writer.commit_q == mutant_writer.commit_q &&
      gold_writer.win_valid_q == mutant_writer.win_valid_q &&
      gold_writer.win_line_q == mutant_writer.win_line_q &&
      gold_writer.win_ended_q == mutant_writer.win_ended_q &&
      gold_writer.win_bad_q == mutant_writer.win_bad_q;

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
  // The tag only pairs a bind with its stream in the pool writer, which reads it nowhere but in its
  // assertions. The slot state and the written-line map of the pool read the other fields of bind_o. The
  // mutant numbers every bind one below the original, so the tags are left out of the comparison and
  // every other output of the mailbox and of the writer must match.
  always_comb begin
    assert (untagged_out(gold_out) == untagged_out(mutant_out));
    assert (gold_writer_out == mutant_writer_out);
    assert (same_state);
    assert (mutant.tx_tag_q == gold.tx_tag_q - 2'd1);
  end

  // In the large build the line queue has five entries, and a pointer past the last one reads an entry that
  // does not exist, whose value the solver picks freely in each copy. The bounds hold from reset and are
  // kept as invariants for the induction.
  always_comb begin
    assert (int'(gold_writer.u_lines.write_ptr_q) < int'(lnh_writer_lines(CFG, lnh_ctl_ep(CFG))));
    assert (int'(gold_writer.u_lines.read_ptr_q) < int'(lnh_writer_lines(CFG, lnh_ctl_ep(CFG))));
  end

endmodule
