module lnh_secded_dec_fv
  import lnh_secded_pkg::*;
#(
    parameter  int unsigned WORD_W    = 148,
    parameter  int unsigned CORR_W    = lnh_pkg::LNH_CORR_W,
    localparam int unsigned WordCodeW = WORD_W + check_count(WORD_W),
    localparam int unsigned CorrCodeW = CORR_W + check_count(CORR_W)
) (
    input logic [   WORD_W-1:0] word_data_i,
    input logic [WordCodeW-1:0] word_flip_i,
    input logic [   CORR_W-1:0] corr_data_i,
    input logic [CorrCodeW-1:0] corr_flip_i
);

  logic [WordCodeW-1:0] word_code;
  logic [   WORD_W-1:0] word_data;
  logic [          1:0] word_flags;
  logic [   WORD_W-1:0] flip_data;
  logic [   WORD_W-1:0] flip_outcome;
  logic [          1:0] flip_flags;
  logic [          1:0] flip_outcome_flags;
  logic [CorrCodeW-1:0] corr_code;
  logic [   CORR_W-1:0] corr_data;
  logic [   CORR_W-1:0] corr_outcome;
  logic [          1:0] corr_flags;
  logic [          1:0] corr_outcome_flags;

  // A SAT solver cannot cancel the 148-bit parity trees of a free word against the flips, so the word is
  // checked in two parts that the decoder's linear syndrome joins: every code word decodes clean, and every
  // flip of the zero code word decodes as the stand-in says.
  lnh_secded_enc #(
      .DATA_WIDTH(WORD_W)
  ) u_word_enc (
      .data_i(word_data_i),
      .code_o(word_code)
  );
  lnh_secded_dec_core #(
      .DATA_WIDTH(WORD_W)
  ) u_word_dec (
      .code_i  (word_code),
      .data_o  (word_data),
      .single_o(word_flags[0]),
      .double_o(word_flags[1])
  );
  lnh_secded_dec_core #(
      .DATA_WIDTH(WORD_W)
  ) u_flip_dec (
      .code_i  (word_flip_i),
      .data_o  (flip_data),
      .single_o(flip_flags[0]),
      .double_o(flip_flags[1])
  );
  lnh_secded_dec_flip #(
      .DATA_WIDTH(WORD_W)
  ) u_flip_outcome (
      .code_i  ('0),
      .flip_i  (word_flip_i),
      .data_o  (flip_outcome),
      .single_o(flip_outcome_flags[0]),
      .double_o(flip_outcome_flags[1])
  );

  // the Correction is small enough to check whole
  lnh_secded_enc #(
      .DATA_WIDTH(CORR_W)
  ) u_corr_enc (
      .data_i(corr_data_i),
      .code_o(corr_code)
  );
  lnh_secded_dec_core #(
      .DATA_WIDTH(CORR_W)
  ) u_corr_dec (
      .code_i  (corr_code ^ corr_flip_i),
      .data_o  (corr_data),
      .single_o(corr_flags[0]),
      .double_o(corr_flags[1])
  );
  lnh_secded_dec_flip #(
      .DATA_WIDTH(CORR_W)
  ) u_corr_outcome (
      .code_i  (corr_code),
      .flip_i  (corr_flip_i),
      .data_o  (corr_outcome),
      .single_o(corr_outcome_flags[0]),
      .double_o(corr_outcome_flags[1])
  );

  always_comb begin
    assume ($countones(word_flip_i) <= 2 && $countones(corr_flip_i) <= 2);
    p_word_clean : assert (word_data == word_data_i && word_flags == 2'b00);
    p_word_flip : assert (flip_data == flip_outcome && flip_flags == flip_outcome_flags);
    p_corr_outcome : assert (corr_data == corr_outcome && corr_flags == corr_outcome_flags);
  end

endmodule
