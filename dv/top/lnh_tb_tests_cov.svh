// itp multicast from a gen 1 upstream link

task automatic itp_gen1_round(string where, int count_of);
  int earlier;
  earlier = sb.itp.windows;
  for (int n = 0; n < count_of; n++) itp_one(where, itp_rng.below('h1000));
  itp_expect_windows(where, earlier, count_of * NumDs);
  itp_check_misses(where);
endtask

// the port goes down, changes speed and trains again
task automatic itp_gen1_speed(int port, bit gen2);
  ports[port].ltssm.hold_down = 1;
  wait_state(port, LNH_LS_DOWN, 1000, "speed change");
  cycles(100);
  ports[port].set_speed(gen2);
  ports[port].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 200_000);
  cycles(500);
endtask

task automatic test_itp_gen1();
  int earlier;
  int missed_before;

  // port 0 and every downstream port at gen 1
  start_hub(8'h00);
  itp_clear_counters();
  itp_gen1_round("gen 1 everywhere", 3);

  // a residence behind a DP on each gen 1 egress
  earlier = sb.itp.windows;
  for (int p = 1; p <= NumDs; p++) begin
    int waited = 0;
    host_to(p, 1, 512);
    while (ports[p].link.dpp_bytes_in() < 32 && waited < 40_000) begin
      cycles(1);
      waited++;
    end
    if (waited >= 40_000) fail($sformatf("gen 1 behind a DP: the DPP never reached port %0d", p));
    void'(itp_send(itp_rng.below('h1000)));
    itp_settle("gen 1 behind a DP");
    wait_idle(100_000, "gen 1 behind a DP");
  end
  itp_expect_windows("gen 1 behind a DP", earlier, NumDs * NumDs);

  // each downstream port in turn moves to gen 2, the others stay where they are
  for (int p = 1; p <= NumDs; p++) begin
    itp_gen1_speed(p, 1);
    itp_gen1_round($sformatf("port %0d at gen 2", p), 2);
  end

  // another unit with every egress at gen 2, then each port back to gen 1 in turn
  itp_unit(32'h0003_4000);
  itp_gen1_round("gen 2 egress, ITP_UNIT 034000", 2);
  itp_unit(32'h0001_0000);
  for (int p = 1; p <= NumDs; p++) begin
    itp_gen1_speed(p, 0);
    itp_gen1_round($sformatf("port %0d back at gen 1", p), 1);
  end

  // the upstream port moves to gen 2 with every egress at gen 1
  itp_gen1_speed(0, 1);
  itp_gen1_round("gen 2 upstream, gen 1 egress", 2);

  // mixed with TPs on every link
  earlier = sb.itp.windows;
  missed_before = itp_total_missed();
  for (int n = 0; n < 2; n++) begin
    for (int p = 1; p <= NumDs; p++) host_to(p, 0, 0);
    void'(itp_send(itp_rng.below('h1000)));
  end
  itp_settle("gen 1 with TPs");
  wait_idle(200_000, "gen 1 with TPs");
  if (sb.itp.windows - earlier + itp_total_missed() - missed_before != 2 * NumDs) begin
    fail($sformatf("gen 1 with TPs: %0d ITP copies checked and %0d replaced, expected %0d", sb.itp.windows - earlier,
                   itp_total_missed() - missed_before, 2 * NumDs));
  end
  itp_check_misses("gen 1 end");

  $display("itp gen 1: %0d ITPs sent, %0d copies checked, residence %0d to %0d cycles", sb.itp.sent, sb.itp.windows,
           sb.itp.residence_least, sb.itp.residence_most);
  sb.check_drained("itp gen 1");
endtask

// power management handshakes with a lost command, a refusal or a crossing

// the partner's own LGO_Ux is lost, so its PM_LC_TIMER ends the handshake and the hub must not answer
task automatic lost_partner_lgo(int port, lnh_link_state_e state, string where);
  lnh_tb_lpm pm;
  int answers;
  int expiries;
  int entries;
  int lost_before;
  pm = ports[port].link.lpm;
  lost_before = pm.lost;
  answers = pm.lau_received + pm.lxu_received;
  expiries = pm.lc_expiries;
  entries = pm.entries;
  pm.lose(state == LNH_LS_U1 ? lnh_tb_lpm::LcLgoU1 : state == LNH_LS_U2 ? lnh_tb_lpm::LcLgoU2 : lnh_tb_lpm::LcLgoU3);
  if (!pm.request(state)) fail($sformatf("%s: the partner of port %0d could not send its LGO", where, port));
  for (int waited = 0; pm.lc_expiries == expiries && waited < 10 * CyclesPerUs; waited++) cycles(1);
  if (pm.lc_expiries == expiries) fail($sformatf("%s: the partner's PM_LC_TIMER never expired", where));
  if (pm.lost != lost_before + 1) fail($sformatf("%s: the LGO was not lost on the wire", where));
  if (pm.lau_received + pm.lxu_received != answers) fail($sformatf("%s: the hub answered a lost LGO", where));
  if (pm.entries != entries) fail($sformatf("%s: port %0d entered a low-power state", where, port));
  wait_ready(port, port, 100_000);
