(* blackbox *)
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
endmodule
