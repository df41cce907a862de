module lnh_buf_writer_miter
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter bit LARGE = 1'b0,
    parameter int unsigned ENDPOINT = 0,
    localparam lnh_cfg_t CFG = LARGE ? LNH_CFG_LARGE : LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned BANKS = int'(CFG.pool_banks),
    localparam int unsigned LINES = lnh_writer_lines(CFG, ENDPOINT)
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
    logic [LNH_SLOT_W-1:0]      first_slot;
    logic [$clog2(BANKS)-1:0]   first_bank;
  } writer_out_t;

  // out of reset since the last edge
  // The mutant sets first_valid_q in every reset, so the copies can differ only while this is clear.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  writer_out_t gold_out;
  writer_out_t mutant_out;
  logic gold_first_valid;
  logic mutant_first_valid;

  lnh_buf_writer #(
      .ENDPOINT  (ENDPOINT),
      .NUM_PORTS (NP),
      .BANKS     (BANKS),
      .LINES     (LINES),
      .BEAT_BYTES((ENDPOINT == 0) ? LNH_BEAT_BYTES : LNH_LANES),
      .FIRST_SLOT(lnh_slot_base(CFG, ENDPOINT)),
      .OWN_SLOTS ((ENDPOINT < NP) ? lnh_port_slots(CFG, ENDPOINT) : 1)
  ) gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .req_valid_o   (gold_out.req_valid),
      .req_bank_o    (gold_out.req_bank),
      .req_addr_o    (gold_out.req_addr),
      .wdata_o       (gold_out.wdata),
      .grant_i       (grant_i),
      .commit_valid_o(gold_out.commit_valid),
      .commit_o      (gold_out.commit),
      .fill_valid_o  (gold_out.fill_valid),
      .fill_slot_o   (gold_out.fill_slot),
      .fill_bytes_o  (gold_out.fill_bytes),
      .first_valid_o (gold_first_valid),
      .first_slot_o  (gold_out.first_slot),
      .first_bank_o  (gold_out.first_bank),
      .win_o         (gold_out.win)
  );

  lnh_buf_writer_mutant #(
      .ENDPOINT  (ENDPOINT),
      .NUM_PORTS (NP),
      .BANKS     (BANKS),
      .LINES     (LINES),
      .BEAT_BYTES((ENDPOINT == 0) ? LNH_BEAT_BYTES : LNH_LANES),
      .FIRST_SLOT(lnh_slot_base(CFG, ENDPOINT)),
      .OWN_SLOTS ((ENDPOINT < NP) ? lnh_port_slots(CFG, ENDPOINT) : 1)
  ) mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .req_valid_o   (mutant_out.req_valid),
      .req_bank_o    (mutant_out.req_bank),
      .req_addr_o    (mutant_out.req_addr),
      .wdata_o       (mutant_out.wdata),
      .grant_i       (grant_i),
      .commit_valid_o(mutant_out.commit_valid),
      .commit_o      (mutant_out.commit),
      .fill_valid_o  (mutant_out.fill_valid),
      .fill_slot_o   (mutant_out.fill_slot),
      .fill_bytes_o  (mutant_out.fill_bytes),
      .first_valid_o (mutant_first_valid),
      .first_slot_o  (mutant_out.first_slot),
      .first_bank_o  (mutant_out.first_bank),
      .win_o         (mutant_out.win)
  );

  // fifo state
  logic same_queues;

  always_comb begin
    same_queues = gold.u_stage.write_ptr_q == mutant.u_stage.write_ptr_q &&
        gold.u_stage.read_ptr_q == mutant.u_stage.read_ptr_q &&
        gold.u_stage.count_q == mutant.u_stage.count_q &&
        gold.u_stage.in_ready_q == mutant.u_stage.in_ready_q &&
        gold.u_stage.out_valid_q == mutant.u_stage.out_valid_q &&
        gold.u_binds.write_ptr_q == mutant.u_binds.write_ptr_q &&
        gold.u_binds.read_ptr_q == mutant.u_binds.read_ptr_q &&
        gold.u_binds.count_q == mutant.u_binds.count_q &&
        gold.u_binds.in_ready_q == mutant.u_binds.in_ready_q &&
        gold.u_binds.out_valid_q == mutant.u_binds.out_valid_q &&
        gold.u_lines.write_ptr_q == mutant.u_lines.write_ptr_q &&
        gold.u_lines.read_ptr_q == mutant.u_lines.read_ptr_q &&
        gold.u_lines.count_q == mutant.u_lines.count_q &&
        gold.u_lines.in_ready_q == mutant.u_lines.in_ready_q &&
        gold.u_lines.out_valid_q == mutant.u_lines.out_valid_q;
    for (int entry = 0; entry < 8; entry++) begin
      if (gold.u_stage.storage[entry] != mutant.u_stage.storage[entry]) same_queues = 1'b0;
    end
    for (int entry = 0; entry < 4; entry++) begin
      if (gold.u_binds.storage[entry] != mutant.u_binds.storage[entry]) same_queues = 1'b0;
    end
    for (int entry = 0; entry < int'(LINES); entry++) begin
      if (gold.u_lines.storage[entry] != mutant.u_lines.storage[entry]) same_queues = 1'b0;
    end
  end

  // every register but first_valid_q
  logic same_state;

  assign same_state = same_queues &&
      gold.down_q == mutant.down_q &&
      gold.bind_in_valid_q == mutant.bind_in_valid_q &&
      gold.bind_in_q == mutant.bind_in_q &&
      gold.beat_in_valid_q == mutant.beat_in_valid_q &&
      gold.beat_in_q == mutant.beat_in_q &&
      gold.in_stream_q == mutant.in_stream_q &&
      gold.accept_q == mutant.accept_q &&
      gold.slot_q == mutant.slot_q &&
      gold.count_q == mutant.count_q &&
      gold.overflow_q == mutant.overflow_q &&
      gold.line_q == mutant.line_q &&
      gold.next_bank_q == mutant.next_bank_q &&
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

  // shared power-up state
  always_comb begin
    if (!started_q) assume (same_state);
  end

  // Outside the first cycle after a reset every output is equal. In that cycle the original never sets
  // first_valid_o, so lnh_buf writes an entry of slot_bank_q only from the mutant.
  always_comb begin
    assert (gold_out == mutant_out);
    assert (same_state);
    if (out_of_reset_q) begin
      assert (gold_first_valid == mutant_first_valid);
    end else begin
      assert (!gold_first_valid);
    end
  end

  // A pointer of a line queue that is not a power of two long could read an entry that does not exist,
  // whose value the solver picks freely in each copy. The bounds hold from reset and are kept as
  // invariants for the induction.
  always_comb begin
    assert (int'(gold.u_lines.write_ptr_q) < int'(LINES));
    assert (int'(gold.u_lines.read_ptr_q) < int'(LINES));
  end

endmodule
