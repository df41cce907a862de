// acknowledgments between packets and a pausing gen 1 ingress

// LGOOD_n and LBAD of headers that meet no packet in progress on the reverse link, every link at gen 2 and
// every port loaded as in top_ack_latency
task automatic test_ack_idle();
  int rounds;
  int worst;
  int samples;
  int lbad_worst;
  int lbad_samples;
  lnh_tb_packet packet;

  rounds = count > 0 ? count : 12;
  start_hub(8'hff);
  cycles(500);
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].link.measure_acks = 1;
    ports[p].link.ack_limit = 120;
  end
  for (int i = 0; i < rounds; i++) begin
    for (int p = 1; p < NumPorts; p++) begin
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
      host_to(p, 0, 0);
    end
  end
  wait_idle(3_000_000, "loaded acknowledgments");

  // every other TP in each direction carries a bad CRC-16
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 1;
  for (int i = 0; i < rounds; i++) begin
    for (int p = 1; p < NumPorts; p++) begin
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
      packet = ports[0].agent.start(0, p, 0);
      if (i % 2 == 0) packet.fault = FaultHeaderCrc;
      packet = ports[p].agent.start(0, 0, 0);
      if (i % 2 == 1) packet.fault = FaultHeaderCrc;
    end
  end
  wait_idle(3_000_000, "loaded LBAD");

  worst = 0;
  samples = 0;
  lbad_worst = 0;
  lbad_samples = 0;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].link.measure_acks = 0;
    ports[p].link.measure_lbad = 0;
    ports[p].link.ack_limit = 0;
    if (ports[p].link.ack_open_worst > worst) worst = ports[p].link.ack_open_worst;
    if (ports[p].link.lbad_open_worst > lbad_worst) lbad_worst = ports[p].link.lbad_open_worst;
    samples += ports[p].link.ack_open_samples;
    lbad_samples += ports[p].link.lbad_open_samples;
    if (ports[p].link.ack_open_samples == 0) begin
      fail($sformatf("port %0d: no header arrived between packets of the hub", p));
    end
  end
  $display("METRIC ack_latency_between_packets %0d cycles 120 (%0d LGOOD_n)", worst, samples);
  $display("METRIC lbad_latency_between_packets %0d cycles 120 (%0d LBAD)", lbad_worst, lbad_samples);
  if (lbad_samples == 0) fail("no LBAD was measured between packets of the hub");
  expect_counter_zero(CntRecovery, "RECOVERY", "ack idle");
  expect_counter_zero(CntNoCredit, "NO_CREDIT", "ack idle");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("port %0d partner saw a bad LCRD", p));
  end
  sb.check_drained("ack idle");
endtask

