module lnh_secded_dec
  import lnh_secded_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned CHECK_WIDTH = check_count(DATA_WIDTH)
) (
    input  logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_i,
    output logic [            DATA_WIDTH-1:0] data_o,
    output logic                              single_o,
    output logic                              double_o
);

  localparam column_table_t Columns = columns(CHECK_WIDTH);

  logic [CHECK_WIDTH-1:0] syndrome;
  logic [ DATA_WIDTH-1:0] flip;
  logic                   check_bit_hit;

  for (genvar r = 0; r < CHECK_WIDTH; r++) begin : g_syndrome
    localparam logic [DATA_WIDTH-1:0] Mask = DATA_WIDTH'(row_mask(r, DATA_WIDTH, CHECK_WIDTH));
    assign syndrome[r] = code_i[DATA_WIDTH+r] ^ (^(code_i[DATA_WIDTH-1:0] & Mask));
  end

  for (genvar i = 0; i < DATA_WIDTH; i++) begin : g_flip
    localparam logic [CHECK_WIDTH-1:0] Column = Columns[i][CHECK_WIDTH-1:0];
    assign flip[i] = (syndrome == Column);
  end

  // An odd syndrome that matches no column comes from three or more flipped
  // bits, so it is reported as uncorrectable.
  assign data_o = code_i[DATA_WIDTH-1:0] ^ flip;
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
