module lnh_rx_align
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_LANES,
    parameter type sym_t = lnh_rx_sym_t,
    localparam int unsigned Slots = LANES + 3,
    localparam int unsigned CountW = $clog2(Slots + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        link_reset_i,
    input  logic                        restart_i,
    input  sym_t                        sym_i,
    input  logic      [CountW-1:0]      consume_i,
    output logic      [ Slots-1:0][7:0] data_o,
    output lnh_kind_e [ Slots-1:0]      kind_o,
    output logic      [CountW-1:0]      count_o,
    output logic                        lead_in_o,
    output logic                        lead_o
);

  localparam int unsigned LaneW = $clog2(LANES);

  // skp removal

  logic [LANES-1:0] keep;
  logic [LANES-1:0][7:0] packed_data;
  lnh_kind_e [LANES-1:0] packed_kind;
  logic [CountW-1:0] packed_count;

  always_comb begin
    packed_data  = '0;
    packed_kind  = {LANES{LNH_K_SKP}};
    packed_count = '0;
    lead_in_o    = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      keep[lane] = sym_i.valid && (sym_i.word.kind[lane] != LNH_K_SKP);
      if (keep[lane]) begin
        packed_data[packed_count[LaneW-1:0]] = sym_i.word.data[lane];
        packed_kind[packed_count[LaneW-1:0]] = sym_i.word.kind[lane];
        packed_count = packed_count + 1'b1;
        if (sym_i.word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) lead_in_o = 1'b1;
      end
    end
  end

  logic [LANES-1:0][7:0] pack_data_q;
  lnh_kind_e [LANES-1:0] pack_kind_q;
  logic [CountW-1:0] pack_count_q;
  logic lead_pack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q <= '0;
    end else if (link_reset_i) begin
      pack_count_q <= '0;
    end else begin
      pack_count_q <= packed_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_pack_q <= 1'b0;
    end else if (restart_i) begin
      lead_pack_q <= 1'b0;
    end else begin
      lead_pack_q <= lead_in_o;
    end
  end

  always_ff @(posedge clk_i) begin
    pack_data_q <= packed_data;
    pack_kind_q <= packed_kind;
  end

  // realignment buffer, slot 0 always holds the next unparsed symbol

  logic [Slots-1:0][7:0] data_q;
  lnh_kind_e [Slots-1:0] kind_q;
  logic [CountW-1:0] count_q;
  logic [Slots-1:0][7:0] data_d;
  lnh_kind_e [Slots-1:0] kind_d;
  logic [CountW-1:0] count_d;
  logic [CountW:0] kept;
  logic lead_buf;

  always_comb begin
    kept = {1'b0, count_q} - {1'b0, consume_i};
    count_d = CountW'(kept + {1'b0, pack_count_q});
    for (int slot = 0; slot < Slots; slot++) begin
      data_d[slot] = '0;
      kind_d[slot] = LNH_K_SKP;
      if (slot + int'(consume_i) < int'(count_q)) begin
        data_d[slot] = data_q[slot+int'(consume_i)];
        kind_d[slot] = kind_q[slot+int'(consume_i)];
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (slot == int'(kept) + lane && lane < int'(pack_count_q)) begin
            data_d[slot] = pack_data_q[lane];
            kind_d[slot] = pack_kind_q[lane];
          end
        end
      end
    end

    lead_buf = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot < int'(count_q) && kind_q[slot] inside {LNH_K_SHP, LNH_K_DPHP}) lead_buf = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (restart_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
    kind_q <= kind_d;
  end

  assign data_o  = data_q;
  assign kind_o  = kind_q;
  assign count_o = count_q;
  assign lead_o  = lead_pack_q || lead_buf;

`ifndef LNH_NO_SVA
  a_consume_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i <= count_q);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(kept) + int'(pack_count_q) <= Slots);
  a_pack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(pack_count_q) <= LANES);

  // every buffered symbol carries the cycle in which it was on sym_i, for the record lag check of the parser
  localparam int unsigned CycleW = 4;

  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] pack_cycle_q;
  logic [Slots-1:0][CycleW-1:0] cycle_of_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    pack_cycle_q <= cycle_q;
    for (int slot = 0; slot < Slots; slot++) begin
      cycle_of_q[slot] <= '0;
      if (slot + int'(consume_i) < int'(count_q)) begin
        cycle_of_q[slot] <= cycle_of_q[slot+int'(consume_i)];
      end else if (slot >= int'(kept) && slot < int'(kept) + int'(pack_count_q)) begin
        cycle_of_q[slot] <= pack_cycle_q;
      end
    end
  end
`endif

endmodule
