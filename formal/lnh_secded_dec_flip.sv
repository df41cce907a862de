// Takes the place of the decoder in the read-error builds, with the bits that the harness flips in the word
// read. The project's decoder is compiled alongside under the name lnh_secded_dec_core, with only the module
// name changed.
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

  logic [DATA_WIDTH+CHECK_WIDTH-1:0] flip;

  if (DATA_WIDTH == lnh_pkg::LNH_CORR_W) begin : g_corr
    assign flip = (DATA_WIDTH + CHECK_WIDTH)'(lnh_tx_replay_fv.corr_flip_i);
  end else begin : g_word
    assign flip = (DATA_WIDTH + CHECK_WIDTH)'(lnh_tx_replay_fv.word_flip_i);
  end

  lnh_secded_dec_flip #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_flip (
      .code_i  (code_i),
      .flip_i  (flip),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );

endmodule

// Decodes a code word with at most two bits flipped. In simulation this is the project's decoder. The formal
// jobs of the unit use the outcome instead, which the job tx_replay_ecc_decode proves the decoder gives, so
// the induction does not have to solve the code.
module lnh_secded_dec_flip
  import lnh_secded_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned CHECK_WIDTH = check_count(DATA_WIDTH)
) (
    input  logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_i,
    input  logic [DATA_WIDTH+CHECK_WIDTH-1:0] flip_i,
    output logic [            DATA_WIDTH-1:0] data_o,
    output logic                              single_o,
    output logic                              double_o
);

`ifdef LNH_FORMAL
  logic [DATA_WIDTH+CHECK_WIDTH-1:0] read_code;
  logic [7:0] weight;

  // a double error is passed on uncorrected, because no odd column matches its syndrome
  assign read_code = code_i ^ flip_i;
  assign weight = 8'($countones(flip_i));
  assign data_o = weight >= 8'd2 ? read_code[DATA_WIDTH-1:0] : code_i[DATA_WIDTH-1:0];
  assign single_o = weight == 8'd1;
  assign double_o = weight >= 8'd2;
`else
  lnh_secded_dec_core #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_core (
      .code_i  (code_i ^ flip_i),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );
`endif

endmodule
