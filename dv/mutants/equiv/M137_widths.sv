module lnh_tx_pack_widths
  import lnh_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   narrow_advance_i,
    input  logic                   narrow_flush_i,
    input  logic [3:0][7:0]          narrow_chunk_data_i,
    input  lnh_kind_e [3:0]          narrow_chunk_kind_i,
    input  logic [2:0]               narrow_chunk_count_i,
    input  logic                   narrow_mark_hdr_i,
    input  logic                   narrow_mark_pm_i,
    input  logic [1:0]               narrow_mark_pos_i,
    input  lnh_lc_info_t           narrow_mark_lc_i,
    input  logic                   narrow_sym_ready_i,
    output lnh_tx_sym_t            narrow_sym_o,
    output logic                   narrow_out_valid_o,
    output logic                   narrow_hdr_sent_o,
    output logic                   narrow_pm_sent_o,
    output lnh_lc_info_t           narrow_pm_sent_lc_o,
    input  logic                   narrow_wide_word_advance_i,
    input  logic                   narrow_wide_word_flush_i,
    input  logic [3:0][7:0]          narrow_wide_word_chunk_data_i,
    input  lnh_kind_e [3:0]          narrow_wide_word_chunk_kind_i,
    input  logic [2:0]               narrow_wide_word_chunk_count_i,
    input  logic                   narrow_wide_word_mark_hdr_i,
    input  logic                   narrow_wide_word_mark_pm_i,
    input  logic [1:0]               narrow_wide_word_mark_pos_i,
    input  lnh_lc_info_t           narrow_wide_word_mark_lc_i,
    input  logic                   narrow_wide_word_sym_ready_i,
    output lnh_up_tx_sym_t            narrow_wide_word_sym_o,
    output logic                   narrow_wide_word_out_valid_o,
    output logic                   narrow_wide_word_hdr_sent_o,
    output logic                   narrow_wide_word_pm_sent_o,
    output lnh_lc_info_t           narrow_wide_word_pm_sent_lc_o,
    input  logic                   wide_advance_i,
    input  logic                   wide_flush_i,
    input  logic [7:0][7:0]          wide_chunk_data_i,
    input  lnh_kind_e [7:0]          wide_chunk_kind_i,
    input  logic [3:0]               wide_chunk_count_i,
    input  logic                   wide_mark_hdr_i,
    input  logic                   wide_mark_pm_i,
    input  logic [2:0]               wide_mark_pos_i,
    input  lnh_lc_info_t           wide_mark_lc_i,
    input  logic                   wide_sym_ready_i,
    output lnh_up_tx_sym_t            wide_sym_o,
    output logic                   wide_out_valid_o,
    output logic                   wide_hdr_sent_o,
    output logic                   wide_pm_sent_o,
    output lnh_lc_info_t           wide_pm_sent_lc_o
);

  // the packer as the framer builds it at four lanes on both words and at eight lanes
  lnh_tx_pack #(
      .LANES (4),
      .COUNTW(3),
      .LANEW (2),
      .sym_t (lnh_tx_sym_t)
  ) u_narrow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (narrow_advance_i),
      .flush_i      (narrow_flush_i),
      .chunk_data_i (narrow_chunk_data_i),
      .chunk_kind_i (narrow_chunk_kind_i),
      .chunk_count_i(narrow_chunk_count_i),
      .mark_hdr_i   (narrow_mark_hdr_i),
      .mark_pm_i    (narrow_mark_pm_i),
      .mark_pos_i   (narrow_mark_pos_i),
      .mark_lc_i    (narrow_mark_lc_i),
      .sym_ready_i  (narrow_sym_ready_i),
      .sym_o        (narrow_sym_o),
      .out_valid_o  (narrow_out_valid_o),
      .hdr_sent_o   (narrow_hdr_sent_o),
      .pm_sent_o    (narrow_pm_sent_o),
      .pm_sent_lc_o (narrow_pm_sent_lc_o)
  );

  lnh_tx_pack #(
      .LANES (4),
      .COUNTW(3),
      .LANEW (2),
      .sym_t (lnh_up_tx_sym_t)
  ) u_narrow_wide_word (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (narrow_wide_word_advance_i),
      .flush_i      (narrow_wide_word_flush_i),
      .chunk_data_i (narrow_wide_word_chunk_data_i),
      .chunk_kind_i (narrow_wide_word_chunk_kind_i),
      .chunk_count_i(narrow_wide_word_chunk_count_i),
      .mark_hdr_i   (narrow_wide_word_mark_hdr_i),
      .mark_pm_i    (narrow_wide_word_mark_pm_i),
      .mark_pos_i   (narrow_wide_word_mark_pos_i),
      .mark_lc_i    (narrow_wide_word_mark_lc_i),
      .sym_ready_i  (narrow_wide_word_sym_ready_i),
      .sym_o        (narrow_wide_word_sym_o),
      .out_valid_o  (narrow_wide_word_out_valid_o),
      .hdr_sent_o   (narrow_wide_word_hdr_sent_o),
      .pm_sent_o    (narrow_wide_word_pm_sent_o),
      .pm_sent_lc_o (narrow_wide_word_pm_sent_lc_o)
  );

  lnh_tx_pack #(
      .LANES (8),
      .COUNTW(4),
      .LANEW (3),
      .sym_t (lnh_up_tx_sym_t)
  ) u_wide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (wide_advance_i),
      .flush_i      (wide_flush_i),
      .chunk_data_i (wide_chunk_data_i),
      .chunk_kind_i (wide_chunk_kind_i),
      .chunk_count_i(wide_chunk_count_i),
      .mark_hdr_i   (wide_mark_hdr_i),
      .mark_pm_i    (wide_mark_pm_i),
      .mark_pos_i   (wide_mark_pos_i),
      .mark_lc_i    (wide_mark_lc_i),
      .sym_ready_i  (wide_sym_ready_i),
      .sym_o        (wide_sym_o),
      .out_valid_o  (wide_out_valid_o),
      .hdr_sent_o   (wide_hdr_sent_o),
      .pm_sent_o    (wide_pm_sent_o),
      .pm_sent_lc_o (wide_pm_sent_lc_o)
  );

endmodule
