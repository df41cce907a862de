module lnh_tb_top;

  import lnh_pkg::*;
  import lnh_tb_pkg::*;

`ifdef LNH_TB_LARGE
  localparam lnh_cfg_t Cfg = LNH_CFG_LARGE;
`else
  localparam lnh_cfg_t Cfg = LNH_CFG_SMALL;
`endif
  localparam int NumDs = int'(Cfg.num_ds);
  localparam int NumPorts = NumDs + 1;
  localparam int HubAddr = 5;

  // registers
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegBuild = 12'h004;
  localparam bit [11:0] RegHubCfg = 12'h010;
  localparam bit [11:0] RegUsCycles = 12'h014;
  localparam bit [11:0] RegTtPeriodic = 12'h018;
  localparam bit [11:0] RegType2Wait = 12'h01c;
  localparam bit [11:0] RegCutLines = 12'h020;
  localparam bit [11:0] RegIdleUs = 12'h024;
  localparam bit [11:0] RegPortRetrain = 12'h040;
  localparam bit [11:0] RegPortState = 12'h044;
  localparam bit [11:0] RegIrqStatus = 12'h050;
  localparam bit [11:0] RegIrqEnable = 12'h054;
  localparam bit [11:0] RegMisroute = 12'h060;
  localparam bit [11:0] RegItpDrop = 12'h064;
  localparam bit [11:0] RegLmpDrop = 12'h068;
  localparam bit [11:0] RegPortBase = 12'h100;
  localparam bit [11:0] CntHdrErr = 12'h00;
  localparam bit [11:0] CntSeqErr = 12'h04;
  localparam bit [11:0] CntLbadSent = 12'h08;
  localparam bit [11:0] CntReplay = 12'h0c;
  localparam bit [11:0] CntRecovery = 12'h10;
  localparam bit [11:0] CntNoCredit = 12'h14;
  localparam bit [11:0] CntLcmdDrop = 12'h18;
  localparam bit [11:0] CntDppBad = 12'h1c;
  localparam bit [11:0] RegMbxTxHdr0 = 12'h300;
  localparam bit [11:0] RegMbxTxInfo = 12'h30c;
  localparam bit [11:0] RegMbxTxData = 12'h310;
  localparam bit [11:0] RegMbxTxCtrl = 12'h314;
  localparam bit [11:0] RegMbxTxStatus = 12'h318;
  localparam bit [11:0] RegMbxRxHdr0 = 12'h320;
  localparam bit [11:0] RegMbxRxInfo = 12'h32c;
  localparam bit [11:0] RegMbxRxData = 12'h330;
  localparam bit [11:0] RegMbxRxCtrl = 12'h334;

  bit clk = 1'b0;
  bit rst_n = 1'b1;
  always #1111ps clk = !clk;

  // the reset needs a falling edge so that flops leave their random initial values
  initial #100ps rst_n = 1'b0;

  always @(negedge rst_n) begin
    lnh_tb_us_cycles = 450;
    lnh_tb_idle_us = 10;
    lnh_tb_timers_set_at = lnh_tb_now;
  end

  // every port in port 0's eight-lane form, downstream ports in lanes 0 to 3
  lnh_up_rx_sym_t rx_sym[NumPorts];
  lnh_up_tx_sym_t tx_sym[NumPorts];
  logic [NumDs:0] tx_ready;
  lnh_up_link_status_t link[NumPorts];
  lnh_link_req_e link_req[NumPorts];
  lnh_apb_req_t apb_req;
  lnh_apb_rsp_t apb_rsp;
  logic irq;

  lnh_up_tx_sym_t up_tx_sym;
  lnh_link_req_e up_link_req;
  lnh_rx_sym_t [NumDs:1] ds_rx_sym;
  lnh_tx_sym_t [NumDs:1] ds_tx_sym;
  lnh_link_status_t [NumDs:1] ds_link;
  lnh_link_req_e [NumDs:1] ds_link_req;

  function automatic lnh_up_tx_sym_t widen_tx(lnh_tx_sym_t narrow);
    lnh_up_tx_sym_t wide;
    wide = '0;
    wide.valid = narrow.valid;
    wide.count = 4'(narrow.count);
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      wide.word.data[lane] = narrow.word.data[lane];
      wide.word.kind[lane] = narrow.word.kind[lane];
    end
    return wide;
  endfunction

  function automatic lnh_rx_sym_t narrow_rx(lnh_up_rx_sym_t wide);
    lnh_rx_sym_t narrow;
    narrow.valid = wide.valid;
    for (int lane = 0; lane < LNH_LANES; lane++) begin
      narrow.word.data[lane] = wide.word.data[lane];
      narrow.word.kind[lane] = wide.word.kind[lane];
    end
    return narrow;
  endfunction

  always_comb begin
    tx_sym[0] = up_tx_sym;
    link_req[0] = up_link_req;
    for (int p = 1; p <= NumDs; p++) begin
      ds_rx_sym[p] = narrow_rx(rx_sym[p]);
      ds_link[p] = '{state: link[p].state, speed: link[p].speed};
      tx_sym[p] = widen_tx(ds_tx_sym[p]);
      link_req[p] = ds_link_req[p];
    end
  end

`ifdef LNH_TB_LARGE
  lnh_hub_large dut (
`else
  lnh_hub_small dut (
`endif
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .up_rx_sym_i  (rx_sym[0]),
      .up_tx_sym_o  (up_tx_sym),
      .up_tx_ready_i(tx_ready[0]),
      .up_link_i    (link[0]),
      .up_link_req_o(up_link_req),
      .ds_rx_sym_i  (ds_rx_sym),
      .ds_tx_sym_o  (ds_tx_sym),
      .ds_tx_ready_i(tx_ready[NumDs:1]),
      .ds_link_i    (ds_link),
      .ds_link_req_o(ds_link_req),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .irq_o        (irq)
  );

  string name = "top";
  string test = "";
  int unsigned watchdog = 2_000_000;
  int unsigned seed = 1;
  int count = 0;
  int trace_port = -1;

  lnh_tb_sb sb;
  lnh_tb_port ports[NumPorts];
  bit running = 1'b0;
  bit apb_busy = 1'b0;
  bit mailbox_on = 1'b0;
  bit apb_timing_check = 1'b1;
  int depth = 0;
  int mailbox_received;
  int mailbox_serial;
  int mailbox_bad;

  function automatic void fail(string text);
    sb.error(text);
  endfunction

  task automatic cycles(int count_of);
    repeat (count_of) @(negedge clk);
  endtask

  // port models, stepped at the falling edge
  always @(negedge clk) begin
    if (running) begin
      lnh_tb_now++;
      for (int p = 0; p < NumPorts; p++) begin
        ports[p].advance(link_req[p]);
        rx_sym[p] = ports[p].rx_word();
        tx_ready[p] = ports[p].pcs.tx_ready();
        link[p] = ports[p].status();
      end
      #1ps;
      for (int p = 0; p < NumPorts; p++) begin
        if (tx_sym[p].valid && tx_ready[p]) begin
          if (trace_port == p) begin
            string text;
            text = "";
            for (int lane = 0; lane < int'(tx_sym[p].count); lane++) begin
              text = {text, $sformatf(" %s:%02h", tx_sym[p].word.kind[lane].name(), tx_sym[p].word.data[lane])};
            end
            $display("%0d trace port %0d:%s", lnh_tb_now, p, text);
          end
          ports[p].take(tx_sym[p].word, int'(tx_sym[p].count));
        end
        ports[p].watch(tx_sym[p].valid, tx_ready[p], rst_n);
      end
    end
  end

  // apb

  task automatic apb_access(bit write, bit [11:0] address, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit slverr);
    int waits = 0;
    while (apb_busy) @(negedge clk);
    apb_busy = 1'b1;
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hf;
    apb_req.pprot = 3'd0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    forever begin
      #1ps;
      if (apb_rsp.pready) break;
      @(negedge clk);
      waits++;
      if (waits > 10000) begin
        fail($sformatf("APB access to %03h never completed", address));
        break;
      end
    end
    if (waits != 0 && apb_timing_check && rst_n) begin
      fail($sformatf("APB access to %03h took %0d extra cycles", address, waits));
    end
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic reg_write(bit [11:0] address, bit [31:0] value);
    bit [31:0] unused;
    bit slverr;
    apb_access(1'b1, address, value, unused, slverr);
    if (slverr) fail($sformatf("write to %03h answered with pslverr", address));
    if (address == RegUsCycles || address == RegIdleUs) begin
      if (address == RegUsCycles) lnh_tb_us_cycles = int'(value[9:0]);
      else lnh_tb_idle_us = int'(value[15:0]);
      lnh_tb_timers_set_at = lnh_tb_now;
    end
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] value);
    bit slverr;
    apb_access(1'b0, address, 32'd0, value, slverr);
    if (address == RegIrqStatus) sb.cov.irq_status(value);
    if (slverr) fail($sformatf("read of %03h answered with pslverr", address));
  endtask

  task automatic counter(int port, bit [11:0] offset, output int value);
    bit [31:0] word;
    reg_read(RegPortBase + 12'(64 * port) + offset, word);
    value = int'(word[15:0]);
  endtask

  // configuration

  task automatic configure(int hub_depth, bit depth_valid, int tt_periodic = 0);
    depth = hub_depth;
    reg_write(RegHubCfg, {17'd0, 7'(HubAddr), 4'd0, depth_valid, 3'(hub_depth)});
    reg_write(RegTtPeriodic, 32'(tt_periodic));
    lnh_ref_config(hub_depth, int'(depth_valid), HubAddr, tt_periodic);
    for (int p = 0; p < NumPorts; p++) ports[p].agent.depth = hub_depth;
  endtask

  // +up_mode=2x2 (or 1x1, 2x1, 1x2) puts port 0 in that mode whatever the test chose
  string up_mode = "";

  task automatic set_speeds(bit [7:0] gen2_mask);
    for (int p = 0; p < NumPorts; p++) ports[p].set_speed(gen2_mask[p]);
    if (up_mode != "") void'(ports[0].set_mode(up_mode[0] == "2", up_mode[2] == "2"));
  endtask

  function automatic bit port_ready(int p);
    return ports[p].link.up && !ports[p].link.awaiting_entry && ports[p].ltssm.state == LNH_LS_U0 &&
        ports[p].link.lmp.may_send_traffic();
  endfunction

  task automatic wait_ready(int first, int last, int limit = 50_000);
    int waited = 0;
    for (int p = first; p <= last; p++) begin
      while (!port_ready(p)) begin
        cycles(1);
        if (++waited > limit) begin
          fail($sformatf("port %0d did not reach U0 with the advertisement done", p));
          return;
        end
      end
    end
  endtask

  task automatic core_reset(int low_cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    sb.flush_all();
    sb.tolerate_deferrals = 1;
    cycles(low_cycles);
    rst_n <= 1'b1;
  endtask

  // reset, then wait until the deassertion has taken effect
  task automatic start_hub(bit [7:0] gen2_mask, int hub_depth = 0, bit upstream_first = 0);
    bit [31:0] value;
    void'($value$plusargs("speeds=%h", gen2_mask));
    set_speeds(gen2_mask);
    if (upstream_first) for (int p = 1; p < NumPorts; p++) ports[p].ltssm.train_enable = 0;
    running = 1'b1;
    cycles(20);
    rst_n <= 1'b1;
    cycles(2);
    reg_read(RegId, value);
    if (value != 32'h4c4e_4801) fail($sformatf("ID reads %08h", value));
    reg_read(RegBuild, value);
    if (value[3:0] != 4'(NumDs)) fail($sformatf("BUILD reports %0d downstream ports", value[3:0]));
    configure(hub_depth, 1'b1);
    if (upstream_first) begin
      wait_ready(0, 0);
      for (int p = 1; p < NumPorts; p++) ports[p].ltssm.train_enable = 1;
    end
    wait_ready(0, NumDs);
  endtask

  // mailbox toward the controller, polled over apb

  task automatic mailbox_drain_one(output bit found);
    bit [31:0] info;
    bit [31:0] words[3];
    bit [31:0] data_word;
    lnh_tb_packet packet;
    int length;
    reg_read(RegMbxRxInfo, info);
    found = info[31];
    if (!found) return;
    for (int i = 0; i < 3; i++) reg_read(RegMbxRxHdr0 + 12'(4 * i), words[i]);
    packet = new();
    packet.dw0 = words[0];
    packet.dw1 = words[1];
    packet.dw2 = words[2];
    packet.cls = lnh_ref_class(words[0], words[1]);
    sb.delivered(ControllerPort, packet);
    mailbox_received++;
    if (info[16]) begin
      length = int'(info[10:0]);
      packet.data = new[length];
      for (int i = 0; i < (length + 3) / 4; i++) begin
        reg_read(RegMbxRxData, data_word);
        for (int b = 0; b < 4; b++) if (4 * i + b < length) packet.data[4*i+b] = data_word[8*b+:8];
      end
      packet.dpp_status = info[17] ? DppCrc : DppGood;
      if (info[17]) mailbox_bad++;
      sb.dpp(ControllerPort, packet);
    end
    reg_write(RegMbxRxCtrl, 32'd1);
  endtask

  initial begin
    bit found;
    forever begin
      cycles(200);
      if (mailbox_on && rst_n) begin
        do mailbox_drain_one(found); while (found && mailbox_on);
      end
    end
  end

  task automatic mailbox_send(int length, bit has_dpp);
    lnh_tb_packet packet;
    bit [31:0] status;
    int waited = 0;
    do begin
      reg_read(RegMbxTxStatus, status);
      if (++waited > 5000) begin
        fail("MBX_TX_STATUS stayed busy");
        return;
      end
    end while (status[0]);
    packet = new();
    packet.dw0 = {7'(HubAddr), 20'd0, has_dpp ? TypeDph : TypeTp};
    packet.dw1 = {16'(length), 16'd0};
    mailbox_serial++;
    packet.dw2 = {4'd8, 28'(mailbox_serial)};
    packet.cls = lnh_ref_class(packet.dw0, packet.dw1);
    reg_write(RegMbxTxHdr0, packet.dw0);
    reg_write(RegMbxTxHdr0 + 12'd4, packet.dw1);
    reg_write(RegMbxTxHdr0 + 12'd8, packet.dw2);
    reg_write(RegMbxTxInfo, {15'd0, has_dpp, 5'd0, 11'(length)});
    if (has_dpp) begin
      for (int i = 0; i < (length + 3) / 4; i++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = lnh_tb_payload(packet.dw2, 4 * i + b);
        reg_write(RegMbxTxData, word);
      end
    end
    sb.sent(ControllerPort, packet);
    reg_write(RegMbxTxCtrl, 32'd1);
  endtask

  // traffic helpers

  function automatic int open_transfers();
    int total = 0;
    for (int p = 0; p < NumPorts; p++) total += ports[p].agent.outstanding.size() + ports[p].link.backlog();
    return total;
  endfunction

  task automatic wait_idle(int limit, string where);
    int waited = 0;
    while (open_transfers() != 0) begin
      cycles(1);
      if (++waited > limit) begin
        fail($sformatf("%s: %0d transfers still open after %0d cycles", where, open_transfers(), limit));
        return;
      end
    end
    cycles(2000);
  endtask

  // transfers started before a reset may be lost with the headers the hub discards
  task automatic wait_idle_since(int unsigned since, int limit, string where);
    int waited = 0;
    int open;
    do begin
      open = 0;
      for (int p = 0; p < NumPorts; p++) open += ports[p].agent.open_since(since) + ports[p].link.backlog();
      if (open == 0) break;
      cycles(1);
    end while (++waited <= limit);
    if (open != 0) fail($sformatf("%s: %0d transfers still open after %0d cycles", where, open, limit));
    cycles(2000);
    for (int p = 0; p < NumPorts; p++) ports[p].agent.outstanding.delete();
  endtask

  task automatic check_counters_zero(string where);
    int value;
    for (int p = 0; p < NumPorts; p++) begin
      counter(p, CntHdrErr, value);
      if (value != 0) fail($sformatf("%s: HDR_ERR of port %0d is %0d", where, p, value));
      counter(p, CntNoCredit, value);
      if (value != 0) fail($sformatf("%s: NO_CREDIT of port %0d is %0d", where, p, value));
      counter(p, CntRecovery, value);
      if (value != 0) fail($sformatf("%s: RECOVERY of port %0d is %0d", where, p, value));
    end
  endtask

  task automatic check_partners(string where);
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].link.lgood_errors != 0) fail($sformatf("%s: port %0d partner saw LGOOD out of order", where, p));
      if (ports[p].link.lcrd_errors != 0) fail($sformatf("%s: port %0d partner saw a bad LCRD", where, p));
      if (ports[p].link.lbad_sent != 0) fail($sformatf("%s: port %0d partner sent LBAD", where, p));
    end
  endtask

  `include "lnh_tb_tests.svh"
  `include "lnh_tb_tests_link.svh"
  `include "lnh_tb_tests_itp.svh"
  `include "lnh_tb_tests_stress.svh"
  `include "lnh_tb_tests_loss.svh"
  `include "lnh_tb_tests_cut.svh"
  `include "lnh_tb_tests_cov.svh"
  `include "lnh_tb_tests_hop.svh"
  `include "lnh_tb_tests_closure.svh"
  `include "lnh_tb_tests_stall.svh"
  `include "lnh_tb_tests_ecc_load.svh"

  // reset behaviour seen at the ports, from the second cycle because the event-driven model of an
  // asynchronous reset only acts on an edge
  bit reset_checks = 1'b0;
  initial begin
    repeat (2) @(posedge clk);
    reset_checks = 1'b1;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_reset_checks
    assert property (@(posedge clk) reset_checks && !rst_n |-> !tx_sym[p].valid)
    else fail($sformatf("port %0d tx valid during reset", p));
    assert property (@(posedge clk) reset_checks && !rst_n |-> link_req[p] == LNH_REQ_RETRAIN)
    else fail($sformatf("port %0d link request is not RETRAIN during reset", p));
  end
  assert property (@(posedge clk) reset_checks && !rst_n |-> !irq && !apb_rsp.pready)
  else fail("irq or pready high during reset");

  // test groups
  bit tests_go = 1'b0;
  bit test_claimed = 1'b0;
  bit tests_done = 1'b0;

  // routing and recovery
  initial begin
    wait (tests_go);
    case (test)
      "top_smoke": begin
        test_claimed = 1'b1;
        test_smoke();
        tests_done = 1'b1;
      end
      "top_routing": begin
        test_claimed = 1'b1;
        test_routing();
        tests_done = 1'b1;
      end
      "top_errors": begin
        test_claimed = 1'b1;
        test_errors();
        tests_done = 1'b1;
      end
      "top_reset": begin
        test_claimed = 1'b1;
        test_reset();
        tests_done = 1'b1;
      end
      "top_defer": begin
        test_claimed = 1'b1;
        test_defer();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // random traffic
  initial begin
    wait (tests_go);
    case (test)
      "top_random", "top_random_lpm": begin
        test_claimed = 1'b1;
        power_mix = test == "top_random_lpm";
        test_random();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // targets and timers
  initial begin
    wait (tests_go);
    case (test)
      "top_perf": begin
        test_claimed = 1'b1;
        test_perf();
        tests_done = 1'b1;
      end
      "top_ack_latency": begin
        test_claimed = 1'b1;
        test_ack_latency();
        tests_done = 1'b1;
      end
      "top_goodput", "top_goodput_lpm": begin
        test_claimed = 1'b1;
        power_mix = test == "top_goodput_lpm";
        test_goodput();
        tests_done = 1'b1;
      end
      "top_slow_egress": begin
        test_claimed = 1'b1;
        test_slow_egress();
        tests_done = 1'b1;
      end
      "top_timers": begin
        test_claimed = 1'b1;
        test_timers();
        tests_done = 1'b1;
      end
      "top_idle": begin
        test_claimed = 1'b1;
        test_idle();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // registers and scheduling
  initial begin
    wait (tests_go);
    case (test)
      "top_irq": begin
        test_claimed = 1'b1;
        test_irq();
        tests_done = 1'b1;
      end
      "top_egress_down": begin
        test_claimed = 1'b1;
        test_egress_down();
        tests_done = 1'b1;
      end
      "top_type2_wait": begin
        test_claimed = 1'b1;
        test_type2_wait();
        tests_done = 1'b1;
      end
      "top_cut_lines": begin
        test_claimed = 1'b1;
        test_cut_lines();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // link management
  initial begin
    wait (tests_go);
    case (test)
      "top_lmp": begin
        test_claimed = 1'b1;
        test_lmp();
        tests_done = 1'b1;
      end
      "top_lpm": begin
        test_claimed = 1'b1;
        test_lpm();
        tests_done = 1'b1;
      end
      "top_u3_stranded": begin
        test_claimed = 1'b1;
        test_u3_stranded();
        tests_done = 1'b1;
      end
      "top_window": begin
        test_claimed = 1'b1;
        test_window();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // power entry and itp
  initial begin
    wait (tests_go);
    case (test)
      "top_lgo_crossing": begin
        test_claimed = 1'b1;
        test_lgo_crossing();
        tests_done = 1'b1;
      end
      "top_lgo_gate": begin
        test_claimed = 1'b1;
        test_lgo_gate();
        tests_done = 1'b1;
      end
      "top_itp": begin
        test_claimed = 1'b1;
        test_itp();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // lost link commands
  initial begin
    wait (tests_go);
    case (test)
      "top_lost_response_ack": begin
        test_claimed = 1'b1;
        test_lost_response_ack();
        tests_done = 1'b1;
      end
      "top_lost_advertisement": begin
        test_claimed = 1'b1;
        test_lost_advertisement();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // pool stress
  initial begin
    wait (tests_go);
    case (test)
      "top_stream": begin
        test_claimed = 1'b1;
        test_stream();
        tests_done = 1'b1;
      end
      "top_wire_rate": begin
        test_claimed = 1'b1;
        test_wire_rate();
        tests_done = 1'b1;
      end
      "top_ecc": begin
        test_claimed = 1'b1;
        test_ecc();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // cut-through under load
  initial begin
    wait (tests_go);
    case (test)
      "top_cut_stress": begin
        test_claimed = 1'b1;
        test_cut_stress();
        tests_done = 1'b1;
      end
      "top_cut_replay": begin
        test_claimed = 1'b1;
        test_cut_replay();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // gen 1 itp paths and handshake faults
  initial begin
    wait (tests_go);
    case (test)
      "top_itp_gen1": begin
        test_claimed = 1'b1;
        test_itp_gen1();
        tests_done = 1'b1;
      end
      "top_lpm_faults": begin
        test_claimed = 1'b1;
        test_lpm_faults();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // acknowledgments between packets and a pausing ingress
  initial begin
    wait (tests_go);
    case (test)
      "top_ack_idle": begin
        test_claimed = 1'b1;
        test_ack_idle();
        tests_done = 1'b1;
      end
      "top_ingress_pause": begin
        test_claimed = 1'b1;
        test_ingress_pause();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  // the idle interval across a stalled PCS
  initial begin
    wait (tests_go);
    case (test)
      "top_idle_stall": begin
        test_claimed = 1'b1;
        test_idle_stall();
        tests_done = 1'b1;
      end
      default: ;
    endcase
  end

  `include "lnh_tb_tests_pm.svh"
  `include "lnh_tb_tests_txecc.svh"
  `include "lnh_tb_tests_itpecc.svh"
  `include "lnh_tb_tests_x2.svh"
  `include "lnh_tb_tests_x2_perf.svh"
  `include "lnh_tb_tests_rules.svh"
  `include "lnh_tb_tests_targets.svh"
  `include "lnh_tb_tests_linkrules.svh"
  `include "lnh_tb_tests_fwdrules.svh"
  `include "lnh_tb_tests_type2.svh"
  `include "lnh_tb_tests_edges.svh"
  `include "lnh_tb_tests_pm_entry.svh"
  `include "lnh_tb_tests_recovery.svh"

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("trace=%d", trace_port));
    void'($value$plusargs("up_mode=%s", up_mode));
    if (up_mode != "" && !(up_mode inside {"1x1", "2x1", "2x2", "1x2"})) begin
      $display("FAIL %s: +up_mode=%s is not a mode", name, up_mode);
      $fatal(1);
    end
    if (test == "") test = name;
    lnh_tb_debug = $test$plusargs("debug");
    apb_req = '0;
    rx_sym = '{default: '0};
    tx_ready = '0;
    link = '{default: '0};
    sb = new();
    sb.num_ds = NumDs;
    sb.itp.num_ds = NumDs;
    lnh_ref_reset(NumDs);
    lnh_ref_up_type2(int'(Cfg.up_type2));
    if (lnh_ref_selftest() != 0) fail("reference crc self test failed");
    for (int p = 0; p < NumPorts; p++) begin
      ports[p] = new(p, p == 0, sb, 64'(seed) * 1000 + 64'(p), 1);
      ports[p].link.lmp.enabled = 1;
      lnh_ref_port(p, int'(LNH_LS_DOWN), 1, 0);
    end

    // each group of tests runs from an initial block of its own, so that no one coroutine holds every test
    tests_go = 1'b1;
    @(posedge clk);
    if (!test_claimed) fail($sformatf("unknown test %s", test));
    wait (tests_done);

    if (lnh_tb_debug) begin
      for (int p = 0; p < NumPorts; p++) begin
        int values[11];
        for (int i = 0; i < 11; i++) counter(p, 12'(4 * i), values[i]);
        $display("port %0d counters: %p", p, values);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].agent.abandoned != 0) fail($sformatf("port %0d gave up %0d transfers after %0d tries", p,
                                                        ports[p].agent.abandoned, ports[p].agent.max_tries));
      if (ports[p].link.credit_overruns != 0) fail($sformatf("hub overran the credits of port %0d", p));
      if (lnh_tb_debug || sb.errors != 0) begin
        $display("port %0d: sent %0d received %0d resends %0d lbad %0d/%0d recoveries %0d started %0d completed %0d retries %0d open %0d",
                 p, ports[p].link.headers_sent, ports[p].link.headers_received, ports[p].link.resends,
                 ports[p].link.lbad_sent, ports[p].link.lbad_received, ports[p].ltssm.recoveries,
                 ports[p].agent.started, ports[p].agent.completed, ports[p].agent.retries,
                 ports[p].agent.outstanding.size());
      end
    end
    if (lnh_tb_debug || sb.errors != 0) begin
      $display("scoreboard: expected %0d delivered %0d late %0d dpp good %0d caught %0d lost %0d, %0d on clean links",
               sb.expected, sb.delivered_headers, sb.late, sb.dpp_good, sb.dpp_caught, sb.dpp_lost, sb.clean_aborts);
    end
    if (sb.errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, sb.first_error, sb.errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    do @(negedge clk); while (lnh_tb_now < watchdog);
    $display("FAIL %s: watchdog after %0d cycles (%0d errors before it)", name, watchdog, sb.errors);
    $fatal(1);
  end

endmodule
