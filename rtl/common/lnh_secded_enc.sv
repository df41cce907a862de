module lnh_secded_enc
  import lnh_secded_pkg::*;
(
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  logic [CheckWidth-1:0] check;

  for (genvar r = 0; r < CheckWidth; r++) begin : g_check
    localparam logic [DataWidth-1:0] Mask = row_mask(r);
    assign check[r] = ^(data_i & Mask);
  end

  assign code_o = {check, data_i};

`ifndef LNH_NO_SVA
  if (!columns_valid()) begin : g_bad_columns
    $error("secded columns are not distinct odd patterns of weight three or more");
  end
`endif

endmodule