endtask

// the partner sends no LPMA, so the hub enters on its own PM_ENTRY_TIMER
task automatic partner_no_lpma(int port, lnh_link_state_e state, string where);
  lnh_tb_lpm pm;
  pm = ports[port].link.lpm;
  pm.send_lpma = 0;
  partner_request(port, state, 1, where);
  check_window(where, int'(pm.hub_request_at - pm.lau_received_at), 8 * CyclesPerUs - 100, 9 * CyclesPerUs + 100);
  pm.send_lpma = 1;
  wake(port, where);
endtask

// the partner's LAU to the hub's LGO_Ux is lost, so the hub's PM_LC_TIMER requests Recovery
task automatic lost_partner_lau(int port, int tick, string where, bit arm = 1);
  lnh_tb_lpm pm;
  int recoveries;
  int lost_before;
  int unsigned lgo_at;
  pm = ports[port].link.lpm;
  recoveries = ports[port].ltssm.hub_recoveries;
  lgo_at = pm.hub_lgo_at;
  lost_before = pm.lost;
  if (arm) pm.lose(lnh_tb_lpm::LcLau);
  for (int waited = 0; pm.hub_lgo_at == lgo_at && waited < 400 * tick; waited++) cycles(1);
  if (pm.hub_lgo_at == lgo_at) begin
    fail($sformatf("%s: port %0d sent no LGO_Ux", where, port));
    return;
  end
  lgo_at = pm.hub_lgo_at;
  for (int waited = 0; ports[port].ltssm.hub_recoveries == recoveries && waited < 20 * tick; waited++) cycles(1);
  if (ports[port].ltssm.hub_recoveries == recoveries) fail($sformatf("%s: port %0d requested no Recovery", where, port));
  else check_window(where, int'(ports[port].ltssm.recovery_at - lgo_at), 4 * tick - 100, 5 * tick + 100);
  if (pm.lost != lost_before + 1) fail($sformatf("%s: %0d LAU lost, expected 1", where, pm.lost - lost_before));
endtask

// the hub's LPMA is lost, so the partner enters on its own PM_ENTRY_TIMER
task automatic lost_hub_lpma(int port, lnh_link_state_e state, string where);
  lnh_tb_lpm pm;
  int entries;
  int rx_lost;
  int expiries;
  int unsigned lgo_at;
  pm = ports[port].link.lpm;
  entries = pm.entries;
  rx_lost = pm.rx_lost;
  expiries = pm.entry_expiries;
  lgo_at = pm.hub_lgo_at;
  pm.lose_from_hub(lnh_tb_lpm::LcLpma);
  for (int waited = 0; pm.hub_lgo_at == lgo_at && waited < 400 * 45; waited++) cycles(1);
  if (pm.hub_lgo_at == lgo_at) begin
    fail($sformatf("%s: port %0d sent no LGO_Ux", where, port));
    return;
  end
  wait_state(port, state, 20 * CyclesPerUs, where);
  if (pm.rx_lost != rx_lost + 1) fail($sformatf("%s: the hub's LPMA was not lost", where));
  if (pm.entry_expiries != expiries + 1) fail($sformatf("%s: the partner's PM_ENTRY_TIMER did not expire", where));
  if (pm.entries != entries + 1) fail($sformatf("%s: port %0d entered %0d times", where, port, pm.entries - entries));
endtask

// a request of the partner sent just after the hub's own LGO_Ux has reached it
task automatic crossing_with(int port, lnh_link_state_e own, lnh_link_state_e expected, string where);
  lnh_tb_lpm pm;
  int crossings;
  int entries;
  pm = ports[port].link.lpm;
  crossings = pm.crossings;
  entries = pm.entries;
  pm.cross_with = own;
  for (int waited = 0; pm.crossings == crossings && waited < 400 * 45; waited++) cycles(1);
  if (pm.crossings == crossings) begin
    fail($sformatf("%s: the requests on port %0d did not cross", where, port));
    pm.cross_with = LNH_LS_U0;
    return;
  end
  wait_state(port, expected, 20 * CyclesPerUs, where);
  if (pm.entries != entries + 1) fail($sformatf("%s: port %0d entered %0d times", where, port, pm.entries - entries));
endtask

// a refused request is sent again only after the port has been busy, so every port carries a TP
task automatic all_busy(string where);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    device_up(p, 0, 0);
  end
  wait_idle(100_000, where);
endtask

// every downstream port enters the state from its device
task automatic all_ds_to(lnh_link_state_e state, string where);
  for (int p = 1; p <= NumDs; p++) partner_request(p, state, 1, where);
endtask

task automatic all_awake(string where);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].ltssm.state inside {LNH_LS_U1, LNH_LS_U2, LNH_LS_U3}) ports[p].ltssm.wake = 1;
  end
  wait_ready(0, NumDs, 200_000);
  all_busy(where);