// Device 1 (gen 1) sends a 1,024-byte DP to the host and holds its DPP back after the DPH. While the DPH
// waits in the hub, the host and device 2 exchange TPs, the host takes one header as damaged and later sends
// an LBAD on a quiet link. Device 1's link then enters Recovery, or goes down, which cuts the DPP off.
task automatic pause_round(bit down, string where);
  lnh_tb_packet dph;
  int key;
  int recoveries_before;
  int received_before;
  int lrty_before;
  int value;
  int waited;
  int deadline;

  deadline = (ports[0].ltssm.gen2 ? 3 : 6) * CyclesPerUs / 2;
  counter(0, CntRecovery, value);
  recoveries_before = ports[0].ltssm.recoveries;
  ports[0].link.ack_worst = 0;
  ports[0].link.ack_samples = 0;
  ports[0].link.measure_acks = 1;
  ports[0].link.lrty_samples = 0;
  ports[0].link.lbad_windows = 0;
  ports[0].link.replays_checked = 0;
  ports[0].link.check_replay = 1;

  ports[1].link.pause_next_dpp = 1;
  dph = ports[1].agent.start(1, 0, 1024);
  key = int'(dph.dw2[15:0]);
  ports[0].link.watch_id = dph.id();
  ports[0].link.watch_headers = 0;
  ports[0].link.watch_dpp_status = DppNone;

  // the DPH is in the hub and acknowledged, its DPP is held back
  waited = 0;
  while (!ports[1].link.paused || ports[1].link.unacked.size() != 0) begin
    cycles(1);
    if (++waited > 20_000) begin
      fail($sformatf("%s: the DPH of device 1 was not acknowledged", where));
      return;
    end
  end

  // traffic on the upstream link, with one header of the hub taken as damaged by the host
  received_before = ports[0].link.headers_received;
  for (int i = 0; i < 4; i++) begin
    host_to(2, 0, 0);
    device_up(2, 0, 0);
    cycles(150);
  end
  ports[0].link.rx_corrupt_headers = 1;
  device_up(2, 0, 0);
  device_up(2, 0, 0);
  cycles(600);
  for (int i = 0; i < 4; i++) begin
    host_to(2, 0, 0);
    device_up(2, 0, 0);
    cycles(150);
  end

  // A DPH whose DPP has not begun is not ready (Ordering), so the TPs of device 2 must not wait behind it.
  if (ports[0].link.headers_received == received_before) begin
    fail($sformatf("%s: no header reached the host while the DPH of device 1 waited for its DPP", where));
  end

  // an LBAD once the host has acknowledged everything, which the hub answers with LRTY
  waited = 0;
  while ((lnh_tb_now - ports[0].link.rx_last_at < 200 || ports[0].link.ackq.size() != 0) && waited < 5000) begin
    cycles(1);
    waited++;
  end
  lrty_before = ports[0].link.lrty_samples;
  repeat (2) ports[0].link.inject.push_back(lnh_tb_lc_word(LcLbad));
  cycles(1500);
  if (ports[0].link.lrty_samples == lrty_before) fail($sformatf("%s: the host's LBAD drew no LRTY while the DPH waited",
                                                                 where));
  if (!ports[1].link.paused) fail($sformatf("%s: device 1 let its DPP go early", where));
  if (ports[0].link.watch_headers != 0) fail($sformatf("%s: the DPH reached the host before its DPP began", where));

  // the ingress leaves U0 before SDPSTART
  if (down) begin
    ports[1].ltssm.hold_down = 1;
    cycles(300);
    ports[1].ltssm.hold_down = 0;
  end else begin
    ports[1].ltssm.partner_recovery = 1;
  end
  wait_ready(1, 1, 20_000);

  // the DPH reaches the host once and its DPP ends with DPPABORT
  waited = 0;
  while (ports[0].link.watch_dpp_status == DppNone && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  cycles(2000);
  if (ports[0].link.watch_headers != 1) begin
    fail($sformatf("%s: the DPH %08h reached the host %0d times", where, dph.id(), ports[0].link.watch_headers));
  end else if (ports[0].link.watch_dpp_status != DppAbort) begin
    fail($sformatf("%s: the DPP of %08h reached the host with outcome %0d, expected DPPABORT (%0d)", where, dph.id(),
                   ports[0].link.watch_dpp_status, DppAbort));
  end

  // The host's retry meets port 1 down and comes back deferred, so the device's transfer is closed here.
  if (down && ports[1].agent.outstanding.exists(key)) ports[1].agent.outstanding.delete(key);
  wait_idle(200_000, where);

  // the upstream link carried on by itself
  ports[0].link.measure_acks = 0;
  ports[0].link.check_replay = 0;
  ports[0].link.watch_id = 0;
  if (ports[0].ltssm.recoveries != recoveries_before) begin
    fail($sformatf("%s: the upstream link went through Recovery %0d times", where,
                   ports[0].ltssm.recoveries - recoveries_before));
  end
  counter(0, CntRecovery, value);
  if (value != 0) fail($sformatf("%s: RECOVERY of port 0 is %0d", where, value));
  $display("%s: LGOOD_n to the host within %0d cycles over %0d headers, %0d LRTY, %0d resent headers checked", where,
           ports[0].link.ack_worst, ports[0].link.ack_samples, ports[0].link.lrty_samples,
           ports[0].link.replays_checked);
  if (ports[0].link.ack_samples == 0) fail($sformatf("%s: no LGOOD_n to the host was measured", where));
  else if (ports[0].link.ack_worst > deadline) begin
    fail($sformatf("%s: LGOOD_n to the host took %0d cycles, deadline %0d", where, ports[0].link.ack_worst, deadline));
  end
  if (ports[0].link.replays_checked == 0) fail($sformatf("%s: no resent header reached the host", where));
  if (ports[0].link.lrty_samples != ports[0].link.lbad_windows) begin
    fail($sformatf("%s: %0d LRTY for %0d LBADs of the host that met no LRTY in flight", where,
                   ports[0].link.lrty_samples, ports[0].link.lbad_windows));
  end
endtask

task automatic test_ingress_pause();
  // the upstream port at gen 2 first, then at gen 1, device 1 at gen 1 and device 2 at gen 2
  start_hub(8'b1111_1101);
  cycles(500);
  pause_round(0, "gen 2 upstream, Recovery");
  pause_round(1, "gen 2 upstream, link down");
  retrain_all(8'b1111_1100);
  cycles(500);
  pause_round(0, "gen 1 upstream, Recovery");
  pause_round(1, "gen 1 upstream, link down");

  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("port %0d partner saw a bad LCRD", p));
  end
  sb.check_drained("ingress pause");
endtask
