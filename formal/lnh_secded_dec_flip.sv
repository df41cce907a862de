// Takes the place of the decoder in the read-error jobs and flips the bits the harness chooses before the
// project's decoder, renamed lnh_secded_dec_core by the build, sees the word.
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

  lnh_secded_dec_core #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_core (
      .code_i  (code_i ^ flip),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );

endmodule
