module lnh_secded_enc
  import lnh_secded_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned CHECK_WIDTH = check_count(DATA_WIDTH)
) (
    input  logic [            DATA_WIDTH-1:0] data_i,
    output logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_o
);

  logic [CHECK_WIDTH-1:0] check;

  for (genvar r = 0; r < CHECK_WIDTH; r++) begin : g_check
    localparam logic [DATA_WIDTH-1:0] Mask = DATA_WIDTH'(row_mask(r, DATA_WIDTH, CHECK_WIDTH));
    assign check[r] = ^(data_i & Mask);
  end

  assign code_o = {check, data_i};

`ifndef LNH_NO_SVA
  if (!columns_valid(DATA_WIDTH, CHECK_WIDTH)) begin : g_bad_columns
    $error("secded columns are not distinct odd patterns of weight three or more");
  end
`endif

endmodule
