// Takes the place of the decoder in the window job. Every read may report a corrected or an uncorrectable
// error, chosen by the harness, so the proof holds whatever the buffer words hold and does not carry them.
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

  logic [1:0] error;

  if (DATA_WIDTH == lnh_pkg::LNH_CORR_W) begin : g_corr
    assign error = lnh_tx_replay_window_fv.corr_error_i;
  end else begin : g_word
    assign error = lnh_tx_replay_window_fv.word_error_i;
  end

  assign data_o   = code_i[DATA_WIDTH-1:0];
  assign single_o = error == 2'd1;
  assign double_o = error == 2'd2;

endmodule
