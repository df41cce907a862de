module lnh_buf_writer_miter
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned BANKS      = 2,
    parameter int unsigned BEAT_BYTES = LNH_LANES
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          down_i,
    input lnh_bind_t     bind_i,
    input logic          bind_valid_i,
    input lnh_dpp_beat_t dpp_i,
    input logic          dpp_valid_i,
    input logic          grant_i
);

  logic                       gold_req_valid;
  logic [$clog2(BANKS)-1:0]   gold_req_bank;
  logic [LNH_POOL_ADDR_W-1:0] gold_req_addr;
  lnh_line_t                  gold_wdata;
  logic                       gold_commit_valid;
  lnh_buf_commit_t            gold_commit;
  logic                       gold_fill_valid;
  logic [LNH_SLOT_W-1:0]      gold_fill_slot;
  logic [LNH_LEN_W-1:0]       gold_fill_bytes;
  lnh_buf_win_t               gold_win;
  logic                       gold_first_valid;
  logic [LNH_SLOT_W-1:0]      gold_first_slot;
  logic [$clog2(BANKS)-1:0]   gold_first_bank;

  logic                       mutant_req_valid;
  logic [$clog2(BANKS)-1:0]   mutant_req_bank;
  logic [LNH_POOL_ADDR_W-1:0] mutant_req_addr;
  lnh_line_t                  mutant_wdata;
  logic                       mutant_commit_valid;
  lnh_buf_commit_t            mutant_commit;
  logic                       mutant_fill_valid;
  logic [LNH_SLOT_W-1:0]      mutant_fill_slot;
  logic [LNH_LEN_W-1:0]       mutant_fill_bytes;
  lnh_buf_win_t               mutant_win;
  logic                       mutant_first_valid;
  logic [LNH_SLOT_W-1:0]      mutant_first_slot;
  logic [$clog2(BANKS)-1:0]   mutant_first_bank;

  lnh_buf_writer #(
      .BANKS     (BANKS),
      .BEAT_BYTES(BEAT_BYTES)
  ) gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .req_valid_o   (gold_req_valid),
      .req_bank_o    (gold_req_bank),
      .req_addr_o    (gold_req_addr),
      .wdata_o       (gold_wdata),
      .grant_i       (grant_i),
      .commit_valid_o(gold_commit_valid),
      .commit_o      (gold_commit),
      .fill_valid_o  (gold_fill_valid),
      .fill_slot_o   (gold_fill_slot),
      .fill_bytes_o  (gold_fill_bytes),
      .first_valid_o (gold_first_valid),
      .first_slot_o  (gold_first_slot),
      .first_bank_o  (gold_first_bank),
      .win_o         (gold_win)
  );

  lnh_buf_writer_mutant #(
      .BANKS     (BANKS),
      .BEAT_BYTES(BEAT_BYTES)
  ) mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .req_valid_o   (mutant_req_valid),
      .req_bank_o    (mutant_req_bank),
      .req_addr_o    (mutant_req_addr),
      .wdata_o       (mutant_wdata),
      .grant_i       (grant_i),
      .commit_valid_o(mutant_commit_valid),
      .commit_o      (mutant_commit),
      .fill_valid_o  (mutant_fill_valid),
      .fill_slot_o   (mutant_fill_slot),
      .fill_bytes_o  (mutant_fill_bytes),
      .first_valid_o (mutant_first_valid),
      .first_slot_o  (mutant_first_slot),
      .first_bank_o  (mutant_first_bank),
      .win_o         (mutant_win)
  );

  // fifo state
  logic same_stage;
  logic same_binds;
  logic same_lines;

  always_comb begin
    same_stage = gold.u_stage.write_ptr_q == mutant.u_stage.write_ptr_q &&
        gold.u_stage.read_ptr_q == mutant.u_stage.read_ptr_q &&
        gold.u_stage.count_q == mutant.u_stage.count_q &&
        gold.u_stage.in_ready_q == mutant.u_stage.in_ready_q &&
        gold.u_stage.out_valid_q == mutant.u_stage.out_valid_q;
    for (int entry = 0; entry < 8; entry++) begin
      if (gold.u_stage.storage[entry] != mutant.u_stage.storage[entry]) same_stage = 1'b0;
    end

    same_binds = gold.u_binds.write_ptr_q == mutant.u_binds.write_ptr_q &&
        gold.u_binds.read_ptr_q == mutant.u_binds.read_ptr_q &&
        gold.u_binds.count_q == mutant.u_binds.count_q &&
        gold.u_binds.in_ready_q == mutant.u_binds.in_ready_q &&
        gold.u_binds.out_valid_q == mutant.u_binds.out_valid_q;
    for (int entry = 0; entry < 4; entry++) begin
      if (gold.u_binds.storage[entry] != mutant.u_binds.storage[entry]) same_binds = 1'b0;
    end

    same_lines = gold.u_lines.write_ptr_q == mutant.u_lines.write_ptr_q &&
        gold.u_lines.read_ptr_q == mutant.u_lines.read_ptr_q &&
        gold.u_lines.count_q == mutant.u_lines.count_q &&
        gold.u_lines.in_ready_q == mutant.u_lines.in_ready_q &&
        gold.u_lines.out_valid_q == mutant.u_lines.out_valid_q;
    for (int entry = 0; entry < 4; entry++) begin
      if (gold.u_lines.storage[entry] != mutant.u_lines.storage[entry]) same_lines = 1'b0;
    end
  end

  // every register but overflow_q
  logic same_state;

  assign same_state = same_stage && same_binds && same_lines &&
      gold.down_q == mutant.down_q &&
      gold.bind_in_valid_q == mutant.bind_in_valid_q &&
      gold.bind_in_q == mutant.bind_in_q &&
      gold.beat_in_valid_q == mutant.beat_in_valid_q &&
      gold.beat_in_q == mutant.beat_in_q &&
      gold.in_stream_q == mutant.in_stream_q &&
      gold.accept_q == mutant.accept_q &&
      gold.slot_q == mutant.slot_q &&
      gold.count_q == mutant.count_q &&
      gold.line_q == mutant.line_q &&
      gold.next_bank_q == mutant.next_bank_q &&
      gold.first_valid_q == mutant.first_valid_q &&
      gold.first_slot_q == mutant.first_slot_q &&
      gold.first_bank_q == mutant.first_bank_q &&
      gold.draining_q == mutant.draining_q &&
      gold.drain_beats_q == mutant.drain_beats_q &&
      gold.drain_binds_q == mutant.drain_binds_q &&
      gold.commit_valid_q == mutant.commit_valid_q &&
      gold.commit_q == mutant.commit_q &&
      gold.win_valid_q == mutant.win_valid_q &&
      gold.win_line_q == mutant.win_line_q &&
      gold.win_ended_q == mutant.win_ended_q &&
      gold.win_bad_q == mutant.win_bad_q;

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a
  // reset start equal. overflow_q is left out, because in this cycle it already
  // reads its reset value, which differs between the copies.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
    end
  end

  // outputs and state
  // overflow_q is read only inside a stream, and the beat that opens a stream writes it.
  always_comb begin
    assert (gold_req_valid == mutant_req_valid);
    assert (gold_req_bank == mutant_req_bank);
    assert (gold_req_addr == mutant_req_addr);
    assert (gold_wdata == mutant_wdata);
    assert (gold_commit_valid == mutant_commit_valid);
    assert (gold_commit == mutant_commit);
    assert (gold_fill_valid == mutant_fill_valid);
    assert (gold_fill_slot == mutant_fill_slot);
    assert (gold_fill_bytes == mutant_fill_bytes);
    assert (gold_win == mutant_win);
    assert (gold_first_valid == mutant_first_valid);
    assert (gold_first_slot == mutant_first_slot);
    assert (gold_first_bank == mutant_first_bank);
    assert (same_state);
    assert (!gold.in_stream_q || gold.overflow_q == mutant.overflow_q);
  end

endmodule
