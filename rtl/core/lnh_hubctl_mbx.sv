module lnh_hubctl_mbx
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            access_i,
    input  logic                            write_i,
    input  logic           [           3:0] word_i,
    input  logic           [          31:0] wdata_i,
    output logic                            hit_o,
    output logic           [          31:0] rdata_o,
    input  logic           [           7:0] periodic_tt_i,
    output logic                            tx_done_o,
    output logic                            rx_waiting_o,
    output logic                            rx_data_busy_o,
    output logic                            hs_bad_o,
    output lnh_rx_pkt_t                     ctl_pkt_o,
    output logic                            ctl_pkt_valid_o,
    input  logic                            ctl_pkt_ready_i,
    output lnh_bind_t                       bind_o,
    output logic                            bind_valid_o,
    output lnh_dpp_beat_t                   dpp_o,
    output logic                            dpp_valid_o,
    input  logic                            slot_free_i,
    input  lnh_enq_t                        enq_i,
    input  logic                            enq_valid_i,
    input  lnh_slot_stat_t [ NUM_SLOTS-1:0] slot_stat_i,
    output logic           [LNH_DESC_W-1:0] hs_req_o,
    output logic                            hs_req_valid_o,
    input  logic                            hs_req_ready_i,
    input  lnh_hs_rsp_t                     hs_rsp_i,
    input  logic                            hs_rsp_valid_i,
    output lnh_rd_req_t                     rd_req_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    input  lnh_rd_beat_t                    rd_i,
    input  logic                            rd_valid_i,
    output logic                            rd_ready_o,
    output logic                            rd_abort_o,
    output logic           [LNH_DESC_W-1:0] release_o,
    output logic                            release_valid_o
);

  localparam int unsigned CtlEndpoint = lnh_ctl_ep(CFG);
  localparam logic [LNH_SLOT_W-1:0] CtlSlot = LNH_SLOT_W'(lnh_ctl_slot(CFG));
  localparam logic [LNH_LEN_W-1:0] MaxLen = LNH_LEN_W'(LNH_MAX_DPP);
  localparam logic [LNH_LEN_W-1:0] BeatBytes = LNH_LEN_W'(LNH_LANES);
  localparam int unsigned RxDepth = 4;

  // word index inside the 300h window
  typedef enum logic [3:0] {
    MBX_TX_HDR0   = 4'd0,
    MBX_TX_HDR1   = 4'd1,
    MBX_TX_HDR2   = 4'd2,
    MBX_TX_INFO   = 4'd3,
    MBX_TX_DATA   = 4'd4,
    MBX_TX_CTRL   = 4'd5,
    MBX_TX_STATUS = 4'd6,
    MBX_RX_HDR0   = 4'd8,
    MBX_RX_HDR1   = 4'd9,
    MBX_RX_HDR2   = 4'd10,
    MBX_RX_INFO   = 4'd11,
    MBX_RX_DATA   = 4'd12,
    MBX_RX_CTRL   = 4'd13
  } lnh_mbx_word_e;

  localparam int unsigned InfoHasDpp = 16;
  localparam int unsigned InfoBad = 17;
  localparam int unsigned InfoValid = 31;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_FILL,
    TX_SEND,
    TX_BUSY
  } lnh_tx_state_e;

  typedef enum logic [2:0] {
    RX_IDLE,
    RX_HS_REQ,
    RX_HS_WAIT,
    RX_DPP_WAIT,
    RX_RD_REQ,
    RX_FIRST,
    RX_VALID
  } lnh_rx_state_e;

  logic write_hit;
  logic read_hit;

  assign write_hit = access_i && write_i;
  assign read_hit  = access_i && !write_i;

  always_comb begin
    unique case (word_i)
      MBX_TX_HDR0, MBX_TX_HDR1, MBX_TX_HDR2, MBX_TX_INFO, MBX_TX_DATA, MBX_TX_CTRL, MBX_TX_STATUS,
      MBX_RX_HDR0, MBX_RX_HDR1, MBX_RX_HDR2, MBX_RX_INFO, MBX_RX_DATA, MBX_RX_CTRL:
      hit_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // transmit registers

  logic          [          2:0][31:0] tx_hdr_q;
  logic          [LNH_LEN_W-1:0]       tx_len_q;
  logic                                tx_has_dpp_q;
  lnh_tx_state_e                       tx_state_q;
  logic          [LNH_LEN_W-1:0]       tx_bytes_q;
  logic                                tx_open_q;
  logic          [LNH_TAG_W-1:0]       tx_tag_q;

  logic                                tx_data_write;
  logic                                tx_send;
  logic                                tx_accepting;
  logic          [LNH_LEN_W-1:0]       tx_remaining;
  logic                                tx_beat_last;
  logic          [LNH_LEN_W-1:0]       tx_info_len;
  logic          [LNH_TAG_W-1:0]       tx_bind_tag;

  assign tx_accepting = tx_state_q inside {TX_IDLE, TX_FILL};
  assign tx_data_write = write_hit && word_i == MBX_TX_DATA && tx_accepting && tx_has_dpp_q &&
      tx_bytes_q < tx_len_q;
  assign tx_send = write_hit && word_i == MBX_TX_CTRL && wdata_i[0] && tx_accepting;
  assign tx_remaining = tx_len_q - tx_bytes_q;
  assign tx_beat_last = tx_remaining <= BeatBytes;
  assign tx_bind_tag = (tx_state_q == TX_IDLE) ? tx_tag_q + 1'b1 : tx_tag_q;

  // lengths above one slot would spill into the next slot
  assign tx_info_len = (wdata_i[LNH_LEN_W-1:0] > MaxLen) ? MaxLen : wdata_i[LNH_LEN_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_hdr_q     <= '0;
      tx_len_q     <= '0;
      tx_has_dpp_q <= 1'b0;
    end else if (write_hit) begin
      unique case (word_i)
        MBX_TX_HDR0: tx_hdr_q[0] <= wdata_i;
        MBX_TX_HDR1: tx_hdr_q[1] <= wdata_i;
        MBX_TX_HDR2: tx_hdr_q[2] <= wdata_i;
        MBX_TX_INFO: begin
          tx_len_q     <= tx_info_len;
          tx_has_dpp_q <= wdata_i[InfoHasDpp];
        end
        default:     ;
      endcase
    end
  end

  // transmit class
  logic       [LNH_TT_W-1:0] tx_tt;
  logic                      tx_is_dph;
  lnh_class_e                tx_class;

  assign tx_tt     = tx_hdr_q[1][LNH_TT_LSB+:LNH_TT_W];
  assign tx_is_dph = tx_hdr_q[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_DPH;
  assign tx_class  = (tx_is_dph && !periodic_tt_i[tx_tt]) ? LNH_CLS_T2 : LNH_CLS_T1;

  // transmit sequence
  lnh_hentry_t tx_entry;

  always_comb begin
    tx_entry         = '0;
    tx_entry.hdr     = tx_hdr_q;
    tx_entry.has_dpp = tx_has_dpp_q || tx_state_q == TX_FILL;
    tx_entry.len_ok  = 1'b1;
    tx_entry.len     = tx_len_q;
    tx_entry.cls     = tx_class;
    tx_entry.src     = LNH_EP_W'(CtlEndpoint);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_state_q      <= TX_IDLE;
      tx_bytes_q      <= '0;
      tx_open_q       <= 1'b0;
      tx_tag_q        <= '0;
      bind_o          <= '0;
      bind_valid_o    <= 1'b0;
      dpp_o           <= '0;
      dpp_valid_o     <= 1'b0;
      ctl_pkt_o       <= '0;
      ctl_pkt_valid_o <= 1'b0;
      tx_done_o       <= 1'b0;
    end else begin
      bind_valid_o <= 1'b0;
      dpp_valid_o  <= 1'b0;
      tx_done_o    <= 1'b0;

      // the first data word or a send from idle binds the slot
      if ((tx_data_write || tx_send) && tx_state_q == TX_IDLE) begin
        bind_valid_o   <= 1'b1;
        bind_o.slot    <= CtlSlot;
        bind_o.accept  <= 1'b1;
        bind_o.has_dpp <= tx_has_dpp_q;
        bind_o.tag     <= tx_bind_tag;
        tx_tag_q       <= tx_bind_tag;
      end

      if (tx_data_write) begin
        dpp_valid_o <= 1'b1;
        dpp_o.data  <= (8 * LNH_BEAT_BYTES)'(wdata_i);
        dpp_o.count <= tx_beat_last ? tx_remaining[3:0] : 4'(LNH_LANES);
        dpp_o.first <= tx_bytes_q == '0;
        dpp_o.last  <= tx_beat_last;
        dpp_o.bad   <= 1'b0;
        dpp_o.tag   <= tx_bind_tag;
        tx_bytes_q  <= tx_bytes_q + (tx_beat_last ? tx_remaining : BeatBytes);
        tx_open_q   <= !tx_beat_last;
        tx_state_q  <= TX_FILL;
      end

      // A send before every data word was written closes the stream with an empty beat. It is
      // marked bad so that the egress ends the DPP with DPPABORT instead of sending short data.
      if (tx_send) begin
        if (tx_state_q == TX_IDLE && tx_has_dpp_q) begin
          dpp_valid_o <= 1'b1;
          dpp_o       <= '0;
          dpp_o.first <= 1'b1;
          dpp_o.last  <= 1'b1;
          dpp_o.bad   <= tx_len_q != '0;
          dpp_o.tag   <= tx_bind_tag;
        end else if (tx_state_q == TX_FILL && tx_open_q) begin
          dpp_valid_o <= 1'b1;
          dpp_o       <= '0;
          dpp_o.last  <= 1'b1;
          dpp_o.bad   <= 1'b1;
          dpp_o.tag   <= tx_bind_tag;
        end
        ctl_pkt_valid_o <= 1'b1;
        ctl_pkt_o.entry <= tx_entry;
        ctl_pkt_o.slot  <= CtlSlot;
        tx_bytes_q      <= '0;
        tx_open_q       <= 1'b0;
        tx_state_q      <= TX_SEND;
      end

      if (tx_state_q == TX_SEND && ctl_pkt_ready_i) begin
        ctl_pkt_valid_o <= 1'b0;
        tx_state_q      <= TX_BUSY;
      end

      if (tx_state_q == TX_BUSY && slot_free_i) begin
        tx_done_o  <= 1'b1;
        tx_state_q <= TX_IDLE;
      end
    end
  end

  // receive queue

  logic [       LNH_DESC_W-1:0] rx_head;
  logic                         rx_head_valid;
  logic                         rx_pop;
  logic                         rx_queue_ready;
  // occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RxDepth+1)-1:0] rx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lnh_fifo #(
      .T    (logic [LNH_DESC_W-1:0]),
      .DEPTH(RxDepth)
  ) u_rx_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (enq_valid_i),
      .in_ready_o (rx_queue_ready),
      .in_data_i  (enq_i.desc),
      .out_valid_o(rx_head_valid),
      .out_ready_i(rx_pop),
      .out_data_o (rx_head),
      .count_o    (rx_count)
  );

  // receive sequence

  lnh_rx_state_e                         rx_state_q;
  logic           [LNH_DESC_W-1:0]       rx_desc_q;
  logic           [           2:0][31:0] rx_hdr_q;
  logic                                  rx_has_dpp_q;
  logic                                  rx_bad_q;
  logic           [ LNH_LEN_W-1:0]       rx_len_q;
  logic                                  rx_done_q;
  logic                                  rx_pop_q;
  logic           [LNH_SLOT_W-1:0]       rx_slot;
  lnh_slot_stat_t                        rx_stat;
  logic                                  rx_data_read;
  logic                                  rx_release;
  logic                                  rx_valid;

  assign rx_slot = rx_desc_q[LNH_DESC_W-1:1];
  assign rx_stat = slot_stat_i[rx_slot];

  // only the descriptor is queued, the header store holds the rest of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rx_unused = ^{enq_i, rx_stat.cut_ready, rx_stat.begun};
  assign rx_valid = rx_state_q == RX_VALID;
  assign rx_pop = rx_state_q == RX_IDLE && rx_head_valid;

  // The beat is taken into prdata in the capture cycle and popped one cycle later. The next access
  // cannot sample rd_i before the reader has moved on, because every access takes two cycles.
  assign rx_data_read = read_hit && word_i == MBX_RX_DATA && rx_valid && rx_has_dpp_q &&
      !rx_done_q && rd_valid_i;
  assign rx_release = write_hit && word_i == MBX_RX_CTRL && wdata_i[0] && rx_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q      <= RX_IDLE;
      rx_desc_q       <= '0;
      rx_hdr_q        <= '0;
      rx_has_dpp_q    <= 1'b0;
      rx_bad_q        <= 1'b0;
      rx_len_q        <= '0;
      rx_done_q       <= 1'b0;
      rx_pop_q        <= 1'b0;
      hs_req_o        <= '0;
      hs_req_valid_o  <= 1'b0;
      rd_req_o        <= '0;
      rd_req_valid_o  <= 1'b0;
      rd_abort_o      <= 1'b0;
      release_o       <= '0;
      release_valid_o <= 1'b0;
      hs_bad_o        <= 1'b0;
    end else begin
      rx_pop_q        <= rx_data_read;
      rd_abort_o      <= 1'b0;
      release_valid_o <= 1'b0;
      hs_bad_o        <= 1'b0;

      unique case (rx_state_q)
        RX_IDLE: begin
          if (rx_head_valid) begin
            rx_desc_q      <= rx_head;
            hs_req_o       <= rx_head;
            hs_req_valid_o <= 1'b1;
            rx_state_q     <= RX_HS_REQ;
          end
        end
        RX_HS_REQ: begin
          if (hs_req_ready_i) begin
            hs_req_valid_o <= 1'b0;
            rx_state_q     <= RX_HS_WAIT;
          end
        end
        RX_HS_WAIT: begin
          if (hs_rsp_valid_i) begin
            rx_hdr_q     <= hs_rsp_i.entry.hdr;
            rx_has_dpp_q <= hs_rsp_i.entry.has_dpp;
            rx_bad_q     <= 1'b0;
            rx_len_q     <= '0;
            rx_done_q    <= 1'b0;
            if (hs_rsp_i.bad) begin
              // an uncorrectable header is dropped and released
              release_o       <= rx_desc_q;
              release_valid_o <= 1'b1;
              hs_bad_o        <= 1'b1;
              rx_state_q      <= RX_IDLE;
            end else if (hs_rsp_i.entry.has_dpp) begin
              rx_state_q <= RX_DPP_WAIT;
            end else begin
              rx_state_q <= RX_VALID;
            end
          end
        end
        RX_DPP_WAIT: begin
          if (rx_stat.closed) begin
            rx_len_q       <= rx_stat.len;
            rx_bad_q       <= rx_stat.bad;
            rd_req_o.slot  <= rx_slot;
            rd_req_o.len   <= rx_stat.len;
            rd_req_valid_o <= 1'b1;
            rx_state_q     <= RX_RD_REQ;
          end
        end
        RX_RD_REQ: begin
          if (rd_req_ready_i) begin
            rd_req_valid_o <= 1'b0;
            rx_state_q     <= RX_FIRST;
          end
        end
        RX_FIRST: begin
          if (rd_valid_i) begin
            rx_state_q <= RX_VALID;
          end
        end
        RX_VALID: begin
          if (rx_data_read) begin
            rx_done_q <= rd_i.last;
            rx_bad_q  <= rx_bad_q || rd_i.bad;
          end
          if (rx_release) begin
            release_o       <= rx_desc_q;
            release_valid_o <= 1'b1;
            rd_abort_o      <= rx_has_dpp_q && !rx_done_q && !(rx_data_read && rd_i.last);
            rx_state_q      <= RX_IDLE;
          end
        end
        default: rx_state_q <= RX_IDLE;
      endcase
    end
  end

  assign rd_ready_o = rx_pop_q;
  assign rx_waiting_o = rx_valid;

  // a data read waits with pready low until the reader has the next beat
  assign rx_data_busy_o = rx_valid && rx_has_dpp_q && !rx_done_q && !rd_valid_i;

  // receive data, lanes past the beat count read as zero. The controller's reader fills bytes 0 to 3 only.
  logic [31:0] rx_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_data_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_data_unused = ^rd_i.data[LNH_BEAT_BYTES-1:LNH_LANES];

  always_comb begin
    rx_data = '0;
    if (rx_valid && rx_has_dpp_q && !rx_done_q && rd_valid_i) begin
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        if (lane < int'(rd_i.count)) begin
          rx_data[8*lane+:8] = rd_i.data[lane];
        end
      end
    end
  end

  // read data
  always_comb begin
    rdata_o = '0;
    unique case (word_i)
      MBX_TX_HDR0:   rdata_o = tx_hdr_q[0];
      MBX_TX_HDR1:   rdata_o = tx_hdr_q[1];
      MBX_TX_HDR2:   rdata_o = tx_hdr_q[2];
      MBX_TX_INFO: begin
        rdata_o[LNH_LEN_W-1:0] = tx_len_q;
        rdata_o[InfoHasDpp]    = tx_has_dpp_q;
      end
      MBX_TX_STATUS: rdata_o[0] = tx_state_q inside {TX_SEND, TX_BUSY};
      MBX_RX_HDR0:   rdata_o = rx_valid ? rx_hdr_q[0] : '0;
      MBX_RX_HDR1:   rdata_o = rx_valid ? rx_hdr_q[1] : '0;
      MBX_RX_HDR2:   rdata_o = rx_valid ? rx_hdr_q[2] : '0;
      MBX_RX_INFO: begin
        if (rx_valid) begin
          rdata_o[LNH_LEN_W-1:0] = rx_len_q;
          rdata_o[InfoHasDpp]    = rx_has_dpp_q;
          rdata_o[InfoBad]       = rx_bad_q;
          rdata_o[InfoValid]     = 1'b1;
        end
      end
      MBX_RX_DATA:   rdata_o = rx_data;
      default:       rdata_o = '0;
    endcase
  end

`ifndef LNH_NO_SVA
  a_rx_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> rx_queue_ready);
  a_pop_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_pop |-> rx_state_q == RX_IDLE);
  a_ctl_pkt_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_pkt_valid_o && !ctl_pkt_ready_i |=> ctl_pkt_valid_o && $stable(
      ctl_pkt_o
  ));
  a_hs_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hs_req_valid_o && !hs_req_ready_i |=> hs_req_valid_o && $stable(
      hs_req_o
  ));
  a_rd_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_hs_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hs_rsp_valid_i |-> rx_state_q == RX_HS_WAIT);
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ready_o |-> rd_valid_i);
  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dpp_valid_o |-> int'(dpp_o.count) <= LNH_LANES);
  a_rd_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && rx_valid |-> int'(rd_i.count) <= LNH_LANES);
  a_tx_within_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_bytes_q <= MaxLen);
  a_free_when_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free_i |-> tx_state_q == TX_BUSY);
  a_rx_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_state_q != RX_IDLE |-> int'(rx_slot) < NUM_SLOTS);
`endif

endmodule
