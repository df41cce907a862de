module lnh_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       en_i,
    input  logic                                       we_i,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] addr_i,
    input  logic [                          WIDTH-1:0] wdata_i,
    output logic [                          WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

`ifdef LNH_FAKERAM
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > FlopLimitBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroWidth = 32;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);

    logic [MacroAddrWidth+RowWidth-1:0] wide_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [Cols*MacroWidth-1:0] wide_wdata;
    logic [Cols*MacroWidth-1:0] row_rdata[Rows];
    logic [RowWidth-1:0] read_row_q;
    logic read_q;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] held_rdata_q;

    assign wide_addr  = (MacroAddrWidth + RowWidth)'(addr_i);
    assign macro_addr = wide_addr[MacroAddrWidth-1:0];
    assign row        = wide_addr[MacroAddrWidth+:RowWidth];
    assign wide_wdata = (Cols * MacroWidth)'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (row == RowWidth'(r))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // The macro output is not held across idle or write cycles, so the last
    // read word is kept here.
    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
      if (read_q) begin
        held_rdata_q <= macro_rdata;
      end
    end

    assign macro_rdata = row_rdata[read_row_q][WIDTH-1:0];
    assign rdata_o = read_q ? macro_rdata : held_rdata_q;

  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef LNH_FAKERAM
`ifndef SYNTHESIS
  localparam int unsigned BitWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  // testbench access
  task automatic flip_bit(input logic [AddrWidth-1:0] addr, input logic [BitWidth-1:0] bit_index);
    g_array.mem[addr][bit_index] = !g_array.mem[addr][bit_index];
  endtask

  task automatic fill_random(input int unsigned seed);
    logic [31:0] state;
    state = (seed == 0) ? 32'h1 : seed;
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        state = state ^ (state << 13);
        state = state ^ (state >> 17);
        state = state ^ (state << 5);
        g_array.mem[word][bit_index] = state[0];
      end
    end
  endtask
`endif
`endif

`ifndef LNH_NO_SVA
  // Only these checks read rst_ni. A reset that starts low has no edge in simulation, so the registers
  // driving the controls keep their initial values until the first clock edge.
  if (DEPTH != 2 ** AddrWidth) begin : g_addr_in_range
    a_addr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> addr_i < AddrWidth'(DEPTH));
  end
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown(en_i) && (!en_i || !$isunknown(we_i)));
`endif

endmodule
