// traffic mixes

task automatic host_to(int port, bit is_dp, int length);
  void'(ports[0].agent.start(is_dp, port, length));
endtask

task automatic device_up(int port, bit is_dp, int length);
  void'(ports[port].agent.start(is_dp, 0, length));
endtask

task automatic random_traffic(lnh_tb_rng rng, int transfers, int max_length, int gap);
  for (int i = 0; i < transfers; i++) begin
    int port;
    port = 1 + rng.below(NumDs);
    if (rng.below(2) == 0) host_to(port, rng.below(3) != 0, rng.below(max_length + 1));
    else device_up(port, rng.below(3) != 0, rng.below(max_length + 1));
    if (gap > 0 && rng.below(4) == 0) cycles(rng.below(gap));
  end
endtask

// one TP and one DP each way through port 1
task automatic test_smoke();
  start_hub(8'hff);
  host_to(1, 0, 0);
  host_to(1, 1, 64);
  device_up(1, 1, 64);
  wait_idle(100_000, "smoke");
  if (ports[0].agent.completed != 2) fail($sformatf("host completed %0d of 2 transfers", ports[0].agent.completed));
  if (ports[1].agent.completed != 1) fail("device 1 transfer did not complete");
  sb.check_drained("smoke");
  check_partners("smoke");
  check_counters_zero("smoke");
endtask

task automatic routing_pass(string where);
  int lengths[15] = '{0, 1, 3, 4, 5, 31, 32, 33, 64, 255, 512, 777, 1000, 1023, 1024};
  int misroutes_expected;
  int value;
  bit [31:0] word;
  lnh_tb_packet packet;

  // every downstream port and back
  for (int port = 1; port <= NumDs; port++) begin
    host_to(port, 0, 0);
    device_up(port, 0, 0);
    foreach (lengths[i]) begin
      host_to(port, 1, lengths[i]);
      device_up(port, 1, lengths[(i + port) % 15]);
    end
  end
  wait_idle(1_500_000, where);

  // controller by hub address, and misroutes
  misroutes_expected = sb.misroutes;
  mailbox_on = 1'b1;
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeTp, SubData, 0, '0));
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeDph, SubData, 100, '0));
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr + 1, TypeTp, SubData, 0, '0));
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(NumDs + 1), 30, TypeTp, SubData, 0, '0));
  packet = ports[0].agent.make(ports[0].agent.route_to(15), 30, TypeDph, SubData, 40, '0);
  ports[0].link.queue(packet);
  mailbox_send(0, 0);
  mailbox_send(37, 1);
  wait_idle(200_000, where);
  cycles(20_000);
  mailbox_on = 1'b0;
  reg_read(RegMisroute, word);
  if (int'(word[15:0]) != sb.misroutes - misroutes_expected) begin
    fail($sformatf("%s: MISROUTE reads %0d, expected %0d", where, word[15:0], sb.misroutes - misroutes_expected));
  end
  sb.check_drained(where);
endtask

task automatic test_routing();
  bit [31:0] word;
  start_hub(8'b1010_1010 | 8'h01, 0);
  routing_pass("depth 0, gen 2 upstream");

  // depth 2, upstream at gen 1
  ports[0].ltssm.hold_down = 1;
  cycles(100);
  ports[0].set_speed(0);
  for (int p = 1; p < NumPorts; p++) ports[p].set_speed(p % 2 == 1);
  for (int p = 1; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
  cycles(100);
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 0;
  configure(2, 1);
  wait_ready(0, NumDs);
  routing_pass("depth 2, gen 1 upstream");

  // depth not valid sends every header to the controller
  configure(2, 0);
  reg_read(RegHubCfg, word);
  if (word[3] != 1'b0 || word[2:0] != 3'd2) fail($sformatf("HUB_CFG reads %08h", word));
  mailbox_on = 1'b1;
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(1), 17, TypeTp, SubData, 0, '0));
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(2), 18, TypeDph, SubData, 48, '0));
  wait_idle(100_000, "depth not valid");
  cycles(20_000);
  mailbox_on = 1'b0;
  if (mailbox_received < 6) fail($sformatf("controller received %0d headers", mailbox_received));
  sb.check_drained("depth not valid");
  check_partners("routing");
endtask

// headers toward the hub (1) or from it (0) that a receiver had to refuse with LBAD
function automatic int refusals(bit toward_hub);
  int total = 0;
  for (int p = 0; p < NumPorts; p++) begin
    total += toward_hub ? ports[p].pcs.rx_hits.refusals : ports[p].pcs.tx_hits.refusals;
  end
  return total;
endfunction

task automatic test_errors();
  int value;
  int previous;
  int owed_in;
  int owed_out;
  lnh_tb_packet packet;
  lnh_tb_rng rng = new(64'(seed) + 5);

  start_hub(8'hff);
  sb.clean = 0;

  // random header and link command corruption both ways
  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntDppBad, value);
    ports[p].pcs.rx_dpp.clear();
    ports[p].pcs.rx_hits.clear();
    ports[p].pcs.tx_hits.clear();
    ports[p].pcs.corrupt_rx_ppm = 300;
    ports[p].pcs.corrupt_tx_ppm = 300;
  end
  random_traffic(rng, count > 0 ? count : 150, 600, 200);
  wait_idle(3_000_000, "random corruption");

  // Short headers at 2,000 ppm until a header each way must be refused, so that the LBAD checks below are never
  // empty. At 300 ppm a phase of 150 transfers refuses about one header each way, and often none.
  for (int round = 0; round < 10 && (refusals(1) == 0 || refusals(0) == 0); round++) begin
    for (int p = 0; p < NumPorts; p++) begin
      ports[p].pcs.corrupt_rx_ppm = 2000;
      ports[p].pcs.corrupt_tx_ppm = 2000;
    end
    random_traffic(rng, 40, 0, 0);
    wait_idle(3_000_000, "random corruption");
    $display("random corruption: round %0d of short headers, %0d refused toward the hub, %0d from it", round + 1,
             refusals(1), refusals(0));
  end
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.corrupt_rx_ppm = 0;
    ports[p].pcs.corrupt_tx_ppm = 0;
  end
  wait_idle(200_000, "random corruption");
  cycles(lnh_tb_hit_track::LbadAge);
  dpp_bad_check("random corruption", 0);

  // every refused header that opened its U0 period owes one LBAD
  owed_in = 0;
  owed_out = 0;
  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntLbadSent, value);
    owed_in += ports[p].pcs.rx_hits.owed();
    owed_out += ports[p].pcs.tx_hits.owed();
    $display("port %0d: headers hit %0d in, %0d out, LBAD owed %0d in, %0d out, LBAD_SENT %0d, partner LBAD %0d", p,
             ports[p].pcs.rx_hits.headers_hit, ports[p].pcs.tx_hits.headers_hit, ports[p].pcs.rx_hits.owed(),
             ports[p].pcs.tx_hits.owed(), value, ports[p].link.lbad_sent);
    if (value < ports[p].pcs.rx_hits.owed()) begin
      fail($sformatf("port %0d: LBAD_SENT is %0d after %0d headers toward the hub that it had to refuse", p, value,
                     ports[p].pcs.rx_hits.owed()));
    end
    if (ports[p].link.lbad_sent < ports[p].pcs.tx_hits.owed()) begin
      fail($sformatf("partner of port %0d sent %0d LBAD after %0d headers from the hub that it had to refuse", p,
                     ports[p].link.lbad_sent, ports[p].pcs.tx_hits.owed()));
    end
  end
  if (owed_in == 0) fail("random corruption left no header toward the hub that the hub had to refuse");
  if (owed_out == 0) fail("random corruption left no header from the hub that a partner had to refuse");
  sb.check_drained("random corruption");
  for (int p = 0; p < NumPorts; p++) counter(p, CntReplay, value);

  // a header lost whole draws LBAD through the sequence check
  counter(0, CntSeqErr, value);
  counter(0, CntHdrErr, value);
  previous = ports[0].link.lbad_received;
  packet = ports[0].agent.start(0, 1, 0);
  packet.fault = FaultStartSet;
  // the lost TP holds the only Type 1 credit, so the headers behind it must be Type 2 to reach the hub
  for (int i = 0; i < 3; i++) host_to(1, 1, 64);
  wait_idle(200_000, "lost header");
  counter(0, CntSeqErr, value);
  if (value == 0) begin
    int header_errors;
    counter(0, CntHdrErr, header_errors);
    fail($sformatf("a header lost whole drew no SEQ_ERR (HDR_ERR %0d, %0d LBAD at the host)", header_errors,
                   ports[0].link.lbad_received - previous));
  end

  // LBAD while the hub is replaying toward port 1
  ports[1].link.rx_corrupt_headers = 1;
  ports[1].link.rx_corrupt_resends = 1;
  for (int i = 0; i < 6; i++) host_to(1, 0, 0);
  wait_idle(200_000, "lbad during replay");
  counter(1, CntReplay, value);
  if (value < 2) fail($sformatf("REPLAY of port 1 is %0d after an LBAD during a replay", value));

  // lost LGOOD at the 15 to 0 wrap, both directions
  counter(1, CntRecovery, value);
  ports[1].link.tx_drop_lgood = 15;
  for (int i = 0; i < 20; i++) host_to(1, 0, 0);
  wait_idle(300_000, "lost LGOOD toward the hub");
  counter(1, CntRecovery, value);
  if (ports[1].link.tx_drop_lgood != -1) fail("LGOOD_15 toward the hub was never sent");
  if (value == 0) fail("a lost LGOOD_15 toward the hub caused no Recovery request");
  ports[2].link.rx_drop_lgood = 15;
  for (int i = 0; i < 20; i++) device_up(2, 0, 0);
  wait_idle(300_000, "lost LGOOD from the hub");
  if (ports[2].link.rx_drop_lgood != -1) fail("the hub never sent LGOOD_15 to port 2");
  sb.check_drained("lost LGOOD");

  // link command copies: one bad copy is used, disagreeing copies are dropped
  counter(3, CntLcmdDrop, value);
  counter(3, CntRecovery, value);
  ports[3].link.tx_damage_copies = 8;
  for (int i = 0; i < 4; i++) host_to(3, 0, 0);
  wait_idle(100_000, "one bad copy");
  counter(3, CntRecovery, value);
  if (value != 0) fail($sformatf("commands with one bad copy caused %0d Recovery requests", value));
  counter(3, CntReplay, previous);
  ports[3].link.inject.push_back(lnh_tb_lc_word(LcLbad));
  ports[3].link.inject.push_back(lnh_tb_lc_word(LcLrty));
  cycles(3000);
  counter(3, CntLcmdDrop, value);
  if (value != 1) fail($sformatf("LCMD_DROP of port 3 is %0d after one command with disagreeing copies", value));
  counter(3, CntReplay, value);
  if (value != 0) fail("a dropped LBAD started a replay");

  // gen 2 DPH with a hit Length field and an intact replica
  counter(0, CntHdrErr, value);
  previous = ports[0].link.lbad_received;
  packet = ports[0].agent.start(1, 1, 700);
  packet.fault = FaultLength;
  wait_idle(200_000, "hit length field");
  counter(0, CntHdrErr, value);
  if (value != 1) fail($sformatf("HDR_ERR of port 0 is %0d after one hit Length field", value));
  if (ports[0].link.lbad_received != previous + 1) fail("hit Length field did not draw one LBAD");

  // a lost LRTY leaves the hub ignoring until Recovery
  ports[0].link.tx_drop_lrty = 1;
  packet = ports[0].agent.start(0, 2, 0);
  packet.fault = FaultHeaderCrc;
  for (int i = 0; i < 3; i++) host_to(2, 0, 0);
  wait_idle(300_000, "lost LRTY");
  sb.check_drained("errors");
  lbad_in_partner_replay();
endtask

task automatic test_random();
  lnh_tb_rng rng = new(64'(seed));
  bit [7:0] speeds;
  speeds = 8'(rng.next()) | 8'h01;
  start_hub(speeds);
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.backpressure_pct = 10 + rng.below(40);
    ports[p].pcs.skp_ppm = 20_000;
    ports[p].link.process_cycles = 20 + rng.below(2000);
  end
  mailbox_on = 1'b1;
  itp_stream_start();
  power_mix_start(rng);
  for (int round = 0; round < 4; round++) begin
    random_traffic(rng, count > 0 ? count : power_mix ? 150 : 250, 1024, 400);
    if (rng.below(2) == 0) mailbox_send(rng.below(200), 1);
    ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeTp, SubData, 0, '0));
    power_mix_window(round);
  end
  power_mix_stop(1);
  wait_idle(1_000_000, "random");
  if (power_mix && open_transfers() != 0) power_mix_dump("random");
  itp_stream_stop("random");
  cycles(20_000);
  mailbox_on = 1'b0;
  sb.check_drained("random");

  // the partners send LBAD for the symbols corrupted on their way in
  if (!power_mix) check_partners("random");
endtask

task automatic test_reset();
  lnh_tb_rng rng = new(64'(seed) + 9);
  bit [31:0] value;
  bit slverr;
  int unsigned since;
  start_hub(8'hff);
  sb.clean = 0;

  // link down in mid-traffic
  random_traffic(rng, 40, 1024, 0);
  cycles(3000);
  sb.tolerate_deferrals = 1;
  ports[2].ltssm.hold_down = 1;
  cycles(2000);
  ports[2].ltssm.hold_down = 0;
  while (ports[2].ltssm.state == LNH_LS_DOWN) cycles(1);
  apb_access(1'b0, RegPortState, 32'd0, value, slverr);
  if (slverr) fail("PORT_STATE read in the first cycle after the link reset answered with pslverr");
  wait_ready(2, 2);
  since = lnh_tb_now;
  random_traffic(rng, 40, 1024, 0);
  wait_idle_since(since, 1_500_000, "traffic after link down");
  sb.check_drained("after link down");

  // core reset in mid-traffic, with an access held over the reset
  random_traffic(rng, 40, 1024, 0);
  cycles(4000);
  rst_n <= 1'b0;
  sb.flush_all();
  sb.tolerate_deferrals = 1;
  cycles(10);
  apb_timing_check = 1'b0;
  fork
    apb_access(1'b0, RegId, 32'd0, value, slverr);
    begin
      cycles(10);
      rst_n <= 1'b1;
    end
  join
  apb_timing_check = 1'b1;
  if (value != 32'h4c4e_4801 || slverr) fail($sformatf("ID read held over the reset returns %08h", value));
  configure(0, 1);
  wait_ready(0, NumDs, 200_000);

  // second core reset in mid-traffic, access in the first cycle after it
  random_traffic(rng, 40, 1024, 0);
  cycles(4000);
  @(negedge clk);
  rst_n <= 1'b0;
  sb.flush_all();
  cycles(10);
  rst_n <= 1'b1;
  cycles(2);
  apb_access(1'b0, RegId, 32'd0, value, slverr);
  if (value != 32'h4c4e_4801 || slverr) fail($sformatf("ID in the first cycle after reset reads %08h", value));
  reg_write(RegUsCycles, 32'd450);
  reg_read(RegUsCycles, value);
  if (value != 32'd450) fail($sformatf("US_CYCLES reads %0d after reset and write", value));
  configure(0, 1);
  wait_ready(0, NumDs, 200_000);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].ltssm.downs < 2) fail($sformatf("port %0d did not go down at each core reset", p));
  end
  since = lnh_tb_now;
  random_traffic(rng, 40, 1024, 0);
  wait_idle_since(since, 2_000_000, "after core reset");
  sb.check_drained("after core reset");
endtask

// one header to each sleeping port, so that every port is still asleep when the hub routes its header
task automatic defer_round(bit dp_to_first, string where);
  int deferred_before;
  int copies_before;
  int host_before;
  int erdy_before[3];
  int recoveries_before[3];
  int waited;
  int value;

  // ports 1 and 2 asleep
  ports[1].ltssm.pm_target = LNH_LS_U1;
  ports[2].ltssm.pm_target = LNH_LS_U2;
  waited = 0;
  while (ports[1].ltssm.state != LNH_LS_U1 || ports[2].ltssm.state != LNH_LS_U2) begin
    cycles(1);
    if (++waited > 50_000) begin
      fail($sformatf("%s: ports 1 and 2 did not reach U1 and U2", where));
      return;
    end
  end
  for (int p = 1; p <= 2; p++) begin
    counter(p, CntRecovery, value);
    if (value != 0) fail($sformatf("%s: RECOVERY of port %0d is %0d before the wake", where, p, value));
    counter(p, CntLcmdDrop, value);
    if (value != 0) fail($sformatf("%s: LCMD_DROP of port %0d is %0d before the wake", where, p, value));
    erdy_before[p] = ports[p].agent.erdy_sent;
    recoveries_before[p] = ports[p].ltssm.recoveries;
  end
  deferred_before = sb.deferred;
  copies_before = sb.copies;
  host_before = ports[0].agent.deferrals;

  host_to(1, dp_to_first, dp_to_first ? 200 : 0);
  host_to(2, !dp_to_first, dp_to_first ? 0 : 64);
  wait_idle(300_000, where);

  // each header deferred with a copy, each port woken once
  if (sb.deferred - deferred_before != 2) fail($sformatf("%s: %0d deferrals predicted, expected 2", where,
                                                         sb.deferred - deferred_before));
  if (sb.copies - copies_before != 2) fail($sformatf("%s: %0d deferred copies predicted, expected 2", where,
                                                     sb.copies - copies_before));
  if (ports[0].agent.deferrals - host_before != 2) fail($sformatf("%s: host saw %0d deferred headers, expected 2",
                                                                  where, ports[0].agent.deferrals - host_before));
  for (int p = 1; p <= 2; p++) begin
    if (ports[p].agent.erdy_sent - erdy_before[p] != 1) begin
      fail($sformatf("%s: device %0d received %0d deferred copies, expected 1", where, p,
                     ports[p].agent.erdy_sent - erdy_before[p]));
    end
    if (ports[p].ltssm.recoveries - recoveries_before[p] != 1) begin
      fail($sformatf("%s: port %0d entered Recovery %0d times for one wake", where, p,
                     ports[p].ltssm.recoveries - recoveries_before[p]));
    end
  end

  // the wake is a U0 request, and the partner's commands on the entry to U0 are taken
  for (int p = 1; p <= 2; p++) begin
    counter(p, CntRecovery, value);
    if (value != 0) fail($sformatf("%s: RECOVERY of port %0d is %0d after the wake", where, p, value));
    counter(p, CntLcmdDrop, value);
    if (value != 0) fail($sformatf("%s: LCMD_DROP of port %0d is %0d after the wake", where, p, value));
  end
endtask

task automatic test_defer();
  int u3_port;
  int down_port;
  int received;
  int deferred_before;
  start_hub(8'hff);
  u3_port = NumDs >= 3 ? 3 : 1;
  down_port = NumDs;

  // U1 and U2 with a copy and a wake, first from the entry to U0 and then from an idle link
  ports[u3_port].ltssm.pm_target = LNH_LS_U3;
  ports[down_port].ltssm.hold_down = 1;
  defer_round(0, "TP to U1 and DP to U2");
  defer_round(1, "DP to U1 and TP to U2");

  // U3 and down, no copy and no wake; the port has received its LMPs before U3
  if (ports[u3_port].ltssm.state != LNH_LS_U3) fail("the port meant for U3 is not in U3");
  received = ports[u3_port].link.headers_received;
  host_to(u3_port, 0, 0);
  host_to(down_port, 1, 32);
  cycles(40_000);
  if (ports[u3_port].ltssm.state != LNH_LS_U3) fail("a port in U3 left U3 for a deferred header");
  if (ports[u3_port].link.headers_received != received) fail("a port in U3 received a header");
  if (lnh_ref_pending(0) != 0) fail("headers deferred from U3 or a down port did not come back");
  ports[0].agent.outstanding.delete();

  // a port in Recovery queues its header instead of deferring it
  ports[u3_port].ltssm.wake = 1;
  ports[u3_port].ltssm.pm_target = LNH_LS_U0;
  ports[down_port].ltssm.hold_down = 0;
  wait_ready(u3_port, u3_port);
  wait_ready(down_port, down_port);
  ports[1].ltssm.pm_target = LNH_LS_U0;
  wait_ready(1, 1);
  ports[1].ltssm.partner_recovery = 1;
  cycles(5);
  deferred_before = sb.deferred;
  host_to(1, 1, 100);
  wait_idle(200_000, "header during Recovery");
  if (sb.deferred != deferred_before) fail("a header for a port in Recovery was predicted as deferred");

  // a port entering U2 while a header is on its way
  sb.tolerate_deferrals = 1;
  sb.clean = 0;
  wait_ready(2, 2);
  host_to(2, 1, 512);
  cycles(40);
  ports[2].ltssm.pm_target = LNH_LS_U2;
  ports[2].ltssm.timer = 1000;
  cycles(3000);
  ports[2].ltssm.pm_target = LNH_LS_U0;
  ports[2].ltssm.wake = 1;
  wait_idle(300_000, "U2 entry while forwarding");
  sb.check_drained("defer");
endtask

// a DPH from a gen 1 port to a gen 2 port waits for its whole DPP, so its figure is printed and not checked
task automatic measure_latency(int ingress, int egress, bit is_dp, string label);
  int latency;
  int waited = 0;
  bit checked;
  checked = !(is_dp && !ports[ingress].ltssm.gen2 && ports[egress].ltssm.gen2);
  ports[egress].first_header_out_at = 0;
  if (ingress == 0) host_to(egress, is_dp, is_dp ? 1024 : 0);
  else device_up(ingress, is_dp, is_dp ? 1024 : 0);
  while (ports[egress].first_header_out_at == 0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  latency = int'(ports[egress].first_header_out_at) - int'(ports[ingress].last_header_in_at);
  if (checked) $display("METRIC %s %0d cycles 40", label, latency);
  else $display("METRIC %s %0d cycles 40 (listed miss, not checked)", label, latency);
  if (waited >= 20_000) fail({label, ": header never left the hub"});
  else if (checked && latency > 40) fail($sformatf("%s is %0d cycles, target 40", label, latency));
  wait_idle(100_000, label);
endtask

task automatic lbad_worst(output int worst, output int samples);
  worst = 0;
  samples = 0;
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lbad_worst > worst) worst = ports[p].link.lbad_worst;
    samples += ports[p].link.lbad_samples;
    ports[p].link.lbad_worst = 0;
    ports[p].link.lbad_samples = 0;
  end
endtask

task automatic test_perf();
  string speeds[2] = '{"gen1", "gen2"};
  int worst;
  int samples;
  lnh_tb_packet packet;
  longint bytes_before;
  int unsigned start_cycle;
  real rate;

  // forwarding latency, hub idle, every speed pair
  for (int up = 0; up < 2; up++) begin
    for (int down = 0; down < 2; down++) begin
      if (up == 0 && down == 0) start_hub(8'h00);
      else begin
        for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
        cycles(100);
        ports[0].set_speed(1'(up));
        for (int p = 1; p < NumPorts; p++) ports[p].set_speed(1'(down));
        for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 0;
        wait_ready(0, NumDs);
      end
      cycles(500);
      measure_latency(0, 1, 0, {"forward_tp_", speeds[up], "_to_", speeds[down]});
      measure_latency(0, 1, 1, {"forward_dph_", speeds[up], "_to_", speeds[down]});
      measure_latency(1, 0, 0, {"forward_tp_", speeds[down], "_to_", speeds[up]});
      measure_latency(1, 0, 1, {"forward_dph_", speeds[down], "_to_", speeds[up]});
    end
  end

  // LBAD latency, one bad header at a time on idle links
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 1;
  for (int p = 1; p < NumPorts; p++) begin
    packet = ports[0].agent.start(0, p, 0);
    packet.fault = FaultHeaderCrc;
    wait_idle(100_000, "LBAD latency, idle");
    packet = ports[p].agent.start(0, 0, 0);
    packet.fault = FaultHeaderCrc;
    wait_idle(100_000, "LBAD latency, idle");
  end
  lbad_worst(worst, samples);
  $display("METRIC lbad_latency_idle %0d cycles 120", worst);
  if (samples != 2 * NumDs) fail($sformatf("%0d LBAD latencies measured on idle links, expected %0d", samples, 2 * NumDs));
  if (worst > 120) fail($sformatf("LBAD latency on idle links %0d cycles, target 120", worst));
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 0;

  // bulk IN from one gen 2 port, upstream trained first
  rst_n <= 1'b0;
  sb.flush_all();
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
  cycles(50);
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].ltssm.hold_down = 0;
    ports[p].ltssm.train_enable = p == 0;
    ports[p].set_speed(1'b1);
  end
  rst_n <= 1'b1;
  cycles(2);
  configure(0, 1);
  wait_ready(0, 0);
  for (int p = 1; p < NumPorts; p++) ports[p].ltssm.train_enable = 1;
  wait_ready(0, NumDs);
  for (int i = 0; i < 8; i++) device_up(1, 1, 1024);
  cycles(20_000);
  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  for (int i = 0; i < (count > 0 ? count : 100); i++) begin
    while (ports[1].link.backlog() > 12) cycles(10);
    device_up(1, 1, 1024);
  end
  rate = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  $display("METRIC bulk_in_throughput %0.3f GB/s 1.10", rate);
  if (rate < 1.10) fail($sformatf("bulk IN throughput %0.3f GB/s, target 1.10", rate));
  wait_idle(1_000_000, "bulk IN");
  sb.check_drained("perf");
endtask

// acknowledgment and LBAD latency with every port loaded, every link at gen 2
task automatic test_ack_latency();
  int worst;
  int worst_idle;
  int samples;
  lnh_tb_packet packet;

  start_hub(8'hff);
  cycles(500);
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_acks = 1;
  for (int i = 0; i < (count > 0 ? count : 12); i++) begin
    for (int p = 1; p < NumPorts; p++) begin
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
      host_to(p, 0, 0);
    end
  end
  wait_idle(3_000_000, "loaded acknowledgments");
  worst = 0;
  worst_idle = 0;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].link.measure_acks = 0;
    if (ports[p].link.ack_worst > worst) worst = ports[p].link.ack_worst;
    if (ports[p].link.ack_worst_idle > worst_idle) worst_idle = ports[p].link.ack_worst_idle;
  end
  $display("METRIC ack_latency_loaded %0d cycles 120", worst);
  $display("METRIC ack_latency_loaded_no_packet_in_progress %0d cycles 120", worst_idle);
  if (worst > 120) fail($sformatf("acknowledgment latency %0d cycles, target 120", worst));

  // every other TP in each direction carries a bad CRC-16
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 1;
  for (int i = 0; i < (count > 0 ? count : 12); i++) begin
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
  lbad_worst(worst, samples);
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 0;
  $display("METRIC lbad_latency_loaded %0d cycles 120", worst);
  if (samples == 0) fail("no LBAD latency was measured under load");
  if (worst > 120) fail($sformatf("LBAD latency under load %0d cycles, target 120", worst));
  sb.check_drained("ack latency");
endtask

task automatic goodput_run(int transfers, int ppm, output real goodput, output int completed);
  lnh_tb_rng rng = new(64'(seed) + 77);
  longint bytes_before;
  int unsigned start_cycle;
  int started_before;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.corrupt_rx_ppm = ppm;
    ports[p].pcs.corrupt_tx_ppm = ppm;
  end
  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  completed = 0;
  for (int p = 0; p < NumPorts; p++) completed -= ports[p].agent.completed;
  for (int i = 0; i < transfers; i++) begin
    int port;
    port = 1 + rng.below(NumDs);
    while (ports[0].link.backlog() + ports[port].link.backlog() > 24) cycles(20);
    case (rng.below(5))
      0, 1: host_to(port, 1, 1024);
      2, 3: device_up(port, 1, 1024);
      default: host_to(port, 0, 0);
    endcase
  end
  wait_idle(40_000_000, "goodput");
  for (int p = 0; p < NumPorts; p++) completed += ports[p].agent.completed;
  goodput = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.corrupt_rx_ppm = 0;
    ports[p].pcs.corrupt_tx_ppm = 0;
  end
endtask

task automatic test_goodput();
  lnh_tb_rng power_rng = new(64'(seed) + 5);
  real clean;
  real noisy;
  int done_clean;
  int done_noisy;
  int corrupted;
  int transfers;
  transfers = count > 0 ? count : power_mix ? 150 : 600;
  start_hub(8'hff);
  itp_stream_start();
  goodput_run(transfers, 0, clean, done_clean);
  itp_stream_stop("goodput, clean links");
  sb.clean = 0;
  sb.itp.exact = 0;
  itp_stream_start();
  power_mix_start(power_rng);
  goodput_run(transfers, 100, noisy, done_noisy);
  power_mix_stop(0);
  wait_idle(1_000_000, "goodput, power transitions");
  itp_stream_stop("goodput, errors");
  corrupted = 0;
  for (int p = 0; p < NumPorts; p++) corrupted += ports[p].pcs.corrupted_rx + ports[p].pcs.corrupted_tx;
  $display("goodput: %0d transfers, clean %0.3f GB/s, at 1e-4 %0.3f GB/s, %0d symbols corrupted, %0d DPPs caught",
           transfers, clean, noisy, corrupted, sb.dpp_caught);
  if (corrupted == 0) fail("no symbol was corrupted");
  if (done_noisy != done_clean) fail($sformatf("%0d of %0d transfers completed with errors", done_noisy, done_clean));

  // the goodput requirement is set for links held in U0, so with power transitions the ratio is only printed
  if (power_mix) begin
    $display("goodput with power transitions and errors: %0.3f of the clean figure, no target", noisy / clean);
  end else begin
    $display("METRIC goodput_ratio %0.3f ratio 0.80", noisy / clean);
    if (noisy < 0.8 * clean) fail($sformatf("goodput with errors is %0.3f of the clean figure", noisy / clean));
  end
  sb.check_drained("goodput");
endtask

// bulk OUT to a gen 1 and a gen 2 port while the gen 2 port streams IN
task automatic test_slow_egress();
  string names[3] = '{"out_throughput_to_gen1", "out_throughput_to_gen2", "in_throughput_from_gen2"};
  int receivers[3] = '{1, 2, 0};
  longint bytes_before[3];
  longint received[3];
  int unsigned last_at[3];
  int unsigned start_cycle;
  int transfers;
  int bad_before;
  int good_before;
  int host_before;
  int device_before;
  int retries_before;
  int retries;
  int waited;
  bit streaming;

  start_hub(8'b0001_1101);
  transfers = count > 0 ? count : 60;
  bad_before = sb.dpp_caught + sb.dpp_lost;
  good_before = sb.dpp_good;
  retries_before = 0;
  for (int p = 0; p < NumPorts; p++) retries_before += ports[p].agent.retries;
  host_before = ports[0].agent.completed;
  device_before = ports[2].agent.completed;
  foreach (receivers[s]) begin
    bytes_before[s] = ports[receivers[s]].agent.good_bytes;
    received[s] = 0;
    last_at[s] = 0;
  end
  start_cycle = lnh_tb_now;

  // both streams, with the last good DPP of each stream timed
  streaming = 1'b1;
  fork
    for (int i = 0; i < transfers; i++) begin
      while (ports[0].link.backlog() > 12) cycles(10);
      host_to(1, 1, 1024);
      host_to(2, 1, 1024);
    end
    for (int i = 0; i < transfers; i++) begin
      while (ports[2].link.backlog() > 12) cycles(10);
      device_up(2, 1, 1024);
    end
    begin
      waited = 0;
      while (streaming) begin
        cycles(1);
        streaming = 1'b0;
        foreach (receivers[s]) begin
          longint bytes;
          bytes = ports[receivers[s]].agent.good_bytes - bytes_before[s];
          if (bytes != received[s]) begin
            received[s] = bytes;
            last_at[s] = lnh_tb_now;
          end
          if (received[s] < longint'(transfers) * 1024) streaming = 1'b1;
        end
        if (++waited > 1_500_000) begin
          fail("slow egress: streams did not finish within 1,500,000 cycles");
          streaming = 1'b0;
        end
      end
    end
  join
  wait_idle(300_000, "slow egress");

  // throughput per stream, from the first transfer to its last good DPP
  foreach (receivers[s]) begin
    real rate;
    rate = last_at[s] > start_cycle ? real'(received[s]) / real'(last_at[s] - start_cycle) * 0.45 : 0.0;
    $display("METRIC %s %0.3f GB/s -", names[s], rate);
  end

  // every DP whole, every transfer done once
  if (sb.dpp_caught + sb.dpp_lost != bad_before) begin
    fail($sformatf("slow egress: %0d DPPs ended bad or aborted on clean links", sb.dpp_caught + sb.dpp_lost -
                   bad_before));
  end
  if (sb.dpp_good - good_before != 3 * transfers) begin
    fail($sformatf("slow egress: %0d good DPPs, expected %0d", sb.dpp_good - good_before, 3 * transfers));
  end
  retries = -retries_before;
  for (int p = 0; p < NumPorts; p++) retries += ports[p].agent.retries;
  if (retries != 0) fail($sformatf("slow egress: %0d transfers were retried", retries));
  if (ports[0].agent.completed - host_before != 2 * transfers) begin
    fail($sformatf("slow egress: host completed %0d of %0d OUT transfers", ports[0].agent.completed - host_before,
                   2 * transfers));
  end
  if (ports[2].agent.completed - device_before != transfers) begin
    fail($sformatf("slow egress: device 2 completed %0d of %0d IN transfers", ports[2].agent.completed -
                   device_before, transfers));
  end
  sb.check_drained("slow egress");
  check_partners("slow egress");
  check_counters_zero("slow egress");
endtask

// link timers

task automatic wait_hub_recovery(int port, int earlier, int limit, string where, output bit seen);
  int waited = 0;
  seen = 0;
  while (ports[port].ltssm.hub_recoveries == earlier) begin
    cycles(1);
    if (++waited > limit) begin
      fail($sformatf("%s: port %0d requested no Recovery within %0d cycles", where, port, limit));
      return;
    end
  end
  seen = 1;
endtask

task automatic check_window(string label, int elapsed, int least, int most);
  $display("%s: %0d cycles, allowed %0d to %0d", label, elapsed, least, most);
  if (elapsed < least || elapsed > most) begin
    fail($sformatf("%s expired after %0d cycles, allowed %0d to %0d", label, elapsed, least, most));
  end
endtask

task automatic test_timers();
  int value;
  int earlier;
  int received;
  int waited;
  int unsigned start;
  int credit_us;
  bit seen;

  // make test-long runs the credit timer at the reset tick of 450 cycles
  credit_us = 45;
  void'($value$plusargs("credit_us_cycles=%d", credit_us));
  start_hub(8'hff);
  for (int p = 0; p < NumPorts; p++) counter(p, CntRecovery, value);

  // pending timer at full length, the partner holds back one LGOOD_n
  earlier = ports[2].ltssm.hub_recoveries;
  received = ports[2].link.headers_received;
  ports[2].link.hold_lgood = 1;
  ports[2].first_header_out_at = 0;
  ports[0].link.queue(ports[0].agent.make_to(2, TypeTp, SubData, 0, '0));
  wait_hub_recovery(2, earlier, 20 * CyclesPerUs, "pending timer", seen);

  // the header takes about 8 cycles to leave, so 20 cycles are allowed past the eleventh tick
  if (seen) begin
    check_window("PENDING_HP_TIMER", int'(ports[2].ltssm.recovery_at - ports[2].first_header_out_at),
                 10 * CyclesPerUs, 11 * CyclesPerUs + 20);
  end
  for (int i = 0; i < 4; i++) ports[0].link.queue(ports[0].agent.make_to(2, TypeTp, SubData, 0, '0));
  wait_idle(100_000, "pending timer");
  if (ports[2].link.headers_received != received + 5) begin
    fail($sformatf("pending timer: port 2 received %0d headers, expected 5", ports[2].link.headers_received - received));
  end
  counter(2, CntRecovery, value);
  if (value != 1) fail($sformatf("pending timer: RECOVERY of port 2 is %0d, expected 1", value));

  // credit timer at a tenth of the tick unless told otherwise, the partner holds back its credits
  reg_write(RegUsCycles, 32'(credit_us));
  ports[1].link.hold_credits = 1;
  received = ports[1].link.headers_received;
  for (int i = 0; i < LNH_MAX_CREDITS; i++) ports[0].link.queue(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
  waited = 0;
  while (ports[1].link.headers_received != received + LNH_MAX_CREDITS && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  earlier = ports[1].ltssm.hub_recoveries;
  start = lnh_tb_now;
  for (int i = 0; i < 4; i++) ports[0].link.queue(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
  waited = 0;
  while (ports[0].last_header_in_at <= start && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  start = ports[0].last_header_in_at;
  wait_hub_recovery(1, earlier, 5100 * credit_us, "credit timer", seen);

  // the header is routed before it waits, so the 40-cycle forwarding target is allowed past the tick
  if (seen) begin
    check_window("CREDIT_HP_TIMER", int'(ports[1].ltssm.recovery_at - start), 5000 * credit_us,
                 5001 * credit_us + 40);
  end
  ports[1].link.hold_credits = 0;
  wait_idle(200_000, "credit timer");
  if (ports[1].link.headers_received != received + 8) begin
    fail($sformatf("credit timer: port 1 received %0d headers, expected 8", ports[1].link.headers_received - received));
  end
  counter(1, CntRecovery, value);
  if (value != 1) fail($sformatf("credit timer: RECOVERY of port 1 is %0d, expected 1", value));
  for (int p = 0; p < NumPorts; p++) begin
    if (p == 1) continue;
    counter(p, CntRecovery, value);
    if (value != 0) fail($sformatf("credit timer: RECOVERY of port %0d is %0d", p, value));
  end
  reg_write(RegUsCycles, 32'd450);
  timer_missing_advertisement();
  sb.check_drained("timers");
  check_partners("timers");
endtask

// LUP and LDN on idle links
task automatic test_idle();
  int settings[3][2] = '{'{3, 450}, '{20, 450}, '{20, 45}};
  bit [31:0] value;

  // mixed speeds, so that the pacing of a gen 1 PCS is met
  start_hub(8'b0001_0101);
  foreach (settings[i]) begin
    int idle_us;
    int us;
    int least;
    int most;
    string where;
    idle_us = settings[i][0];
    us = settings[i][1];
    where = $sformatf("IDLE_US %0d at US_CYCLES %0d", idle_us, us);
    reg_write(RegUsCycles, 32'(us));
    reg_write(RegIdleUs, 32'(idle_us));
    reg_read(RegIdleUs, value);
    if (value != 32'(idle_us)) fail($sformatf("%s: IDLE_US reads %0d", where, value));
    cycles(2 * (idle_us + 1) * us);
    for (int p = 0; p < NumPorts; p++) begin
      ports[p].link.idle_gaps.delete();
      ports[p].link.record_idle = 1;
    end
    cycles(8 * (idle_us + 1) * us + 100);

    // a gen 1 PCS takes a word in at most 4 cycles, and 4 more are allowed for the framer
    least = idle_us * us;
    most = (idle_us + 1) * us + 8;
    for (int p = 0; p < NumPorts; p++) begin
      int shortest;
      int longest;
      ports[p].link.record_idle = 0;
      shortest = 0;
      longest = 0;
      foreach (ports[p].link.idle_gaps[g]) begin
        int gap;
        gap = int'(ports[p].link.idle_gaps[g]);
        if (g == 0 || gap < shortest) shortest = gap;
        if (gap > longest) longest = gap;
      end
      $display("%s: port %0d received %0d %s, idle %0d to %0d cycles, allowed %0d to %0d", where, p,
               ports[p].link.idle_gaps.size(), p == 0 ? "LUP" : "LDN", shortest, longest, least, most);
      if (ports[p].link.idle_gaps.size() < 7) begin
        fail($sformatf("%s: port %0d received %0d %s in %0d intervals", where, p, ports[p].link.idle_gaps.size(),
                       p == 0 ? "LUP" : "LDN", 8));
      end else if (longest > most) begin
        fail($sformatf("%s: port %0d was idle %0d cycles before %s, allowed %0d", where, p, longest,
                       p == 0 ? "LUP" : "LDN", most));
      end
    end
  end

  // idle commands from the partners, which the hub accepts and ignores
  for (int p = 0; p < NumPorts; p++) begin
    int value;
    counter(p, CntLcmdDrop, value);
    counter(p, CntRecovery, value);
    repeat (2) ports[p].link.inject.push_back(lnh_tb_lc_word(p == 0 ? LcLdn : LcLup));
  end
  cycles(3000);
  for (int p = 0; p < NumPorts; p++) begin
    int drops;
    int recoveries;
    counter(p, CntLcmdDrop, drops);
    counter(p, CntRecovery, recoveries);
    if (drops != 0 || recoveries != 0) begin
      fail($sformatf("port %0d: %s from its partner gave LCMD_DROP %0d and RECOVERY %0d", p, p == 0 ? "LDN" : "LUP",
                     drops, recoveries));
    end
  end

  // traffic after the idle commands, with the partners checking every LUP and LDN
  for (int p = 1; p < NumPorts; p++) begin
    host_to(p, 1, 256);
    device_up(p, 0, 0);
  end
  wait_idle(200_000, "traffic after idle");
  reg_write(RegUsCycles, 32'd450);
  reg_write(RegIdleUs, 32'd10);
  sb.check_drained("idle");
  check_partners("idle");
endtask

// interrupts

bit irq_forbidden;
int irq_violations;

always @(negedge clk) begin
  if (irq_forbidden && irq) begin
    irq_violations++;
    if (irq_violations == 1) fail("irq_o set while its cause was masked");
  end
end

task automatic expect_irq(bit level, string where);
  cycles(2);
  if (irq !== level) fail($sformatf("%s: irq_o is %0b, expected %0b", where, irq, level));
endtask

task automatic expect_status(bit [3:0] bits, string where);
  bit [31:0] value;
  reg_read(RegIrqStatus, value);
  if (value[3:0] != bits) fail($sformatf("%s: IRQ_STATUS reads %04b, expected %04b", where, value[3:0], bits));
endtask

// the partner holds back one LGOOD_n, so the hub's pending timer requests Recovery
task automatic force_recovery(int port, string where);
  int earlier;
  bit seen;
  earlier = ports[port].ltssm.hub_recoveries;
  ports[port].link.hold_lgood = 1;
  ports[0].link.queue(ports[0].agent.make_to(port, TypeTp, SubData, 0, '0));
  wait_hub_recovery(port, earlier, 20 * CyclesPerUs, where, seen);
  wait_ready(port, port);
endtask

task automatic test_irq();
  bit [31:0] value;
  bit found;
  int waited;

  start_hub(8'hff);
  reg_read(RegIrqEnable, value);
  if (value[3:0] != 0) fail($sformatf("IRQ_ENABLE reads %04b after reset", value[3:0]));
  reg_write(RegIrqStatus, 32'hf);
  expect_status(4'b0000, "after clear");
  expect_irq(0, "after clear");

  // recovery while masked, and a write of zero
  irq_forbidden = 1;
  force_recovery(1, "masked recovery");
  expect_status(4'b0010, "masked recovery");
  reg_write(RegIrqStatus, 32'h0);
  expect_status(4'b0010, "write of zero");
  irq_forbidden = 0;

  // enable, mask, enable, clear
  reg_write(RegIrqEnable, 32'h2);
  expect_irq(1, "RECOVERY enabled");
  reg_write(RegIrqEnable, 32'h4);
  expect_irq(0, "RECOVERY masked");
  reg_write(RegIrqEnable, 32'h2);
  expect_irq(1, "RECOVERY enabled again");
  reg_write(RegIrqStatus, 32'h2);
  expect_irq(0, "RECOVERY cleared");
  expect_status(4'b0000, "RECOVERY cleared");

  // recovery while enabled
  force_recovery(2, "enabled recovery");
  expect_irq(1, "RECOVERY while enabled");
  expect_status(4'b0010, "RECOVERY while enabled");
  reg_write(RegIrqStatus, 32'h2);
  expect_irq(0, "RECOVERY cleared again");

  // a packet for the controller, taken out before the clear
  reg_write(RegIrqEnable, 32'h4);
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeTp, SubData, 0, '0));
  waited = 0;
  while (!irq && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (!irq) fail("a packet for the controller raised no interrupt with MBX_RX enabled");
  expect_status(4'b0100, "packet waiting");
  mailbox_drain_one(found);
  if (!found) fail("MBX_RX_INFO shows no packet while MBX_RX is set");
  reg_write(RegIrqStatus, 32'h4);
  expect_irq(0, "MBX_RX cleared");
  expect_status(4'b0000, "MBX_RX cleared");
  irq_mailbox_done();
  reg_write(RegIrqEnable, 32'h0);
  wait_idle(100_000, "irq");
  sb.check_drained("irq");
endtask

// an egress link lost in mid-DPP

task automatic check_idle_credits(string where);
  for (int p = 0; p < NumPorts; p++) begin
    int type1;
    int type2;
    type1 = lnh_ref_hub_credits(p, int'(ports[p].link.gen2), 0);
    type2 = lnh_ref_hub_credits(p, int'(ports[p].link.gen2), 1);
    if (ports[p].link.remote[0] != type1 || ports[p].link.remote[1] != type2) begin
      fail($sformatf("%s: partner of port %0d holds %0d and %0d credits on an idle link, expected %0d and %0d", where,
                     p, ports[p].link.remote[0], ports[p].link.remote[1], type1, type2));
    end
  end
endtask

task automatic test_egress_down();
  int targets[2] = '{1, 2};
  int bad_before;
  int lost_before;
  int retries_before;
  int retries;

  // port 1 at gen 1 holds a DPP longest, port 2 at gen 2 is cut through from a gen 2 ingress
  start_hub(8'b1111_1101);
  foreach (targets[t]) begin
    int target;
    int waited;
    bit stop;
    string where;
    target = targets[t];
    where = $sformatf("port %0d down in mid-DPP", target);
    bad_before = sb.dpp_caught + sb.dpp_lost;
    lost_before = sb.dpp_lost;
    stop = 0;
    fork
      while (!stop) begin
        for (int p = 3; p <= NumDs; p++) begin
          if (ports[0].link.backlog() + ports[p].link.backlog() < 8) begin
            host_to(p, 1, 512);
            device_up(p, 1, 512);
            host_to(p, 0, 0);
          end
        end
        cycles(100);
      end
      begin
        cycles(2000);
        host_to(target, 1, 1024);
        waited = 0;
        while (ports[target].link.dpp_bytes_in() < 256 && waited < 20_000) begin
          cycles(1);
          waited++;
        end
        if (waited >= 20_000) fail({where, ": the DPP never started"});
        ports[target].ltssm.hold_down = 1;
        cycles(500);
        ports[target].ltssm.hold_down = 0;
        wait_ready(target, target);
        cycles(5000);
        stop = 1;
      end
    join
    wait_idle(1_000_000, where);
    if (sb.dpp_lost != lost_before + 1 || sb.dpp_caught + sb.dpp_lost != bad_before + 1) begin
      fail($sformatf("%s: %0d DPPs cut off and %0d ended bad, expected only the one cut off", where,
                     sb.dpp_lost - lost_before, sb.dpp_caught + sb.dpp_lost - bad_before - (sb.dpp_lost - lost_before)));
    end
    check_idle_credits(where);
    sb.check_drained(where);
  end

  // full-size DPs on every path at once
  bad_before = sb.dpp_caught + sb.dpp_lost;
  retries_before = 0;
  for (int p = 0; p < NumPorts; p++) retries_before += ports[p].agent.retries;
  for (int i = 0; i < 8; i++) begin
    for (int p = 1; p <= NumDs; p++) begin
      while (ports[0].link.backlog() + ports[p].link.backlog() > 12) cycles(10);
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
    end
  end
  wait_idle(1_500_000, "full size after the link loss");
  if (sb.dpp_caught + sb.dpp_lost != bad_before) begin
    fail($sformatf("full size after the link loss: %0d DPPs ended bad", sb.dpp_caught + sb.dpp_lost - bad_before));
  end
  retries = -retries_before;
  for (int p = 0; p < NumPorts; p++) retries += ports[p].agent.retries;
  if (retries != 0) fail($sformatf("full size after the link loss: %0d transfers were retried", retries));
  check_idle_credits("full size after the link loss");
  sb.check_drained("egress down");
  check_partners("egress down");
endtask

// egress arbitration

task automatic wait_stored(int limit, string where);
  int waited = 0;
  for (int p = 1; p <= NumDs; p++) begin
    while (ports[p].link.backlog() != 0) begin
      cycles(1);
      if (++waited > limit) begin
        fail($sformatf("%s: port %0d headers were not all acknowledged", where, p));
        return;
      end
    end
  end
endtask

// On a Gen 1 upstream link the host's four credits form one class. The host withholds its LCRD_x while Type 2
// fill headers use them up, so that Type 1 headers from every downstream port and Type 2 headers from ports 6 and 7
// queue without a credit. Each LCRD_x let go then makes a header of either class ready, and the order in which
// they leave shows TYPE2_WAIT. Seven TPs are needed to see a Type 2 header after four Type 1 headers in a row.
task automatic type2_round(int wait_count);
  string where;
  string order;
  bit fill[int unsigned];
  int fill_count;
  int sent_fill;
  int queued;
  int type1;
  int type2;
  int run;
  int first;
  int waited;
  where = $sformatf("TYPE2_WAIT %0d", wait_count);
  reg_write(RegType2Wait, 32'(wait_count));

  // every credit back at the hub, then used up by Type 2
  waited = 0;
  while (ports[0].link.lcrd_pending[0] != 0 || ports[0].link.free_buffers[0] != ports[0].link.capacity[0]) begin
    cycles(1);
    if (++waited > 20_000) begin
      fail($sformatf("%s: the host did not free its buffers", where));
      return;
    end
  end
  cycles(100);
  fill_count = ports[0].link.capacity[0];
  sent_fill = ports[0].link.headers_received;
  ports[0].link.hold_credits = 1;
  for (int i = 0; i < fill_count; i++) begin
    lnh_tb_packet packet;
    packet = ports[1 + i % 5].agent.make_to(0, TypeDph, SubData, 16, '0);
    fill[packet.id()] = 1;
    ports[1 + i % 5].link.queue(packet);
  end
  wait_stored(20_000, where);
  cycles(300);
  sent_fill = ports[0].link.headers_received - sent_fill;
  ports[0].link.rx_classes.delete();
  ports[0].link.rx_ids.delete();
  ports[0].link.record_classes = 1;

  // both classes queue behind it
  queued = 0;
  for (int p = 1; p <= NumDs; p++) begin
    ports[p].link.queue(ports[p].agent.make_to(0, TypeTp, SubData, 0, '0));
    queued++;
  end
  for (int p = 6; p <= 7; p++) begin
    ports[p].link.queue(ports[p].agent.make_to(0, TypeDph, SubData, 16, '0));
    queued++;
  end
  wait_stored(20_000, where);
  cycles(300);
  if (ports[0].link.rx_classes.size() != 0 || sent_fill != fill_count) begin
    fail($sformatf("%s: the withheld credits did not hold the queued headers (%0d of %0d fill headers sent, %0d queued headers received)",
                   where, sent_fill, fill_count, ports[0].link.rx_classes.size()));
  end
  ports[0].link.hold_credits = 0;
  wait_idle(100_000, where);
  ports[0].link.record_classes = 0;

  order = "";
  foreach (ports[0].link.rx_classes[i]) order = {order, $sformatf("%0d", ports[0].link.rx_classes[i] + 1)};
  $display("%s: classes after the release, in order %s", where, order);
  if (ports[0].link.rx_classes.size() != queued + fill_count - sent_fill) begin
    fail($sformatf("%s: host received %0d headers after the release, expected %0d", where,
                   ports[0].link.rx_classes.size(), queued + fill_count - sent_fill));
    return;
  end

  // fill headers that were picked before the release lead, and the rest follow the rule
  first = 0;
  while (first < ports[0].link.rx_ids.size() && fill.exists(ports[0].link.rx_ids[first])) first++;
  type1 = 0;
  type2 = 0;
  for (int i = first; i < ports[0].link.rx_classes.size(); i++) begin
    if (ports[0].link.rx_classes[i] == 0) type1++;
    else type2++;
  end
  run = 0;
  for (int i = first; i < ports[0].link.rx_classes.size(); i++) begin
    int cls;
    int want;
    cls = ports[0].link.rx_classes[i];
    want = (type1 > 0 && (type2 == 0 || run < wait_count)) ? 0 : 1;
    if (cls != want) begin
      fail($sformatf("%s: header %0d after the release is Type %0d, expected Type %0d (order %s)", where, i, cls + 1,
                     want + 1, order));
      break;
    end
    if (cls == 0) begin
      type1--;
      run++;
    end else begin
      type2--;
      run = 0;
    end
  end
endtask

task automatic test_type2_wait();
  bit [31:0] value;
  start_hub(8'hfe);
  if (NumDs < 7) begin
    fail("top_type2_wait needs the large build");
    return;
  end
  reg_read(RegType2Wait, value);
  if (value[7:0] != 8'd4) fail($sformatf("TYPE2_WAIT reads %0d after reset", value[7:0]));
  for (int wait_count = 1; wait_count <= 4; wait_count++) type2_round(wait_count);
  reg_write(RegType2Wait, 32'd4);
  sb.check_drained("type2 wait");
  check_partners("type2 wait");
  check_counters_zero("type2 wait");
endtask

// time from the last byte of line CUT_LINES of a DPP at the ingress to the DPH at the egress
task automatic cut_measure(int ingress, int egress, int length, int tag, string label);
  int waited = 0;
  int delay;
  ports[ingress].link.mark_byte = tag;
  ports[ingress].tagged_in_at = 0;
  ports[egress].first_header_out_at = 0;
  if (ingress == 0) host_to(egress, 1, length);
  else device_up(ingress, 1, length);
  while ((ports[egress].first_header_out_at == 0 || ports[ingress].tagged_in_at == 0) && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  ports[ingress].link.mark_byte = 0;
  if (waited >= 20_000) begin
    fail({label, ": DPH or tagged byte not seen"});
  end else begin
    delay = int'(ports[egress].first_header_out_at) - int'(ports[ingress].tagged_in_at);
    $display("%s: DPH out %0d cycles after byte %0d of the DPP", label, delay, tag);
    if (delay < 1) fail($sformatf("%s: DPH left %0d cycles before byte %0d of its DPP was in", label, 1 - delay, tag));
    else if (delay > 40) fail($sformatf("%s: DPH left %0d cycles after byte %0d of its DPP, allowed 40", label, delay, tag));
  end
  wait_idle(100_000, label);
endtask

// start threshold of a cut-through DPH in bytes, from the Forwarding table of the specification
function automatic int cut_threshold(bit src_gen2, bit dst_gen2);
  return (src_gen2 || !dst_gen2) ? 8 : 0;
endfunction

task automatic test_cut_lines();
  int settings[5] = '{0, 1, 3, 7, 2};
  bit [31:0] value;
  int start;
  start_hub(8'hff);
  reg_read(RegCutLines, value);
  if (value[2:0] != 3'd0) fail($sformatf("CUT_LINES reads %0d after reset", value[2:0]));
  foreach (settings[i]) begin
    int lines;
    lines = settings[i];
    reg_write(RegCutLines, 32'(lines));
    start = 32 * lines > cut_threshold(1, 1) ? 32 * lines : cut_threshold(1, 1);
    cut_measure(0, 1, 1024, start, $sformatf("CUT_LINES %0d, host to port 1", lines));
    cut_measure(2, 0, 1024, start, $sformatf("CUT_LINES %0d, port 2 to host", lines));
  end

  // a DPP shorter than the lines waits whole, up to its last CRC-32 byte
  reg_write(RegCutLines, 32'd7);
  cut_measure(0, 3, 100, 104, "CUT_LINES 7, 100-byte DPP");
  reg_write(RegCutLines, 32'd0);
  sb.check_drained("cut lines");
  check_partners("cut lines");
endtask
