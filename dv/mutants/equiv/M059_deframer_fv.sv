module lnh_rx_deframer_count_fv
  import lnh_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           link_reset_i,
    input logic           u0_entry_i,
    input lnh_speed_e     speed_i,
    input logic           tick_i,
    input logic           bind_valid_i,
    input logic [LNH_TAG_W-1:0] bind_tag_i,
    input logic           bind_accept_i,
    input logic           ignore_set_i,
    input lnh_rx_sym_t    sym_i,
    input lnh_up_rx_sym_t up_sym_i
);

  // every input free, at four lanes on both words and at eight lanes
  lnh_rx_deframer dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  lnh_rx_deframer #(
      .LANES(LNH_LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) dut_wide_word (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (up_sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  lnh_rx_deframer #(
      .LANES(LNH_UP_LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) dut_wide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (up_sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // at most LANES bytes in every event, which lnh_rx_dpp_strip_miter assumes
  always_comb begin
    if (dut.u_strip.ev_valid_i) assert (dut.u_strip.ev_count_i <= 4'(LNH_LANES));
    if (dut_wide_word.u_strip.ev_valid_i) assert (dut_wide_word.u_strip.ev_count_i <= 4'(LNH_LANES));
    if (dut_wide.u_strip.ev_valid_i) assert (dut_wide.u_strip.ev_count_i <= 4'(LNH_UP_LANES));
  end

endmodule
