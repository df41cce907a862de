module lnh_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       we_i,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] waddr_i,
    input  logic [                          WIDTH-1:0] wdata_i,
    input  logic                                       re_i,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] raddr_i,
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
    // register file macros: 32x46, 64x64 and 128x64, deeper arrays in rows of 128
    localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);

    logic [MacroAddrWidth+RowWidth-1:0] wide_waddr;
    logic [MacroAddrWidth+RowWidth-1:0] wide_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [Cols*MacroWidth-1:0] wide_wdata;
    logic [Cols*MacroWidth-1:0] row_rdata[Rows];
    logic [RowWidth-1:0] read_row_q;
    logic read_q;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] held_rdata_q;

    assign wide_waddr = (MacroAddrWidth + RowWidth)'(waddr_i);
    assign wide_raddr = (MacroAddrWidth + RowWidth)'(raddr_i);
    assign write_row  = wide_waddr[MacroAddrWidth+:RowWidth];
    assign read_row   = wide_raddr[MacroAddrWidth+:RowWidth];
    assign wide_wdata = (Cols * MacroWidth)'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic write_enable;
        logic read_enable;
        assign write_enable = we_i && (write_row == RowWidth'(r));
        assign read_enable  = re_i && (read_row == RowWidth'(r));

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (wide_waddr[MacroAddrWidth-1:0]),
              .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (wide_raddr[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (wide_waddr[MacroAddrWidth-1:0]),
              .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (wide_raddr[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (wide_waddr[MacroAddrWidth-1:0]),
              .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (wide_raddr[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // keep the last read word, as the behavioural model does
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q <= read_row;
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
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem[raddr_i];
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
  if (DEPTH != 2 ** AddrWidth) begin : g_waddr_in_range
    a_waddr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> waddr_i < AddrWidth'(DEPTH));
  end
  if (DEPTH != 2 ** AddrWidth) begin : g_raddr_in_range
    a_raddr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> raddr_i < AddrWidth'(DEPTH));
  end
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(we_i) && !$isunknown(re_i));
`endif

endmodule
