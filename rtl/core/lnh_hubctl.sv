module lnh_hubctl
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  lnh_apb_req_t                                 apb_req_i,
    output lnh_apb_rsp_t                                 apb_rsp_o,
    output logic                                         irq_o,
    output lnh_core_cfg_t                                cfg_o,
    output logic                                         tick_o,
    input  lnh_link_status_t [        NP-1:0]            link_i,
    input  lnh_lanes_e                                   up_lanes_i,
    output logic             [        NP-1:0]            retrain_o,
    input  lnh_port_evt_t    [        NP-1:0]            port_evt_i,
    input  logic             [        NP-1:0][1:0]       ecc_second_i,
    input  logic             [        NP-1:0]            hs_drop_i,
    input  logic                                         misroute_i,
    input  logic                                         itp_drop_i,
    output lnh_lpm_cfg_t     [        NP-1:0]            lpm_cfg_o,
    output lnh_lmp_cfg_t                                 lmp_cfg_o,
    output lnh_ctl_lmp_t                                 lmp_tx_o,
    output logic                                         lmp_tx_valid_o,
    input  logic                                         lmp_tx_ready_i,
    input  logic             [        NP-1:0][2:0][31:0] lmp_rx_i,
    input  logic             [        NP-1:0]            lmp_rx_valid_i,
    output logic             [        NP-1:0]            lmp_rx_ready_o,
    input  lnh_lmp_state_e   [        NP-1:0]            lmp_state_i,
    output lnh_rx_pkt_t                                  ctl_pkt_o,
    output logic                                         ctl_pkt_valid_o,
    input  logic                                         ctl_pkt_ready_i,
    output lnh_bind_t                                    bind_o,
    output logic                                         bind_valid_o,
    output lnh_dpp_beat_t                                dpp_o,
    output logic                                         dpp_valid_o,
    input  logic                                         slot_free_i,
    input  lnh_slot_stat_t   [ NUM_SLOTS-1:0]            slot_stat_i,
    input  lnh_enq_t                                     enq_i,
    input  logic                                         enq_valid_i,
    output logic             [LNH_DESC_W-1:0]            hs_req_o,
    output logic                                         hs_req_valid_o,
    input  logic                                         hs_req_ready_i,
    input  lnh_hs_rsp_t                                  hs_rsp_i,
    input  logic                                         hs_rsp_valid_i,
    output lnh_rd_req_t                                  rd_req_o,
    output logic                                         rd_req_valid_o,
    input  logic                                         rd_req_ready_i,
    input  lnh_rd_beat_t                                 rd_i,
    input  logic                                         rd_valid_i,
    output logic                                         rd_ready_o,
    output logic                                         rd_abort_o,
    output logic             [LNH_DESC_W-1:0]            release_o,
    output logic                                         release_valid_o,
    input  logic                                         ecc_uncorr_i
);

  localparam int unsigned AddrW = LNH_APB_ADDR_W;
  localparam int unsigned CntW = 16;
  localparam int unsigned PortCnts = 16;
  localparam int unsigned CntEccCorr = 9;
  localparam int unsigned CntEccUncorr = 10;
  localparam int unsigned GlobalCnts = 3;
  localparam int unsigned IrqW = 7;

  // register offsets
  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegBuild = 12'h004;
  localparam logic [AddrW-1:0] RegHubCfg = 12'h010;
  localparam logic [AddrW-1:0] RegUsCycles = 12'h014;
  localparam logic [AddrW-1:0] RegTtPeriodic = 12'h018;
  localparam logic [AddrW-1:0] RegType2Wait = 12'h01C;
  localparam logic [AddrW-1:0] RegCutLines = 12'h020;
  localparam logic [AddrW-1:0] RegIdleUs = 12'h024;
  localparam logic [AddrW-1:0] RegItpUnit = 12'h028;
  localparam logic [AddrW-1:0] RegPortRetrain = 12'h040;
  localparam logic [AddrW-1:0] RegPortState = 12'h044;
  localparam logic [AddrW-1:0] RegPortChange = 12'h048;
  localparam logic [AddrW-1:0] RegLmpState = 12'h04C;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h050;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h054;
  localparam logic [AddrW-1:0] RegUpLink = 12'h058;
  localparam logic [AddrW-1:0] RegMisroute = 12'h060;
  localparam logic [AddrW-1:0] RegItpDrop = 12'h064;
  localparam logic [AddrW-1:0] RegHsDrop = 12'h06C;
  localparam logic [AddrW-1:0] RegPortCntBase = 12'h100;
  localparam logic [AddrW-1:0] RegPortCntEnd = 12'h300;
  localparam logic [AddrW-1:0] RegMbxBase = 12'h300;
  localparam logic [AddrW-1:0] RegLmpBase = 12'h400;

  localparam logic [31:0] IdValue = 32'h4C4E_4801;

  // reset values and limits
  localparam logic [9:0] UsCyclesReset = 10'd450;
  localparam logic [9:0] UsCyclesMin = 10'd2;
  localparam logic [7:0] Type2WaitReset = 8'd4;
  localparam logic [2:0] CutLinesReset = 3'd0;
  localparam logic [15:0] IdleUsReset = 16'd10;
  localparam logic [LNH_ITP_UNIT_W-1:0] ItpUnitReset = LNH_ITP_UNIT_W'(1) << LNH_ITP_FRAC_W;

  // field positions
  localparam int unsigned HubDepthLsb = 0;
  localparam int unsigned DepthValidBit = 3;
  localparam int unsigned HubAddrLsb = 8;
  localparam int unsigned IrqEccUncorr = 0;
  localparam int unsigned IrqRecovery = 1;
  localparam int unsigned IrqMbxRx = 2;
  localparam logic [3:0] MbxRxDataWord = 4'd12;
  localparam int unsigned IrqMbxTxDone = 3;
  localparam int unsigned IrqLmpRx = 4;
  localparam int unsigned IrqLinkChange = 5;
  localparam int unsigned IrqLmpTxDone = 6;

  // apb access, one setup cycle and one access cycle
  logic             capture;
  logic             reading;
  logic             writing;
  logic [AddrW-1:0] addr;
  logic [     31:0] wdata;
  logic             pready_q;
  logic [     31:0] prdata_q;
  logic             pslverr_q;

  // An access already waiting when reset ends is taken as if its setup cycle were now, so it
  // completes one cycle later with pready.
  logic             mbx_data_wait;

  assign capture = apb_req_i.psel && !pready_q && !mbx_data_wait;
  assign reading = capture && !apb_req_i.pwrite;
  assign writing = capture && apb_req_i.pwrite;
  assign addr    = apb_req_i.paddr;
  assign wdata   = apb_req_i.pwdata;

  // full-word accesses only, so the byte strobes and protection bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] apb_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign apb_unused = {apb_req_i.pstrb, apb_req_i.pprot};

  // configuration registers
  lnh_core_cfg_t            cfg_q;
  logic          [     9:0] us_cycles_q;
  logic          [  NP-1:0] retrain_q;
  logic          [IrqW-1:0] irq_status_q;
  logic          [IrqW-1:0] irq_enable_q;

  logic          [     9:0] us_cycles_write;
  logic          [     7:0] type2_wait_write;
  logic          [  NP-1:0] link_down;

  assign us_cycles_write  = (wdata[9:0] < UsCyclesMin) ? UsCyclesMin : wdata[9:0];
  assign type2_wait_write = (wdata[7:0] == '0) ? 8'd1 : wdata[7:0];

  for (genvar p = 0; p < NP; p++) begin : g_down
    assign link_down[p] = link_i[p].state == LNH_LS_DOWN;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q            <= '0;
      cfg_q.type2_wait <= Type2WaitReset;
      cfg_q.cut_lines  <= CutLinesReset;
      cfg_q.idle_us    <= IdleUsReset;
      cfg_q.itp_unit   <= ItpUnitReset;
      us_cycles_q      <= UsCyclesReset;
      irq_enable_q     <= '0;
    end else if (writing) begin
      unique case (addr)
        RegHubCfg: begin
          cfg_q.hub_depth   <= wdata[HubDepthLsb+:3];
          cfg_q.depth_valid <= wdata[DepthValidBit];
          cfg_q.hub_addr    <= wdata[HubAddrLsb+:7];
        end
        RegUsCycles:   us_cycles_q <= us_cycles_write;
        RegTtPeriodic: cfg_q.periodic_tt <= wdata[7:0];
        RegType2Wait:  cfg_q.type2_wait <= type2_wait_write;
        RegCutLines:   cfg_q.cut_lines <= wdata[2:0];
        RegIdleUs:     cfg_q.idle_us <= wdata[15:0];
        RegItpUnit:    cfg_q.itp_unit <= wdata[LNH_ITP_UNIT_W-1:0];
        RegIrqEnable:  irq_enable_q <= wdata[IrqW-1:0];
        default:       ;
      endcase
    end
  end

  // retrain requests, a bit cannot stay set while its link is down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_q <= '0;
    end else if (writing && addr == RegPortRetrain) begin
      retrain_q <= wdata[NP-1:0] & ~link_down;
    end else begin
      retrain_q <= retrain_q & ~link_down;
    end
  end

  assign cfg_o     = cfg_q;
  assign retrain_o = retrain_q;

  // link and configuration state as the registers show them, port 0 as its ltssm reports it even in the
  // unsupported Gen 1x2 mode
  lnh_link_status_t [NP-1:0] link_q;
  lnh_lanes_e                up_lanes_q;
  lnh_lmp_state_e   [NP-1:0] lmp_state_q;
  logic                      link_seen_q;
  logic             [NP-1:0] link_change;
  logic             [NP-1:0] port_change_q;
  logic             [NP-1:0] port_change_clear;

  // the state held in the first cycle after reset is not a change
  for (genvar p = 0; p < NP; p++) begin : g_change
    assign link_change[p] = link_seen_q && link_i[p].state != link_q[p].state;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q      <= '0;
      up_lanes_q  <= LNH_X1;
      lmp_state_q <= '0;
      link_seen_q <= 1'b0;
    end else begin
      link_q      <= link_i;
      up_lanes_q  <= up_lanes_i;
      lmp_state_q <= lmp_state_i;
      link_seen_q <= 1'b1;
    end
  end

  assign port_change_clear = (writing && addr == RegPortChange) ? wdata[NP-1:0] : '0;

  // a change wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_change_q <= '0;
    end else begin
      port_change_q <= (port_change_q & ~port_change_clear) | link_change;
    end
  end

  // microsecond tick
  logic [9:0] us_count_q;
  logic       tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_count_q <= UsCyclesReset - 1'b1;
      tick_q     <= 1'b0;
    end else if (us_count_q == '0) begin
      us_count_q <= us_cycles_q - 1'b1;
      tick_q     <= 1'b1;
    end else begin
      us_count_q <= us_count_q - 1'b1;
      tick_q     <= 1'b0;
    end
  end

  assign tick_o = tick_q;

  // mailbox
  logic        mbx_window;
  logic        mbx_hit;
  logic [31:0] mbx_rdata;
  logic        mbx_tx_done;
  logic        mbx_rx_waiting;
  logic        mbx_hs_bad;

  logic        mbx_rx_data_busy;

  assign mbx_window = addr[AddrW-1:6] == RegMbxBase[AddrW-1:6] && addr[1:0] == 2'b00;
  assign mbx_data_wait = mbx_window && !apb_req_i.pwrite && addr[5:2] == MbxRxDataWord &&
      mbx_rx_data_busy;

  lnh_hubctl_mbx #(
      .CFG(CFG)
  ) u_mbx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .access_i       (capture && mbx_window),
      .write_i        (apb_req_i.pwrite),
      .word_i         (addr[5:2]),
      .wdata_i        (wdata),
      .hit_o          (mbx_hit),
      .rdata_o        (mbx_rdata),
      .periodic_tt_i  (cfg_q.periodic_tt),
      .tx_done_o      (mbx_tx_done),
      .rx_waiting_o   (mbx_rx_waiting),
      .rx_data_busy_o (mbx_rx_data_busy),
      .hs_bad_o       (mbx_hs_bad),
      .ctl_pkt_o      (ctl_pkt_o),
      .ctl_pkt_valid_o(ctl_pkt_valid_o),
      .ctl_pkt_ready_i(ctl_pkt_ready_i),
      .bind_o         (bind_o),
      .bind_valid_o   (bind_valid_o),
      .dpp_o          (dpp_o),
      .dpp_valid_o    (dpp_valid_o),
      .slot_free_i    (slot_free_i),
      .enq_i          (enq_i),
      .enq_valid_i    (enq_valid_i),
      .slot_stat_i    (slot_stat_i),
      .hs_req_o       (hs_req_o),
      .hs_req_valid_o (hs_req_valid_o),
      .hs_req_ready_i (hs_req_ready_i),
      .hs_rsp_i       (hs_rsp_i),
      .hs_rsp_valid_i (hs_rsp_valid_i),
      .rd_req_o       (rd_req_o),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_i           (rd_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (rd_ready_o),
      .rd_abort_o     (rd_abort_o),
      .release_o      (release_o),
      .release_valid_o(release_valid_o)
  );

  // link management and power registers, 400h to 5FFh
  logic        lmp_window;
  logic        lmp_hit;
  logic [31:0] lmp_rdata;
  logic        lmp_tx_done;
  logic        lmp_rx_waiting;

  assign lmp_window = addr[AddrW-1:9] == RegLmpBase[AddrW-1:9] && addr[1:0] == 2'b00;

  lnh_hubctl_lmp #(
      .CFG(CFG)
  ) u_lmp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .access_i      (capture && lmp_window),
      .write_i       (apb_req_i.pwrite),
      .word_i        (addr[8:2]),
      .wdata_i       (wdata),
      .hit_o         (lmp_hit),
      .rdata_o       (lmp_rdata),
      .tx_done_o     (lmp_tx_done),
      .rx_waiting_o  (lmp_rx_waiting),
      .lpm_cfg_o     (lpm_cfg_o),
      .lmp_cfg_o     (lmp_cfg_o),
      .lmp_tx_o      (lmp_tx_o),
      .lmp_tx_valid_o(lmp_tx_valid_o),
      .lmp_tx_ready_i(lmp_tx_ready_i),
      .lmp_rx_i      (lmp_rx_i),
      .lmp_rx_valid_i(lmp_rx_valid_i),
      .lmp_rx_ready_o(lmp_rx_ready_o)
  );

  // interrupts
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            any_recovery;
  logic            any_ecc_uncorr;
  logic            irq_q;

  always_comb begin
    any_recovery   = 1'b0;
    any_ecc_uncorr = ecc_uncorr_i || mbx_hs_bad || hs_drop_i != '0;
    for (int p = 0; p < NP; p++) begin
      any_recovery   = any_recovery || port_evt_i[p].recovery;
      any_ecc_uncorr = any_ecc_uncorr || port_evt_i[p].ecc_uncorr;
    end
  end

  always_comb begin
    irq_set                = '0;
    irq_set[IrqEccUncorr]  = any_ecc_uncorr;
    irq_set[IrqRecovery]   = any_recovery;
    irq_set[IrqMbxRx]      = mbx_rx_waiting;
    irq_set[IrqMbxTxDone]  = mbx_tx_done;
    irq_set[IrqLmpRx]      = lmp_rx_waiting;
    irq_set[IrqLinkChange] = port_change_q != '0;
    irq_set[IrqLmpTxDone]  = lmp_tx_done;
  end

  assign irq_clear = (writing && addr == RegIrqStatus) ? wdata[IrqW-1:0] : '0;

  // a new event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // global counters: MISROUTE, ITP_DROP, HS_DROP
  localparam int unsigned HsDropW = $clog2(NP + 2);
  localparam logic [GlobalCnts-1:0][AddrW-1:0] GlobalAddr = {RegHsDrop, RegItpDrop, RegMisroute};

  logic [GlobalCnts-1:0]           global_clear;
  logic [GlobalCnts-1:0][CntW-1:0] global_value;
  logic [   HsDropW-1:0]           hs_drop_count;

  always_comb begin
    hs_drop_count = HsDropW'(mbx_hs_bad);
    for (int p = 0; p < NP; p++) begin
      hs_drop_count = hs_drop_count + HsDropW'(hs_drop_i[p]);
    end
  end

  for (genvar g = 0; g < GlobalCnts; g++) begin : g_global_clear
    assign global_clear[g] = reading && addr == GlobalAddr[g];
  end

  lnh_hubctl_counter #(
      .WIDTH(CntW),
      .INC_W(1)
  ) u_misroute (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (misroute_i),
      .clear_i(global_clear[0]),
      .value_o(global_value[0])
  );

  lnh_hubctl_counter #(
      .WIDTH(CntW),
      .INC_W(1)
  ) u_itp_drop (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (itp_drop_i),
      .clear_i(global_clear[1]),
      .value_o(global_value[1])
  );

  lnh_hubctl_counter #(
      .WIDTH(CntW),
      .INC_W(HsDropW)
  ) u_hs_drop (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (hs_drop_count),
      .clear_i(global_clear[2]),
      .value_o(global_value[2])
  );

  // per-port counter file, 40h apart from 100h
  logic                                          port_window;
  logic [LNH_PORT_W-1:0]                         cnt_port;
  logic [           3:0]                         cnt_index;
  logic                                          cnt_hit;
  logic [        NP-1:0][PortCnts-1:0][CntW-1:0] port_value;

  assign port_window = addr >= RegPortCntBase && addr < RegPortCntEnd && addr[1:0] == 2'b00;
  assign cnt_port = LNH_PORT_W'(addr[9:6] - 4'd4);
  assign cnt_index = addr[5:2];
  assign cnt_hit = port_window && int'(cnt_port) < NP;

  for (genvar p = 0; p < NP; p++) begin : g_port
    logic [PortCnts-1:0] events;
    logic [PortCnts-1:0] seconds;

    assign events = {
      port_evt_i[p].lpm_reject,
      port_evt_i[p].lpm_entry,
      port_evt_i[p].lmp_drop,
      port_evt_i[p].uncfg_drop,
      port_evt_i[p].itp_miss,
      port_evt_i[p].ecc_uncorr,
      port_evt_i[p].ecc_corr,
      port_evt_i[p].tx_edb,
      port_evt_i[p].dpp_bad,
      port_evt_i[p].lcmd_drop,
      port_evt_i[p].no_credit,
      port_evt_i[p].recovery,
      port_evt_i[p].replay,
      port_evt_i[p].lbad_sent,
      port_evt_i[p].seq_err,
      port_evt_i[p].hdr_err
    };

    // the pool and the tx header buffer can report an ecc event of the port in the same cycle
    always_comb begin
      seconds = '0;
      seconds[CntEccCorr] = ecc_second_i[p][0];
      seconds[CntEccUncorr] = ecc_second_i[p][1];
    end

    for (genvar k = 0; k < PortCnts; k++) begin : g_cnt
      lnh_hubctl_counter #(
          .WIDTH(CntW),
          .INC_W(2)
      ) u_cnt (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .inc_i  (2'(events[k]) + 2'(seconds[k])),
          .clear_i(reading && cnt_hit && int'(cnt_port) == p && int'(cnt_index) == k),
          .value_o(port_value[p][k])
      );
    end
  end

  // read mux
  logic [31:0] rdata;
  logic        mapped;

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (mbx_window) begin
      rdata  = mbx_rdata;
      mapped = mbx_hit;
    end else if (lmp_window) begin
      rdata  = lmp_rdata;
      mapped = lmp_hit;
    end else if (port_window) begin
      mapped = cnt_hit;
      if (cnt_hit) begin
        rdata[CntW-1:0] = port_value[cnt_port[$clog2(NP)-1:0]][cnt_index];
      end
    end else begin
      unique case (addr)
        RegId: rdata = IdValue;
        RegBuild: begin
          rdata[3:0]  = CFG.num_ds;
          rdata[7:4]  = CFG.pool_banks;
          rdata[15:8] = 8'(NUM_SLOTS);
        end
        RegHubCfg: begin
          rdata[HubDepthLsb+:3] = cfg_q.hub_depth;
          rdata[DepthValidBit]  = cfg_q.depth_valid;
          rdata[HubAddrLsb+:7]  = cfg_q.hub_addr;
        end
        RegUsCycles: rdata[9:0] = us_cycles_q;
        RegTtPeriodic: rdata[7:0] = cfg_q.periodic_tt;
        RegType2Wait: rdata[7:0] = cfg_q.type2_wait;
        RegCutLines: rdata[2:0] = cfg_q.cut_lines;
        RegIdleUs: rdata[15:0] = cfg_q.idle_us;
        RegItpUnit: rdata[LNH_ITP_UNIT_W-1:0] = cfg_q.itp_unit;
        RegPortRetrain: rdata[NP-1:0] = retrain_q;
        RegPortState: begin
          for (int p = 0; p < NP; p++) begin
            rdata[4*p+:4] = {link_q[p].speed, link_q[p].state};
          end
        end
        RegPortChange: rdata[NP-1:0] = port_change_q;
        RegLmpState: begin
          for (int p = 0; p < NP; p++) begin
            rdata[2*p+:2] = lmp_state_q[p];
          end
        end
        RegIrqStatus: rdata[IrqW-1:0] = irq_status_q;
        RegIrqEnable: rdata[IrqW-1:0] = irq_enable_q;
        RegUpLink: rdata[4:0] = {up_lanes_q, link_q[0].speed, link_q[0].state};
        RegMisroute: rdata[CntW-1:0] = global_value[0];
        RegItpDrop: rdata[CntW-1:0] = global_value[1];
        RegHsDrop: rdata[CntW-1:0] = global_value[2];
        default: mapped = 1'b0;
      endcase
    end
  end

  // registered response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= capture;
      prdata_q  <= (reading && mapped) ? rdata : '0;
      pslverr_q <= capture && !mapped;
    end
  end

  assign apb_rsp_o.pready  = pready_q;
  assign apb_rsp_o.prdata  = prdata_q;
  assign apb_rsp_o.pslverr = pslverr_q;

`ifndef LNH_NO_SVA
  // apb protocol
  a_apb_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_rsp_o.pready |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));
  a_apb_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);
  a_apb_two_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable && !mbx_data_wait |=> apb_rsp_o.pready);
  a_apb_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  a_apb_no_data_on_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pslverr |-> apb_rsp_o.prdata == '0);

  // configuration stays in range
  a_us_cycles_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) us_cycles_q >= UsCyclesMin);
  a_type2_wait_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_q.type2_wait != '0);

  // tick and retrain
  a_tick_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |=> !tick_o);
  a_retrain_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (retrain_o & $past(
      link_down
  )) == '0);
  for (genvar p = 0; p < NP; p++) begin : g_change_sva
    a_change_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_change[p] |=> port_change_q[p]);
    a_change_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !port_change_q[p] ##1 port_change_q[p] |-> $past(
        link_change[p]
    ));
  end
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |($past(
      irq_status_q
  ) & $past(
      irq_enable_q
  )));
`endif

endmodule