endtask

task automatic test_lpm_faults();
  int value;
  int sent_before;
  int reject_before;
  lnh_tb_lpm pm;

  start_hub(8'b1010_1011);
  for (int p = 0; p < NumPorts; p++) lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);

  // lost LGO_Ux of a device and of the host
  lost_partner_lgo(1, LNH_LS_U1, "device LGO_U1 lost");
  lost_partner_lgo(2, LNH_LS_U2, "device LGO_U2 lost");
  lost_partner_lgo(0, LNH_LS_U1, "host LGO_U1 lost");
  lost_partner_lgo(0, LNH_LS_U2, "host LGO_U2 lost");
  lost_partner_lgo(0, LNH_LS_U3, "host LGO_U3 lost");
  for (int p = 0; p <= 2; p++) expect_count(p, CntLpmEntry, 0, "LPM_ENTRY", "lost LGO");
  host_to(1, 1, 64);
  device_up(2, 0, 0);
  wait_idle(100_000, "after the lost LGO");

  // no LPMA after the hub's LAU
  partner_no_lpma(2, LNH_LS_U2, "device U2 without LPMA");
  partner_no_lpma(0, LNH_LS_U1, "host U1 without LPMA");
  partner_no_lpma(0, LNH_LS_U2, "host U2 without LPMA");
  partner_no_lpma(0, LNH_LS_U3, "host U3 without LPMA");

  // the rest runs at a tenth of the tick so that U2_TIMEOUT expires within the test
  reg_write(RegUsCycles, 32'd45);
  cycles(2 * CyclesPerUs);

  // a device refuses the hub's LGO_U2
  pm = ports[1].link.lpm;
  counter(1, CntLpmReject, reject_before);
  pm.accept_u2 = 0;
  sent_before = pm.lxu_sent;
  lpm_cfg(1, TimeoutAcceptOnly, 1);
  for (int waited = 0; pm.lxu_sent == sent_before && waited < 300 * 45; waited++) cycles(1);
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  if (pm.lxu_sent == sent_before || pm.lgo_received[2] == 0) fail("device refusal of U2: the hub sent no LGO_U2 on port 1");
  cycles(2000);
  if (ports[1].ltssm.state != LNH_LS_U0) fail("device refusal of U2: port 1 left U0 after LXU");
  pm.accept_u2 = 1;
  expect_count(1, CntLpmReject, 1, "LPM_REJECT", "device refusal of U2");

  // the device's LAU to the hub's LGO_U2 is lost
  counter(2, CntRecovery, value);
  lpm_cfg(2, TimeoutAcceptOnly, 1);
  lost_partner_lau(2, 45, "LAU to LGO_U2 lost, PM_LC_TIMER");
  lpm_cfg(2, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wait_ready(2, 2, 100_000);
  expect_count(2, CntRecovery, 1, "RECOVERY", "LAU to LGO_U2 lost");
  cycles(2000);
  if (ports[2].ltssm.state != LNH_LS_U0) fail("LAU to LGO_U2 lost: port 2 left U0 after the Recovery");

  // the LAU to the first LGO_U3 is lost, and the second LGO_U3 is accepted
  pm = ports[3].link.lpm;
  sent_before = pm.lgo_received[3];
  lpm_cfg(3, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  lost_partner_lau(3, 45, "LAU to LGO_U3 lost once");
  wait_state(3, LNH_LS_U3, 200 * 45, "LAU to LGO_U3 lost once");
  if (pm.lgo_received[3] != sent_before + 2) fail($sformatf("LAU to LGO_U3 lost once: %0d LGO_U3 seen, expected 2",
                                                       pm.lgo_received[3] - sent_before));
  lpm_cfg(3, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 1);
  wait_ready(3, 3, 100_000);

  // lost twice in a row, so U3_REQ is given up and the port stays in U0
  sent_before = pm.lgo_received[3];
  lpm_cfg(3, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  pm.lose(lnh_tb_lpm::LcLau, 2);
  lost_partner_lau(3, 45, "LAU to LGO_U3 lost twice, first", 0);
  lost_partner_lau(3, 45, "LAU to LGO_U3 lost twice, second", 0);
  wait_ready(3, 3, 100_000);
  cycles(100 * 45);
  if (pm.lgo_received[3] != sent_before + 2) fail($sformatf("LAU to LGO_U3 lost twice: %0d LGO_U3 seen, expected 2",
                                                       pm.lgo_received[3] - sent_before));
  if (ports[3].ltssm.state != LNH_LS_U0) fail("LAU to LGO_U3 lost twice: port 3 left U0");
  lpm_cfg(3, TimeoutAcceptOnly, TimeoutAcceptOnly);

  // the hub's LPMA is lost after LGO_U1, LGO_U2 and LGO_U3 on a downstream port
  lpm_cfg(4, 2, TimeoutAcceptOnly);
  lost_hub_lpma(4, LNH_LS_U1, "LPMA after LGO_U1 lost");
  lpm_cfg(4, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(4, "LPMA after LGO_U1 lost");
  lpm_cfg(4, TimeoutAcceptOnly, 1);
  lost_hub_lpma(4, LNH_LS_U2, "LPMA after LGO_U2 lost");
  lpm_cfg(4, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(4, "LPMA after LGO_U2 lost");
  lpm_cfg(4, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  lost_hub_lpma(4, LNH_LS_U3, "LPMA after LGO_U3 lost");
  lpm_cfg(4, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 1);
  wait_ready(4, 4, 100_000);

  // crossings on a downstream port: the hub's LGO_U2 and LGO_U3 meet LGO_U1 of the device, and the hub's LGO_U1
  // meets LGO_U2 of the device. The device's request is refused and the hub's is taken.
  all_busy("before the crossings");
  counter(1, CntLpmEntry, value);
  counter(1, CntLpmReject, value);
  lpm_cfg(1, TimeoutAcceptOnly, 1);
  crossing_with(1, LNH_LS_U1, LNH_LS_U2, "LGO_U2 crossing");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(1, "LGO_U2 crossing");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1);
  crossing_with(1, LNH_LS_U1, LNH_LS_U3, "LGO_U3 crossing");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 1);
  wait_ready(1, 1, 100_000);
  lpm_cfg(1, 2, TimeoutAcceptOnly);
  crossing_with(1, LNH_LS_U2, LNH_LS_U1, "device LGO_U2 crossing");
  lpm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(1, "device LGO_U2 crossing");
  expect_count(1, CntLpmEntry, 3, "LPM_ENTRY", "crossings");
  expect_count(1, CntLpmReject, 3, "LPM_REJECT", "crossings");

  // the upstream port initiates on U1_ENABLE once every downstream port is in U1, and the host refuses, loses
  // its LAU or crosses with LGO_U2 and LGO_U3
  pm = ports[0].link.lpm;
  all_ds_to(LNH_LS_U1, "upstream U1 refused");
  pm.accept_u1 = 0;
  sent_before = pm.lxu_sent;
  lpm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 0, 1, 0);
  for (int waited = 0; pm.lxu_sent == sent_before && waited < 40 * 45; waited++) cycles(1);
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  if (pm.lxu_sent == sent_before) fail("upstream U1 refused: port 0 sent no LGO_U1");
  cycles(2000);
  if (ports[0].ltssm.state != LNH_LS_U0) fail("upstream U1 refused: port 0 left U0 after LXU");
  pm.accept_u1 = 1;
  all_awake("upstream U1 refused");

  all_ds_to(LNH_LS_U1, "upstream LAU lost");
  lpm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 0, 1, 0);
  lost_partner_lau(0, 45, "upstream LGO_U1, LAU lost");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("upstream LAU lost");

  all_ds_to(LNH_LS_U1, "upstream LPMA lost");
  lpm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 0, 1, 0);
  lost_hub_lpma(0, LNH_LS_U1, "upstream LGO_U1, LPMA lost");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("upstream LPMA lost");

  all_ds_to(LNH_LS_U1, "host LGO_U2 crossing");
  lpm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 0, 1, 0);
  crossing_with(0, LNH_LS_U2, LNH_LS_U2, "host LGO_U2 crossing");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("host LGO_U2 crossing");

  all_ds_to(LNH_LS_U1, "host LGO_U3 crossing");
  lpm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 0, 1, 0);
  crossing_with(0, LNH_LS_U3, LNH_LS_U3, "host LGO_U3 crossing");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("host LGO_U3 crossing");

  // LGO_U2 of the upstream port on U2_ENABLE after U1_TIMEOUT once every downstream port is in U2: refused,
  // LAU lost, crossed by LGO_U1
  all_ds_to(LNH_LS_U2, "upstream U2 refused");
  pm.accept_u2 = 0;
  sent_before = pm.lxu_sent;
  lpm_cfg(0, 2, 1, 0, 0, 0, 0, 1);
  for (int waited = 0; pm.lxu_sent == sent_before && waited < 300 * 45; waited++) cycles(1);
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  if (pm.lxu_sent == sent_before) fail("upstream U2 refused: port 0 sent no LGO_U2");
  cycles(2000);
  if (ports[0].ltssm.state != LNH_LS_U0) fail("upstream U2 refused: port 0 left U0 after LXU");
  pm.accept_u2 = 1;
  all_awake("upstream U2 refused");

  all_ds_to(LNH_LS_U2, "upstream LGO_U2, LAU lost");
  lpm_cfg(0, 2, 1, 0, 0, 0, 0, 1);
  lost_partner_lau(0, 45, "upstream LGO_U2, LAU lost");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("upstream LGO_U2, LAU lost");

  all_ds_to(LNH_LS_U2, "upstream LGO_U2, LPMA lost");
  lpm_cfg(0, 2, 1, 0, 0, 0, 0, 1);
  lost_hub_lpma(0, LNH_LS_U2, "upstream LGO_U2, LPMA lost");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("upstream LGO_U2, LPMA lost");

  all_ds_to(LNH_LS_U2, "upstream LGO_U2 crossing");
  lpm_cfg(0, 2, 1, 0, 0, 0, 0, 1);
  crossing_with(0, LNH_LS_U1, LNH_LS_U1, "upstream LGO_U2 crossing");
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  all_awake("upstream LGO_U2 crossing");
  reg_write(RegUsCycles, 32'd450);

  // traffic on every port after the handshakes
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 1, 64);
    device_up(p, 0, 0);
  end
  wait_idle(200_000, "traffic after the handshakes");

  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
  end
  sb.check_drained("lpm faults");
