// link management and power management

localparam bit [11:0] RegPortChange = 12'h048;
localparam bit [11:0] RegLmpState = 12'h04c;
localparam bit [11:0] RegLpmCfg = 12'h400;
localparam bit [11:0] RegLmpCap = 12'h500;
localparam bit [11:0] RegLmpCfg = 12'h510;
localparam bit [11:0] RegLmpRsp = 12'h520;
localparam bit [11:0] RegLmpTx = 12'h540;
localparam bit [11:0] RegLmpTxCtrl = 12'h54c;
localparam bit [11:0] RegLmpTxStatus = 12'h550;
localparam bit [11:0] RegLmpRx = 12'h560;
localparam bit [11:0] RegLmpRxInfo = 12'h56c;
localparam bit [11:0] RegLmpRxCtrl = 12'h570;
localparam bit [11:0] CntUncfgDrop = 12'h30;
localparam bit [11:0] CntLmpDrop = 12'h34;
localparam bit [11:0] CntLpmEntry = 12'h38;
localparam bit [11:0] CntLpmReject = 12'h3c;
localparam int IrqLmpRx = 4;
localparam int IrqLinkChange = 5;
localparam int IrqLmpTxDone = 6;
localparam int LmpDone = 3;
localparam int TimeoutAcceptOnly = 255;

typedef struct {
  int port;
  bit [2:0][31:0] dw;
} lmp_entry_t;

