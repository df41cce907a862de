module lnh_secded_dec
  import lnh_secded_pkg::*;
(
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] flip;
  logic                  check_bit_hit;

  for (genvar r = 0; r < CheckWidth; r++) begin : g_syndrome
    localparam logic [DataWidth-1:0] Mask = row_mask(r);
    assign syndrome[r] = code_i[DataWidth+r] ^ (^(code_i[DataWidth-1:0] & Mask));
  end

  for (genvar i = 0; i < DataWidth; i++) begin : g_flip
    localparam logic [CheckWidth-1:0] Column = column(i);
    assign flip[i] = (syndrome == Column);
  end

  // An odd syndrome that matches no column comes from three or more flipped
  // bits, so it is reported as uncorrectable.
  assign data_o = code_i[DataWidth-1:0] ^ flip;
  assign check_bit_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign single_o = (|flip) || check_bit_hit;
  assign double_o = (syndrome != '0) && !single_o;

`ifndef LNH_NO_SVA
  always_comb begin
    a_flip_onehot0 : assert final ($onehot0(flip));
    a_flags_exclusive : assert final (!(single_o && double_o));
    a_clean_when_zero : assert final ((syndrome != '0) || (!single_o && !double_o && flip == '0));
  end
`endif

endmodule