endtask

// bank schedule of port 0, at the arbiter of every bank
`ifndef LNH_GLS
for (genvar bank = 0; bank < int'(Cfg.pool_banks); bank++) begin : g_bank_cov
  always @(posedge clk) begin
    int reader_index;
    reader_index = $bits(dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.req_i) / 2;
    if (running && rst_n && sb != null) begin
      for (int side = 0; side < 2; side++) begin
        int requester;
        requester = side * reader_index;
        if (dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.grant_o[requester]) begin
          if (dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.owner_hit &&
              int'(dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.owner) == requester) begin
            sb.cov.bank_path(side == 1, lnh_tb_cov::BankOwned);
          end else begin
            sb.cov.bank_path(side == 1, lnh_tb_cov::BankRoundRobin);
          end
        end else if (dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.owner_valid &&
                     dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.wide &&
                     int'(dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.owner) == requester &&
                     dut.u_hub.u_buf.g_bank[bank].u_bank.u_arb.valid_o) begin
          sb.cov.bank_path(side == 1, lnh_tb_cov::BankLeft);
        end
      end
    end
  end
end
`endif

// start sets of port 0's egress, in the order the partner takes the symbols

lnh_kind_e egress_window[4];
bit egress_end_seen = 1'b0;
int unsigned egress_symbols = 0;
int unsigned egress_end_at = 0;

always @(negedge clk) begin
  // after the port models have set tx_ready
  #2ps;
  if (running && tx_sym[0].valid && tx_ready[0] && sb != null) begin
    for (int lane = 0; lane < int'(tx_sym[0].count); lane++) begin
      for (int i = 0; i < 3; i++) egress_window[i] = egress_window[i+1];
      egress_window[3] = tx_sym[0].word.kind[lane];
      egress_symbols++;
      if (egress_window[3] == LNH_K_EPF && egress_window[0] == egress_window[1] &&
          egress_window[1] == egress_window[2]) begin
        if (egress_window[0] == LNH_K_DPHP && egress_end_seen && egress_symbols - 4 == egress_end_at) begin
          sb.cov.dp_back_to_back(0);
        end
        egress_end_seen = egress_window[0] == LNH_K_END;
        egress_end_at = egress_symbols;
      end
    end
  end
end
