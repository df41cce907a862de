module lnh_tx_framer_count_fv
  import lnh_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   link_reset_i,
    input logic                   u0_entry_i,
    input lnh_speed_e             speed_i,
    input logic                   tick_i,
    input lnh_link_state_e        link_state_i,
    input lnh_lc_info_t           ack_lc_i,
    input logic                   ack_valid_i,
    input lnh_lc_info_t           rty_lc_i,
    input logic                   rty_valid_i,
    input lnh_lc_info_t           crd_lc_i,
    input logic                   crd_valid_i,
    input lnh_lc_info_t           pm_lc_i,
    input logic                   pm_valid_i,
    input lnh_tx_hdr_t            hdr_i,
    input logic                   hdr_valid_i,
    input lnh_rd_beat_t           rd_i,
    input logic                   rd_valid_i,
    input logic                   rd_req_ready_i,
    input logic                   sym_ready_i,
    input logic            [15:0] idle_us_i,
    input logic                   rx_busy_i
);

  // both settings of UPSTREAM_FACING, every input free
  lnh_tx_sym_t [1:0] sym;

  for (genvar facing = 0; facing < 2; facing++) begin : g_framer
    lnh_tx_framer #(
        .UPSTREAM_FACING(facing == 1)
    ) u_framer (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .link_reset_i  (link_reset_i),
        .u0_entry_i    (u0_entry_i),
        .speed_i       (speed_i),
        .tick_i        (tick_i),
        .link_state_i  (link_state_i),
        .ack_lc_i      (ack_lc_i),
        .ack_valid_i   (ack_valid_i),
        .ack_ready_o   (),
        .rty_lc_i      (rty_lc_i),
        .rty_valid_i   (rty_valid_i),
        .rty_ready_o   (),
        .crd_lc_i      (crd_lc_i),
        .crd_valid_i   (crd_valid_i),
        .crd_ready_o   (),
        .pm_lc_i       (pm_lc_i),
        .pm_valid_i    (pm_valid_i),
        .pm_ready_o    (),
        .hdr_i         (hdr_i),
        .hdr_valid_i   (hdr_valid_i),
        .hdr_ready_o   (),
        .rd_i          (rd_i),
        .rd_valid_i    (rd_valid_i),
        .rd_ready_o    (),
        .rd_req_o      (),
        .rd_req_valid_o(),
        .rd_req_ready_i(rd_req_ready_i),
        .rd_abort_o    (),
        .sym_ready_i   (sym_ready_i),
        .idle_us_i     (idle_us_i),
        .rx_busy_i     (rx_busy_i),
        .sym_o         (sym[facing]),
        .hdr_start_o   (),
        .hdr_sent_o    (),
        .pm_sent_lc_o  (),
        .pm_sent_o     (),
        .hdr_o         (),
        .tx_edb_o      ()
    );
  end

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // 1 to 4 symbols in every word offered, which lnh_tx_itp_patch_miter assumes
  always_comb begin
    for (int facing = 0; facing < 2; facing++) begin
      if (sym[facing].valid) assert (sym[facing].count >= 3'd1 && sym[facing].count <= 3'd4);
    end
  end

endmodule
