module lnh_buf_reader_bank_fv
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter bit LARGE = 1'b0,
    parameter int unsigned ENDPOINT = 0,
    localparam lnh_cfg_t CFG = LARGE ? LNH_CFG_LARGE : LNH_CFG_SMALL,
    localparam int unsigned NS = lnh_num_slots(CFG),
    localparam int unsigned BANKS = int'(CFG.pool_banks)
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               down_i,
    input lnh_rd_req_t                                        rd_req_i,
    input logic                                               rd_req_valid_i,
    input logic                                               rd_ready_i,
    input logic                                               rd_abort_i,
    input logic                                               hint_valid_i,
    input logic           [LNH_SLOT_W-1:0]                    hint_slot_i,
    input lnh_slot_stat_t [        NS-1:0]                    stat_i,
    input logic           [        NS-1:0][LNH_LINE_CNT_W-1:0] lines_i,
    input logic           [        NS-1:0][$clog2(BANKS)-1:0] first_bank_i,
    input logic           [        NS-1:0]                    live_i,
    input lnh_buf_win_t                                       win_i,
    input logic                                               grant_i,
    input logic           [     BANKS-1:0]                    ret_valid_i,
    input lnh_buf_ret_t   [     BANKS-1:0]                    ret_i,
    input logic           [        NS-1:0]                    write_i
);

  logic rd_req_ready;
  lnh_rd_beat_t rd;
  logic rd_valid;
  logic req_valid;
  logic [$clog2(BANKS)-1:0] req_bank;
  logic [LNH_POOL_ADDR_W-1:0] req_addr;
  logic req_ahead;
  logic busy;
  logic start;
  logic [LNH_SLOT_W-1:0] start_slot;
  logic [LNH_SLOT_W-1:0] slot;
  logic uncorr_slot;
  logic ecc_corr;
  logic ecc_uncorr;

  lnh_buf_reader #(
      .ENDPOINT  (ENDPOINT),
      .NUM_SLOTS (NS),
      .BANKS     (BANKS),
      .LINES     (lnh_reader_lines(CFG, ENDPOINT)),
      .BEAT_BYTES((ENDPOINT == 0) ? LNH_BEAT_BYTES : LNH_LANES)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .rd_req_i      (rd_req_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready),
      .rd_o          (rd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready_i),
      .rd_abort_i    (rd_abort_i),
      .hint_valid_i  (hint_valid_i),
      .hint_slot_i   (hint_slot_i),
      .stat_i        (stat_i),
      .lines_i       (lines_i),
      .first_bank_i  (first_bank_i),
      .live_i        (live_i),
      .win_i         (win_i),
      .req_valid_o   (req_valid),
      .req_bank_o    (req_bank),
      .req_addr_o    (req_addr),
      .req_ahead_o   (req_ahead),
      .grant_i       (grant_i),
      .ret_valid_i   (ret_valid_i),
      .ret_i         (ret_i),
      .busy_o        (busy),
      .start_o       (start),
      .start_slot_o  (start_slot),
      .slot_o        (slot),
      .uncorr_slot_o (uncorr_slot),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // entries of the slot bank table written since reset, at any edge the environment picks
  logic [NS-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= '0;
    else written_q <= written_q | write_i;
  end

  // the rule that M155_slots_fv.sv proves for lnh_buf
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      if (!written_q[s]) begin
        assume (lines_i[s] == '0);
        assume (stat_i[s].len == '0);
        assume (!(win_i.valid && win_i.slot == LNH_SLOT_W'(s)));
      end
    end
  end

  // Taken beside snap_bank_q from the same slot. A slot number past the last slot reads no entry of the
  // table, which is the same in both copies of lnh_buf, so it counts as written.
  logic [2**LNH_SLOT_W-1:0] written_all;
  logic snap_written_q;

  assign written_all = {{(2 ** LNH_SLOT_W - NS) {1'b1}}, written_q};

  always_ff @(posedge clk_i) snap_written_q <= written_all[dut.slot_q];

  // A pool request that still waits when the next read starts then asks for a line of the new slot. With
  // every input free the reader does this, so that case is set apart here. M155_carry_fv.sv proves that it
  // does not occur while four assertions of the reader hold.
  logic carried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carried_q <= 1'b0;
    else if (dut.take_pool || !dut.pending_q) carried_q <= 1'b0;
    else if (dut.start) carried_q <= 1'b1;
  end

  always_comb assert (!dut.pending_q || snap_written_q || carried_q);

endmodule
