module lnh_tx_framer_crc_check
  import lnh_pkg::*;
#(
    parameter bit          FACING = 1'b0,
    parameter int unsigned LANES  = LNH_LANES,
    parameter type         sym_t  = lnh_tx_sym_t
) (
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

  logic         ack_ready;
  logic         rty_ready;
  logic         crd_ready;
  logic         pm_ready;
  logic         hdr_ready;
  logic         rd_ready;
  lnh_rd_req_t  rd_req;
  logic         rd_req_valid;
  logic         rd_abort;
  sym_t         sym;
  logic         hdr_start;
  logic         hdr_sent;
  lnh_lc_info_t pm_sent_lc;
  logic         pm_sent;
  lnh_tx_hdr_t  hdr;
  logic         tx_edb;

  lnh_tx_framer #(
      .UPSTREAM_FACING(FACING),
      .LANES          (LANES),
      .sym_t          (sym_t)
  ) u_framer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_reset_i  (link_reset_i),
      .u0_entry_i    (u0_entry_i),
      .tick_i        (tick_i),
      .link_state_i  (link_state_i),
      .ack_lc_i      (ack_lc_i),
      .ack_valid_i   (ack_valid_i),
      .ack_ready_o   (ack_ready),
      .rty_lc_i      (rty_lc_i),
      .rty_valid_i   (rty_valid_i),
      .rty_ready_o   (rty_ready),
      .crd_lc_i      (crd_lc_i),
      .crd_valid_i   (crd_valid_i),
      .crd_ready_o   (crd_ready),
      .pm_lc_i       (pm_lc_i),
      .pm_valid_i    (pm_valid_i),
      .pm_ready_o    (pm_ready),
      .hdr_i         (hdr_i),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_ready_o   (hdr_ready),
      .rd_i          (rd_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready),
      .rd_req_o      (rd_req),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_abort_o    (rd_abort),
      .sym_ready_i   (sym_ready_i),
      .idle_us_i     (idle_us_i),
      .rx_busy_i     (rx_busy_i),
      .sym_o         (sym),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .hdr_o         (hdr),
      .tx_edb_o      (tx_edb)
  );

  // the item register feeds the CRC-32 step of u_tail directly
  always_comb begin
    assert (u_framer.item_q.crc_count <= 4'd4);
    assert (!u_framer.item_q.crc_shift || u_framer.item_q.crc_count == 4'd0);
  end

  // a four-lane item carries one unit, so no beat is split and nothing is carried
  always_comb begin
    assert (!u_framer.half_q);
    assert (u_framer.carry_count_q == 4'd0);
  end

endmodule

module lnh_tx_framer_crc_fv
  import lnh_pkg::*;
#(
    parameter bit UP_WORD = 1'b0
) (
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

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // every input free, at four lanes, for both values of UPSTREAM_FACING
  for (genvar facing = 0; facing < 2; facing++) begin : g_facing
    if (UP_WORD) begin : g_up_word
      lnh_tx_framer_crc_check #(
          .FACING(facing == 1),
          .LANES (LNH_LANES),
          .sym_t (lnh_up_tx_sym_t)
      ) u_check (
          .*
      );
    end else begin : g_word
      lnh_tx_framer_crc_check #(
          .FACING(facing == 1),
          .LANES (LNH_LANES),
          .sym_t (lnh_tx_sym_t)
      ) u_check (
          .*
      );
    end
  end

endmodule
