module lnh_buf_slot_bank_fv
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter bit LARGE = 1'b0,
    localparam lnh_cfg_t CFG = LARGE ? LNH_CFG_LARGE : LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned NE = NP + 1,
    localparam int unsigned NS = lnh_num_slots(CFG),
    localparam int unsigned NR = 2 * NP + 2
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic          [   2:0]               cut_lines_i,
    input lnh_bind_t     [NE-1:0]               bind_i,
    input logic          [NE-1:0]               bind_valid_i,
    input lnh_dpp_beat_t [NE-1:0]               dpp_i,
    input logic          [NE-1:0]               dpp_valid_i,
    input lnh_hs_wr_t                           hs_wr_i,
    input logic                                 hs_wr_valid_i,
    input logic          [NE-1:0][LNH_DESC_W-1:0] hs_req_i,
    input logic          [NE-1:0]               hs_req_valid_i,
    input lnh_rd_req_t   [NE-1:0]               rd_req_i,
    input logic          [NE-1:0]               rd_req_valid_i,
    input logic          [NE-1:0]               rd_ready_i,
    input logic          [NE-1:0]               rd_abort_i,
    input logic          [NR-1:0][LNH_DESC_W-1:0] rel_desc_i,
    input logic          [NR-1:0]               rel_valid_i,
    input logic          [NP-1:0]               port_down_i
);

  logic [NS-1:0] slot_free;
  lnh_slot_stat_t [NS-1:0] slot_stat;
  logic [NE-1:0] hs_req_ready;
  lnh_hs_rsp_t [NE-1:0] hs_rsp;
  logic [NE-1:0] hs_rsp_valid;
  logic [NE-1:0] rd_req_ready;
  lnh_rd_beat_t [NE-1:0] rd;
  logic [NE-1:0] rd_valid;
  logic [NE-1:0] ecc_corr;
  logic [NE-1:0] ecc_uncorr;

  lnh_buf #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cut_lines_i   (cut_lines_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .slot_free_o   (slot_free),
      .slot_stat_o   (slot_stat),
      .hs_wr_i       (hs_wr_i),
      .hs_wr_valid_i (hs_wr_valid_i),
      .hs_req_i      (hs_req_i),
      .hs_req_valid_i(hs_req_valid_i),
      .hs_req_ready_o(hs_req_ready),
      .hs_rsp_o      (hs_rsp),
      .hs_rsp_valid_o(hs_rsp_valid),
      .rd_req_i      (rd_req_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready),
      .rd_o          (rd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready_i),
      .rd_abort_i    (rd_abort_i),
      .rel_desc_i    (rel_desc_i),
      .rel_valid_i   (rel_valid_i),
      .port_down_i   (port_down_i),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // entries of slot_bank_q written since reset, under the condition by which lnh_buf writes them
  logic [NS-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (dut.first_valid[e] && int'(dut.first_slot[e]) < NS) written_q[dut.first_slot[e]] <= 1'b1;
      end
    end
  end

  // a slot whose entry is written or written at the next edge, with a slot past the last one counted as
  // written, because the slot state has no such slot
  logic [2**LNH_SLOT_W-1:0] written_all;
  logic [2**LNH_SLOT_W-1:0] written_next;

  always_comb begin
    written_all  = {{(2 ** LNH_SLOT_W - NS) {1'b1}}, written_q};
    written_next = written_all;
    for (int e = 0; e < NE; e++) begin
      if (dut.first_valid[e]) written_next[dut.first_slot[e]] = 1'b1;
    end
  end

  // Invariants for the induction. Every accepted stream, every line it queues and every commit names a
  // slot whose entry is written, or in the cycle of the start written at the next edge.
  for (genvar w = 0; w < NE; w++) begin : g_writer
    localparam int unsigned Depth = lnh_writer_lines(CFG, w);

    logic [$clog2(Depth)-1:0] write_ptr;
    logic [$clog2(Depth)-1:0] read_ptr;
    logic [$clog2(Depth+1)-1:0] count;
    logic [Depth-1:0] held;

    assign write_ptr = dut.g_writer[w].u_writer.u_lines.write_ptr_q;
    assign read_ptr  = dut.g_writer[w].u_writer.u_lines.read_ptr_q;
    assign count     = dut.g_writer[w].u_writer.u_lines.count_q;

    always_comb begin
      for (int i = 0; i < int'(Depth); i++) begin
        held[i] = int'(count) == int'(Depth) ||
            (int'(write_ptr) > int'(read_ptr) && i >= int'(read_ptr) && i < int'(write_ptr)) ||
            (int'(write_ptr) < int'(read_ptr) && (i >= int'(read_ptr) || i < int'(write_ptr)));
      end
    end

    always_comb begin
      assert (int'(write_ptr) < int'(Depth));
      assert (int'(read_ptr) < int'(Depth));
      assert (int'(count) <= int'(Depth));
      assert (int'(write_ptr) == (int'(read_ptr) + int'(count)) % int'(Depth));
      assert (dut.g_writer[w].u_writer.u_lines.out_valid_q == (count != '0));
      assert (!dut.g_writer[w].u_writer.u_lines.in_ready_q || int'(count) != int'(Depth));
      assert (dut.g_writer[w].u_writer.win_valid_q == dut.g_writer[w].u_writer.accept_q);
      assert (!dut.g_writer[w].u_writer.accept_q || written_next[dut.g_writer[w].u_writer.slot_q]);
      assert (!dut.g_writer[w].u_writer.commit_valid_q || written_all[dut.g_writer[w].u_writer.commit_q.slot]);
      for (int i = 0; i < int'(Depth); i++) begin
        if (held[i]) assert (written_next[dut.g_writer[w].u_writer.u_lines.storage[i].commit.slot]);
      end
    end
  end

  // each reader's window comes from an endpoint that exists
  always_comb begin
    for (int e = 0; e < NE; e++) assert (int'(dut.win_sel_q[e]) < NE);
  end

  // the rule that M155_reader_fv.sv assumes, on the inputs every reader gets
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      if (!written_q[s]) begin
        assert (dut.lines[s] == '0);
        assert (slot_stat[s].len == '0);
        for (int e = 0; e < NE; e++) begin
          assert (!(dut.win_valid_q[e] && dut.win_q[e].slot == LNH_SLOT_W'(s)));
        end
      end
    end
  end

endmodule
