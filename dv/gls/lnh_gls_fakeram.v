// Names and pins follow the platform LEF and Liberty, which is why they lack the
// lnh_ prefix. The read port drives X after a cycle without a read, and an
// unknown enable or address spoils the word or the whole array, so that the
// netlist is checked for holding the last read word and for known controls.

module fakeram7_256x32 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [31:0] wd_in,
    output reg [31:0] rd_out
);
  reg [31:0] mem[0:255];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 32'bx;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
      rd_out <= 32'bx;
    end else begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= 32'bx;
      rd_out <= 32'bx;
    end
  end
endmodule

module lnh_gls_regfile #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input                       wclk,
    input                       wen_in,
    input      [ADDR_WIDTH-1:0] waddr_in,
    input      [     WIDTH-1:0] wdata_in,
    input      [     WIDTH-1:0] wmask_in,
    input                       rclk,
    input                       ren_in,
    input      [ADDR_WIDTH-1:0] raddr_in,
    output reg [     WIDTH-1:0] rdata_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end
endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);
  lnh_gls_regfile #(
      .WIDTH(46),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);
  lnh_gls_regfile #(
      .WIDTH(64),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);
  lnh_gls_regfile #(
      .WIDTH(64),
      .DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
