module lnh_buf_slots_miter
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned NUM_REL   = 12
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic            [           2:0]                 cut_lines_i,
    input lnh_bind_t       [   NUM_PORTS:0]                 bind_i,
    input logic            [   NUM_PORTS:0]                 bind_valid_i,
    input lnh_buf_commit_t [   NUM_PORTS:0]                 commit_i,
    input logic            [   NUM_PORTS:0]                 commit_valid_i,
    input logic            [   NUM_PORTS:0]                 fill_valid_i,
    input logic            [   NUM_PORTS:0][LNH_SLOT_W-1:0] fill_slot_i,
    input logic            [   NUM_PORTS:0][ LNH_LEN_W-1:0] fill_bytes_i,
    input logic            [LNH_SLOT_W-1:0]                 hs_wr_slot_i,
    input logic                                             hs_wr_copy_i,
    input logic                                             hs_wr_valid_i,
    input logic            [   NUM_REL-1:0][LNH_DESC_W-1:0] rel_desc_i,
    input logic            [   NUM_REL-1:0]                 rel_valid_i,
    input logic            [ NUM_PORTS-1:0]                 port_down_i,
    input logic            [   NUM_PORTS:0]                 read_busy_i,
    input logic            [   NUM_PORTS:0][LNH_SLOT_W-1:0] read_slot_i,
    input logic            [   NUM_PORTS:0]                 read_start_i,
    input logic            [   NUM_PORTS:0][LNH_SLOT_W-1:0] read_start_slot_i,
    input logic            [   NUM_PORTS:0]                 read_uncorr_i
);

  lnh_slot_stat_t [NUM_SLOTS-1:0] gold_stat;
  logic [NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] gold_lines;
  logic [NUM_SLOTS-1:0] gold_free;
  logic [NUM_SLOTS-1:0] gold_live;
  lnh_slot_stat_t [NUM_SLOTS-1:0] mutant_stat;
  logic [NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] mutant_lines;
  logic [NUM_SLOTS-1:0] mutant_free;
  logic [NUM_SLOTS-1:0] mutant_live;

  lnh_buf_slots #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REL  (NUM_REL)
  ) gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cut_lines_i      (cut_lines_i),
      .bind_i           (bind_i),
      .bind_valid_i     (bind_valid_i),
      .commit_i         (commit_i),
      .commit_valid_i   (commit_valid_i),
      .fill_valid_i     (fill_valid_i),
      .fill_slot_i      (fill_slot_i),
      .fill_bytes_i     (fill_bytes_i),
      .hs_wr_slot_i     (hs_wr_slot_i),
      .hs_wr_copy_i     (hs_wr_copy_i),
      .hs_wr_valid_i    (hs_wr_valid_i),
      .rel_desc_i       (rel_desc_i),
      .rel_valid_i      (rel_valid_i),
      .port_down_i      (port_down_i),
      .read_busy_i      (read_busy_i),
      .read_slot_i      (read_slot_i),
      .read_start_i     (read_start_i),
      .read_start_slot_i(read_start_slot_i),
      .read_uncorr_i    (read_uncorr_i),
      .slot_stat_o      (gold_stat),
      .lines_o          (gold_lines),
      .slot_free_o      (gold_free),
      .slot_live_o      (gold_live)
  );

  lnh_buf_slots_mutant #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REL  (NUM_REL)
  ) mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cut_lines_i      (cut_lines_i),
      .bind_i           (bind_i),
      .bind_valid_i     (bind_valid_i),
      .commit_i         (commit_i),
      .commit_valid_i   (commit_valid_i),
      .fill_valid_i     (fill_valid_i),
      .fill_slot_i      (fill_slot_i),
      .fill_bytes_i     (fill_bytes_i),
      .hs_wr_slot_i     (hs_wr_slot_i),
      .hs_wr_copy_i     (hs_wr_copy_i),
      .hs_wr_valid_i    (hs_wr_valid_i),
      .rel_desc_i       (rel_desc_i),
      .rel_valid_i      (rel_valid_i),
      .port_down_i      (port_down_i),
      .read_busy_i      (read_busy_i),
      .read_slot_i      (read_slot_i),
      .read_start_i     (read_start_i),
      .read_start_slot_i(read_start_slot_i),
      .read_uncorr_i    (read_uncorr_i),
      .slot_stat_o      (mutant_stat),
      .lines_o          (mutant_lines),
      .slot_free_o      (mutant_free),
      .slot_live_o      (mutant_live)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // slots bound since reset
  logic [NUM_SLOTS-1:0] bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      bound_q <= bound_q | gold.bound;
    end
  end

  // outputs and state
  // The reset value of len_q shows only in the status of a slot that has been neither bound nor closed
  // since reset. A bind clears len_q and a closing commit sets it, so from then on both copies agree.
  always_comb begin
    assert (gold_lines == mutant_lines);
    assert (gold_free == mutant_free);
    assert (gold_live == mutant_live);
    assert (gold.live_q == mutant.live_q);
    assert (gold.held_q == mutant.held_q);
    assert (gold.open_q == mutant.open_q);
    assert (gold.free_q == mutant.free_q);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic known;

    assign known = bound_q[s] || gold.g_slot[s].closed_q;

    always_comb begin
      assert (gold_stat[s].closed == mutant_stat[s].closed);
      assert (gold_stat[s].bad == mutant_stat[s].bad);
      assert (!known || gold_stat[s] == mutant_stat[s]);
      assert (gold.g_slot[s].closed_q == mutant.g_slot[s].closed_q);
      assert (gold.g_slot[s].bad_q == mutant.g_slot[s].bad_q);
      assert (gold.g_slot[s].lines_q == mutant.g_slot[s].lines_q);
      assert (!known || gold.g_slot[s].len_q == mutant.g_slot[s].len_q);
      assert (!known || gold.g_slot[s].cut_q == mutant.g_slot[s].cut_q);
      assert (!gold.held_q[s] || bound_q[s]);
    end
  end

endmodule
