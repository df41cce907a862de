module lnh_hubctl_lmp
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             access_i,
    input  logic                             write_i,
    input  logic         [   6:0]            word_i,
    input  logic         [  31:0]            wdata_i,
    output logic                             hit_o,
    output logic         [  31:0]            rdata_o,
    output logic                             tx_done_o,
    output logic                             rx_waiting_o,
    output lnh_lpm_cfg_t [NP-1:0]            lpm_cfg_o,
    output lnh_lmp_cfg_t                     lmp_cfg_o,
    output lnh_ctl_lmp_t                     lmp_tx_o,
    output logic                             lmp_tx_valid_o,
    input  logic                             lmp_tx_ready_i,
    input  logic         [NP-1:0][2:0][31:0] lmp_rx_i,
    input  logic         [NP-1:0]            lmp_rx_valid_i,
    output logic         [NP-1:0]            lmp_rx_ready_o
);

  localparam int unsigned RxDepth = 4;
  localparam int unsigned PortW = LNH_PORT_W;
  localparam int unsigned PayloadLsb = 9;

  // word index inside the 400h to 5FFh window
  localparam logic [6:0] WordLpmCfg = 7'h00;
  localparam logic [6:0] WordPayload = 7'h40;
  localparam logic [6:0] WordTxDw = 7'h50;
  localparam logic [6:0] WordTxCtrl = 7'h53;
  localparam logic [6:0] WordTxStatus = 7'h54;
  localparam logic [6:0] WordRxDw = 7'h58;
  localparam logic [6:0] WordRxInfo = 7'h5B;
  localparam logic [6:0] WordRxCtrl = 7'h5C;

  // LPM_CFG fields
  localparam int unsigned U1TimeoutLsb = 0;
  localparam int unsigned U2TimeoutLsb = 8;
  localparam int unsigned ForceAcceptBit = 16;
  localparam int unsigned U3ReqBit = 17;
  localparam int unsigned ResumeBit = 18;
  localparam int unsigned U1EnableBit = 19;
  localparam int unsigned U2EnableBit = 20;
  localparam int unsigned InfoValid = 31;

  logic write_hit;

  assign write_hit = access_i && write_i;

  // word decode
  logic       lpm_hit;
  logic [2:0] lpm_port;
  logic       payload_hit;
  logic [1:0] payload_set;
  logic [1:0] payload_dw;

  assign lpm_port = word_i[2:0];
  assign lpm_hit = word_i[6:3] == WordLpmCfg[6:3] && int'(lpm_port) < NP;
  assign payload_set = word_i[3:2];
  assign payload_dw = word_i[1:0];
  assign payload_hit = word_i[6:4] == WordPayload[6:4] && payload_set != 2'd3 && payload_dw != 2'd3;

  always_comb begin
    hit_o = lpm_hit || payload_hit;
    unique case (word_i)
      WordTxDw, WordTxDw + 7'd1, WordTxDw + 7'd2, WordTxCtrl, WordTxStatus: hit_o = 1'b1;
      WordRxDw, WordRxDw + 7'd1, WordRxDw + 7'd2, WordRxInfo, WordRxCtrl:   hit_o = 1'b1;
      default:                                                              ;
    endcase
  end

  // power management settings, request bits are single-cycle pulses
  lnh_lpm_cfg_t [NP-1:0] lpm_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lpm_cfg_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        lpm_cfg_q[p].u3_req     <= 1'b0;
        lpm_cfg_q[p].resume_req <= 1'b0;
        if (write_hit && lpm_hit && int'(lpm_port) == p) begin
          lpm_cfg_q[p].u1_timeout   <= wdata_i[U1TimeoutLsb+:8];
          lpm_cfg_q[p].u2_timeout   <= wdata_i[U2TimeoutLsb+:8];
          lpm_cfg_q[p].force_accept <= wdata_i[ForceAcceptBit];
          lpm_cfg_q[p].u3_req       <= wdata_i[U3ReqBit];
          lpm_cfg_q[p].resume_req   <= wdata_i[ResumeBit];
          lpm_cfg_q[p].u1_enable    <= wdata_i[U1EnableBit];
          lpm_cfg_q[p].u2_enable    <= wdata_i[U2EnableBit];
        end
      end
    end
  end

  assign lpm_cfg_o = lpm_cfg_q;

  // payloads of the lmps the hub sends, type and subtype bits stay zero
  logic [2:0][2:0][31:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= '0;
    end else if (write_hit && payload_hit) begin
      if (payload_dw == 2'd0) begin
        payload_q[payload_set][0] <= {wdata_i[31:PayloadLsb], PayloadLsb'(0)};
      end else begin
        payload_q[payload_set][payload_dw] <= wdata_i;
      end
    end
  end

  assign lmp_cfg_o.cap = payload_q[0];
  assign lmp_cfg_o.cfg = payload_q[1];
  assign lmp_cfg_o.rsp = payload_q[2];

  // controller transmit, the registers are copied at the send so they can be rewritten while busy
  logic         [2:0][31:0] tx_dw_q;
  lnh_ctl_lmp_t             tx_q;
  logic                     tx_valid_q;
  logic                     tx_send;
  logic                     tx_taken;

  assign tx_send  = write_hit && word_i == WordTxCtrl && !tx_valid_q &&
      int'(wdata_i[PortW-1:0]) < NP;
  assign tx_taken = tx_valid_q && lmp_tx_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_dw_q <= '0;
    end else if (write_hit && word_i[6:2] == WordTxDw[6:2] && word_i[1:0] != 2'd3) begin
      tx_dw_q[word_i[1:0]] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q       <= '0;
      tx_valid_q <= 1'b0;
      tx_done_o  <= 1'b0;
    end else begin
      tx_done_o <= tx_taken;
      if (tx_send) begin
        tx_q.port  <= wdata_i[PortW-1:0];
        tx_q.hdr   <= tx_dw_q;
        tx_valid_q <= 1'b1;
      end else if (tx_taken) begin
        tx_valid_q <= 1'b0;
      end
    end
  end

  assign lmp_tx_o       = tx_q;
  assign lmp_tx_valid_o = tx_valid_q;

  // receive queue, fed round robin from the ports
  typedef struct packed {
    logic [PortW-1:0] port;
    logic [2:0][31:0] hdr;
  } lnh_lmp_rx_entry_t;

  localparam int unsigned RrIdxW = (NP > 1) ? $clog2(NP) : 1;

  logic              [               NP-1:0] rx_grant;
  logic              [           RrIdxW-1:0] rx_grant_idx;
  logic                                      rx_any;
  logic                                      rx_room;
  lnh_lmp_rx_entry_t                         rx_in;
  lnh_lmp_rx_entry_t                         rx_head;
  logic                                      rx_head_valid;
  logic                                      rx_pop;
  logic              [$clog2(RxDepth+1)-1:0] rx_count;

  lnh_rr_arb #(
      .N(NP)
  ) u_rx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lmp_rx_valid_i),
      .take_i     (rx_any && rx_room),
      .grant_o    (rx_grant),
      .grant_idx_o(rx_grant_idx),
      .valid_o    (rx_any)
  );

  always_comb begin
    rx_in      = '0;
    rx_in.port = PortW'(rx_grant_idx);
    for (int p = 0; p < NP; p++) begin
      if (rx_grant[p]) begin
        rx_in.hdr = rx_in.hdr | lmp_rx_i[p];
      end
    end
  end

  assign lmp_rx_ready_o = rx_room ? rx_grant : '0;
  assign rx_pop = write_hit && word_i == WordRxCtrl && wdata_i[0] && rx_head_valid;

  lnh_fifo #(
      .T    (lnh_lmp_rx_entry_t),
      .DEPTH(RxDepth)
  ) u_rx_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rx_any),
      .in_ready_o (rx_room),
      .in_data_i  (rx_in),
      .out_valid_o(rx_head_valid),
      .out_ready_i(rx_pop),
      .out_data_o (rx_head),
      .count_o    (rx_count)
  );

  assign rx_waiting_o = rx_head_valid;

  // read data
  always_comb begin
    rdata_o = '0;
    if (lpm_hit) begin
      for (int p = 0; p < NP; p++) begin
        if (int'(lpm_port) == p) begin
          rdata_o[U1TimeoutLsb+:8] = lpm_cfg_q[p].u1_timeout;
          rdata_o[U2TimeoutLsb+:8] = lpm_cfg_q[p].u2_timeout;
          rdata_o[ForceAcceptBit]  = lpm_cfg_q[p].force_accept;
          rdata_o[U1EnableBit]     = lpm_cfg_q[p].u1_enable;
          rdata_o[U2EnableBit]     = lpm_cfg_q[p].u2_enable;
        end
      end
    end else if (payload_hit) begin
      rdata_o = payload_q[payload_set][payload_dw];
    end else begin
      unique case (word_i)
        WordTxDw:        rdata_o = tx_dw_q[0];
        WordTxDw + 7'd1: rdata_o = tx_dw_q[1];
        WordTxDw + 7'd2: rdata_o = tx_dw_q[2];
        WordTxStatus:    rdata_o[0] = tx_valid_q;
        WordRxDw:        rdata_o = rx_head_valid ? rx_head.hdr[0] : '0;
        WordRxDw + 7'd1: rdata_o = rx_head_valid ? rx_head.hdr[1] : '0;
        WordRxDw + 7'd2: rdata_o = rx_head_valid ? rx_head.hdr[2] : '0;
        WordRxInfo: begin
          if (rx_head_valid) begin
            rdata_o[PortW-1:0] = rx_head.port;
            rdata_o[InfoValid] = 1'b1;
          end
        end
        default:         rdata_o = '0;
      endcase
    end
  end

`ifndef LNH_NO_SVA
  a_tx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lmp_tx_valid_o && !lmp_tx_ready_i |=> lmp_tx_valid_o && $stable(
      lmp_tx_o
  ));
  a_rx_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_head_valid == (rx_count != '0));
  a_tx_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lmp_tx_valid_o |-> int'(lmp_tx_o.port) < NP);
  a_rx_ready_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lmp_rx_ready_o & ~lmp_rx_valid_i) == '0);
  a_rx_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lmp_rx_ready_o));
  for (genvar p = 0; p < NP; p++) begin : g_port_sva
    a_rx_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lmp_rx_valid_i[p] && !lmp_rx_ready_o[p] |=> lmp_rx_valid_i[p] && $stable(
        lmp_rx_i[p]
    ));
    a_request_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lpm_cfg_o[p].u3_req || lpm_cfg_o[p].resume_req |=> !lpm_cfg_o[p].u3_req &&
        !lpm_cfg_o[p].resume_req);
  end
  a_payload_type_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lmp_cfg_o.cap[0][PayloadLsb-1:0] == '0 && lmp_cfg_o.cfg[0][PayloadLsb-1:0] == '0 &&
      lmp_cfg_o.rsp[0][PayloadLsb-1:0] == '0);
`endif

endmodule
