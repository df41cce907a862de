module lnh_hubctl_tb
  import lnh_pkg::*;
#(
    parameter bit LARGE = 1'b0,
    parameter int unsigned SEED = 7,
    parameter longint unsigned WATCHDOG = 2_000_000
);

  localparam lnh_cfg_t CFG = LARGE ? LNH_CFG_LARGE : LNH_CFG_SMALL;
  localparam int unsigned NP = lnh_num_ports(CFG);
  localparam int unsigned NUM_SLOTS = lnh_num_slots(CFG);
  localparam int unsigned CTL = lnh_ctl_ep(CFG);
  // slot counts of the two builds as the specification lists them, the controller's slot last
  localparam int unsigned SPEC_SLOTS = LARGE ? 27 : 16;
  localparam int unsigned CTL_SLOT = SPEC_SLOTS - 1;
  localparam int unsigned PORT_CNTS = 16;
  localparam int unsigned GLOBAL_CNTS = 3;
  localparam int unsigned MAX_COUNT = 65535;

  // register map
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] HUB_CFG = 12'h010;
  localparam logic [11:0] US_CYCLES = 12'h014;
  localparam logic [11:0] TT_PERIODIC = 12'h018;
  localparam logic [11:0] TYPE2_WAIT = 12'h01C;
  localparam logic [11:0] CUT_LINES = 12'h020;
  localparam logic [11:0] IDLE_US = 12'h024;
  localparam logic [11:0] ITP_UNIT = 12'h028;
  localparam logic [11:0] PORT_RETRAIN = 12'h040;
  localparam logic [11:0] PORT_STATE = 12'h044;
  localparam logic [11:0] PORT_CHANGE = 12'h048;
  localparam logic [11:0] LMP_STATE = 12'h04C;
  localparam logic [11:0] IRQ_STATUS = 12'h050;
  localparam logic [11:0] IRQ_ENABLE = 12'h054;
  localparam logic [11:0] UP_LINK = 12'h058;
  localparam logic [11:0] MISROUTE = 12'h060;
  localparam logic [11:0] ITP_DROP = 12'h064;
  localparam logic [11:0] HS_DROP = 12'h06C;
  localparam logic [11:0] MBX_TX_HDR0 = 12'h300;
  localparam logic [11:0] MBX_TX_INFO = 12'h30C;
  localparam logic [11:0] MBX_TX_DATA = 12'h310;
  localparam logic [11:0] MBX_TX_CTRL = 12'h314;
  localparam logic [11:0] MBX_TX_STATUS = 12'h318;
  localparam logic [11:0] MBX_RX_HDR0 = 12'h320;
  localparam logic [11:0] MBX_RX_INFO = 12'h32C;
  localparam logic [11:0] MBX_RX_DATA = 12'h330;
  localparam logic [11:0] MBX_RX_CTRL = 12'h334;
  localparam logic [11:0] LPM_CFG = 12'h400;
  localparam logic [11:0] LMP_CAP_DW0 = 12'h500;
  localparam logic [11:0] LMP_CFG_DW0 = 12'h510;
  localparam logic [11:0] LMP_RSP_DW0 = 12'h520;
  localparam logic [11:0] LMP_TX_DW0 = 12'h540;
  localparam logic [11:0] LMP_TX_CTRL = 12'h54C;
  localparam logic [11:0] LMP_TX_STATUS = 12'h550;
  localparam logic [11:0] LMP_RX_DW0 = 12'h560;
  localparam logic [11:0] LMP_RX_INFO = 12'h56C;
  localparam logic [11:0] LMP_RX_CTRL = 12'h570;
  localparam logic [11:0] GLOBAL_ADDR[GLOBAL_CNTS] = '{MISROUTE, ITP_DROP, HS_DROP};
  localparam int HS_DROP_INDEX = 2;

  localparam int IRQ_ECC_UNCORR = 0;
  localparam int IRQ_RECOVERY = 1;
  localparam int IRQ_MBX_RX = 2;
  localparam int IRQ_MBX_TX_DONE = 3;
  localparam int IRQ_LMP_RX = 4;
  localparam int IRQ_LINK_CHANGE = 5;
  localparam int IRQ_LMP_TX_DONE = 6;
  localparam logic [31:0] IRQ_ALL = 32'h7F;

  function automatic logic [11:0] port_cnt(int p, int k);
    return 12'h100 + 12'(p * 'h40) + 12'(k * 4);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  lnh_apb_req_t                                 apb_req;
  lnh_apb_rsp_t                                 apb_rsp;
  logic                                         irq;
  lnh_core_cfg_t                                cfg;
  logic                                         tick;
  lnh_link_status_t [        NP-1:0]            link;
  lnh_lanes_e                                   up_lanes;
  logic             [        NP-1:0]            retrain;
  lnh_port_evt_t    [        NP-1:0]            port_evt;
  logic             [        NP-1:0]            hs_drop;
  logic                                         misroute;
  logic                                         itp_drop;
  lnh_lpm_cfg_t     [        NP-1:0]            lpm_cfg;
  lnh_lmp_cfg_t                                 lmp_cfg;
  lnh_ctl_lmp_t                                 lmp_tx;
  logic                                         lmp_tx_valid;
  logic                                         lmp_tx_ready;
  logic             [        NP-1:0][2:0][31:0] lmp_rx;
  logic             [        NP-1:0]            lmp_rx_valid;
  logic             [        NP-1:0]            lmp_rx_ready;
  lnh_lmp_state_e   [        NP-1:0]            lmp_state;
  lnh_rx_pkt_t                                  ctl_pkt;
  logic                                         ctl_pkt_valid;
  logic                                         ctl_pkt_ready;
  lnh_bind_t                                    bind_out;
  logic                                         bind_valid;
  lnh_dpp_beat_t                                dpp;
  logic                                         dpp_valid;
  logic                                         slot_free;
  lnh_slot_stat_t   [ NUM_SLOTS-1:0]            slot_stat;
  lnh_enq_t                                     enq;
  logic                                         enq_valid;
  logic             [LNH_DESC_W-1:0]            hs_req;
  logic                                         hs_req_valid;
  logic                                         hs_req_ready;
  lnh_hs_rsp_t                                  hs_rsp;
  logic                                         hs_rsp_valid;
  lnh_rd_req_t                                  rd_req;
  logic                                         rd_req_valid;
  logic                                         rd_req_ready;
  lnh_rd_beat_t                                 rd;
  logic                                         rd_valid;
  logic                                         rd_ready;
  logic                                         rd_abort;
  logic             [LNH_DESC_W-1:0]            release_desc;
  logic                                         release_valid;
  logic                                         ecc_uncorr;

  lnh_hubctl #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .irq_o          (irq),
      .cfg_o          (cfg),
      .tick_o         (tick),
      .link_i         (link),
      .up_lanes_i     (up_lanes),
      .retrain_o      (retrain),
      .port_evt_i     (port_evt),
      .ecc_second_i   ('0),
      .hs_drop_i      (hs_drop),
      .misroute_i     (misroute),
      .itp_drop_i     (itp_drop),
      .lpm_cfg_o      (lpm_cfg),
      .lmp_cfg_o      (lmp_cfg),
      .lmp_tx_o       (lmp_tx),
      .lmp_tx_valid_o (lmp_tx_valid),
      .lmp_tx_ready_i (lmp_tx_ready),
      .lmp_rx_i       (lmp_rx),
      .lmp_rx_valid_i (lmp_rx_valid),
      .lmp_rx_ready_o (lmp_rx_ready),
      .lmp_state_i    (lmp_state),
      .ctl_pkt_o      (ctl_pkt),
      .ctl_pkt_valid_o(ctl_pkt_valid),
      .ctl_pkt_ready_i(ctl_pkt_ready),
      .bind_o         (bind_out),
      .bind_valid_o   (bind_valid),
      .dpp_o          (dpp),
      .dpp_valid_o    (dpp_valid),
      .slot_free_i    (slot_free),
      .slot_stat_i    (slot_stat),
      .enq_i          (enq),
      .enq_valid_i    (enq_valid),
      .hs_req_o       (hs_req),
      .hs_req_valid_o (hs_req_valid),
      .hs_req_ready_i (hs_req_ready),
      .hs_rsp_i       (hs_rsp),
      .hs_rsp_valid_i (hs_rsp_valid),
      .rd_req_o       (rd_req),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_i           (rd),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_abort_o     (rd_abort),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .ecc_uncorr_i   (ecc_uncorr)
  );

  string name = "hubctl_regs";
  logic [31:0] tx_probe_hdr0;
  int errors = 0;
  string first_error = "";

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    if ($test$plusargs("verbose")) $display("error: %s", reason);
    errors++;
  endtask

  task automatic check(input bit ok, input string reason);
    if (!ok) fail(reason);
  endtask

  // apb driver

  int rx_data_waits = 0;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = 4'hF;
    check(!apb_rsp.pready, $sformatf("pready high in setup of %03h", addr));
    @(negedge clk);
    apb_req.penable = 1'b1;
    // only a receive data read may hold the access, until its beat is there
    if (!write && addr == MBX_RX_DATA) begin
      for (int waited = 0; !apb_rsp.pready; waited++) begin
        check(waited < 64, "receive data read held too long");
        if (waited >= 64) break;
        rx_data_waits++;
        @(negedge clk);
      end
    end
    check(apb_rsp.pready, $sformatf("pready low in access cycle of %03h", addr));
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    check(!apb_rsp.pready && !apb_rsp.pslverr, $sformatf("response held after %03h", addr));
  endtask

  covergroup lnh_hubctl_tb_irq_cg with function sample (int cause);
    cp_cause: coverpoint cause {
      bins ecc_uncorr = {IRQ_ECC_UNCORR};
      bins recovery = {IRQ_RECOVERY};
      bins mbx_rx = {IRQ_MBX_RX};
      bins mbx_tx_done = {IRQ_MBX_TX_DONE};
      bins lmp_rx = {IRQ_LMP_RX};
      bins link_change = {IRQ_LINK_CHANGE};
      bins lmp_tx_done = {IRQ_LMP_TX_DONE};
    }
  endgroup

  lnh_hubctl_tb_irq_cg irq_cg = new();

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb_access(1'b0, addr, '0, rdata, err);
    check(!err, $sformatf("pslverr on read of %03h", addr));
    if (addr == IRQ_STATUS) for (int cause = 0; cause < 7; cause++) if (rdata[cause]) irq_cg.sample(cause);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata);
    bit err;
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, unused, err);
    check(!err, $sformatf("pslverr on write of %03h", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === value, $sformatf("%s: %03h read %08h, expected %08h", what, addr, data, value));
  endtask

  // counter model

  int exp_port[NP][PORT_CNTS];
  int exp_global[GLOBAL_CNTS];

  function automatic int sat(int value);
    return (value > int'(MAX_COUNT)) ? int'(MAX_COUNT) : value;
  endfunction

  // counter k sits at +4k of the port's block
  function automatic lnh_port_evt_t evt_bit(int k);
    lnh_port_evt_t evt;
    evt = '0;
    case (k)
      0: evt.hdr_err = 1'b1;
      1: evt.seq_err = 1'b1;
      2: evt.lbad_sent = 1'b1;
      3: evt.replay = 1'b1;
      4: evt.recovery = 1'b1;
      5: evt.no_credit = 1'b1;
      6: evt.lcmd_drop = 1'b1;
      7: evt.dpp_bad = 1'b1;
      8: evt.tx_edb = 1'b1;
      9: evt.ecc_corr = 1'b1;
      10: evt.ecc_uncorr = 1'b1;
      11: evt.itp_miss = 1'b1;
      12: evt.uncfg_drop = 1'b1;
      13: evt.lmp_drop = 1'b1;
      14: evt.lpm_entry = 1'b1;
      default: evt.lpm_reject = 1'b1;
    endcase
    return evt;
  endfunction

  // drives one event for n cycles in a row
  task automatic port_events(input int p, input int k, input int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      port_evt[p] = evt_bit(k);
    end
    @(negedge clk);
    port_evt[p] = '0;
    exp_port[p][k] = sat(exp_port[p][k] + n);
  endtask

  task automatic global_events(input int g, input int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      case (g)
        0: misroute = 1'b1;
        1: itp_drop = 1'b1;
        default: hs_drop = '1;
      endcase
    end
    @(negedge clk);
    misroute = 1'b0;
    itp_drop = 1'b0;
    hs_drop = '0;
    exp_global[g] = sat(exp_global[g] + ((g == HS_DROP_INDEX) ? n * int'(NP) : n));
  endtask

  task automatic check_counters(input string what);
    for (int g = 0; g < int'(GLOBAL_CNTS); g++) begin
      expect_read(GLOBAL_ADDR[g], 32'(exp_global[g]), what);
      exp_global[g] = 0;
    end
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < int'(PORT_CNTS); k++) begin
        expect_read(port_cnt(p, k), 32'(exp_port[p][k]), what);
        exp_port[p][k] = 0;
      end
    end
  endtask

  // router stand-in for the transmit side

  lnh_rx_pkt_t tx_pkts[$];
  lnh_bind_t tx_binds[$];
  lnh_dpp_beat_t tx_beats[$];
  byte tx_beats_none[$];
  bit bind_seen_for_stream;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl_pkt_valid && ctl_pkt_ready) tx_pkts.push_back(ctl_pkt);
      if (bind_valid) tx_binds.push_back(bind_out);
      if (dpp_valid) tx_beats.push_back(dpp);
    end
    ctl_pkt_ready <= ($urandom_range(0, 2) != 0);
  end

  // header store stand-in: fixed latency from the request handshake

  lnh_hentry_t hs_mem[NUM_SLOTS];
  bit hs_bad[NUM_SLOTS];
  logic [LNH_HS_LATENCY-1:0] hs_pipe;
  logic [LNH_HS_LATENCY-1:0][LNH_DESC_W-1:0] hs_pipe_desc;
  int hs_requests = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_pipe <= '0;
      hs_pipe_desc <= '0;
      hs_req_ready <= 1'b0;
    end else begin
      hs_pipe <= {hs_pipe[LNH_HS_LATENCY-2:0], hs_req_valid && hs_req_ready};
      hs_pipe_desc <= {hs_pipe_desc[LNH_HS_LATENCY-2:0], hs_req};
      if (hs_req_valid && hs_req_ready) hs_requests++;
      hs_req_ready <= ($urandom_range(0, 1) != 0);
    end
  end

  always_comb begin
    hs_rsp_valid = hs_pipe[LNH_HS_LATENCY-1];
    hs_rsp       = '0;
    if (hs_rsp_valid) begin
      hs_rsp.entry = hs_mem[int'(hs_pipe_desc[LNH_HS_LATENCY-1][LNH_DESC_W-1:1])];
      hs_rsp.bad   = hs_bad[int'(hs_pipe_desc[LNH_HS_LATENCY-1][LNH_DESC_W-1:1])];
    end
  end

  // pool reader stand-in

  byte pool_mem[NUM_SLOTS][LNH_MAX_DPP];
  bit pool_bad[NUM_SLOTS];
  bit reader_active = 1'b0;
  bit reader_waited = 1'b0;
  bit reader_hold = 1'b0;
  int reader_slot;
  int reader_len;
  int reader_sent;
  int rd_requests = 0;
  int rd_aborts = 0;
  lnh_rd_req_t last_rd_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid      <= 1'b0;
      rd            <= '0;
      rd_req_ready  <= 1'b0;
      reader_active <= 1'b0;
    end else begin
      automatic bit popped = rd_valid && rd_ready;
      automatic bit more;
      automatic int count;
      automatic lnh_rd_beat_t beat;
      if (rd_req_valid && rd_req_ready) begin
        rd_requests++;
        last_rd_req = rd_req;
        reader_active = 1'b1;
        reader_slot = int'(rd_req.slot);
        reader_len = int'(rd_req.len);
        reader_sent = 0;
      end
      if (rd_abort) begin
        rd_aborts++;
        reader_active = 1'b0;
      end
      more = reader_active && (reader_sent < reader_len || (reader_len == 0 && reader_sent == 0));
      if (rd_abort) begin
        rd_valid <= 1'b0;
      end else if ((!rd_valid || popped) && more && !reader_hold && (reader_waited || $urandom_range(
              0, 1
          ) != 0)) begin
        reader_waited = 1'b0;
        count = (reader_len - reader_sent > 4) ? 4 : reader_len - reader_sent;
        beat = '0;
        // bytes past the count, and the four bytes only an eight-byte endpoint fills, carry noise
        for (int lane = 0; lane < LNH_BEAT_BYTES; lane++) begin
          beat.data[lane] = (lane < count) ? pool_mem[reader_slot][reader_sent+lane] : 8'($urandom);
        end
        beat.count = 4'(count);
        beat.last  = reader_sent + count >= reader_len;
        beat.bad   = beat.last && pool_bad[reader_slot];
        reader_sent += (count == 0) ? 1 : count;
        if (beat.last) reader_active = 1'b0;
        rd <= beat;
        rd_valid <= 1'b1;
      end else begin
        // unless held, the next beat is late by at most one cycle
        reader_waited = more;
        if (popped) rd_valid <= 1'b0;
      end
      rd_req_ready <= !reader_active && $urandom_range(0, 1) != 0;
    end
  end

  logic [LNH_DESC_W-1:0] releases[$];

  always @(posedge clk) begin
    if (rst_n && release_valid) releases.push_back(release_desc);
  end

  // a retrain bit never survives a cycle in which its link reported DOWN
  lnh_link_status_t [NP-1:0] link_last;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < int'(NP); p++) begin
        if (link_last[p].state == LNH_LS_DOWN && retrain[p])
          fail($sformatf("retrain_o[%0d] set while DOWN", p));
      end
    end
    link_last <= link;
  end

  // watchdog
  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("FAIL %s: watchdog expired", name);
      $fatal(1);
    end
  end

  // tick period, measured between consecutive ticks
  int tick_gap = 0;
  int last_tick_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_gap <= 0;
    end else if (tick) begin
      last_tick_gap <= tick_gap + 1;
      tick_gap <= 0;
    end else begin
      tick_gap <= tick_gap + 1;
    end
  end

  task automatic wait_ticks(input int n);
    for (int i = 0; i < n; i++) begin
      do @(posedge clk); while (!tick);
    end
    @(negedge clk);
  endtask

  // helpers

  function automatic logic [2:0][31:0] make_hdr(input logic [4:0] kind, input logic [2:0] tt);
    logic [2:0][31:0] hdr;
    hdr = {32'($urandom), 32'($urandom), 32'($urandom)};
    hdr[0][4:0] = kind;
    hdr[1][14:12] = tt;
    return hdr;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_slot_free();
    @(negedge clk);
    slot_free = 1'b1;
    @(negedge clk);
    slot_free = 1'b0;
  endtask

  // tests

  task automatic test_reset_access();
    // an access started during reset completes only after reset has ended
    @(negedge clk);
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b0;
    apb_req.paddr  = ID;
    @(negedge clk);
    apb_req.penable = 1'b1;
    for (int i = 0; i < 5; i++) begin
      check(!apb_rsp.pready && !irq && !tick, "response or irq during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    check(!apb_rsp.pready, "pready in the cycle reset ends");
    @(negedge clk);
    check(apb_rsp.pready, "held access not completed one cycle after reset");
    check(apb_rsp.prdata == 32'h4C4E4801 && !apb_rsp.pslverr, "held access returned wrong ID");
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic test_reset_values();
    expect_read(ID, 32'h4C4E4801, "ID");
    expect_read(BUILD, {16'd0, 8'(SPEC_SLOTS), CFG.pool_banks, CFG.num_ds}, "BUILD");
    expect_read(HUB_CFG, 0, "HUB_CFG reset");
    expect_read(US_CYCLES, 450, "US_CYCLES reset");
    expect_read(TT_PERIODIC, 0, "TT_PERIODIC reset");
    expect_read(TYPE2_WAIT, 4, "TYPE2_WAIT reset");
    expect_read(CUT_LINES, 0, "CUT_LINES reset");
    expect_read(IDLE_US, 10, "IDLE_US reset");
    expect_read(ITP_UNIT, 32'h0001_0000, "ITP_UNIT reset");
    expect_read(PORT_CHANGE, 0, "PORT_CHANGE reset");
    expect_read(UP_LINK, {27'd0, LNH_X1, LNH_GEN2, LNH_LS_U0}, "UP_LINK after reset");
    expect_read(LMP_STATE, 0, "LMP_STATE reset");
    for (int p = 0; p < int'(NP); p++) expect_read(LPM_CFG + 12'(4 * p), 0, "LPM_CFG reset");
    for (int i = 0; i < 3; i++) begin
      expect_read(LMP_CAP_DW0 + 12'(4 * i), 0, "LMP_CAP reset");
      expect_read(LMP_CFG_DW0 + 12'(4 * i), 0, "LMP_CFG reset");
      expect_read(LMP_RSP_DW0 + 12'(4 * i), 0, "LMP_RSP reset");
      expect_read(LMP_TX_DW0 + 12'(4 * i), 0, "LMP_TX reset");
      expect_read(LMP_RX_DW0 + 12'(4 * i), 0, "LMP_RX reset");
    end
    expect_read(LMP_TX_STATUS, 0, "LMP_TX_STATUS reset");
    expect_read(LMP_RX_INFO, 0, "LMP_RX_INFO reset");
    check(cfg.itp_unit == 24'h01_0000, "cfg_o itp_unit reset");
    check(lpm_cfg == '0 && lmp_cfg == '0 && !lmp_tx_valid && lmp_rx_ready == '0,
          "power and link management outputs after reset");
    expect_read(PORT_RETRAIN, 0, "PORT_RETRAIN reset");
    expect_read(IRQ_STATUS, 0, "IRQ_STATUS reset");
    expect_read(IRQ_ENABLE, 0, "IRQ_ENABLE reset");
    expect_read(MBX_TX_STATUS, 0, "MBX_TX_STATUS reset");
    expect_read(MBX_RX_INFO, 0, "MBX_RX_INFO reset");
    for (int i = 0; i < 4; i++) expect_read(MBX_TX_HDR0 + 12'(4 * i), 0, "MBX_TX reset");
    check_counters("counter reset");
    check(
        cfg.hub_depth == 0 && !cfg.depth_valid && cfg.hub_addr == 0 && cfg.periodic_tt == 0 &&
              cfg.type2_wait == 4 && cfg.cut_lines == 0 && cfg.idle_us == 10,
        "cfg_o reset values");
    check(retrain == '0 && !irq, "retrain_o or irq_o after reset");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    for (int round = 0; round < 8; round++) begin
      value = $urandom;
      apb_write(HUB_CFG, value);
      expect_read(HUB_CFG, {17'd0, value[14:8], 4'd0, value[3:0]}, "HUB_CFG");
      check(
          cfg.hub_addr == value[14:8] && cfg.depth_valid == value[3] && cfg.hub_depth == value[2:0],
          "cfg_o hub fields");
      value = $urandom;
      apb_write(TT_PERIODIC, value);
      expect_read(TT_PERIODIC, {24'd0, value[7:0]}, "TT_PERIODIC");
      check(cfg.periodic_tt == value[7:0], "cfg_o periodic_tt");
      value = $urandom;
      apb_write(TYPE2_WAIT, value);
      expect_read(TYPE2_WAIT, {24'd0, (value[7:0] == 0) ? 8'd1 : value[7:0]}, "TYPE2_WAIT");
      value = $urandom;
      apb_write(CUT_LINES, value);
      expect_read(CUT_LINES, {29'd0, value[2:0]}, "CUT_LINES");
      check(cfg.cut_lines == value[2:0], "cfg_o cut_lines");
      value = $urandom;
      apb_write(IDLE_US, value);
      expect_read(IDLE_US, {16'd0, value[15:0]}, "IDLE_US");
      check(cfg.idle_us == value[15:0], "cfg_o idle_us");
      value = $urandom;
      apb_write(IRQ_ENABLE, value);
      expect_read(IRQ_ENABLE, {25'd0, value[6:0]}, "IRQ_ENABLE");
      value = $urandom;
      apb_write(ITP_UNIT, value);
      expect_read(ITP_UNIT, {8'd0, value[23:0]}, "ITP_UNIT");
      check(cfg.itp_unit == value[23:0], "cfg_o itp_unit");
      for (int i = 0; i < 3; i++) begin
        value = $urandom;
        apb_write(MBX_TX_HDR0 + 12'(4 * i), value);
        expect_read(MBX_TX_HDR0 + 12'(4 * i), value, "MBX_TX_HDR");
      end
    end

    // a hub depth above 4 is kept, so that the router sees it as not valid
    for (int depth = 5; depth < 8; depth++) begin
      apb_write(HUB_CFG, 32'(8 + depth));
      expect_read(HUB_CFG, 32'(8 + depth), "HUB_DEPTH above 4");
      check(cfg.hub_depth == 3'(depth) && cfg.depth_valid, "cfg_o hub_depth above 4");
    end

    // range limits
    apb_write(US_CYCLES, 1);
    expect_read(US_CYCLES, 2, "US_CYCLES limit");
    apb_write(US_CYCLES, 32'hFFFF_FC00);
    expect_read(US_CYCLES, 2, "US_CYCLES upper bits");
    apb_write(TYPE2_WAIT, 0);
    expect_read(TYPE2_WAIT, 1, "TYPE2_WAIT limit");
    apb_write(CUT_LINES, 8);
    expect_read(CUT_LINES, 0, "CUT_LINES upper bits");
    check(cfg.cut_lines == 0, "cfg_o cut_lines of zero");
    apb_write(MBX_TX_INFO, 32'h0001_07D0);
    expect_read(MBX_TX_INFO, 32'h0001_0400, "MBX_TX_INFO length limit");
    apb_write(MBX_TX_INFO, 32'hFFFE_F805);
    expect_read(MBX_TX_INFO, 32'h0000_0005, "MBX_TX_INFO fields");

    // read-only and write-only registers
    apb_write(ID, 0);
    apb_write(BUILD, 0);
    apb_write(PORT_STATE, 32'hFFFF_FFFF);
    apb_write(UP_LINK, 32'hFFFF_FFFF);
    apb_write(MBX_TX_STATUS, 1);
    apb_write(MBX_RX_INFO, 32'hFFFF_FFFF);
    expect_read(ID, 32'h4C4E4801, "ID after write");
    expect_read(MBX_TX_STATUS, 0, "MBX_TX_STATUS after write");
    expect_read(MBX_RX_INFO, 0, "MBX_RX_INFO after write");
    expect_read(MBX_TX_DATA, 0, "MBX_TX_DATA read");
    expect_read(MBX_TX_CTRL, 0, "MBX_TX_CTRL read");
    expect_read(MBX_RX_CTRL, 0, "MBX_RX_CTRL read");
    check(tx_binds.size() == 0 && tx_beats.size() == 0,
          "write to a read-only register started a packet");

    apb_write(HUB_CFG, 32'h0000_2A0B);
    apb_write(TT_PERIODIC, 0);
    apb_write(TYPE2_WAIT, 4);
    apb_write(CUT_LINES, 0);
    apb_write(IDLE_US, 10);
    apb_write(IRQ_ENABLE, 0);
    apb_write(MBX_TX_INFO, 0);
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$];
    logic [31:0] data;
    bit err;
    holes = '{
        12'h008,
        12'h00C,
        12'h02C,
        12'h03C,
        12'h05C,
        12'h068,
        12'h070,
        12'h0FC,
        12'h31C,
        12'h338,
        12'h33C,
        12'h340,
        12'h3FC,
        12'h420,
        12'h4FC,
        12'h50C,
        12'h51C,
        12'h52C,
        12'h530,
        12'h53C,
        12'h554,
        12'h55C,
        12'h574,
        12'h580,
        12'h5FC,
        12'h600,
        12'hFFC,
        12'h011,
        12'h302,
        12'h103,
        12'h402,
        12'h561
    };
    for (int p = NP; p < 8; p++) begin
      holes.push_back(port_cnt(p, 0));
      holes.push_back(port_cnt(p, PORT_CNTS - 1));
      holes.push_back(LPM_CFG + 12'(4 * p));
    end
    foreach (holes[i]) begin
      apb_access(1'b0, holes[i], '0, data, err);
      check(err && data == 0, $sformatf(
            "unmapped read of %03h: err %0b data %08h", holes[i], err, data));
      apb_access(1'b1, holes[i], 32'hFFFF_FFFF, data, err);
      check(err, $sformatf("unmapped write of %03h without pslverr", holes[i]));
    end
    expect_read(HUB_CFG, 32'h0000_2A0B, "HUB_CFG after unmapped writes");
    expect_read(MBX_TX_HDR0, tx_probe_hdr0, "MBX_TX_HDR0 after unmapped writes");
    check(tx_binds.size() == 0 && tx_pkts.size() == 0, "unmapped write started a packet");
  endtask

  // clears PORT_CHANGE and then LINK_CHANGE, which cannot clear while a PORT_CHANGE bit is set
  task automatic clear_link_change();
    apb_write(PORT_CHANGE, 32'hFFFF_FFFF);
    apb_write(IRQ_STATUS, 32'(1 << IRQ_LINK_CHANGE));
  endtask

  task automatic test_port_state();
    logic [31:0] expected;
    logic [NP-1:0] changed;
    lnh_link_state_e state;
    logic [31:0] status;
    for (int round = 0; round < 12; round++) begin
      expected = '0;
      changed  = '0;
      @(negedge clk);
      for (int p = 0; p < int'(NP); p++) begin
        // the first round changes only the speed and the lanes, which are not a change of state
        state = (round == 0) ? link[p].state : lnh_link_state_e'($urandom_range(0, 6));
        if (round == 1 && p == 0) state = LNH_LS_U0;
        changed[p] = state != link[p].state;
        link[p].state = state;
        link[p].speed = (round == 0) ? lnh_speed_e'(!link[p].speed) :
            lnh_speed_e'($urandom_range(0, 1));
        if (round == 1 && p == 0) link[p].speed = LNH_GEN1;
        expected[4*p+:4] = {link[p].speed, link[p].state};
      end

      // port 0 in the unsupported Gen 1x2 mode in U0 in round 1, shown as reported
      up_lanes = (round == 0) ? lnh_lanes_e'(!up_lanes) : lnh_lanes_e'($urandom_range(0, 1));
      if (round == 1) up_lanes = LNH_X2;
      expect_read(PORT_STATE, expected, "PORT_STATE");
      expect_read(UP_LINK, {27'd0, up_lanes, expected[3:0]}, $sformatf("UP_LINK round %0d", round));
      expect_read(PORT_CHANGE, 32'(changed), $sformatf("PORT_CHANGE round %0d", round));
      apb_read(IRQ_STATUS, status);
      check(status[IRQ_LINK_CHANGE] == (changed != '0), $sformatf(
            "LINK_CHANGE round %0d: IRQ_STATUS %08h", round, status));
      clear_link_change();
      expect_read(PORT_CHANGE, 0, "PORT_CHANGE after W1C");
      expect_read(IRQ_STATUS, 0, "IRQ_STATUS after PORT_CHANGE clear");
    end
    @(negedge clk);
    for (int p = 0; p < int'(NP); p++) link[p] = '{state: LNH_LS_U0, speed: LNH_GEN2};
    up_lanes = LNH_X1;
    clear_link_change();
  endtask

  // a change placed relative to a W1C write: 0 the cycle before setup, 1 setup, 2 access
  task automatic race_change(input int phase, input int p);
    fork
      apb_write(PORT_CHANGE, 32'(1 << p));
      begin
        if (phase > 0) repeat (phase) @(negedge clk);
        link[p].state = (link[p].state == LNH_LS_U0) ? LNH_LS_RECOVERY : LNH_LS_U0;
      end
    join
  endtask

  task automatic test_port_change();
    logic [NP-1:0] all;
    all = '1;

    // one port at a time, W1C clears only the bits written as one
    for (int p = 0; p < int'(NP); p++) begin
      @(negedge clk);
      link[p].state = LNH_LS_U1;
      wait_cycles(1);
      link[p].state = LNH_LS_U2;
      expect_read(PORT_CHANGE, 32'(1 << p), "PORT_CHANGE single port");
      apb_write(PORT_CHANGE, 32'(all) & ~32'(1 << p));
      expect_read(PORT_CHANGE, 32'(1 << p), "PORT_CHANGE W1C of other bits");
      apb_write(PORT_CHANGE, 0);
      expect_read(PORT_CHANGE, 32'(1 << p), "PORT_CHANGE W1C of zero");
      apb_write(PORT_CHANGE, 32'(1 << p));
      expect_read(PORT_CHANGE, 0, "PORT_CHANGE W1C of its bit");
      @(negedge clk);
      link[p].state = LNH_LS_U0;
      wait_cycles(1);
      expect_read(PORT_CHANGE, 32'(1 << p), "PORT_CHANGE back to U0");
      clear_link_change();
    end

    // a change in the setup or access cycle of the clear stays set
    for (int phase = 0; phase < 3; phase++) begin
      race_change(phase, 1);
      expect_read(PORT_CHANGE, (phase == 0) ? 0 : 32'h2, $sformatf(
                  "PORT_CHANGE change in phase %0d of its clear", phase));
      clear_link_change();
    end
    @(negedge clk);
    link[1].state = LNH_LS_U0;
    wait_cycles(1);
    clear_link_change();

    // LINK_CHANGE follows PORT_CHANGE as a level
    apb_write(IRQ_ENABLE, 32'(1 << IRQ_LINK_CHANGE));
    wait_cycles(2);
    check(!irq, "irq_o before a link change");
    @(negedge clk);
    link[NP-1].state = LNH_LS_RECOVERY;
    wait_cycles(3);
    check(irq, "irq_o not raised by a link change");
    apb_write(IRQ_STATUS, 32'(1 << IRQ_LINK_CHANGE));
    expect_read(IRQ_STATUS, 32'(1 << IRQ_LINK_CHANGE), "LINK_CHANGE cleared while PORT_CHANGE set");
    check(irq, "irq_o lowered while PORT_CHANGE set");
    apb_write(PORT_CHANGE, 32'(1 << (NP - 1)));
    apb_write(IRQ_STATUS, 32'(1 << IRQ_LINK_CHANGE));
    expect_read(IRQ_STATUS, 0, "LINK_CHANGE after PORT_CHANGE clear");
    wait_cycles(2);
    check(!irq, "irq_o after LINK_CHANGE clear");
    apb_write(IRQ_ENABLE, 0);
    @(negedge clk);
    link[NP-1].state = LNH_LS_U0;
    wait_cycles(1);
    clear_link_change();
  endtask

  task automatic test_lmp_state();
    logic [31:0] expected;
    for (int round = 0; round < 8; round++) begin
      expected = '0;
      @(negedge clk);
      for (int p = 0; p < int'(NP); p++) begin
        lmp_state[p] = lnh_lmp_state_e'((round < 4) ? round : $urandom_range(0, 3));
        expected[2*p+:2] = 2'(lmp_state[p]);
      end
      expect_read(LMP_STATE, expected, "LMP_STATE");
    end
    apb_write(LMP_STATE, 32'hFFFF_FFFF);
    expect_read(LMP_STATE, expected, "LMP_STATE after write");
  endtask

  // power management settings

  int u3_pulses[NP];
  int resume_pulses[NP];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < int'(NP); p++) begin
        if (lpm_cfg[p].u3_req) u3_pulses[p]++;
        if (lpm_cfg[p].resume_req) resume_pulses[p]++;
      end
    end
  end

  task automatic test_lpm_cfg();
    logic [31:0] model [NP];
    logic [31:0] value;
    for (int p = 0; p < int'(NP); p++) model[p] = 0;
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < int'(NP); p++) begin
        value = $urandom;
        // the first rounds cover each request bit alone, both and neither, and each enable alone, both and
        // neither
        if (round < 4) begin
          value[18:17] = 2'(round);
          value[20:19] = 2'(3 - round);
        end
        for (int q = 0; q < int'(NP); q++) begin
          u3_pulses[q] = 0;
          resume_pulses[q] = 0;
        end
        apb_write(LPM_CFG + 12'(4 * p), value);
        model[p] = {11'd0, value[20:19], 2'b00, value[16:0]};
        wait_cycles(3);
        for (int q = 0; q < int'(NP); q++) begin
          check(u3_pulses[q] == ((q == p) ? int'(value[17]) : 0), $sformatf(
                "U3_REQ pulse on port %0d after a write of port %0d: %0d cycles", q, p, u3_pulses[q]
                ));
          check(resume_pulses[q] == ((q == p) ? int'(value[18]) : 0), $sformatf(
                "RESUME pulse on port %0d after a write of port %0d: %0d cycles",
                q,
                p,
                resume_pulses[q]
                ));
          check(
              lpm_cfg[q].u1_timeout == model[q][7:0] && lpm_cfg[q].u2_timeout == model[q][15:8] &&
                    lpm_cfg[q].force_accept == model[q][16] && lpm_cfg[q].u1_enable == model[q][19] &&
                    lpm_cfg[q].u2_enable == model[q][20],
              $sformatf("lpm_cfg_o of port %0d", q));
        end
      end
      for (int p = 0; p < int'(NP); p++) expect_read(LPM_CFG + 12'(4 * p), model[p], "LPM_CFG");
    end
    for (int p = 0; p < int'(NP); p++) apb_write(LPM_CFG + 12'(4 * p), 0);
  endtask

  task automatic test_lmp_payload();
    logic [2:0][2:0][31:0] model;
    logic [31:0] value;
    logic [11:0] base[3];
    base  = '{LMP_CAP_DW0, LMP_CFG_DW0, LMP_RSP_DW0};
    model = '0;
    for (int round = 0; round < 4; round++) begin
      for (int set = 0; set < 3; set++) begin
        for (int dw = 0; dw < 3; dw++) begin
          value = (round == 0) ? 32'hFFFF_FFFF : $urandom;
          apb_write(base[set] + 12'(4 * dw), value);
          model[set][dw] = (dw == 0) ? {value[31:9], 9'd0} : value;
        end
      end
      for (int set = 0; set < 3; set++) begin
        for (int dw = 0; dw < 3; dw++) begin
          expect_read(base[set] + 12'(4 * dw), model[set][dw], $sformatf(
                      "LMP payload set %0d DW%0d", set, dw));
        end
      end
      check(lmp_cfg.cap == model[0] && lmp_cfg.cfg == model[1] && lmp_cfg.rsp == model[2],
            "lmp_cfg_o payloads");
    end
  endtask

  // controller lmp transmit

  lnh_ctl_lmp_t lmp_taken[$];
  bit lmp_ready_random = 1'b0;

  always @(posedge clk) begin
    if (rst_n && lmp_tx_valid && lmp_tx_ready) lmp_taken.push_back(lmp_tx);
  end

  always @(negedge clk) begin
    if (lmp_ready_random) lmp_tx_ready = ($urandom_range(0, 3) == 0);
  end

  task automatic write_lmp_tx(output logic [2:0][31:0] hdr);
    for (int i = 0; i < 3; i++) begin
      hdr[i] = $urandom;
      apb_write(LMP_TX_DW0 + 12'(4 * i), hdr[i]);
    end
  endtask

  task automatic test_lmp_tx();
    logic [2:0][31:0] sent;
    logic [2:0][31:0] next;
    logic [31:0] ctrl;
    for (int p = 0; p < int'(NP); p++) begin
      lmp_taken = {};
      write_lmp_tx(sent);
      ctrl = $urandom;
      ctrl[2:0] = 3'(p);
      apb_write(LMP_TX_CTRL, ctrl);
      check(lmp_tx_valid && int'(lmp_tx.port) == p && lmp_tx.hdr == sent, $sformatf(
            "LMP on port %0d not offered as written", p));
      expect_read(LMP_TX_STATUS, 1, "LMP_TX_STATUS.BUSY after the send");

      // the registers can be rewritten while busy, a second send is ignored
      write_lmp_tx(next);
      apb_write(LMP_TX_CTRL, 32'((p + 1) % NP));
      for (int i = 0; i < 3; i++)
      expect_read(LMP_TX_DW0 + 12'(4 * i), next[i], "LMP_TX_DW while busy");
      check(lmp_tx_valid && int'(lmp_tx.port) == p && lmp_tx.hdr == sent,
            "offered LMP changed while busy");
      expect_read(IRQ_STATUS, 0, "LMP_TX_DONE before the port took the LMP");

      @(negedge clk);
      lmp_tx_ready = 1'b1;
      @(negedge clk);
      lmp_tx_ready = 1'b0;
      wait_cycles(4);
      check(lmp_taken.size() == 1, $sformatf("%0d LMPs taken after one send", lmp_taken.size()));
      if (lmp_taken.size() == 1)
        check(int'(lmp_taken[0].port) == p && lmp_taken[0].hdr == sent,
              "LMP taken differs from the one written");
      check(!lmp_tx_valid, "LMP still offered after it was taken");
      expect_read(LMP_TX_STATUS, 0, "LMP_TX_STATUS.BUSY after the port took the LMP");
      expect_read(IRQ_STATUS, 32'(1 << IRQ_LMP_TX_DONE), "LMP_TX_DONE");
      apb_write(IRQ_STATUS, 32'(1 << IRQ_LMP_TX_DONE));
      expect_read(IRQ_STATUS, 0, "LMP_TX_DONE after W1C");
    end

    // a port that the build does not have is ignored
    for (int p = NP; p < 8; p++) begin
      apb_write(LMP_TX_CTRL, 32'(p));
      wait_cycles(2);
      check(!lmp_tx_valid, $sformatf("LMP offered for port %0d", p));
      expect_read(LMP_TX_STATUS, 0, "LMP_TX_STATUS after a send to a missing port");
    end

    // back to back sends with the port taking at random, each taken once and in order
    lmp_taken = {};
    lmp_ready_random = 1'b1;
    for (int n = 0; n < 12; n++) begin
      logic [31:0] status;
      int port;
      write_lmp_tx(sent);
      port = $urandom_range(0, NP - 1);
      apb_write(LMP_TX_CTRL, 32'(port));
      do apb_read(LMP_TX_STATUS, status); while (status[0]);
      check(lmp_taken.size() == n + 1, "back to back LMP not taken exactly once");
      if (lmp_taken.size() == n + 1)
        check(int'(lmp_taken[n].port) == port && lmp_taken[n].hdr == sent,
              "back to back LMP differs");
    end
    lmp_ready_random = 1'b0;
    @(negedge clk);
    lmp_tx_ready = 1'b0;
    apb_write(IRQ_STATUS, IRQ_ALL);
  endtask

  // lmp receive queue: per-port sources and a model of the four-entry queue

  typedef struct {
    int port;
    logic [2:0][31:0] hdr;
  } lmp_entry_t;

  logic [2:0][31:0] lmp_src[NP][$];
  lmp_entry_t lmp_expected[$];
  int lmp_queued = 0;
  int lmp_next_port = 0;

  always @(negedge clk) begin
    for (int p = 0; p < int'(NP); p++) begin
      lmp_rx_valid[p] = lmp_src[p].size() > 0;
      lmp_rx[p] = lmp_rx_valid[p] ? lmp_src[p][0] : {32'($urandom), 32'($urandom), 32'($urandom)};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit pop;
      automatic int pick = -1;
      pop = apb_req.psel && !apb_req.penable && apb_req.pwrite && apb_req.paddr == LMP_RX_CTRL &&
          apb_req.pwdata[0] && lmp_queued > 0;
      // the first offering port at or after the one following the port taken last
      for (int i = 0; i < int'(NP); i++) begin
        automatic int q = (lmp_next_port + i) % NP;
        if (pick < 0 && lmp_rx_valid[q]) pick = q;
      end
      if ((lmp_rx_ready & ~lmp_rx_valid) != '0 || !$onehot0(lmp_rx_ready))
        fail($sformatf("lmp_rx_ready_o %b for valid %b", lmp_rx_ready, lmp_rx_valid));
      if (pick >= 0 && lmp_queued < 4) begin
        if (lmp_rx_ready != NP'(1) << pick) begin
          fail($sformatf(
               "LMP queue with %0d entries took %b, expected port %0d of %b",
               lmp_queued,
               lmp_rx_ready,
               pick,
               lmp_rx_valid
               ));
        end else begin
          lmp_expected.push_back('{port: pick, hdr: lmp_src[pick][0]});
          void'(lmp_src[pick].pop_front());
          lmp_queued++;
          lmp_next_port = (pick + 1) % NP;
        end
      end else if (lmp_rx_ready != '0) begin
        fail($sformatf("LMP queue with %0d entries took %b", lmp_queued, lmp_rx_ready));
      end
      if (pop) lmp_queued--;
    end else begin
      lmp_queued = 0;
      lmp_next_port = 0;
      lmp_expected = {};
      for (int p = 0; p < int'(NP); p++) lmp_src[p] = {};
    end
  end

  function automatic logic [2:0][31:0] random_lmp();
    return {32'($urandom), 32'($urandom), 32'($urandom)};
  endfunction

  // reads the oldest entry, checks it against the model and removes it
  task automatic pop_lmp(input string what);
    lmp_entry_t entry;
    check(lmp_expected.size() > 0, {what, ": no LMP expected"});
    if (lmp_expected.size() == 0) return;
    entry = lmp_expected.pop_front();
    expect_read(LMP_RX_INFO, 32'h8000_0000 | 32'(entry.port), {what, ": LMP_RX_INFO"});
    for (int i = 0; i < 3; i++)
      expect_read(LMP_RX_DW0 + 12'(4 * i), entry.hdr[i], {what, ": LMP_RX_DW"});
    apb_write(LMP_RX_CTRL, 32'hFFFF_FFFF);
  endtask

  task automatic test_lmp_rx();
    logic [31:0] status;
    int total;

    // one LMP, the interrupt is a level while it waits
    lmp_src[NP-2].push_back(random_lmp());
    wait_cycles(4);
    check(lmp_expected.size() == 1, "single LMP not taken");
    expect_read(IRQ_STATUS, 32'(1 << IRQ_LMP_RX), "LMP_RX with one LMP waiting");
    apb_write(IRQ_STATUS, 32'(1 << IRQ_LMP_RX));
    expect_read(IRQ_STATUS, 32'(1 << IRQ_LMP_RX), "LMP_RX cleared while an LMP waits");
    apb_write(LMP_RX_CTRL, 32'hFFFF_FFFE);
    check(lmp_queued == 1, "LMP_RX_CTRL with bit 0 clear removed an LMP");
    apb_write(IRQ_ENABLE, 32'(1 << IRQ_LMP_RX));
    wait_cycles(2);
    check(irq, "irq_o for LMP_RX");
    pop_lmp("single LMP");
    expect_read(LMP_RX_INFO, 0, "LMP_RX_INFO when empty");
    expect_read(LMP_RX_DW0, 0, "LMP_RX_DW0 when empty");
    apb_write(IRQ_STATUS, 32'(1 << IRQ_LMP_RX));
    expect_read(IRQ_STATUS, 0, "LMP_RX after the queue emptied");
    wait_cycles(2);
    check(!irq, "irq_o after LMP_RX clear");
    apb_write(IRQ_ENABLE, 0);
    apb_write(LMP_RX_CTRL, 1);
    expect_read(LMP_RX_INFO, 0, "removal from an empty queue");

    // every port offers at once, the queue fills and the rest wait
    total = 0;
    for (int p = 0; p < int'(NP); p++) begin
      for (int n = 0; n < 3; n++) begin
        lmp_src[p].push_back(random_lmp());
        total++;
      end
    end
    wait_cycles(10);
    check(lmp_queued == 4, $sformatf("%0d LMPs queued with every port offering", lmp_queued));
    for (int n = 0; n < total; n++) begin
      pop_lmp($sformatf("burst LMP %0d", n));
      if ($urandom_range(0, 2) == 0) wait_cycles($urandom_range(1, 6));
      // a port offers again while the queue drains
      if (n == 5) begin
        lmp_src[0].push_back(random_lmp());
        lmp_src[NP-1].push_back(random_lmp());
        total += 2;
      end
    end
    wait_cycles(4);
    check(lmp_queued == 0 && lmp_expected.size() == 0, "LMP queue not empty after the burst");
    for (int p = 0; p < int'(NP); p++) check(lmp_src[p].size() == 0, "LMP never taken");
    apb_read(IRQ_STATUS, status);
    check(status == 32'(1 << IRQ_LMP_RX), "IRQ_STATUS after the burst");
    apb_write(IRQ_STATUS, IRQ_ALL);
    expect_read(IRQ_STATUS, 0, "IRQ_STATUS at the end of the LMP receive test");
  endtask

  task automatic test_tick();
    wait_ticks(2);
    check(last_tick_gap == 450, $sformatf("tick period %0d at reset, expected 450", last_tick_gap));
    apb_write(US_CYCLES, 2);
    wait_ticks(3);
    check(last_tick_gap == 2, $sformatf("tick period %0d, expected 2", last_tick_gap));
    apb_write(US_CYCLES, 17);
    wait_ticks(3);
    check(last_tick_gap == 17, $sformatf("tick period %0d, expected 17", last_tick_gap));
    apb_write(US_CYCLES, 1023);
    wait_ticks(3);
    check(last_tick_gap == 1023, $sformatf("tick period %0d, expected 1023", last_tick_gap));
    apb_write(US_CYCLES, 9);
    wait_ticks(3);
    check(last_tick_gap == 9, $sformatf("tick period %0d, expected 9", last_tick_gap));
  endtask

  task automatic test_retrain();
    logic [NP-1:0] all;
    logic [NP-1:0] without_port2;
    all = '1;
    without_port2 = all;
    without_port2[2] = 1'b0;
    apb_write(PORT_RETRAIN, 32'(all));
    check(retrain == all, "retrain_o after write");
    expect_read(PORT_RETRAIN, 32'(all), "PORT_RETRAIN");
    @(negedge clk);
    link[2].state = LNH_LS_DOWN;
    @(negedge clk);
    check(retrain == without_port2, "retrain bit not cleared by DOWN");
    expect_read(PORT_RETRAIN, 32'(without_port2), "PORT_RETRAIN after DOWN");
    apb_write(PORT_RETRAIN, 32'(all));
    expect_read(PORT_RETRAIN, 32'(without_port2), "PORT_RETRAIN set while DOWN");
    @(negedge clk);
    link[2].state = LNH_LS_POLLING;
    wait_cycles(3);
    check(retrain == without_port2, "retrain bit came back");
    apb_write(PORT_RETRAIN, 32'h1);
    check(retrain == NP'(1), "PORT_RETRAIN write of bit 0");
    apb_write(PORT_RETRAIN, 0);
    check(retrain == '0, "PORT_RETRAIN clear");
    @(negedge clk);
    link[2].state = LNH_LS_U0;
  endtask

  task automatic test_counters();
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < int'(PORT_CNTS); k++) port_events(p, k, $urandom_range(1, 9));
    end
    for (int g = 0; g < int'(GLOBAL_CNTS); g++) global_events(g, $urandom_range(1, 9));

    // several header store drops in one cycle count each
    @(negedge clk);
    hs_drop = NP'(5'b10110);
    @(negedge clk);
    hs_drop = '0;
    exp_global[HS_DROP_INDEX] += $countones(NP'(5'b10110));
    check_counters("counters");
    check_counters("counters after clear");
    check(!irq, "irq_o without enable");
    apb_write(IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_saturation();
    port_events(1, 3, 65540);
    global_events(0, 65537);
    global_events(HS_DROP_INDEX, 65536 / NP + 3);
    expect_read(port_cnt(1, 3), 32'hFFFF, "REPLAY saturation");
    expect_read(port_cnt(1, 3), 0, "REPLAY clear after saturation");
    expect_read(MISROUTE, 32'hFFFF, "MISROUTE saturation");
    expect_read(HS_DROP, 32'hFFFF, "HS_DROP saturation");
    exp_port[1][3] = 0;
    exp_global[0] = 0;
    exp_global[HS_DROP_INDEX] = 0;
    check_counters("after saturation");
    apb_write(IRQ_STATUS, IRQ_ALL);
  endtask

  // an event placed relative to a counter read: 0 the cycle before setup, 1 setup, 2 access
  task automatic race_read(input int phase, input bit is_global, output logic [31:0] value);
    bit err;
    fork
      apb_access(1'b0, is_global ? ITP_DROP : port_cnt(3, 15), '0, value, err);
      begin
        if (phase > 0) repeat (phase) @(negedge clk);
        if (is_global) itp_drop = 1'b1;
        else port_evt[3] = evt_bit(15);
        @(negedge clk);
        itp_drop = 1'b0;
        port_evt[3] = '0;
      end
    join
  endtask

  task automatic test_read_race();
    logic [31:0] value;
    for (int g = 0; g < 2; g++) begin
      for (int phase = 0; phase < 3; phase++) begin
        if (g == 1) global_events(1, 5);
        else port_events(3, 15, 5);
        race_read(phase, g == 1, value);
        check(value == ((phase == 0) ? 6 : 5), $sformatf(
              "race phase %0d counter %0d: read %0d", phase, g, value));
        expect_read((g == 1) ? ITP_DROP : port_cnt(3, 15), (phase == 0) ? 0 : 1, $sformatf(
                    "race phase %0d counter %0d: event lost or doubled", phase, g));
      end
    end
    exp_port[3][15] = 0;
    exp_global[1]   = 0;
    check_counters("after race");
  endtask

  task automatic test_irq();
    apb_write(IRQ_STATUS, IRQ_ALL);
    expect_read(IRQ_STATUS, 0, "IRQ_STATUS clear");
    port_events(2, 4, 1);
    expect_read(IRQ_STATUS, 32'h2, "RECOVERY irq status");
    check(!irq, "irq_o while disabled");
    apb_write(IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    check(!irq, "irq_o with other bit enabled");
    apb_write(IRQ_ENABLE, 32'h2);
    wait_cycles(2);
    check(irq, "irq_o not raised");
    apb_write(IRQ_STATUS, 32'h1);
    expect_read(IRQ_STATUS, 32'h2, "W1C of a clear bit");
    apb_write(IRQ_STATUS, 32'h0);
    expect_read(IRQ_STATUS, 32'h2, "W1C of zero");
    apb_write(IRQ_STATUS, 32'h2);
    expect_read(IRQ_STATUS, 0, "W1C of RECOVERY");
    wait_cycles(2);
    check(!irq, "irq_o not lowered");

    // every source of ECC_UNCORR
    apb_write(IRQ_ENABLE, 32'h1);
    for (int source = 0; source < 3; source++) begin
      @(negedge clk);
      case (source)
        0: ecc_uncorr = 1'b1;
        1: port_evt[1] = evt_bit(10);
        default: hs_drop[NP-1] = 1'b1;
      endcase
      @(negedge clk);
      ecc_uncorr = 1'b0;
      port_evt[1] = '0;
      hs_drop = '0;
      wait_cycles(2);
      check(irq, $sformatf("irq_o for ECC_UNCORR source %0d", source));
      expect_read(IRQ_STATUS, 32'h1, $sformatf("ECC_UNCORR source %0d", source));
      apb_write(IRQ_STATUS, 32'h1);
      wait_cycles(2);
      check(!irq, "irq_o after ECC_UNCORR clear");
    end
    exp_port[1][10] += 1;
    exp_global[HS_DROP_INDEX] += 1;

    // an event in the cycle of the clear stays set
    fork
      apb_write(IRQ_STATUS, IRQ_ALL);
      begin
        @(negedge clk);
        port_evt[0] = evt_bit(4);
        @(negedge clk);
        port_evt[0] = '0;
      end
    join
    exp_port[0][4] += 1;
    expect_read(IRQ_STATUS, 32'h2, "event during W1C");
    apb_write(IRQ_STATUS, IRQ_ALL);
    apb_write(IRQ_ENABLE, 0);
    check_counters("after irq");
  endtask

  // transmit mailbox

  task automatic send_packet(input logic [4:0] kind, input logic [2:0] tt, input int len,
                             input bit has_dpp, input int words, output logic [2:0][31:0] hdr,
                             output byte data[$]);
    logic [31:0] word;
    hdr  = make_hdr(kind, tt);
    data = {};
    for (int i = 0; i < 3; i++) apb_write(MBX_TX_HDR0 + 12'(4 * i), hdr[i]);
    apb_write(MBX_TX_INFO, {15'd0, has_dpp, 5'd0, 11'(len)});
    for (int w = 0; w < words; w++) begin
      word = $urandom;
      for (int b = 0; b < 4; b++) data.push_back(byte'(word[8*b+:8]));
      apb_write(MBX_TX_DATA, word);
    end
    apb_write(MBX_TX_CTRL, 1);
  endtask

  task automatic check_sent(input logic [2:0][31:0] hdr, input int len, input bit has_dpp,
                            input lnh_class_e cls, input byte data[$], input bit short_stream,
                            input string what);
    lnh_rx_pkt_t pkt;
    int bytes;
    for (int i = 0; i < 50 && tx_pkts.size() == 0; i++) @(negedge clk);
    check(tx_pkts.size() == 1, $sformatf("%s: %0d headers sent", what, tx_pkts.size()));
    check(tx_binds.size() == 1, $sformatf("%s: %0d binds", what, tx_binds.size()));
    if (tx_pkts.size() != 1 || tx_binds.size() != 1) return;
    pkt = tx_pkts.pop_front();
    check(pkt.entry.hdr == hdr, {what, ": header words"});
    check(pkt.entry.has_dpp == has_dpp && int'(pkt.entry.len) == len && pkt.entry.len_ok, {
          what, ": has_dpp, len or len_ok"});
    check(pkt.entry.cls == cls, {what, ": class"});
    check(int'(pkt.entry.src) == CTL && int'(pkt.slot) == CTL_SLOT, {what, ": src or slot"});
    check(!pkt.entry.df && !pkt.entry.dl, {what, ": df or dl set"});
    check(
        tx_binds[0].accept && tx_binds[0].has_dpp == has_dpp &&
              int'(tx_binds[0].slot) == CTL_SLOT,
        {what, ": bind fields"});
    if (!has_dpp) begin
      check(tx_beats.size() == 0, {what, ": beats without DPP"});
    end else begin
      bytes = 0;
      foreach (tx_beats[i]) begin
        check(tx_beats[i].first == (i == 0), {what, ": first flag"});
        check(tx_beats[i].last == (i == tx_beats.size() - 1), {what, ": last flag"});
        check(tx_beats[i].tag == tx_binds[0].tag, {what, ": tag"});
        check(tx_beats[i].bad == (short_stream && tx_beats[i].last), {what, ": bad flag"});
        check(tx_beats[i].count <= 4 && (tx_beats[i].last || tx_beats[i].count == 4), {
              what, ": beat count"});
        for (int b = 0; b < int'(tx_beats[i].count); b++) begin
          check(tx_beats[i].data[b] == data[bytes], $sformatf("%s: byte %0d", what, bytes));
          bytes++;
        end
      end
      check(short_stream ? bytes < len : bytes == len, $sformatf(
            "%s: %0d bytes in the stream for length %0d", what, bytes, len));
    end
    tx_binds = {};
    tx_beats = {};
  endtask

  task automatic finish_send(input string what);
    logic [31:0] data;
    apb_read(MBX_TX_STATUS, data);
    check(data == 1, {what, ": BUSY not set after send"});
    wait_cycles(20);
    expect_read(MBX_TX_STATUS, 1, {what, ": BUSY dropped before the slot was freed"});
    expect_read(IRQ_STATUS, 0, {what, ": MBX_TX_DONE before free"});
    pulse_slot_free();
    expect_read(MBX_TX_STATUS, 0, {what, ": BUSY after free"});
    expect_read(IRQ_STATUS, 32'h8, {what, ": MBX_TX_DONE"});
    apb_write(IRQ_STATUS, 32'h8);
  endtask

  task automatic test_mbx_tx();
    logic [2:0][31:0] hdr;
    byte data[$];
    logic [31:0] value;
    bit err;

    // transaction packet
    send_packet(LNH_TYPE_TP, 3'd0, 0, 1'b0, 0, hdr, data);
    check_sent(hdr, 0, 1'b0, LNH_CLS_T1, data, 1'b0, "TP");
    finish_send("TP");

    // nonperiodic data packet, words past the length are dropped
    send_packet(LNH_TYPE_DPH, 3'd3, 13, 1'b1, 5, hdr, data);
    check_sent(hdr, 13, 1'b1, LNH_CLS_T2, data, 1'b0, "DPH 13 bytes");

    // nothing is taken while busy
    apb_write(MBX_TX_DATA, 32'h1234_5678);
    apb_write(MBX_TX_CTRL, 1);
    wait_cycles(10);
    check(tx_pkts.size() == 0 && tx_beats.size() == 0 && tx_binds.size() == 0,
          "data or send taken while BUSY");
    finish_send("DPH 13 bytes");

    // periodic TT makes it Type 1, full slot
    apb_write(TT_PERIODIC, 32'h20);
    send_packet(LNH_TYPE_DPH, 3'd5, 1024, 1'b1, 256, hdr, data);
    check_sent(hdr, 1024, 1'b1, LNH_CLS_T1, data, 1'b0, "DPH 1024 bytes");
    finish_send("DPH 1024 bytes");
    send_packet(LNH_TYPE_DPH, 3'd4, 8, 1'b1, 2, hdr, data);
    check_sent(hdr, 8, 1'b1, LNH_CLS_T2, data, 1'b0, "DPH TT 4");
    finish_send("DPH TT 4");
    apb_write(TT_PERIODIC, 0);

    // empty DPP
    send_packet(LNH_TYPE_DPH, 3'd1, 0, 1'b1, 0, hdr, data);
    check_sent(hdr, 0, 1'b1, LNH_CLS_T2, data, 1'b0, "DPH empty");
    finish_send("DPH empty");

    // send before the data is complete
    send_packet(LNH_TYPE_DPH, 3'd1, 12, 1'b1, 1, hdr, data);
    check_sent(hdr, 12, 1'b1, LNH_CLS_T2, data, 1'b1, "DPH short");
    finish_send("DPH short");

    apb_access(1'b0, MBX_TX_STATUS, '0, value, err);
    check(!err && value == 0, "MBX_TX_STATUS at end");
  endtask

  // receive mailbox

  task automatic queue_rx(input int slot, input logic [4:0] kind, input int len, input bit has_dpp,
                          input bit bad_hdr, input bit bad_dpp);
    lnh_hentry_t entry;
    entry = '0;
    entry.hdr = make_hdr(kind, 3'($urandom));
    entry.has_dpp = has_dpp;
    entry.len = 11'(len);
    entry.len_ok = 1'b1;
    hs_mem[slot] = entry;
    hs_bad[slot] = bad_hdr;
    pool_bad[slot] = bad_dpp;
    for (int i = 0; i < len; i++) pool_mem[slot][i] = byte'($urandom);
    @(negedge clk);
    slot_stat[slot] = '0;
    slot_stat[slot].closed = !has_dpp;
    enq = '0;
    enq.desc = LNH_DESC_W'(2 * slot);
    enq.has_dpp = has_dpp;
    enq_valid = 1'b1;
    @(negedge clk);
    enq_valid = 1'b0;
  endtask

  task automatic close_slot(input int slot, input int len, input bit bad_dpp);
    @(negedge clk);
    slot_stat[slot].closed = 1'b1;
    slot_stat[slot].len = 11'(len);
    slot_stat[slot].bad = bad_dpp;
  endtask

  task automatic wait_rx_valid(input string what);
    logic [31:0] info;
    for (int i = 0; i < 40; i++) begin
      apb_read(MBX_RX_INFO, info);
      if (info[31]) return;
    end
    fail({what, ": MBX_RX_INFO.VALID never set"});
  endtask

  task automatic read_rx(input int slot, input int len, input bit has_dpp, input bit bad_dpp,
                         input int words, input string what);
    logic [31:0] value;
    logic [31:0] expected;
    int releases_before;
    int aborts_before;
    wait_rx_valid(what);
    expect_read(IRQ_STATUS, 32'h4, {what, ": MBX_RX irq"});
    for (int i = 0; i < 3; i++)
      expect_read(MBX_RX_HDR0 + 12'(4 * i), hs_mem[slot].hdr[i], {what, ": header"});
    expect_read(MBX_RX_INFO, {1'b1, 13'd0, bad_dpp, has_dpp, 5'd0, 11'(has_dpp ? len : 0)}, {
                what, ": info"});
    for (int w = 0; w < words; w++) begin
      expected = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < len) expected[8*b+:8] = pool_mem[slot][4*w+b];
      apb_read(MBX_RX_DATA, value);
      check(value == expected, $sformatf(
            "%s: data word %0d read %08h expected %08h", what, w, value, expected));
    end
    releases_before = releases.size();
    aborts_before   = rd_aborts;
    apb_write(MBX_RX_CTRL, 1);
    wait_cycles(2);
    check(releases.size() == releases_before + 1 && int'(releases[$]) == 2 * slot, {
          what, ": release"});
    check(
        rd_aborts == aborts_before + ((has_dpp && 4 * words < len) || (has_dpp && len == 0 && words == 0) ? 1 : 0),
        {what, ": abort"});
    if (has_dpp)
      check(int'(last_rd_req.slot) == slot && int'(last_rd_req.len) == len, {what, ": read request"
            });
    apb_write(IRQ_STATUS, 32'h4);
  endtask

  task automatic test_mbx_rx();
    logic [31:0] value;
    int requests;

    // header only
    queue_rx(0, LNH_TYPE_TP, 0, 1'b0, 1'b0, 1'b0);
    read_rx(0, 0, 1'b0, 1'b0, 0, "rx TP");
    expect_read(MBX_RX_INFO, 0, "rx info after release");
    expect_read(IRQ_STATUS, 0, "rx irq after release");

    // data held back until the DPP is complete
    requests = rd_requests;
    queue_rx(1, LNH_TYPE_DPH, 37, 1'b1, 1'b0, 1'b0);
    for (int i = 0; i < 10; i++) begin
      apb_read(MBX_RX_INFO, value);
      check(!value[31], "rx VALID before the DPP was complete");
    end
    check(rd_requests == requests, "pool read before the DPP was complete");
    close_slot(1, 37, 1'b0);
    read_rx(1, 37, 1'b1, 1'b0, 11, "rx DPH 37 bytes");
    expect_read(MBX_RX_DATA, 0, "rx data after the end");

    // released part way, bad DPP
    queue_rx(2, LNH_TYPE_DPH, 64, 1'b1, 1'b0, 1'b1);
    close_slot(2, 64, 1'b1);
    read_rx(2, 64, 1'b1, 1'b1, 3, "rx DPH released early");

    // three queued packets leave in order
    queue_rx(0, LNH_TYPE_DPH, 8, 1'b1, 1'b0, 1'b0);
    queue_rx(2, LNH_TYPE_TP, 0, 1'b0, 1'b0, 1'b0);
    queue_rx(1, LNH_TYPE_DPH, 1024, 1'b1, 1'b0, 1'b0);
    close_slot(1, 1024, 1'b0);
    close_slot(0, 8, 1'b0);
    read_rx(0, 8, 1'b1, 1'b0, 2, "rx queued first");
    read_rx(2, 0, 1'b0, 1'b0, 0, "rx queued second");
    read_rx(1, 1024, 1'b1, 1'b0, 256, "rx queued third");

    // empty DPP
    queue_rx(1, LNH_TYPE_DPH, 0, 1'b1, 1'b0, 1'b0);
    close_slot(1, 0, 1'b0);
    read_rx(1, 0, 1'b1, 1'b0, 1, "rx empty DPP");

    // a read that finds no beat waits for it with pready low
    queue_rx(0, LNH_TYPE_DPH, 16, 1'b1, 1'b0, 1'b0);
    close_slot(0, 16, 1'b0);
    wait_rx_valid("rx late beat");
    reader_hold = 1'b1;
    expect_read(MBX_RX_DATA, {pool_mem[0][3], pool_mem[0][2], pool_mem[0][1], pool_mem[0][0]},
                "rx late beat: word 0");
    wait_cycles(4);
    rx_data_waits = 0;
    fork
      begin
        wait_cycles(6);
        reader_hold = 1'b0;
      end
    join_none
    expect_read(MBX_RX_DATA, {pool_mem[0][7], pool_mem[0][6], pool_mem[0][5], pool_mem[0][4]},
                "rx late beat: word 1 after the wait");
    check(rx_data_waits >= 5, "rx late beat: read did not wait for its beat");
    for (int w = 2; w < 4; w++) begin
      expect_read(MBX_RX_DATA, {
                  pool_mem[0][4*w+3], pool_mem[0][4*w+2], pool_mem[0][4*w+1], pool_mem[0][4*w]},
                  $sformatf("rx late beat: word %0d", w));
    end
    apb_write(MBX_RX_CTRL, 1);
    wait_cycles(2);
    check(int'(releases[$]) == 0, "rx late beat: release");
    apb_write(IRQ_STATUS, 32'h4);

    // uncorrectable header is dropped without being shown
    queue_rx(2, LNH_TYPE_TP, 0, 1'b0, 1'b1, 1'b0);
    wait_cycles(20);
    expect_read(MBX_RX_INFO, 0, "rx bad header shown");
    check(releases.size() > 0 && int'(releases[$]) == 4, "bad header not released");
    expect_read(IRQ_STATUS, 32'h1, "ECC_UNCORR for a bad header");
    apb_write(IRQ_STATUS, IRQ_ALL);
    exp_global[HS_DROP_INDEX] += 1;
    check_counters("after rx");

    // release with nothing waiting does nothing
    requests = releases.size();
    apb_write(MBX_RX_CTRL, 1);
    wait_cycles(2);
    check(releases.size() == requests, "release with nothing waiting");
  endtask

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    apb_req      = '0;
    link         = '0;
    up_lanes     = LNH_X1;
    port_evt     = '0;
    hs_drop      = '0;
    misroute     = 1'b0;
    itp_drop     = 1'b0;
    lmp_tx_ready = 1'b0;
    lmp_rx       = '0;
    lmp_rx_valid = '0;
    for (int p = 0; p < int'(NP); p++) lmp_state[p] = LNH_LMP_IDLE;
    slot_free  = 1'b0;
    slot_stat  = '0;
    enq        = '0;
    enq_valid  = 1'b0;
    ecc_uncorr = 1'b0;
    for (int p = 0; p < int'(NP); p++) begin
      link[p] = '{state: LNH_LS_U0, speed: LNH_GEN2};
      for (int k = 0; k < int'(PORT_CNTS); k++) exp_port[p][k] = 0;
    end
    for (int g = 0; g < int'(GLOBAL_CNTS); g++) exp_global[g] = 0;
    tx_probe_hdr0 = '0;

    test_reset_access();
    test_reset_values();
    test_tick();
    test_read_write();
    apb_read(MBX_TX_HDR0, tx_probe_hdr0);
    test_unmapped();
    test_port_state();
    test_port_change();
    test_lmp_state();
    test_retrain();
    clear_link_change();
    test_counters();
    test_read_race();
    test_irq();
    test_saturation();
    test_mbx_tx();
    test_mbx_rx();
    test_lpm_cfg();
    test_lmp_payload();
    test_lmp_tx();
    test_lmp_rx();

    // reset in the middle of a transmit, then an access in the first cycle after it
    apb_write(MBX_TX_INFO, 32'h0001_0010);
    apb_write(MBX_TX_DATA, 32'hA5A5_A5A5);
    apb_write(LMP_TX_CTRL, 0);
    apb_write(LPM_CFG, 32'h0019_FFFF);
    lmp_src[1].push_back(random_lmp());
    wait_cycles(3);
    check(lmp_tx_valid && lmp_queued == 1, "LMPs pending before reset");
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    check(!apb_rsp.pready && !irq && !tick && !bind_valid && !dpp_valid && !ctl_pkt_valid,
          "outputs active during reset");
    check(!lmp_tx_valid && lpm_cfg == '0 && lmp_rx_ready == '0, "LMP outputs active during reset");
    // a state that differs from before the reset is not a change once reset ends
    link[2].state = LNH_LS_RECOVERY;
    // the setup cycle below is the first cycle after reset
    @(posedge clk);
    #2 rst_n = 1'b1;
    tx_binds = {};
    tx_beats = {};
    tx_pkts  = {};
    expect_read(MBX_TX_INFO, 0, "MBX_TX_INFO after reset");
    expect_read(US_CYCLES, 450, "US_CYCLES after reset");
    expect_read(MBX_TX_STATUS, 0, "MBX_TX_STATUS after reset");
    expect_read(PORT_CHANGE, 0, "PORT_CHANGE after reset");
    expect_read(LMP_TX_STATUS, 0, "LMP_TX_STATUS after reset");
    expect_read(LMP_RX_INFO, 0, "LMP_RX_INFO after reset");
    expect_read(LPM_CFG, 0, "LPM_CFG after reset");
    apb_write(MBX_TX_CTRL, 1);
    check_sent('0, 0, 1'b0, LNH_CLS_T1, tx_beats_none, 1'b0, "send after reset");

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
