module lnh_hub_large
  import lnh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  lnh_up_rx_sym_t      up_rx_sym_i,
    output lnh_up_tx_sym_t      up_tx_sym_o,
    input  logic                up_tx_ready_i,
    input  lnh_up_link_status_t up_link_i,
    output lnh_link_req_e       up_link_req_o,

    input  lnh_rx_sym_t      [LNH_CFG_LARGE.num_ds:1] ds_rx_sym_i,
    output lnh_tx_sym_t      [LNH_CFG_LARGE.num_ds:1] ds_tx_sym_o,
    input  logic             [LNH_CFG_LARGE.num_ds:1] ds_tx_ready_i,
    input  lnh_link_status_t [LNH_CFG_LARGE.num_ds:1] ds_link_i,
    output lnh_link_req_e    [LNH_CFG_LARGE.num_ds:1] ds_link_req_o,

    input  lnh_apb_req_t apb_req_i,
    output lnh_apb_rsp_t apb_rsp_o,
    output logic         irq_o
);

  lnh_hub #(
      .CFG(LNH_CFG_LARGE)
  ) u_hub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .up_rx_sym_i  (up_rx_sym_i),
      .up_tx_sym_o  (up_tx_sym_o),
      .up_tx_ready_i(up_tx_ready_i),
      .up_link_i    (up_link_i),
      .up_link_req_o(up_link_req_o),
      .ds_rx_sym_i  (ds_rx_sym_i),
      .ds_tx_sym_o  (ds_tx_sym_o),
      .ds_tx_ready_i(ds_tx_ready_i),
      .ds_link_i    (ds_link_i),
      .ds_link_req_o(ds_link_req_o),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_o        (irq_o)
  );

endmodule
