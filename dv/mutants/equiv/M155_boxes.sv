(* blackbox *)
module lnh_buf_reader
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned BANKS = 2,
    parameter int unsigned LINES = 3,
    parameter int unsigned BEAT_BYTES = LNH_LANES
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     down_i,
    input  lnh_rd_req_t                                              rd_req_i,
    input  logic                                                     rd_req_valid_i,
    output logic                                                     rd_req_ready_o,
    output lnh_rd_beat_t                                             rd_o,
    output logic                                                     rd_valid_o,
    input  logic                                                     rd_ready_i,
    input  logic                                                     rd_abort_i,
    input  logic                                                     hint_valid_i,
    input  logic           [     LNH_SLOT_W-1:0]                     hint_slot_i,
    input  lnh_slot_stat_t [      NUM_SLOTS-1:0]                     stat_i,
    input  logic           [      NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_i,
    input  logic           [      NUM_SLOTS-1:0][ $clog2(BANKS)-1:0] first_bank_i,
    input  logic           [      NUM_SLOTS-1:0]                     live_i,
    input  lnh_buf_win_t                                             win_i,
    output logic                                                     req_valid_o,
    output logic           [  $clog2(BANKS)-1:0]                     req_bank_o,
    output logic           [LNH_POOL_ADDR_W-1:0]                     req_addr_o,
    output logic                                                     req_ahead_o,
    input  logic                                                     grant_i,
    input  logic           [          BANKS-1:0]                     ret_valid_i,
    input  lnh_buf_ret_t   [          BANKS-1:0]                     ret_i,
    output logic                                                     busy_o,
    output logic                                                     start_o,
    output logic           [     LNH_SLOT_W-1:0]                     start_slot_o,
    output logic           [     LNH_SLOT_W-1:0]                     slot_o,
    output logic                                                     uncorr_slot_o,
    output logic                                                     ecc_corr_o,
    output logic                                                     ecc_uncorr_o
);
endmodule

(* blackbox *)
module lnh_buf_bank
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_EP = 6,
    parameter int unsigned BANKS  = 2,
    parameter int unsigned BANK   = 0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [2*NUM_EP-1:0]                      req_i,
    input  logic         [  NUM_EP-1:0]                      ahead_i,
    input  logic         [2*NUM_EP-1:0][LNH_POOL_ADDR_W-1:0] addr_i,
    input  lnh_line_t    [  NUM_EP-1:0]                      wdata_i,
    output logic         [2*NUM_EP-1:0]                      grant_o,
    output logic         [  NUM_EP-1:0]                      late_o,
    output logic                                             ret_valid_o,
    output lnh_buf_ret_t                                     ret_o
);
endmodule

(* blackbox *)
module lnh_buf_hstore
  import lnh_pkg::*;
#(
    parameter int unsigned NUM_EP = 6,
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [LNH_SLOT_W-1:0]                 hs_wr_slot_i,
    input  lnh_hentry_t                                  hs_wr_entry_i,
    input  logic                                         hs_wr_valid_i,
    input  logic        [    NUM_EP-1:0][LNH_DESC_W-1:0] hs_req_i,
    input  logic        [    NUM_EP-1:0]                 hs_req_valid_i,
    output logic        [    NUM_EP-1:0]                 hs_req_ready_o,
    output lnh_hs_rsp_t [    NUM_EP-1:0]                 hs_rsp_o,
    output logic        [    NUM_EP-1:0]                 hs_rsp_valid_o,
    output logic        [    NUM_EP-1:0]                 ecc_corr_o,
    output logic        [    NUM_EP-1:0]                 ecc_uncorr_o
);
endmodule
