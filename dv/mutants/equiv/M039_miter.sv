module lnh_tx_itp_patch_miter
  import lnh_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             flush_i,
    input logic        [LNH_ITP_TIME_W-1:0] time_i,
    input lnh_tx_hdr_t                      hdr_i,
    input lnh_tx_sym_t                      sym_i,
    input logic                             sym_ready_i
);

  lnh_tx_sym_t  gold_sym;
  lnh_corr_wr_t gold_corr_wr;
  logic         gold_corr_wr_valid;

  lnh_tx_sym_t  mutant_sym;
  lnh_corr_wr_t mutant_corr_wr;
  logic         mutant_corr_wr_valid;

  lnh_tx_itp_patch gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .time_i         (time_i),
      .hdr_i          (hdr_i),
      .sym_i          (sym_i),
      .sym_ready_i    (sym_ready_i),
      .sym_o          (gold_sym),
      .corr_wr_o      (gold_corr_wr),
      .corr_wr_valid_o(gold_corr_wr_valid)
  );

  lnh_tx_itp_patch_mutant mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .time_i         (time_i),
      .hdr_i          (hdr_i),
      .sym_i          (sym_i),
      .sym_ready_i    (sym_ready_i),
      .sym_o          (mutant_sym),
      .corr_wr_o      (mutant_corr_wr),
      .corr_wr_valid_o(mutant_corr_wr_valid)
  );

  // every register but crc_fix_q
  logic same_state;

  assign same_state = gold.track_q == mutant.track_q &&
      gold.pos_q == mutant.pos_q &&
      gold.s1_q == mutant.s1_q &&
      gold.s2_q == mutant.s2_q &&
      gold.apply_q == mutant.apply_q &&
      gold.diff_q == mutant.diff_q &&
      gold.corr_in_q == mutant.corr_in_q &&
      gold.seq_q == mutant.seq_q &&
      gold.corr_new_q == mutant.corr_new_q;

  // cycles since the last start set was taken, less one, held at 3
  logic [1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= 2'd3;
    end else if (gold.start_take) begin
      since_q <= '0;
    end else if (since_q != 2'd3) begin
      since_q <= since_q + 1'b1;
    end
  end

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a
  // reset start equal.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
      assume (gold.crc_fix_q == mutant.crc_fix_q);
    end
  end

  // framer output
  // A transmitted word carries 1 to 4 symbols (interface specification, Symbol
  // interface). M039_framer.sby proves that lnh_tx_framer keeps to it.
  always_comb begin
    if (sym_i.valid) assume (sym_i.count >= 3'd1 && sym_i.count <= 3'd4);
  end

  // outputs and state
  // The mutated crc_fix_q follows the change of the last start one cycle late and
  // is held in the cycle in which the original takes it. The two agree from the
  // fourth cycle after the start, and before that a tracked header has not reached
  // its CRC bytes, because the position advances by at most four a cycle.
  always_comb begin
    assert (gold_sym == mutant_sym);
    assert (gold_corr_wr == mutant_corr_wr);
    assert (gold_corr_wr_valid == mutant_corr_wr_valid);
    assert (same_state);
    assert (!gold.apply_q || since_q != 2'd3 || gold.crc_fix_q == mutant.crc_fix_q);
    assert (gold.s1_q == (since_q == 2'd0));
    assert (gold.s2_q ? since_q <= 2'd1 : since_q != 2'd1);
    assert (!gold.track_q || since_q == 2'd3 || gold.pos_q <= 5'd4 * (5'(since_q) + 5'd1));
  end

endmodule
