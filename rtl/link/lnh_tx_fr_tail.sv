module lnh_tx_fr_tail
  import lnh_pkg::*;
#(
    parameter int unsigned LANES  = LNH_LANES,
    parameter int unsigned COUNTW = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        advance_i,
    input  logic                        item_valid_i,
    input  logic                        seed_i,
    input  logic                        data_i,
    input  logic                        last_i,
    input  logic                        tail_i,
    input  logic      [ LANES-1:0][7:0] item_data_i,
    input  lnh_kind_e [ LANES-1:0]      item_kind_i,
    input  logic      [COUNTW-1:0]      item_count_i,
    input  logic      [       3:0]      crc_count_i,
    input  logic                        crc_shift_i,
    input  logic      [       3:0]      tail_pos_i,
    output logic      [ LANES-1:0][7:0] chunk_data_o,
    output lnh_kind_e [ LANES-1:0]      chunk_kind_o,
    output logic      [COUNTW-1:0]      chunk_count_o
);

  localparam int unsigned SetBytes = 4;
  localparam int unsigned TailSyms = 8;

  logic [31:0] crc_q;
  logic [31:0] field_q;
  logic [31:0] crc_in;
  logic [63:0] crc_data;
  logic [31:0] crc_after;
  logic [31:0] field_now;
  logic [31:0] field_sel;
  logic [63:0] item_bits;

  // crc field bytes, then END END END EPF
  function automatic void tail_symbol(input int k, input logic [31:0] field, output logic [7:0] data,
                                      output lnh_kind_e kind);
    if (k < 4) begin
      data = field[8*k+:8];
      kind = LNH_K_DATA;
    end else begin
      data = '0;
      kind = (k == TailSyms - 1) ? LNH_K_EPF : LNH_K_END;
    end
  endfunction

  // an sdp item at eight lanes can carry the first four data bytes behind its set
  always_comb begin
    item_bits = '0;
    item_bits[8*LANES-1:0] = item_data_i;
    crc_in    = seed_i ? LNH_CRC32_SEED : crc_q;
    crc_data  = crc_shift_i ? (item_bits >> (8 * SetBytes)) : item_bits;
    crc_after = lnh_crc32_step_wide(crc_in, crc_data, crc_count_i);
    field_now = lnh_crc32_field(crc_after);
    field_sel = last_i ? field_now : field_q;
  end

  always_comb begin
    chunk_data_o  = item_data_i;
    chunk_kind_o  = item_kind_i;
    chunk_count_o = item_valid_i ? item_count_i : '0;

    if (last_i) chunk_count_o = COUNTW'(LANES);
    for (int lane = 0; lane < LANES; lane++) begin
      if (last_i && lane >= int'(crc_count_i)) begin
        tail_symbol(lane - int'(crc_count_i), field_sel, chunk_data_o[lane], chunk_kind_o[lane]);
      end
      if (tail_i && lane + int'(tail_pos_i) < TailSyms) begin
        tail_symbol(lane + int'(tail_pos_i), field_sel, chunk_data_o[lane], chunk_kind_o[lane]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (seed_i || data_i) crc_q <= crc_after;
      if (last_i) field_q <= field_now;
    end
  end

`ifndef LNH_NO_SVA
  // Only these checks read rst_ni. A reset that starts low has no edge in simulation, so the item register of
  // the framer keeps its initial value until the first clock edge.
  a_crc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_i && (data_i || last_i || seed_i) |-> crc_count_i <= 4'(LANES));

  // item order of a dpp
  logic crc_open_q;
  logic tail_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_open_q  <= 1'b0;
      tail_open_q <= 1'b0;
    end else if (advance_i) begin
      if (item_valid_i && seed_i) crc_open_q <= 1'b1;
      else if (item_valid_i && last_i) crc_open_q <= 1'b0;
      tail_open_q <= item_valid_i && (last_i || tail_i);
    end
  end

  a_crc_after_seed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && item_valid_i && (data_i || last_i) |-> crc_open_q);
  a_tail_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && item_valid_i && tail_i |-> tail_open_q);
`endif

endmodule
