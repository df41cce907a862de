module lnh_rx_deframer_lanes
  import lnh_pkg::*;
#(
    parameter bit UPPER_ONES = 1'b0
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          link_reset_i,
    input  logic          u0_entry_i,
    input  lnh_speed_e    speed_i,
    input  logic          tick_i,
    input  logic          bind_valid_i,
    input  logic [LNH_TAG_W-1:0] bind_tag_i,
    input  logic          bind_accept_i,
    input  logic          ignore_set_i,
    input  lnh_rx_sym_t   sym_i,
    output lnh_rx_hdr_t   hdr_o,
    output logic          hdr_valid_o,
    output lnh_lc_info_t  lc_o,
    output logic          lc_valid_o,
    output lnh_dpp_beat_t dpp_o,
    output logic          dpp_valid_o,
    output logic          lcmd_drop_o,
    output logic          dpp_bad_o,
    output logic          hdr_busy_o
);

  // a downstream port's word as lnh_hub places it on port 0's word, lanes 4 to 7 all zeros or all ones
  lnh_up_rx_sym_t port_sym;

  always_comb begin
    port_sym = UPPER_ONES ? '1 : '0;
    port_sym.valid = sym_i.valid;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      port_sym.word.data[lane] = sym_i.word.data[lane];
      port_sym.word.kind[lane] = sym_i.word.kind[lane];
    end
  end

  lnh_rx_deframer #(
      .LANES(LNH_LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) u_deframer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (port_sym),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (hdr_o),
      .hdr_valid_o (hdr_valid_o),
      .lc_o        (lc_o),
      .lc_valid_o  (lc_valid_o),
      .dpp_o       (dpp_o),
      .dpp_valid_o (dpp_valid_o),
      .lcmd_drop_o (lcmd_drop_o),
      .dpp_bad_o   (dpp_bad_o),
      .hdr_busy_o  (hdr_busy_o)
  );

endmodule
