module lnh_tx_fr_tail_miter
  import lnh_pkg::*;
#(
    parameter  int unsigned LANES      = LNH_LANES,
    parameter  bit          CRC_BOUNDS = 1'b1,
    localparam int unsigned CountW     = $clog2(LANES + 1)
) (
    input logic                        clk_i,
    input logic                        advance_i,
    input logic                        item_valid_i,
    input logic                        seed_i,
    input logic                        data_i,
    input logic                        last_i,
    input logic                        tail_i,
    input logic      [ LANES-1:0][7:0] item_data_i,
    input lnh_kind_e [ LANES-1:0]      item_kind_i,
    input logic      [CountW-1:0]      item_count_i,
    input logic      [       3:0]      crc_count_i,
    input logic                        crc_shift_i,
    input logic      [       3:0]      tail_pos_i
);

  logic      [ LANES-1:0][7:0] gold_data;
  lnh_kind_e [ LANES-1:0]      gold_kind;
  logic      [CountW-1:0]      gold_count;
  logic      [ LANES-1:0][7:0] mutant_data;
  lnh_kind_e [ LANES-1:0]      mutant_kind;
  logic      [CountW-1:0]      mutant_count;

  lnh_tx_fr_tail #(
      .LANES (LANES),
      .COUNTW(CountW)
  ) gold (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .advance_i    (advance_i),
      .item_valid_i (item_valid_i),
      .seed_i       (seed_i),
      .data_i       (data_i),
      .last_i       (last_i),
      .tail_i       (tail_i),
      .item_data_i  (item_data_i),
      .item_kind_i  (item_kind_i),
      .item_count_i (item_count_i),
      .crc_count_i  (crc_count_i),
      .crc_shift_i  (crc_shift_i),
      .tail_pos_i   (tail_pos_i),
      .chunk_data_o (gold_data),
      .chunk_kind_o (gold_kind),
      .chunk_count_o(gold_count)
  );

  lnh_tx_fr_tail_mutant #(
      .LANES (LANES),
      .COUNTW(CountW)
  ) mutant (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .advance_i    (advance_i),
      .item_valid_i (item_valid_i),
      .seed_i       (seed_i),
      .data_i       (data_i),
      .last_i       (last_i),
      .tail_i       (tail_i),
      .item_data_i  (item_data_i),
      .item_kind_i  (item_kind_i),
      .item_count_i (item_count_i),
      .crc_count_i  (crc_count_i),
      .crc_shift_i  (crc_shift_i),
      .tail_pos_i   (tail_pos_i),
      .chunk_data_o (mutant_data),
      .chunk_kind_o (mutant_kind),
      .chunk_count_o(mutant_count)
  );

  // the unit has no reset, so both copies power up with the same running crc and field
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (gold.crc_q == mutant.crc_q);
      assume (gold.field_q == mutant.field_q);
    end
  end

  // The rule of the four-lane framer, which M138_framer.sby proves: wherever the CRC-32 step is taken,
  // it covers at most the four bytes of the item and none behind a shifted set.
  if (CRC_BOUNDS) begin : g_crc_bounds
    always_comb begin
      if ((advance_i && (seed_i || data_i)) || last_i) begin
        assume (crc_count_i <= 4'd4);
        assume (!crc_shift_i || crc_count_i == 4'd0);
      end
    end
  end

  always_comb begin
    assert (gold_data == mutant_data);
    assert (gold_kind == mutant_kind);
    assert (gold_count == mutant_count);
    assert (gold.crc_q == mutant.crc_q);
    assert (gold.field_q == mutant.field_q);
  end

endmodule