function automatic bit [2:0][31:0] lmp_pattern(int set, int build);
  bit [2:0][31:0] payload;
  payload[0] = {23'(32'h51_2000 + 32'(set * 977 + build)), 9'd0};
  payload[1] = 32'ha5c3_0000 ^ 32'(set * 32'h0101_0111);
  payload[2] = 32'h0f1e_2d3c + 32'(set) * 32'h1111_1111;
  return payload;
endfunction

task automatic lmp_set_payloads(int set);
  bit [2:0][31:0] payload;
  bit [11:0] bases[3] = '{RegLmpCap, RegLmpCfg, RegLmpRsp};
  int subtypes[3] = '{lnh_tb_lmp::LmpCapability, lnh_tb_lmp::LmpConfiguration, lnh_tb_lmp::LmpResponse};
  for (int k = 0; k < 3; k++) begin
    payload = lmp_pattern(3 * set + k, NumDs);
    for (int i = 0; i < 3; i++) reg_write(bases[k] + 12'(4 * i), payload[i]);
    for (int p = 0; p < NumPorts; p++) ports[p].link.lmp.hub_payload[subtypes[k]] = payload;
  end
endtask

task automatic lmp_state_of(int port, output int state);
  bit [31:0] word;
  reg_read(RegLmpState, word);
  state = int'(word[2*port+:2]);
endtask

// every port configured, and each hub sent exactly its two lmps of the exchange in order; LMP_STATE is read once
// the last LGOOD_n of the exchange has had time to reach the hub
task automatic lmp_check_exchange(string where);
  bit [31:0] word;
  int want;
  cycles(64);
  reg_read(RegLmpState, word);
  for (int p = 0; p < NumPorts; p++) begin
    if (word[2*p+:2] != 2'(LmpDone)) fail($sformatf("%s: LMP_STATE of port %0d is %0d", where, p, word[2*p+:2]));
    want = p == 0 ? lnh_tb_lmp::LmpResponse : lnh_tb_lmp::LmpConfiguration;
    if (ports[p].link.lmp.received.size() < 2) begin
      fail($sformatf("%s: partner of port %0d received %0d LMPs of the exchange", where, p,
                     ports[p].link.lmp.received.size()));
    end else if (ports[p].link.lmp.received[0].dw0[8:5] != 4'(lnh_tb_lmp::LmpCapability) ||
                 ports[p].link.lmp.received[1].dw0[8:5] != 4'(want)) begin
      fail($sformatf("%s: port %0d sent LMP subtypes %0d then %0d, expected %0d then %0d", where, p,
                     ports[p].link.lmp.received[0].dw0[8:5], ports[p].link.lmp.received[1].dw0[8:5],
                     lnh_tb_lmp::LmpCapability, want));
    end
  end
endtask

// each port holds one capture on its way to the queue, so an empty queue is read twice
task automatic lmp_rx_drain(ref lmp_entry_t entries[$]);
  bit [31:0] info;
  lmp_entry_t entry;
  int empty = 0;
  while (empty < 2) begin
    reg_read(RegLmpRxInfo, info);
    if (!info[31]) begin
      empty++;
      cycles(20);
      continue;
    end
    empty = 0;
    entry.port = int'(info[2:0]);
    for (int i = 0; i < 3; i++) reg_read(RegLmpRx + 12'(4 * i), entry.dw[i]);
    entries.push_back(entry);
    reg_write(RegLmpRxCtrl, 32'd1);
  end
endtask

task automatic retrain(int port);
  ports[port].ltssm.hold_down = 1;
  cycles(200);
  ports[port].ltssm.hold_down = 0;
endtask

task automatic wait_for(int port, string what, int limit, string where);
  int waited = 0;
  forever begin
    bit done;
    case (what)
      "hub_cfg": done = ports[port].link.lmp.cfg_seen;
      "hub_cap": done = ports[port].link.lmp.cap_seen && !ports[port].link.awaiting_entry;
      "lgo": done = ports[port].link.lpm.hub_gate && !ports[port].link.lpm.hub_gate_lau;
      default: done = 1;
    endcase
    if (done) return;
    cycles(1);
    if (++waited > limit) begin
      fail($sformatf("%s: port %0d waited %0d cycles for %s", where, port, limit, what));
      return;
    end
  end
endtask

// one lmp from a partner, checked in the receive queue or as a drop
task automatic lmp_dispatch(int port, int subtype, bit kept, string where);
  lnh_tb_packet packet;
  lmp_entry_t entries[$];
  int drops;
  bit [31:0] status;
  packet = lnh_tb_lmp::make(subtype, ports[port].link.lmp.own_payload(subtype));
  reg_write(RegIrqStatus, 32'h7f);
  ports[port].link.lmp.send(packet);
  cycles(3000);
  reg_read(RegIrqStatus, status);
  lmp_rx_drain(entries);
  counter(port, CntLmpDrop, drops);
  if (kept) begin
    if (entries.size() != 1 || entries[0].port != port || entries[0].dw[0] != packet.dw0 ||
        entries[0].dw[1] != packet.dw1 || entries[0].dw[2] != packet.dw2) begin
      fail($sformatf("%s: LMP subtype %0d on port %0d, receive queue holds %0d entries, first %p", where, subtype,
                     port, entries.size(), entries.size() != 0 ? entries[0].dw : '0));
    end
    if (!status[IrqLmpRx]) fail($sformatf("%s: LMP subtype %0d on port %0d set no LMP_RX", where, subtype, port));
    if (drops != 0) fail($sformatf("%s: LMP subtype %0d on port %0d counted %0d LMP_DROP", where, subtype, port, drops));
  end else begin
    if (entries.size() != 0) fail($sformatf("%s: dropped LMP subtype %0d on port %0d reached the receive queue", where,
                                            subtype, port));
    if (drops != 1) fail($sformatf("%s: LMP subtype %0d on port %0d counted %0d LMP_DROP, expected 1", where, subtype,
                                   port, drops));
  end
endtask

task automatic lmp_controller_send(int port, int subtype, string where);
  bit [2:0][31:0] words;
  bit [31:0] status;
  int earlier;
  int waited = 0;
  words = lmp_pattern(40 + subtype, port);
  words[0][8:0] = {4'(subtype), TypeLmp};
  earlier = ports[port].link.lmp.received.size();
  reg_write(RegIrqStatus, 32'h7f);
  for (int i = 0; i < 3; i++) reg_write(RegLmpTx + 12'(4 * i), words[i]);
  reg_write(RegLmpTxCtrl, 32'(port));
  do begin
    reg_read(RegLmpTxStatus, status);
    if (++waited > 1000) begin
      fail($sformatf("%s: LMP_TX_STATUS stayed busy for port %0d", where, port));
      return;
    end
  end while (status[0]);
  cycles(2000);
  reg_read(RegIrqStatus, status);
  if (!status[IrqLmpTxDone]) fail($sformatf("%s: LMP sent on port %0d set no LMP_TX_DONE", where, port));
  if (ports[port].link.lmp.received.size() != earlier + 1) begin
    fail($sformatf("%s: partner of port %0d received %0d LMPs from the controller, expected 1", where, port,
                   ports[port].link.lmp.received.size() - earlier));
  end else begin
    lnh_tb_packet got;
    got = ports[port].link.lmp.received[earlier];
    if (got.dw0 != words[0] || got.dw1 != words[1] || got.dw2 != words[2]) begin
      fail($sformatf("%s: LMP on port %0d arrived as %08h %08h %08h, written %08h %08h %08h", where, port, got.dw0,
                     got.dw1, got.dw2, words[0], words[1], words[2]));
    end
  end
endtask

task automatic test_lmp();
  lnh_tb_rng rng = new(64'(seed) + 17);
  int unsigned since;
  int value;
  int state;
  int earlier;
  int received;
  lmp_entry_t entries[$];
  lnh_tb_packet packet;

  // exchange at the reset payloads, every link at gen 2
  start_hub(8'hff);
  lmp_check_exchange("gen 2 at reset payloads");
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    host_to(p, 1, 100);
    device_up(p, 1, 100);
  end
  wait_idle(300_000, "traffic after the exchange");
  lmp_rx_drain(entries);

  // new payloads, then every link taken down in mid-traffic and trained at gen 1
  lmp_set_payloads(1);
  random_traffic(rng, 30, 512, 0);
  cycles(3000);
  sb.tolerate_deferrals = 1;
  sb.clean = 0;
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
  cycles(200);
  set_speeds(8'h00);
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 200_000);
  lmp_check_exchange("gen 1 after a link reset");
  since = lnh_tb_now;
  random_traffic(rng, 30, 512, 0);
  wait_idle_since(since, 1_500_000, "traffic after the second exchange");
  sb.check_drained("after the second exchange");

  // a downstream port waiting for its Response defers what is routed to it
  lmp_set_payloads(2);
  ports[1].link.lmp.withhold[lnh_tb_lmp::LmpResponse] = 1;
  retrain(1);
  wait_for(1, "hub_cfg", 50_000, "unconfigured downstream port");
  lmp_state_of(1, state);
  if (state == LmpDone) fail("a downstream port without a Response reads DONE in LMP_STATE");
  earlier = ports[0].agent.deferrals;
  host_to(1, 0, 0);
  host_to(1, 1, 64);
  for (int waited = 0; ports[0].agent.deferrals - earlier < 2 && waited < 100_000; waited++) cycles(1);
  if (ports[0].agent.deferrals - earlier != 2) begin
    fail($sformatf("unconfigured downstream port: host saw %0d deferred headers, expected 2",
                   ports[0].agent.deferrals - earlier));
  end

  // a TP from the unconfigured port is acknowledged and dropped
  counter(1, CntUncfgDrop, value);
  received = ports[0].link.headers_received;
  ports[1].link.lmp.enabled = 0;
  packet = ports[1].agent.make_to(0, TypeTp, SubData, 0, '0);
  ports[1].link.queue(packet);
  for (int waited = 0; ports[1].link.backlog() != 0 && waited < 20_000; waited++) cycles(1);
  cycles(2000);
  lnh_ref_forget(packet.id());
  ports[1].link.lmp.enabled = 1;
  counter(1, CntUncfgDrop, value);
  if (value != 1) fail($sformatf("a TP from an unconfigured port counted %0d UNCFG_DROP, expected 1", value));
  if (ports[1].link.backlog() != 0) fail("the hub did not acknowledge a TP from an unconfigured port");
  if (ports[0].link.headers_received != received) fail("a TP from an unconfigured port reached the host");

  ports[1].link.lmp.send_own(lnh_tb_lmp::LmpResponse);
  wait_ready(1, 1);
  if (ports[1].link.lmp.received.size() != 2) begin
    fail($sformatf("unconfigured downstream port: device received %0d LMPs, expected 2",
                   ports[1].link.lmp.received.size()));
  end
  ports[0].agent.outstanding.delete();
  sb.check_drained("unconfigured downstream port");

  // traffic for the upstream port waits until the host configures it
  ports[0].link.lmp.withhold[lnh_tb_lmp::LmpConfiguration] = 1;
  retrain(0);
  wait_for(0, "hub_cap", 50_000, "unconfigured upstream port");
  received = ports[0].link.headers_received;
  device_up(2, 0, 0);
  device_up(1, 1, 200);
  cycles(6000);
  if (ports[0].link.headers_received != received) begin
    fail($sformatf("unconfigured upstream port: host received %0d headers before it configured the port",
                   ports[0].link.headers_received - received));
  end
  lmp_state_of(0, state);
  if (state == LmpDone) fail("the upstream port reads DONE in LMP_STATE before Port Configuration");
  ports[0].link.lmp.send_own(lnh_tb_lmp::LmpConfiguration);
  wait_idle(300_000, "unconfigured upstream port");
  sb.check_drained("unconfigured upstream port");
  lmp_check_exchange("after the held exchanges");

  // an lmp hit by a crc error each way, and one lost whole
  for (int p = 0; p < NumPorts; p++) counter(p, CntLbadSent, value);
  for (int p = 0; p < NumPorts; p++) counter(p, CntRecovery, value);
  for (int p = 0; p < NumPorts; p++) ports[p].link.lbad_sent = 0;
  ports[1].link.lmp.corrupt[lnh_tb_lmp::LmpCapability] = 1;
  ports[2].link.rx_corrupt_headers = 1;
  ports[0].link.lmp.lose[lnh_tb_lmp::LmpConfiguration] = 1;
  retrain(0);
  retrain(1);
  retrain(2);
  wait_ready(0, NumDs, 200_000);
  lmp_check_exchange("after damaged LMPs");
  counter(1, CntLbadSent, value);
  if (value != 1) fail($sformatf("Port Capability with a bad CRC-16 drew %0d LBAD_SENT on port 1, expected 1", value));
  if (ports[2].link.lbad_sent != 1) fail($sformatf("partner of port 2 sent %0d LBAD for a damaged Port Capability",
                                                   ports[2].link.lbad_sent));
  if (ports[2].link.lmp.received.size() < 2 || !ports[2].link.lmp.received[0].dl) begin
    fail("the Port Capability resent on port 2 does not carry DL");
  end
  if (ports[0].link.timer_expiries == 0) fail("the lost Port Configuration was not resent after PENDING_HP_TIMER");
  for (int p = 0; p < NumPorts; p++) ports[p].link.lbad_sent = 0;
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 40);
  wait_idle(300_000, "after damaged LMPs");

  // dispatch of each subtype, the configuration lmps drained first
  lmp_rx_drain(entries);
  entries.delete();
  for (int p = 0; p < NumPorts; p++) counter(p, CntLmpDrop, value);
  lmp_dispatch(0, lnh_tb_lmp::LmpSetLink, 1, "dispatch");
  lmp_dispatch(0, lnh_tb_lmp::LmpU2Timeout, 1, "dispatch");
  lmp_dispatch(0, lnh_tb_lmp::LmpVendorTest, 1, "dispatch");
  lmp_dispatch(0, lnh_tb_lmp::LmpPtm, 1, "dispatch");
  lmp_dispatch(NumDs, lnh_tb_lmp::LmpVendorTest, 1, "dispatch");
  lmp_dispatch(NumDs, lnh_tb_lmp::LmpPtm, 1, "dispatch");
  lmp_dispatch(0, 0, 0, "dispatch");
  lmp_dispatch(1, 9, 0, "dispatch");
  lmp_dispatch(2, 15, 0, "dispatch");

  // lmps out of the configuration order are captured and leave the configuration as it is
  lmp_dispatch(1, lnh_tb_lmp::LmpCapability, 1, "out of order");
  lmp_dispatch(2, lnh_tb_lmp::LmpConfiguration, 1, "out of order");
  lmp_dispatch(NumDs, lnh_tb_lmp::LmpResponse, 1, "out of order");
  lmp_dispatch(0, lnh_tb_lmp::LmpCapability, 1, "out of order");
  lmp_dispatch(0, lnh_tb_lmp::LmpResponse, 1, "out of order");
  lmp_dispatch(0, lnh_tb_lmp::LmpConfiguration, 1, "out of order");
  lmp_check_exchange("after out-of-order LMPs");
  for (int p = 1; p <= NumDs; p++) host_to(p, 0, 0);
  wait_idle(100_000, "after out-of-order LMPs");

  // the controller sends lmps on a downstream port and on the upstream port
  lmp_controller_send(1, lnh_tb_lmp::LmpSetLink, "controller LMP");
  lmp_controller_send(NumDs, lnh_tb_lmp::LmpU2Timeout, "controller LMP");
  lmp_controller_send(2, lnh_tb_lmp::LmpVendorTest, "controller LMP");
  lmp_controller_send(0, lnh_tb_lmp::LmpVendorTest, "controller LMP");

  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntUncfgDrop, value);
    if (value != 0) fail($sformatf("UNCFG_DROP of port %0d is %0d, the partners sent no traffic unconfigured", p,
                                   value));
  end
  sb.check_drained("lmp");
endtask

// power management

task automatic lpm_cfg(int port, int u1, int u2, bit force_accept = 0, bit u3_req = 0, bit resume = 0,
                       bit u1_enable = 0, bit u2_enable = 0);
  reg_write(RegLpmCfg + 12'(4 * port), {11'd0, u2_enable, u1_enable, resume, u3_req, force_accept, 8'(u2), 8'(u1)});
endtask

task automatic wait_state(int port, lnh_link_state_e state, int limit, string where);
  int waited = 0;
  while (ports[port].ltssm.state != state) begin
    cycles(1);
    if (++waited > limit) begin
      fail($sformatf("%s: port %0d is in %s after %0d cycles, expected %s", where, port,
                     ports[port].ltssm.state.name(), limit, state.name()));
      return;
    end
  end
endtask

// a device or host wake, unless the hub has already woken the link
task automatic wake(int port, string where);
  if (ports[port].ltssm.state inside {LNH_LS_U1, LNH_LS_U2, LNH_LS_U3}) ports[port].ltssm.wake = 1;
  wait_ready(port, port);
endtask

// a request from the partner, and what the hub must answer
task automatic partner_request(int port, lnh_link_state_e state, bit accept, string where);
  int refusals;
  int entries;
  bit sent;
  refusals = ports[port].link.lpm.refusals;
  entries = ports[port].link.lpm.entries;
  sent = ports[port].link.lpm.request(state);
  if (!sent) begin
    fail($sformatf("%s: partner of port %0d could not start LGO for %s", where, port, state.name()));
    return;
  end
  if (accept) begin
    wait_state(port, state, 30 * lnh_tb_us_cycles, where);
  end else begin
    for (int waited = 0; ports[port].link.lpm.refusals == refusals && waited < 10 * lnh_tb_us_cycles; waited++) begin
      cycles(1);
    end
    if (ports[port].link.lpm.refusals == refusals) begin
      fail($sformatf("%s: hub did not refuse LGO for %s on port %0d", where, state.name(), port));
    end
    if (ports[port].link.lpm.entries != entries) fail($sformatf("%s: port %0d entered %s after LXU", where, port,
                                                                state.name()));
  end
endtask

// hub-initiated entry by the U1 timeout, then initiation switched off again
task automatic hub_u1(int port, string where);
  lpm_cfg(port, 2, TimeoutAcceptOnly, .u1_enable(1));
  wait_state(port, LNH_LS_U1, 40 * lnh_tb_us_cycles, where);
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
endtask

// the partner holds the acknowledgment of one TP while the timeouts are written, start is when it lets it go
task automatic busy_while_set(int port, int u1, int u2, output int unsigned start);
  ports[port].link.hold_acks = 1;
  ports[0].link.queue(ports[0].agent.make_to(port, TypeTp, SubData, 0, '0));
  for (int waited = 0; ports[port].link.held_acks.size() == 0 && waited < 20_000; waited++) cycles(1);
  lpm_cfg(port, u1, u2);
  ports[port].link.release_acks();
  start = lnh_tb_now;
endtask

task automatic expect_count(int port, bit [11:0] offset, int want, string label, string where);
  int value;
  counter(port, offset, value);
  if (value != want) fail($sformatf("%s: %s of port %0d is %0d, expected %0d", where, label, port, value, want));
endtask

task automatic test_lpm();
  int value;
  int entries;
  int unsigned start;
  bit [31:0] word;
  lnh_tb_packet packet;

  start_hub(8'b1010_1011);
  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntLpmEntry, value);
    counter(p, CntLpmReject, value);
    counter(p, CntRecovery, value);
  end

  // reset values refuse every request
  partner_request(1, LNH_LS_U1, 0, "reset LPM_CFG");
  partner_request(0, LNH_LS_U2, 0, "reset LPM_CFG");
  expect_count(1, CntLpmReject, 1, "LPM_REJECT", "reset LPM_CFG");
  expect_count(0, CntLpmReject, 1, "LPM_REJECT", "reset LPM_CFG");
  for (int p = 0; p < NumPorts; p++) lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);

  // every downstream port, each state from the device and back by a device wake, then U1 from the hub, each
  // LAU counted in LPM_ENTRY
  for (int p = 1; p <= NumDs; p++) begin
    partner_request(p, LNH_LS_U1, 1, "device U1");
    wake(p, "device U1");
    partner_request(p, LNH_LS_U2, 1, "device U2");
    wake(p, "device U2");
    hub_u1(p, "hub U1");
    wake(p, "hub U1");
    expect_count(p, CntLpmEntry, 3, "LPM_ENTRY", "every state on every port");
    host_to(p, 1, 64);
    device_up(p, 0, 0);
    wait_idle(100_000, "traffic after the transitions");
  end

  // upstream port from the host
  partner_request(0, LNH_LS_U1, 1, "host U1");
  wake(0, "host U1");
  partner_request(0, LNH_LS_U2, 1, "host U2");
  wake(0, "host U2");

  // refusal with a header unacknowledged, queued and in flight, then Force_LinkPM_Accept
  ports[1].link.hold_acks = 1;
  host_to(1, 0, 0);
  for (int waited = 0; ports[1].link.held_acks.size() == 0 && waited < 20_000; waited++) cycles(1);
  partner_request(1, LNH_LS_U1, 0, "header unacknowledged");
  ports[1].link.release_acks();
  wait_idle(100_000, "header unacknowledged");

  ports[2].link.hold_credits = 1;
  for (int i = 0; i < LNH_MAX_CREDITS + 2; i++) host_to(2, 0, 0);
  cycles(3000);
  partner_request(2, LNH_LS_U2, 0, "header queued");
  ports[2].link.hold_credits = 0;
  wait_idle(100_000, "header queued");

  host_to(1, 1, 1024);
  for (int waited = 0; !ports[1].link.receiving() && waited < 20_000; waited++) cycles(1);
  partner_request(1, LNH_LS_U1, 0, "DP in flight");
  wait_idle(100_000, "DP in flight");

  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 1);
  ports[1].link.hold_acks = 1;
  host_to(1, 0, 0);
  for (int waited = 0; ports[1].link.held_acks.size() == 0 && waited < 20_000; waited++) cycles(1);
  partner_request(1, LNH_LS_U1, 1, "Force_LinkPM_Accept");
  wake(1, "Force_LinkPM_Accept");
  wait_idle(100_000, "Force_LinkPM_Accept");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0);

  // the partner refuses the hub, then does not answer it at all
  counter(2, CntLpmReject, value);
  ports[2].link.lpm.accept_u1 = 0;
  value = ports[2].link.lpm.lxu_sent;
  lpm_cfg(2, 2, TimeoutAcceptOnly);
  for (int waited = 0; ports[2].link.lpm.lxu_sent == value && waited < 20 * lnh_tb_us_cycles; waited++) cycles(1);
  lpm_cfg(2, TimeoutAcceptOnly, TimeoutAcceptOnly);
  if (ports[2].link.lpm.lxu_sent == value) fail("hub sent no LGO_U1 on port 2 after its U1 timeout");
  cycles(2000);
  if (ports[2].ltssm.state != LNH_LS_U0) fail("port 2 left U0 after the partner answered LXU");
  ports[2].link.lpm.accept_u1 = 1;
  expect_count(2, CntLpmReject, 1, "LPM_REJECT", "partner refusal");

  // a refused request waits until the port has been busy
  host_to(2, 0, 0);
  wait_idle(100_000, "after the refusal");
  value = ports[2].ltssm.hub_recoveries;
  ports[2].link.lpm.answer = 0;
  lpm_cfg(2, 2, TimeoutAcceptOnly);
  wait_for(2, "lgo", 20 * lnh_tb_us_cycles, "PM_LC_TIMER");
  lpm_cfg(2, TimeoutAcceptOnly, TimeoutAcceptOnly);
  start = ports[2].link.lpm.hub_lgo_at;
  for (int waited = 0; ports[2].ltssm.hub_recoveries == value && waited < 20 * lnh_tb_us_cycles; waited++) cycles(1);
  if (ports[2].ltssm.hub_recoveries == value) fail("PM_LC_TIMER: port 2 requested no Recovery");
  else check_window("PM_LC_TIMER", int'(ports[2].ltssm.recovery_at - start), 4 * CyclesPerUs - 100,
                    5 * CyclesPerUs + 100);
  ports[2].link.lpm.answer = 1;
  wait_ready(2, 2);
  expect_count(2, CntRecovery, 1, "RECOVERY", "PM_LC_TIMER");

  // no LPMA, so the hub enters on PM_ENTRY_TIMER expiry
  ports[NumDs].link.lpm.send_lpma = 0;
  partner_request(NumDs, LNH_LS_U1, 1, "PM_ENTRY_TIMER");
  check_window("PM_ENTRY_TIMER", int'(ports[NumDs].link.lpm.hub_request_at - ports[NumDs].link.lpm.lau_received_at),
               8 * CyclesPerUs - 100, 9 * CyclesPerUs + 100);
  ports[NumDs].link.lpm.send_lpma = 1;
  wake(NumDs, "PM_ENTRY_TIMER");

  // U1 timeout, U2 inactivity timeout in U1, and U2 straight from U0, at a tenth of the tick, each counted
  // from the end of a header that keeps the port busy while the timeouts are written. The first tick after a
  // write of US_CYCLES is not timed, so the checks start a full old tick later.
  reg_write(RegUsCycles, 32'd45);
  cycles(2 * CyclesPerUs);
  busy_while_set(1, 3, 1, start);
  wait_state(1, LNH_LS_U1, 20 * 45, "U1 timeout");
  check_window("U1 timeout to LGO_U1", int'(ports[1].link.lpm.hub_lgo_at - start), 3 * 45, 4 * 45 + 100);
  wait_state(1, LNH_LS_U2, 300 * 45, "U2 inactivity timeout in U1");
  check_window("U2 inactivity timeout in U1", int'(lnh_tb_now - start), 256 * 45, 257 * 45 + 100);
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(1, "U2 inactivity timeout in U1");
  busy_while_set(2, 0, 1, start);
  wait_state(2, LNH_LS_U2, 300 * 45, "U2 inactivity timeout");
  check_window("U2 inactivity timeout to LGO_U2", int'(ports[2].link.lpm.hub_lgo_at - start), 256 * 45,
               257 * 45 + 100);
  lpm_cfg(2, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(2, "U2 inactivity timeout");
  reg_write(RegUsCycles, 32'd450);

  // the upstream port starts U1 only with every downstream port in U1 or deeper
  lpm_cfg(0, 2, TimeoutAcceptOnly, .u1_enable(1));
  cycles(10 * CyclesPerUs);
  if (ports[0].link.lpm.lgo_received[1] != 0) fail("upstream port sent LGO_U1 with downstream ports in U0");
  for (int p = 1; p <= NumDs; p++) partner_request(p, LNH_LS_U1, 1, "downstream ports to U1");
  wait_state(0, LNH_LS_U1, 20 * CyclesPerUs, "upstream U1");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(0, "upstream U1");
  for (int p = 1; p <= NumDs; p++) wake(p, "downstream ports from U1");

  // U3 from the controller on a downstream port, resume by the controller and wake by the device
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, "U3 request");
  if (ports[1].link.lpm.lgo_received[3] != 1) fail("port 1 reached U3 without one LGO_U3");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 1);
  wait_ready(1, 1);
  reg_write(RegPortChange, 32'hff);
  reg_write(RegIrqStatus, 32'h7f);
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, "U3 request");
  cycles(100);
  reg_write(RegPortChange, 32'hff);
  reg_write(RegIrqStatus, 32'h7f);
  wake(1, "device wake from U3");
  cycles(10);
  reg_read(RegPortChange, word);
  if (!word[1]) fail("a device wake from U3 set no PORT_CHANGE bit");
  reg_read(RegPortState, word);
  if (word[6:4] != 3'(LNH_LS_U0)) fail($sformatf("PORT_STATE of port 1 reads %0d after the wake", word[6:4]));
  reg_read(RegIrqStatus, word);
  if (!word[IrqLinkChange]) fail("a device wake from U3 set no LINK_CHANGE");

  // LGO_U3 from the host is always accepted
  host_to(2, 0, 0);
  partner_request(0, LNH_LS_U3, 1, "host U3");
  cycles(2000);
  wake(0, "host U3");
  wait_idle(100_000, "after U3");

  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
  end

  // every request of U1, U2 or U3 in U0 was timed against tx_sym_o by the port model
  for (int p = 0; p < NumPorts; p++) begin
    $display("lpm: port %0d, %0d requests timed, %0d of them after an LPMA of the hub", p,
             ports[p].requests_timed, ports[p].lpma_timed);
    if (ports[p].requests_timed == 0) fail($sformatf("lpm: port %0d raised no U1, U2 or U3 request in U0", p));
    if (p != 0 && ports[p].lpma_timed == 0) fail($sformatf("lpm: port %0d raised no request after an LPMA of its own", p));
  end
  sb.check_drained("lpm");
endtask

// headers queued for a port that reaches U3 go back upstream deferred
bit u3_watch;
int u3_sdp_symbols;

// symbols of SDPSTART sets taken on port 0, sampled as the port model takes them
task automatic u3_watch_sdp();
  u3_watch = 1;
  u3_sdp_symbols = 0;
  fork
    while (u3_watch) begin
      @(negedge clk);
      #2ps;
      if (tx_sym[0].valid && tx_ready[0]) begin
        for (int lane = 0; lane < int'(tx_sym[0].count) && lane < LNH_UP_LANES; lane++) begin
          if (tx_sym[0].word.kind[lane] == LNH_K_SDP) u3_sdp_symbols++;
        end
      end
    end
  join_none
endtask

// the device withholds its credits while the host sends TPs and DPs, so that the upstream port's Type 1 buffer
// and every Type 2 buffer hold headers for port 1 when it reaches U3
task automatic u3_queued_round(string where);
  lnh_tb_packet packets[$];
  int in_hub[2];
  int up_type2;
  int at_host;
  int at_device;
  int received;
  int deferrals;
  int waited;
  bit reached[int unsigned];

  wait_idle(100_000, where);
  ports[1].link.hold_credits = 1;
  ports[1].link.record_classes = 1;
  ports[1].link.rx_ids.delete();
  ports[1].link.rx_classes.delete();
  received = ports[1].link.headers_received;
  deferrals = ports[0].agent.deferrals;
  up_type2 = lnh_ref_hub_credits(0, 1, 1);
  for (int i = 0; i < LNH_MAX_CREDITS + 2; i++) packets.push_back(ports[0].agent.start(0, 1, 0));
  for (int i = 0; i < LNH_MAX_CREDITS + 1 + up_type2; i++) packets.push_back(ports[0].agent.start(1, 1, 64 * (i + 1)));
  cycles(10_000);

  // the ones the hub has acknowledged and not forwarded are now due back at the host as deferred
  foreach (ports[1].link.rx_ids[i]) reached[ports[1].link.rx_ids[i]] = 1;
  in_hub = '{0, 0};
  at_host = 0;
  at_device = 0;
  foreach (packets[i]) begin
    if (reached.exists(packets[i].id())) at_device++;
    else if (packets[i].sent_at == 0) at_host++;
    else begin
      in_hub[packets[i].cls]++;
      lnh_ref_forget(packets[i].id());
      sb.expect_at(0, 0, packets[i], (1 << 10) | (depth << 6));
    end
  end
  $display("%s: %0d headers at the device, %0d TPs and %0d DPHs in the hub, %0d at the host", where, at_device,
           in_hub[0], in_hub[1], at_host);
  if (ports[1].link.headers_received - received != at_device) begin
    fail($sformatf("%s: the device received %0d headers, %0d of them from this round", where,
                   ports[1].link.headers_received - received, at_device));
  end
  if (in_hub[0] != 1 || in_hub[1] != up_type2) begin
    fail($sformatf("%s: %0d TPs and %0d DPHs wait in the hub, expected 1 and %0d", where, in_hub[0], in_hub[1],
                   up_type2));
  end
  if (at_host == 0) fail($sformatf("%s: no header waits at the host", where));
  if (ports[0].link.unacked.size() != 0) fail($sformatf("%s: the hub has not acknowledged every header", where));

  u3_watch_sdp();
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, where);
  waited = 0;
  while ((sb.pending_total() != 0 || ports[0].link.backlog() != 0) && waited++ < 100_000) cycles(1);
  cycles(2000);
  u3_watch = 0;
  sb.check_drained(where);
  if (ports[0].agent.deferrals - deferrals != in_hub[0] + in_hub[1] + at_host) begin
    fail($sformatf("%s: the host got %0d of its headers back deferred, expected %0d", where,
                   ports[0].agent.deferrals - deferrals, in_hub[0] + in_hub[1] + at_host));
  end
  if (u3_sdp_symbols != 0) fail($sformatf("%s: a DPP reached the host with the deferred headers", where));
  if (ports[1].link.headers_received - received != at_device) fail($sformatf("%s: a port in U3 received a header",
                                                                              where));
  if (ports[1].ltssm.state != LNH_LS_U3) fail($sformatf("%s: port 1 left U3", where));

  // the freed buffers carry a full round again
  ports[1].link.hold_credits = 0;
  ports[1].link.record_classes = 0;
  wake(1, where);
  ports[0].agent.outstanding.delete();
  ports[1].agent.outstanding.delete();
  wait_idle(100_000, where);
  check_idle_credits(where);
  received = ports[1].link.headers_received;
  for (int i = 0; i < LNH_MAX_CREDITS + 2; i++) host_to(1, 0, 0);
  for (int i = 0; i < LNH_MAX_CREDITS + 1 + up_type2; i++) host_to(1, 1, 64 * (i + 1));
  wait_idle(200_000, where);
  if (ports[1].link.headers_received - received != 2 * LNH_MAX_CREDITS + 3 + up_type2) begin
    fail($sformatf("%s: port 1 received %0d of %0d headers after the wake", where,
                   ports[1].link.headers_received - received, 2 * LNH_MAX_CREDITS + 3 + up_type2));
  end
  check_idle_credits(where);
  sb.check_drained(where);
endtask

// a hub depth of 2 makes the Hub Depth of the deferred headers visible
task automatic test_u3_stranded();
  start_hub(NumDs == 4 ? 8'hff : 8'hfd, 2);
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);

  // LGO_U3 waits for every header to be acknowledged
  ports[1].link.hold_acks = 1;
  host_to(1, 0, 0);
  for (int waited = 0; ports[1].link.held_acks.size() == 0 && waited < 20_000; waited++) cycles(1);
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  cycles(3 * CyclesPerUs);
  if (ports[1].link.lpm.lgo_received[3] != 0) fail("LGO_U3 left with a header unacknowledged");
  ports[1].link.release_acks();
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, "U3 after the acknowledgment");
  wake(1, "U3 after the acknowledgment");
  wait_idle(100_000, "U3 after the acknowledgment");

  u3_queued_round("U3 with headers queued");
  u3_queued_round("U3 with headers queued, again");
  if (ports[1].sent_outside_u0 != 0) fail("hub sent words to port 1 outside U0");
  if (ports[1].link.lpm.gate_violations != 0) fail("hub started headers on port 1 with its entry gate set");
  sb.check_drained("u3 stranded");
endtask

// both ends request at once: exactly one entry and the same state at both ends. On a downstream port the offset
// counts from the write of U1_TIMEOUT, on the upstream port from the last downstream port reaching U1, and the
// hub's LGO_U1 is due 2 to 3 ticks of 45 cycles after the link was last busy or entered U0.
task automatic crossing_round(int port, int offset, output bit crossed);
  int unsigned lgo_at;
  int entries;
  int crossings;
  lnh_tb_lpm pm;
  pm = ports[port].link.lpm;
  lgo_at = pm.hub_lgo_at;
  entries = pm.entries;
  crossings = pm.crossings;
  lpm_cfg(port, 2, TimeoutAcceptOnly, .u1_enable(1));
  if (port == 0) for (int p = 1; p <= NumDs; p++) partner_request(p, LNH_LS_U1, 1, "crossing setup");
  while (pm.hub_lgo_at == lgo_at && offset > 0) begin
    cycles(1);
    offset--;
  end
  if (pm.hub_lgo_at == lgo_at) void'(pm.request(LNH_LS_U1));
  for (int waited = 0; pm.hub_lgo_at == lgo_at && ports[port].ltssm.state == LNH_LS_U0 && waited < 20 * CyclesPerUs;
       waited++) begin
    cycles(1);
  end
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wait_state(port, LNH_LS_U1, 20 * CyclesPerUs, "crossing");
  crossed = pm.crossings != crossings;
  if (pm.entries != entries + 1) fail($sformatf("crossing: port %0d entered U1 %0d times", port, pm.entries - entries));
  wake(port, "crossing");
  if (port == 0) for (int p = 1; p <= NumDs; p++) wake(p, "crossing");
endtask

task automatic test_lgo_crossing();
  int crossings[2];
  int first[2] = '{0, 0};
  int last[2] = '{200, 120};
  int step[2] = '{4, 4};
  bit crossed;
  start_hub(NumDs == 4 ? 8'hff : 8'hfc);
  reg_write(RegUsCycles, 32'd45);
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].ltssm.recovery_cycles = 300;
    lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
  end
  foreach (crossings[k]) begin
    int port;
    port = k == 0 ? 1 : 0;
    for (int offset = first[k]; offset <= last[k]; offset += step[k]) begin
      crossing_round(port, offset, crossed);
      if (crossed) crossings[k]++;
    end
    $display("port %0d: %0d of %0d requests crossed the hub's LGO_U1", port, crossings[k],
             (last[k] - first[k]) / step[k] + 1);
    if (crossings[k] == 0) fail($sformatf("no request crossed the hub's LGO_U1 on port %0d", port));
  end
  reg_write(RegUsCycles, 32'd450);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
  end
  sb.check_drained("crossing");
endtask

// a header from the host in every cycle of a window around the LGO_U2, the LAU following it within the window
function automatic bit gate_settled();
  return sb.pending_total() == 0 && ports[0].link.backlog() == 0 && ports[1].link.backlog() == 0 &&
      ports[1].link.lpm.phase == lnh_tb_lpm::Idle;
endfunction

task automatic gate_probe();
  ports[0].link.queue(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
endtask

task automatic gate_settle(string where);
  int waited = 0;
  while (!gate_settled() || !(ports[1].ltssm.state inside {LNH_LS_U0, LNH_LS_U2})) begin
    cycles(1);
    if (++waited > 200_000) begin
      fail($sformatf("%s: the probe header was not delivered, port 1 in %s", where, ports[1].ltssm.state.name()));
      return;
    end
  end
  cycles(100);
  if (ports[1].ltssm.state == LNH_LS_U2) wake(1, where);
  wait_ready(1, 1);
endtask

// a primer TP restarts the inactivity count, and the probe follows it by delay plus offset cycles
task automatic gate_hub_round(bit probe, int delay, int offset, output int relative, output bit seen);
  int unsigned lgo_at;
  int unsigned primer_at;
  int received;
  int waited = 0;
  lgo_at = ports[1].link.lpm.hub_lgo_at;
  received = ports[1].link.headers_received;
  gate_probe();
  while (ports[1].link.headers_received == received && waited++ < 20_000) cycles(1);
  primer_at = lnh_tb_now;
  if (probe) begin
    if (delay + offset > 0) cycles(delay + offset);
    gate_probe();
  end
  while (ports[1].link.lpm.hub_lgo_at == lgo_at && lnh_tb_now - primer_at < 400 * 20) cycles(1);
  seen = ports[1].link.lpm.hub_lgo_at != lgo_at;
  relative = int'(primer_at) + delay + offset - int'(ports[1].link.lpm.hub_lgo_at);
  if (!probe) relative = int'(ports[1].link.lpm.hub_lgo_at - primer_at);
  gate_settle("hub LGO_U2");
endtask

task automatic test_lgo_gate();
  int delay;
  int relative;
  bit seen;
  int sides[2];
  start_hub(NumDs == 4 ? 8'hff : 8'hfd);
  reg_write(RegUsCycles, 32'd20);
  ports[1].ltssm.recovery_cycles = 300;
  sb.tolerate_deferrals = 1;

  // request from the device, probe from 24 cycles before it to 48 after
  lpm_cfg(1, 0, TimeoutAcceptOnly);
  for (int offset = -24; offset <= 48; offset++) begin
    if (offset < 0) begin
      gate_probe();
      cycles(-offset);
      void'(ports[1].link.lpm.request(LNH_LS_U2));
    end else begin
      void'(ports[1].link.lpm.request(LNH_LS_U2));
      cycles(offset);
      gate_probe();
    end
    gate_settle("device LGO_U2");
  end

  // request from the hub's U2 inactivity timeout, its delay after a primer taken from a round without a probe
  lpm_cfg(1, 0, 1);
  gate_hub_round(0, 0, 0, delay, seen);
  if (!seen) fail("hub sent no LGO_U2 after its U2 inactivity timeout");
  sides = '{0, 0};
  for (int offset = -20; offset <= 20; offset++) begin
    gate_hub_round(1, delay, offset, relative, seen);
    if (seen && relative >= 0) sides[1]++;
    else sides[0]++;
  end
  lpm_cfg(1, 0, TimeoutAcceptOnly);
  $display("hub LGO_U2 %0d cycles after the primer: %0d probes sent before it, %0d after", delay, sides[0], sides[1]);
  if (sides[0] == 0 || sides[1] == 0) fail("the probes did not straddle the hub's LGO_U2");
  reg_write(RegUsCycles, 32'd450);
  if (ports[1].sent_outside_u0 != 0) fail("hub sent words to port 1 outside U0");
  if (ports[1].link.lpm.gate_violations != 0) fail("hub started headers on port 1 with its entry gate set");
  sb.check_drained("lgo gate");
endtask

// power transitions mixed into random traffic with errors: the partners take links to U1 and U2 and wake them,
// and the hub's own U1 and U2 timeouts run, so headers meet every state on their way. Between rounds of traffic
// a quiet window sets up a case in which the upstream port must enter U1 or U2.
bit power_mix;
bit power_mix_on;
bit power_mix_quiet;
int power_mix_u1[MaxPorts];
int power_mix_drops[MaxPorts];

task automatic power_mix_start(lnh_tb_rng rng);
  int value;
  if (!power_mix) return;
  lnh_ref_power_mix(1);
  sb.tolerate_deferrals = 1;
  sb.clean = 0;
  sb.itp.exact = 0;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.corrupt_rx_ppm = 50;
    ports[p].pcs.corrupt_tx_ppm = 50;
    ports[p].link.lpm.refuse_while_waiting = 1;
    power_mix_u1[p] = p == 0 ? TimeoutAcceptOnly : 1 + rng.below(3);
    lpm_cfg(p, power_mix_u1[p], p == 0 ? TimeoutAcceptOnly : 1);
    counter(p, CntLpmEntry, value);
    counter(p, CntLpmReject, value);
    counter(p, CntLcmdDrop, value);
    power_mix_drops[p] = ports[p].link.lcmd_drops;
  end
  power_mix_on = 1;
  power_mix_quiet = 0;
  fork
    while (power_mix_on) begin
      int port;
      cycles(200 + rng.below(2000));
      if (!power_mix_on) break;
      if (power_mix_quiet) continue;
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p].ltssm.state inside {LNH_LS_U1, LNH_LS_U2} &&
            (ports[p].link.backlog() != 0 || ports[p].link.lmp.queue.size() != 0 || rng.below(3) == 0)) begin
          ports[p].ltssm.wake = 1;
        end
      end
      port = rng.below(NumPorts);
      if (ports[port].ltssm.state == LNH_LS_U0) void'(ports[port].link.lpm.request(rng.below(2) == 0 ? LNH_LS_U1 : LNH_LS_U2));
    end
  join_none
endtask

// nothing queued, in flight or unacknowledged on the host's link in either direction, and every credit of the
// hub back at the host
function automatic bit host_link_quiet();
  lnh_tb_link link;
  link = ports[0].link;
  return port_ready(0) && link.backlog() == 0 && link.txq.size() == 0 && link.ackq.size() == 0 &&
      link.held_acks.size() == 0 && link.lrty_pending == 0 && !link.receiving() && link.lmp.queue.size() == 0 &&
      link.remote[0] + link.remote[1] == lnh_ref_hub_credits(0, int'(link.gen2), 0) +
      lnh_ref_hub_credits(0, int'(link.gen2), 1) && lnh_ref_pending(0) == 0 && link.lpm.phase == lnh_tb_lpm::Idle;
endfunction

// the state of every port, printed when traffic does not drain
function automatic void power_mix_dump(string where);
  for (int p = 0; p < NumPorts; p++) begin
    $display("%s: port %0d in %s, request %s, backlog %0d (%0d unacknowledged), credits %0d/%0d, open %0d, expected %0d, handshake phase %0d, gate %0d/%0d",
             where, p, ports[p].ltssm.state.name(), link_req[p].name(), ports[p].link.backlog(),
             ports[p].link.unacked.size(), ports[p].link.remote[0], ports[p].link.remote[1],
             ports[p].agent.outstanding.size(), lnh_ref_pending(p), ports[p].link.lpm.phase, ports[p].link.pm_gate,
             ports[p].link.lpm.hub_gate);
  end
endfunction

task automatic power_wake_all(string where);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].ltssm.state inside {LNH_LS_U1, LNH_LS_U2, LNH_LS_U3}) ports[p].ltssm.wake = 1;
  end
  wait_ready(0, NumDs, 200_000);
endtask

// the host asks for U1 or U2 with the upstream port idle, which the hub must accept
task automatic power_host_window(lnh_link_state_e state);
  lnh_tb_lpm pm;
  int refusals;
  int expiries;
  int quiet;
  int waited;
  string where;
  pm = ports[0].link.lpm;
  where = $sformatf("power mix, %s from the host", state.name());
  wake(0, where);

  // a command lost to the corrupted symbols ends the handshake in Recovery, and the request is tried again
  for (int attempt = 0; attempt < 3; attempt++) begin
    quiet = 0;
    waited = 0;
    while (quiet < 20 && waited++ < 100_000) begin
      cycles(1);
      quiet = host_link_quiet() ? quiet + 1 : 0;
    end
    if (quiet < 20) begin
      fail($sformatf("%s: the upstream link never went quiet", where));
      return;
    end
    refusals = pm.refusals;
    expiries = pm.lc_expiries;
    void'(pm.request(state));
    waited = 0;
    while (ports[0].ltssm.state != state && pm.refusals == refusals && pm.lc_expiries == expiries &&
           waited++ < 30 * CyclesPerUs) begin
      cycles(1);
    end
    if (ports[0].ltssm.state == state) begin
      cycles(500);
      wake(0, where);
      return;
    end
    if (pm.refusals != refusals) begin
      fail($sformatf("%s: the hub answered LXU with nothing queued, in flight or unacknowledged on port 0", where));
      return;
    end
    if (pm.lc_expiries == expiries) begin
      fail($sformatf("%s: port 0 is in %s 30 us after the request", where, ports[0].ltssm.state.name()));
      return;
    end
    wait_ready(0, 0);
  end
  fail($sformatf("%s: three requests ended without an answer", where));
endtask

// the controller lets the upstream port initiate while the downstream ports reach the state on their own
// timeouts, and the upstream port must follow once every downstream port is there, never earlier
task automatic power_upstream_window(lnh_link_state_e state, int limit);
  lnh_tb_lpm pm;
  int lgo_seen[4];
  int waited;
  string where;
  pm = ports[0].link.lpm;
  where = $sformatf("power mix, %s from the upstream port", state.name());
  wake(0, where);
  lgo_seen = pm.lgo_received;
  if (state == LNH_LS_U1) lpm_cfg(0, 2, TimeoutAcceptOnly, .u1_enable(1));
  else lpm_cfg(0, 2, TimeoutAcceptOnly, .u2_enable(1));
  waited = 0;
  while (ports[0].ltssm.state != state && waited++ < limit) begin
    cycles(1);
    if (pm.lgo_received[1] != lgo_seen[1] || pm.lgo_received[2] != lgo_seen[2]) begin
      if (pm.lgo_received[state == LNH_LS_U1 ? 2 : 1] != lgo_seen[state == LNH_LS_U1 ? 2 : 1]) begin
        fail($sformatf("%s: port 0 sent LGO_U%0d, which its LPM_CFG does not enable", where,
                       state == LNH_LS_U1 ? 2 : 1));
      end
      for (int p = 1; p <= NumDs; p++) begin
        if (!(ports[p].ltssm.state inside {LNH_LS_U2, LNH_LS_U3, LNH_LS_DOWN} ||
              (state == LNH_LS_U1 && ports[p].ltssm.state == LNH_LS_U1))) begin
          fail($sformatf("%s: port 0 sent its LGO_Ux with port %0d in %s", where, p, ports[p].ltssm.state.name()));
        end
      end
      lgo_seen = pm.lgo_received;
    end
  end
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  if (ports[0].ltssm.state != state) begin
    fail($sformatf("%s: port 0 is in %s %0d cycles after the write", where, ports[0].ltssm.state.name(), limit));
    power_mix_dump(where);
  end
endtask

// one quiet window after each round of traffic
task automatic power_mix_window(int round);
  string where;
  if (!power_mix) return;
  where = $sformatf("power mix window %0d", round);
  power_mix_quiet = 1;
  wait_idle(1_000_000, where);
  if (open_transfers() != 0) power_mix_dump(where);
  case (round % 4)
    0: power_host_window(LNH_LS_U1);
    1: power_host_window(LNH_LS_U2);
    2: begin
      power_upstream_window(LNH_LS_U1, 40 * CyclesPerUs);
      power_wake_all(where);
    end
    default: begin
      // the ITP stream is held, because each ITP restarts the inactivity count of the upstream port, and the
      // tick is shortened to 45 cycles so that 256 us pass quickly
      itp_stream_on = 0;
      cycles(ItpPeriod + 10);
      wait_idle(100_000, where);
      reg_write(RegUsCycles, 32'd45);
      for (int p = 1; p <= NumDs; p++) lpm_cfg(p, power_mix_u1[p], 1);
      power_upstream_window(LNH_LS_U2, 700 * 45);
      for (int p = 1; p <= NumDs; p++) begin
        if (ports[p].ltssm.state == LNH_LS_U1) fail($sformatf("%s: port %0d stayed in U1 past its U2 inactivity timeout", where, p));
      end
      reg_write(RegUsCycles, 32'd450);
      power_wake_all(where);
      itp_stream_start();
    end
  endcase
  $display("%s ended at cycle %0d", where, lnh_tb_now);
  power_mix_quiet = 0;
endtask

// every_state asks for U1 and U2 on every port, otherwise every downstream port must have left U0
task automatic power_mix_stop(bit every_state);
  int entry_count;
  int reject_count;
  int drop_count;
  lnh_tb_lpm pm;
  if (!power_mix) return;
  power_mix_on = 0;
  for (int p = 0; p < NumPorts; p++) begin
    lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
    ports[p].link.lpm.refuse_while_waiting = 0;
  end
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.corrupt_rx_ppm = 0;
    ports[p].pcs.corrupt_tx_ppm = 0;
  end
  cycles(5000);
  power_wake_all("power mix");
  $display("power mix: %0d replies of the host sent again after an ERDY", ports[0].agent.replies_resent);
  for (int p = 0; p < NumPorts; p++) begin
    pm = ports[p].link.lpm;
    counter(p, CntLpmEntry, entry_count);
    counter(p, CntLpmReject, reject_count);
    counter(p, CntLcmdDrop, drop_count);
    $display("power mix port %0d: U1 %0d, U2 %0d (%0d from U1), LGO from the partner %0d and from the hub %0d, LAU %0d, LXU %0d, LPM_ENTRY %0d, LPM_REJECT %0d",
             p, pm.u1_entries, pm.u2_entries, pm.u1_to_u2, pm.lgo_sent, pm.lgo_received[1] + pm.lgo_received[2],
             pm.lau_sent + pm.lau_received, pm.lxu_sent + pm.lxu_received, entry_count, reject_count);
    // a link command lost whole leaves the two ends with different counts
    if (drop_count == 0 && ports[p].link.lcmd_drops == power_mix_drops[p]) begin
      if (entry_count != pm.lau_sent + pm.lau_received) begin
        fail($sformatf("power mix: LPM_ENTRY of port %0d is %0d, the partner sent and received %0d LAU", p,
                       entry_count, pm.lau_sent + pm.lau_received));
      end
      if (reject_count != pm.lxu_sent + pm.lxu_received) begin
        fail($sformatf("power mix: LPM_REJECT of port %0d is %0d, the partner sent and received %0d LXU", p,
                       reject_count, pm.lxu_sent + pm.lxu_received));
      end
    end else begin
      $display("power mix port %0d: LPM_ENTRY and LPM_REJECT not compared, %0d link commands lost", p,
               drop_count + ports[p].link.lcmd_drops - power_mix_drops[p]);
    end
    if (every_state && pm.u1_entries == 0) fail($sformatf("power mix: port %0d never entered U1", p));
    if (every_state && pm.u2_entries == 0) fail($sformatf("power mix: port %0d never entered U2", p));
    if (!every_state && p != 0 && pm.entries == 0) fail($sformatf("power mix: port %0d never left U0", p));
    if (pm.gate_violations != 0) fail($sformatf("power mix: port %0d broke its entry gate", p));
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("power mix: port %0d was sent %0d words outside U0", p,
                                                      ports[p].sent_outside_u0));
    if (ports[p].link.lgood_errors != 0) fail($sformatf("power mix: port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("power mix: port %0d partner saw a bad LCRD", p));
  end
endtask

// The host holds its LGOODs but returns every credit, so only the sequence window stops the hub. A buffer of the
// hub is freed only by the host's LGOOD, so each downstream port sends one TP and two DPHs, and the small build's
// twelve buffers stay under the window.
task automatic test_window();
  int window;
  int expected;
  int received;
  start_hub(8'hff);
  cycles(500);
  window = lnh_ref_seq_window(int'(ports[0].ltssm.gen2));
  expected = window < 3 * NumDs ? window : 3 * NumDs;
  received = ports[0].link.headers_received;
  ports[0].link.window_peak = 0;
  ports[0].link.hold_acks = 1;
  for (int p = 1; p < NumPorts; p++) begin
    ports[p].link.queue(ports[p].agent.make_to(0, TypeTp, SubData, 0, '0));
    repeat (2) ports[p].link.queue(ports[p].agent.make_to(0, TypeDph, SubData, 16, '0));
  end
  cycles(1000);
  if (ports[0].link.headers_received - received != expected) begin
    fail($sformatf("window: the host received %0d headers with its LGOODs held, expected %0d of window %0d",
                   ports[0].link.headers_received - received, expected, window));
  end
  if (ports[0].link.window_peak != expected) begin
    fail($sformatf("window: at most %0d headers open at the host, expected %0d", ports[0].link.window_peak, expected));
  end
  ports[0].link.release_acks();
  wait_idle(100_000, "window");
  check_counters_zero("window");
  check_partners("window");
  sb.check_drained("window");
endtask
