// single rules of the specification, each on the input that reaches it

// the partner trains again in the given mode, with one Type 1 and two Type 2 receive buffers if small_buffers is set
task automatic rules_partner(int port, bit gen2, bit small_buffers, string where);
  ports[port].ltssm.hold_down = 1;
  cycles(100);
  if (!ports[port].set_mode(gen2, 0)) fail($sformatf("%s: port %0d took no new mode while down", where, port));
  if (small_buffers) begin
    ports[port].link.capacity = '{1, 2};
    ports[port].link.free_buffers = '{1, 2};
  end
  ports[port].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 200_000);
endtask

// the partner keeps every buffer it fills until it is let go
function automatic void rules_hold_buffers(int port, bit on);
  if (on) begin
    ports[port].link.process_cycles = 10_000_000;
    return;
  end
  ports[port].link.process_cycles = 20;
  foreach (ports[port].link.release_at[i]) begin
    if (ports[port].link.release_at[i] > lnh_tb_now) ports[port].link.release_at[i] = lnh_tb_now;
  end
endfunction

function automatic void rules_answers(bit on);
  for (int p = 0; p < NumPorts; p++) ports[p].agent.answer = on;
endfunction

// 1: the credit class of a periodic DPH on its egress

// A TP takes the egress partner's one Type 1 buffer, which the partner keeps. The ingress then sends a DPH with
// the TT given and a TP behind it. Both are Type 1 on the egress, so neither may leave before the partner lets
// its buffer go and sends LCRD1_x.
task automatic periodic_round(int ingress, int egress, int tt, string where);
  lnh_tb_packet first;
  lnh_tb_packet dph;
  lnh_tb_packet behind;
  int received;

  rules_hold_buffers(egress, 1);
  first = ports[ingress].agent.make_to(egress, TypeTp, SubData, 0, '0);
  ports[egress].link.watch_id = first.id();
  ports[egress].link.watch_headers = 0;
  ports[ingress].link.queue(first);
  for (int waited = 0; ports[egress].link.watch_headers == 0 && waited < 20_000; waited++) cycles(1);
  cycles(100);
  if (ports[egress].link.free_buffers[0] != 0) begin
    fail($sformatf("%s: case not reached, the TP did not take the last Type 1 buffer of port %0d", where, egress));
    rules_hold_buffers(egress, 0);
    return;
  end
  received = ports[egress].link.headers_received;

  dph = ports[ingress].agent.make_to(egress, TypeDph, SubData, 16, '0);
  ports[ingress].agent.set_tt(dph, tt);
  if (dph.cls != 0) fail($sformatf("%s: the reference model gives the DPH with TT %0d class %0d", where, tt, dph.cls + 1));
  behind = ports[ingress].agent.make_to(egress, TypeTp, SubData, 0, '0);
  ports[egress].link.watch_id = dph.id();
  ports[egress].link.watch_headers = 0;
  ports[egress].link.watch_dpp_status = DppNone;
  ports[ingress].link.queue(dph);
  ports[ingress].link.queue(behind);

  // on a Gen 2 ingress the TP behind waits for the hub's Type 1 buffer, which the DPH holds
  for (int waited = 0; dph.in_at.size() == 0 && waited < 20_000; waited++) cycles(1);
  if (dph.in_at.size() == 0) fail($sformatf("%s: the DPH never reached the hub", where));
  cycles(2000);
  if (ports[egress].link.headers_received != received) begin
    fail($sformatf("%s: %0d headers reached port %0d while the hub held no Type 1 credit for it", where,
                   ports[egress].link.headers_received - received, egress));
  end

  rules_hold_buffers(egress, 0);
  for (int waited = 0; waited < 20_000; waited++) begin
    if (ports[egress].link.headers_received >= received + 2 && ports[egress].link.watch_dpp_status != DppNone) break;
    cycles(1);
  end
  if (ports[egress].link.watch_headers != 1 || ports[egress].link.watch_dpp_status != DppGood) begin
    fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, after LCRD1_x", where, egress,
                   ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status));
  end
  ports[egress].link.watch_id = 0;
  wait_idle(50_000, where);
  sb.check_drained(where);
endtask

task automatic test_periodic_gen1();
  int value;
  start_hub(8'b1111_1011);
  rules_answers(0);
  configure(0, 1'b1, 32'h20);
  rules_partner(0, 1, 1, "host with one Type 1 buffer");

  // from a Gen 2 port first, the ordinary case
  periodic_round(3, 0, 5, "TT 5 from port 3 at Gen 2x1 to the host at Gen 2x1");
  periodic_round(2, 0, 5, "TT 5 from port 2 at Gen 1x1 to the host at Gen 2x1");
  configure(0, 1'b1, 32'h01);
  periodic_round(2, 0, 0, "TT 0 under TT_PERIODIC 01h from port 2 at Gen 1x1 to the host at Gen 2x1");

  // the host at Gen 1x1 toward a Gen 2 device with one Type 1 buffer
  configure(0, 1'b1, 32'h20);
  rules_partner(1, 1, 1, "device 1 with one Type 1 buffer");
  rules_partner(0, 0, 0, "host at Gen 1x1");
  periodic_round(0, 1, 5, "TT 5 from the host at Gen 1x1 to port 1 at Gen 2x1");

  rules_answers(1);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 1, 128);
    device_up(p, 1, 128);
  end
  wait_idle(200_000, "traffic after the periodic DPHs");
  sb.check_drained("periodic DPHs");
  check_partners("periodic DPHs");
  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntNoCredit, value);
    if (value != 0) fail($sformatf("NO_CREDIT of port %0d is %0d", p, value));
  end
endtask

// 2: the DPP skipped behind a Gen 2 DPH that failed its CRC with a good replica

task automatic skipped_round(int ingress, int egress, string where);
  int lengths[6] = '{16, 64, 200, 512, 1024, 1};
  int lbads;
  int value;
  lnh_tb_packet packet;

  counter(ingress, CntDppBad, value);
  counter(ingress, CntHdrErr, value);
  lbads = ports[ingress].link.lbad_received;
  foreach (lengths[i]) begin
    packet = ports[ingress].agent.start(1, egress, lengths[i]);
    packet.fault = FaultHeaderCrc;
    wait_idle(100_000, where);
  end
  expect_count(ingress, CntDppBad, 0, "DPP_BAD", where);
  expect_count(ingress, CntHdrErr, 6, "HDR_ERR", where);
  if (ports[ingress].link.lbad_received != lbads + 6) begin
    fail($sformatf("%s: port %0d drew %0d LBAD for 6 DPHs with a bad CRC-16", where, ingress,
                   ports[ingress].link.lbad_received - lbads));
  end
endtask

task automatic test_skipped_dpp();
  start_hub(8'b1111_1011);
  skipped_round(1, 0, "device 1 at Gen 2x1");
  skipped_round(0, 1, "host at Gen 2x1");
  skipped_round(2, 0, "device 2 at Gen 1x1");
  sb.check_drained("skipped DPPs");
  check_counters_zero("skipped DPPs");
endtask

// 3: HUB_DEPTH above 4

task automatic depth_round(int hub_depth, string where);
  bit [31:0] value;
  bit [31:0] written;
  int earlier;
  int received;
  lnh_tb_packet tp;
  lnh_tb_packet dph;

  configure(hub_depth, 1'b1);
  written = {17'd0, 7'(HubAddr), 4'd0, 1'b1, 3'(hub_depth)};
  reg_read(RegHubCfg, value);
  if (value != written) fail($sformatf("%s: HUB_CFG reads %08h after a write of %08h", where, value, written));

  // the nibble at depth 4 (DW0 24:21) names port 1
  earlier = mailbox_received;
  received = ports[1].link.headers_received;
  tp = ports[0].agent.make(20'h1_0000, ports[0].agent.device_address(1), TypeTp, SubData, 0, '0);
  dph = ports[0].agent.make(20'h1_0000, ports[0].agent.device_address(1), TypeDph, SubData, 64, '0);
  ports[0].link.queue(tp);
  ports[0].link.queue(dph);
  wait_idle(50_000, where);
  if (hub_depth > 4) begin
    for (int waited = 0; mailbox_received < earlier + 2 && waited < 20_000; waited++) cycles(1);
    if (mailbox_received != earlier + 2) begin
      fail($sformatf("%s: the controller received %0d of the TP and DPH", where, mailbox_received - earlier));
    end
  end else if (ports[1].link.headers_received != received + 2) begin
    fail($sformatf("%s: port 1 received %0d of the TP and DPH", where, ports[1].link.headers_received - received));
  end
  sb.check_drained(where);
endtask

task automatic test_hub_depth();
  bit [31:0] value;
  int misroutes;
  start_hub(8'hff);
  rules_answers(0);
  mailbox_on = 1;

  // depth 5 with DEPTH_VALID and HUB_ADDR 0
  reg_write(RegHubCfg, 32'h0000_000d);
  reg_read(RegHubCfg, value);
  if (value != 32'h0000_000d) fail($sformatf("HUB_CFG reads %08h after a write of 0000000Dh", value));

  depth_round(4, "HUB_DEPTH 4");
  depth_round(5, "HUB_DEPTH 5");
  depth_round(6, "HUB_DEPTH 6");
  depth_round(7, "HUB_DEPTH 7");
  reg_read(RegMisroute, value);
  misroutes = int'(value[15:0]);
  if (misroutes != 0) fail($sformatf("MISROUTE is %0d", misroutes));

  configure(0, 1'b1);
  rules_answers(1);
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 64);
  wait_idle(100_000, "traffic at depth 0");
  mailbox_on = 0;
  sb.check_drained("hub depth");
endtask

// 4: a U1 request held until the LTSSM acts on it

task automatic test_lpm_hold();
  string where = "U1 held across an LCRD_x";
  int unsigned raised_at;
  int unsigned dropped_at;
  int unsigned freed_at;
  int lgoods;
  int lcrds;
  lnh_tb_packet tp;

  start_hub(8'hff);
  pm_set_us(20);
  pm_watch_on(8'b0000_0010);
  rules_answers(0);
  ports[1].ltssm.request_delay = 200;

  // the host holds its LGOOD_n, so port 1 keeps the TP's buffer until after the U1 request
  ports[0].link.hold_acks = 1;
  tp = ports[1].agent.make_to(0, TypeTp, SubData, 0, '0);
  ports[1].link.queue(tp);
  for (int waited = 0; ports[0].link.held_acks.size() == 0 && waited < 20_000; waited++) cycles(1);
  pm_cfg(1, 1, 0);
  for (int waited = 0; link_req[1] != LNH_REQ_U1 && waited < 100 * pm_us; waited++) cycles(1);
  if (link_req[1] != LNH_REQ_U1) begin
    fail($sformatf("%s: port 1 raised no U1 request", where));
    ports[0].link.release_acks();
    return;
  end
  raised_at = lnh_tb_now;
  cycles(4);
  lgoods = ports[0].link.window_lgoods;
  ports[0].link.release_acks();

  dropped_at = 0;
  freed_at = 0;
  for (int waited = 0; ports[1].ltssm.state == LNH_LS_U0 && waited < 2000; waited++) begin
    if (ports[0].link.window_lgoods != lgoods && freed_at == 0) freed_at = lnh_tb_now;
    if (link_req[1] != LNH_REQ_U1 && dropped_at == 0) begin
      dropped_at = lnh_tb_now;
      fail($sformatf("%s: link_req_o of port 1 went from U1 to %s %0d cycles after it rose, with the link in U0",
                     where, link_req[1].name(), dropped_at - raised_at));
    end
    cycles(1);
  end
  if (ports[1].ltssm.state != LNH_LS_U1) fail($sformatf("%s: port 1 is in %s, expected U1", where,
                                                       ports[1].ltssm.state.name()));

  // the case needs the TP's buffer freed while U1 was requested, which makes an LCRD_x owed on port 1
  if (freed_at == 0) fail($sformatf("%s: case not reached, the host's LGOOD_n reached the hub after port 1 left U0", where));
  lcrds = 0;
  foreach (pm_events[i]) begin
    if (pm_events[i].port == 1 && !pm_events[i].to_hub && pm_events[i].kind == PmEvCommand &&
        pm_events[i].info[10:7] == 4'b0001 && pm_events[i].first_at > raised_at) begin
      lcrds++;
    end
  end
  $display("%s: U1 raised at %0d, the host's LGOOD_n in at %0d, %0d LCRD_x on port 1 after the request, U1 at %0d",
           where, raised_at, freed_at, lcrds, ports[1].link.lpm.entered_at);

  pm_cfg(1, 0, 0);
  ports[1].ltssm.request_delay = 0;
  wake(1, where);
  rules_answers(1);
  host_to(1, 1, 64);
  device_up(1, 1, 64);
  wait_idle(100_000, where);
  pm_watch = '0;
  sb.check_drained(where);
  check_counters_zero(where);
endtask

// 5: a link that reports DOWN and a new mode in one cycle

// the mode is taken by the model at its next entry to DOWN, in the same cycle as the state
task automatic speed_drop(int port, bit gen2, bit x2, string where);
  if (ports[port].set_mode(gen2, x2)) fail($sformatf("%s: port %0d took the mode outside DOWN", where, port));
  ports[port].ltssm.hold_down = 1;
  for (int waited = 0; ports[port].ltssm.state != LNH_LS_DOWN && waited < 100; waited++) cycles(1);
  if (link[port].speed != (gen2 ? LNH_GEN2 : LNH_GEN1) || link[port].lanes != (x2 ? LNH_X2 : LNH_X1)) begin
    fail($sformatf("%s: case not reached, port %0d reports speed %s lanes %s as it goes down", where, port,
                   link[port].speed.name(), link[port].lanes.name()));
  end
  cycles(100);
  ports[port].ltssm.hold_down = 0;
endtask

task automatic speed_traffic(string where);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    host_to(p, 1, 256);
    device_up(p, 1, 256);
  end
  wait_idle(300_000, where);
  sb.check_drained(where);
endtask

task automatic test_speed_at_down();
  void'(ports[0].set_mode(1, 1));
  start_hub(8'hff);
  speed_traffic("Gen 2x2 at the start");

  speed_drop(0, 0, 0, "port 0 from Gen 2x2 to Gen 1x1");
  wait_ready(0, NumDs, 200_000);
  speed_traffic("port 0 at Gen 1x1");

  speed_drop(0, 1, 1, "port 0 from Gen 1x1 to Gen 2x2");
  wait_ready(0, NumDs, 200_000);
  speed_traffic("port 0 back at Gen 2x2");

  // Gen 1x2 holds port 0 down, so it is left through DOWN at Gen 2x2
  speed_drop(0, 0, 1, "port 0 from Gen 2x2 to Gen 1x2");
  cycles(3000);
  x2_mode(1, 1, "port 0 from Gen 1x2 to Gen 2x2");
  speed_traffic("port 0 at Gen 2x2 after Gen 1x2");

  speed_drop(1, 0, 0, "port 1 from Gen 2 to Gen 1");
  wait_ready(0, NumDs, 200_000);
  speed_traffic("port 1 at Gen 1");
  speed_drop(1, 1, 0, "port 1 from Gen 1 to Gen 2");
  wait_ready(0, NumDs, 200_000);
  speed_traffic("port 1 back at Gen 2");
  check_partners("speed at down");
endtask

// 6: a link that goes down as its scheduler hands a header over

function automatic bit rules_credits_back();
  for (int p = 0; p < NumPorts; p++) begin
    for (int c = 0; c < 2; c++) begin
      if (ports[p].link.remote[c] != lnh_ref_hub_credits(p, int'(ports[p].link.gen2), c)) return 0;
    end
  end
  return 1;
endfunction

task automatic handover_round(int ingress, int egress, bit is_dp, int delay, bit back_to_back = 0);
  lnh_tb_packet packet;
  string where;
  where = $sformatf("%s to port %0d down %0d cycles after its last symbol", is_dp ? "DPH" : "TP", egress, delay);
  if (lnh_tb_debug) $display("%0d round: %s", lnh_tb_now, where);
  packet = ports[ingress].agent.make_to(egress, is_dp ? TypeDph : TypeTp, SubData, is_dp ? 64 : 0, '0);
  ports[ingress].link.queue(packet);
  for (int waited = 0; packet.in_at.size() == 0 && waited < 20_000; waited++) cycles(1);
  if (packet.in_at.size() == 0) fail($sformatf("%s: the header never reached the hub", where));
  cycles(delay);
  ports[egress].ltssm.hold_down = 1;
  cycles(60);
  ports[egress].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 100_000);
  for (int waited = 0; open_transfers() != 0 && waited < 100_000; waited++) cycles(1);
  if (open_transfers() != 0) fail($sformatf("%s: %0d headers still open", where, open_transfers()));
  if (back_to_back) return;

  // every buffer of the hub returns to its partner
  for (int waited = 0; !rules_credits_back() && waited < 2000; waited++) cycles(1);
  if (!rules_credits_back()) check_idle_credits(where);
endtask

task automatic test_down_at_handover();
  start_hub(8'hff);
  rules_answers(0);
  sb.clean = 0;
  sb.tolerate_deferrals = 1;
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.polling_cycles = 200;
  for (int delay = 0; delay < 40; delay++) begin
    handover_round(0, 1, 0, delay);
    handover_round(0, 1, 1, delay);
  end
  for (int delay = 0; delay < 40; delay++) handover_round(1, 0, 1'(delay % 2), delay);

  rules_answers(1);
  speed_traffic("traffic after the handovers");
  check_idle_credits("after the handovers");
  check_partners("handovers");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent %0d words to port %0d outside U0", ports[p].sent_outside_u0, p));
  end
endtask

// the same rounds with no wait for the credits in between
task automatic test_down_back_to_back();
  start_hub(8'hff);
  rules_answers(0);
  sb.clean = 0;
  sb.tolerate_deferrals = 1;
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.polling_cycles = 200;
  for (int delay = 0; delay < 40; delay++) begin
    handover_round(0, 1, 0, delay, 1);
    handover_round(0, 1, 1, delay, 1);
  end
  for (int delay = 0; delay < 40; delay++) handover_round(1, 0, 1'(delay % 2), delay, 1);

  wait_idle(300_000, "after the rounds");
  for (int waited = 0; !rules_credits_back() && waited < 2000; waited++) cycles(1);
  check_idle_credits("after the rounds");
  rules_answers(1);
  speed_traffic("traffic after the rounds");
  check_idle_credits("after the traffic");
  check_partners("back to back");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent %0d words to port %0d outside U0", ports[p].sent_outside_u0, p));
  end
endtask

// 7: no DPP_BAD for a DPP the receiver ignores

// Reading the counters of the ingress clears them. The partner's LBAD and the ingress agent's retries are kept.
task automatic ignore_before(int ingress, output int lbads, output int retries);
  int value;
  counter(ingress, CntDppBad, value);
  counter(ingress, CntHdrErr, value);
  counter(ingress, CntSeqErr, value);
  counter(ingress, CntLbadSent, value);
  counter(ingress, CntRecovery, value);
  lbads = ports[ingress].link.lbad_received;
  retries = ports[ingress].agent.retries;
endtask

function automatic void ignore_watch(int egress, lnh_tb_packet packet);
  ports[egress].link.watch_id = packet.id();
  ports[egress].link.watch_headers = 0;
  ports[egress].link.watch_dpp_status = DppNone;
endfunction

// A round with a failed header draws one LBAD and counts one HDR_ERR, and its watched DPH reaches the egress
// once with a good DPP. A control round fails no header and counts its one bad DPP.
task automatic ignore_after(int ingress, int lbads, int retries, bit control, int egress, string where);
  int dpp_bad;
  int hdr_err;
  int seq_err;
  int lbad_sent;
  int recovery;
  int drawn;

  counter(ingress, CntDppBad, dpp_bad);
  counter(ingress, CntHdrErr, hdr_err);
  counter(ingress, CntSeqErr, seq_err);
  counter(ingress, CntLbadSent, lbad_sent);
  counter(ingress, CntRecovery, recovery);
  drawn = ports[ingress].link.lbad_received - lbads;
  $display("%s: DPP_BAD of port %0d %0d, expected %0d (HDR_ERR %0d, SEQ_ERR %0d, LBAD_SENT %0d, LBAD at the partner %0d)",
           where, ingress, dpp_bad, control ? 1 : 0, hdr_err, seq_err, lbad_sent, drawn);

  if (dpp_bad != (control ? 1 : 0)) begin
    fail($sformatf("%s: DPP_BAD of port %0d is %0d, expected %0d", where, ingress, dpp_bad, control ? 1 : 0));
  end
  if (hdr_err != (control ? 0 : 1)) fail($sformatf("%s: HDR_ERR of port %0d is %0d", where, ingress, hdr_err));
  if (seq_err != 0) fail($sformatf("%s: SEQ_ERR of port %0d is %0d", where, ingress, seq_err));
  if (lbad_sent != (control ? 0 : 1) || drawn != lbad_sent) begin
    fail($sformatf("%s: LBAD_SENT of port %0d is %0d and its partner received %0d LBAD", where, ingress, lbad_sent,
                   drawn));
  end
  if (recovery != 0) fail($sformatf("%s: RECOVERY of port %0d is %0d", where, ingress, recovery));

  if (egress >= 0) begin
    if (ports[egress].link.watch_headers != 1 ||
        ports[egress].link.watch_dpp_status != (control ? DppAbort : DppGood)) begin
      fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, expected %0d", where, egress,
                     ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status,
                     control ? DppAbort : DppGood));
    end
    ports[egress].link.watch_id = 0;
  end
  if (!control && ports[ingress].agent.retries != retries) begin
    fail($sformatf("%s: %0d transfers from port %0d were retried", where, ports[ingress].agent.retries - retries,
                   ingress));
  end
endtask

function automatic int ignore_dest(int ingress);
  return ingress == 0 ? 1 : 0;
endfunction

// a good DPH whose DPP fails its CRC-32, to show that the counter moves
task automatic ignore_control(int ingress, string where);
  int lbads;
  int retries;
  lnh_tb_packet packet;
  ignore_before(ingress, lbads, retries);
  sb.clean = 0;
  packet = ports[ingress].agent.start(1, ignore_dest(ingress), 300);
  packet.fault = FaultDppData;
  ignore_watch(ignore_dest(ingress), packet);
  wait_idle(200_000, where);
  sb.clean = 1;
  ignore_after(ingress, lbads, retries, 1, ignore_dest(ingress), where);
endtask

// a DPH that fails its check, with its DPP of good CRC-32 behind it, and the clean resend after LRTY
task automatic ignore_dph(int ingress, int length, int fault, string where);
  int lbads;
  int retries;
  lnh_tb_packet packet;
  where = $sformatf("%s, %0d bytes", where, length);
  ignore_before(ingress, lbads, retries);
  packet = ports[ingress].agent.start(1, ignore_dest(ingress), length);
  packet.fault = fault;
  ignore_watch(ignore_dest(ingress), packet);
  wait_idle(200_000, where);
  if (packet.in_at.size() != 2) fail($sformatf("%s: the DPH reached the hub %0d times, expected 2", where,
                                               packet.in_at.size()));
  ignore_after(ingress, lbads, retries, 0, ignore_dest(ingress), where);
endtask

// An ITP from the host with Type bit 2 flipped reads as a DPH with DF clear, and no DPP follows. Its resend
// reaches every downstream port.
task automatic ignore_itp(string where);
  int lbads;
  int retries;
  int earlier;
  lnh_tb_packet packet;
  ignore_before(0, lbads, retries);
  earlier = sb.itp.windows;
  packet = itp_send(12'h200, FaultTypeBit);
  itp_settle(where);
  wait_idle(100_000, where);
  if (packet.in_at.size() != 2) fail($sformatf("%s: the ITP reached the hub %0d times, expected 2", where,
                                               packet.in_at.size()));
  itp_expect_windows(where, earlier, NumDs);
  ignore_after(0, lbads, retries, 0, -1, where);
endtask

// A TP fails its CRC-16 and a DPH right behind it carries a bad CRC-32 on this transmission only. The DPH
// arrives while the receiver ignores until LRTY, and both are resent clean.
task automatic ignore_pair(int ingress, int length, string where);
  int lbads;
  int retries;
  lnh_tb_packet tp;
  lnh_tb_packet dph;
  where = $sformatf("%s, %0d bytes", where, length);
  ignore_before(ingress, lbads, retries);
  tp = ports[ingress].agent.start(0, ignore_dest(ingress), 0);
  tp.fault = FaultHeaderCrc;
  dph = ports[ingress].agent.start(1, ignore_dest(ingress), length);
  dph.fault = FaultDppData;
  ignore_watch(ignore_dest(ingress), dph);
  wait_idle(200_000, where);
  if (tp.in_at.size() != 2 || dph.in_at.size() != 2) begin
    fail($sformatf("%s: case not reached, the TP reached the hub %0d times and the DPH %0d, expected 2 each", where,
                   tp.in_at.size(), dph.in_at.size()));
  end
  ignore_after(ingress, lbads, retries, 0, ignore_dest(ingress), where);
endtask

task automatic test_dpp_bad_ignore();
  int lengths[6] = '{0, 1, 16, 200, 513, 1024};
  int pair_lengths[2] = '{16, 1024};

  // port 2 at Gen 1x1, every other port at Gen 2x1
  start_hub(8'b1111_1011);
  ignore_control(2, "control, device 2 at Gen 1x1");
  ignore_control(1, "control, device 1 at Gen 2x1");
  ignore_control(0, "control, host at Gen 2x1");

  foreach (lengths[i]) ignore_dph(2, lengths[i], FaultTypeBit, "case 1, DPH read as Type 0Ch, device 2 at Gen 1x1");
  foreach (lengths[i]) ignore_dph(2, lengths[i], FaultDeferBit, "case 2, DPH with DF flipped, device 2 at Gen 1x1");
  ignore_itp("case 3, ITP read as a DPH, host at Gen 2x1");
  foreach (pair_lengths[i]) begin
    ignore_pair(1, pair_lengths[i], "case 4, bad TP then DPH, device 1 at Gen 2x1");
    ignore_pair(2, pair_lengths[i], "case 4, bad TP then DPH, device 2 at Gen 1x1");
  end
  foreach (pair_lengths[i]) begin
    ignore_dph(1, pair_lengths[i], FaultHeaderCrc, "skip control, DPH with a good replica, device 1 at Gen 2x1");
  end

  // the same from the host at Gen 2x2, where every DPH carries a replica
  x2_mode(1, 1, "host to Gen 2x2");
  ignore_control(0, "control, host at Gen 2x2");
  foreach (lengths[i]) ignore_dph(0, lengths[i], FaultTypeBit, "case 5, DPH read as Type 0Ch, host at Gen 2x2");
  ignore_itp("case 5, ITP read as a DPH, host at Gen 2x2");
  foreach (pair_lengths[i]) ignore_pair(0, pair_lengths[i], "case 5, bad TP then DPH, host at Gen 2x2");
  foreach (pair_lengths[i]) begin
    ignore_dph(0, pair_lengths[i], FaultHeaderCrc, "skip control, DPH with a good replica, host at Gen 2x2");
  end

  sb.check_drained("DPP_BAD around failed headers");
  check_partners("DPP_BAD around failed headers");
endtask

// 8: DPP_BAD around sequence errors, Recovery and link loss

localparam int SeqStrayGap = 20;
localparam int SeqStrayBytes = 64;
localparam int SeqCutBytes = 1024;

// SDPSTART, data, a good CRC-32 and DPPEND with no DPH in front, behind whatever the partner has queued
function automatic void seq_push_stray(lnh_tb_link partner, int length);
  int unsigned crc;
  bit [31:0] field;
  partner.push_set(LNH_K_SDP);
  crc = lnh_ref_crc32_start();
  for (int i = 0; i < length; i++) begin
    crc = lnh_ref_crc32_byte(crc, 8'(i + 1));
    partner.push_sym(LNH_K_DATA, 8'(i + 1));
  end
  field = lnh_ref_crc32_field(crc);
  for (int i = 0; i < 4; i++) partner.push_sym(LNH_K_DATA, field[8*i+:8]);
  partner.push_set(LNH_K_END);
endfunction

function automatic bit seq_unacked(lnh_tb_link partner, lnh_tb_packet packet);
  foreach (partner.unacked[i]) if (partner.unacked[i].id() == packet.id()) return 1;
  return 0;
endfunction

function automatic bit seq_dpp_queued(lnh_tb_link partner);
  foreach (partner.txq[i]) if (partner.txq[i].kind == LNH_K_END) return 1;
  return 0;
endfunction

// the counters of the ingress against the expected values, LBAD_SENT also against the LBADs its partner received
task automatic seq_expect(int ingress, int lbads, int want_dpp_bad, int want_seq_err, int want_lbad, string where);
  int dpp_bad;
  int hdr_err;
  int seq_err;
  int lbad_sent;
  int recovery;
  int drawn;

  counter(ingress, CntDppBad, dpp_bad);
  counter(ingress, CntHdrErr, hdr_err);
  counter(ingress, CntSeqErr, seq_err);
  counter(ingress, CntLbadSent, lbad_sent);
  counter(ingress, CntRecovery, recovery);
  drawn = ports[ingress].link.lbad_received - lbads;
  $display("%s: port %0d DPP_BAD %0d (expected %0d), HDR_ERR %0d, SEQ_ERR %0d, LBAD_SENT %0d, RECOVERY %0d, LBAD at the partner %0d",
           where, ingress, dpp_bad, want_dpp_bad, hdr_err, seq_err, lbad_sent, recovery, drawn);

  if (dpp_bad != want_dpp_bad) begin
    fail($sformatf("%s: DPP_BAD of port %0d is %0d, expected %0d", where, ingress, dpp_bad, want_dpp_bad));
  end
  if (hdr_err != 0) fail($sformatf("%s: HDR_ERR of port %0d is %0d, expected 0", where, ingress, hdr_err));
  if (seq_err != want_seq_err) begin
    fail($sformatf("%s: SEQ_ERR of port %0d is %0d, expected %0d", where, ingress, seq_err, want_seq_err));
  end
  if (lbad_sent != want_lbad || drawn != want_lbad) begin
    fail($sformatf("%s: LBAD_SENT of port %0d is %0d and its partner received %0d LBAD, expected %0d", where, ingress,
                   lbad_sent, drawn, want_lbad));
  end
  if (recovery != 0) fail($sformatf("%s: RECOVERY of port %0d is %0d, expected 0", where, ingress, recovery));
endtask

// A DPH with a good CRC-16 and CRC-5 carries the sequence number after the expected one, and its DPP fails its
// CRC-32. With stray set the partner then holds its LRTY, and a DPP with no DPH in front of it arrives while the
// hub ignores until LRTY. The resend after LRTY is clean.
task automatic seq_ahead_round(int ingress, int length, bit stray, string where);
  lnh_tb_link partner;
  lnh_tb_packet packet;
  int egress;
  int lbads;
  int retries;
  int resends;
  int lrtys;
  int unsigned stray_at;

  partner = ports[ingress].link;
  egress = ignore_dest(ingress);
  where = $sformatf("%s, %0d bytes", where, length);
  wait_idle(100_000, where);
  ignore_before(ingress, lbads, retries);
  resends = partner.resends;
  lrtys = partner.lrty_sent;

  packet = ports[ingress].agent.make_to(egress, TypeDph, SubData, length, '0);
  packet.fault = FaultDppData;
  ignore_watch(egress, packet);
  partner.tx_seq_ahead = 1;
  partner.queue(packet);

  if (stray) begin
    // the partner sends nothing after the DP until the stray DPP is out
    for (int waited = 0; packet.sent_at == 0 && waited < 20_000; waited++) cycles(1);
    partner.paused = 1;
    for (int waited = 0; (partner.lbad_received == lbads || packet.in_at.size() == 0 || partner.txq.size() != 0) &&
         waited < 20_000; waited++) begin
      cycles(1);
    end
    if (partner.lbad_received == lbads || packet.in_at.size() == 0) begin
      fail($sformatf("%s: case not reached, no LBAD for the DPH", where));
    end else begin
      while (lnh_tb_now < packet.in_at[0] + SeqStrayGap) cycles(1);
      stray_at = lnh_tb_now;
      seq_push_stray(partner, SeqStrayBytes);
      for (int waited = 0; partner.txq.size() != 0 && waited < 20_000; waited++) cycles(1);
      cycles(SeqStrayGap);
      if (partner.lrty_sent != lrtys) fail($sformatf("%s: case not reached, LRTY left before the stray DPP", where));
      $display("%s: stray DPP sent %0d cycles after the DPH's last symbol, LRTY held until %0d", where,
               stray_at - packet.in_at[0], lnh_tb_now);
    end
    partner.paused = 0;
  end

  wait_idle(200_000, where);
  if (packet.in_at.size() != 2 || partner.resends != resends + 1) begin
    fail($sformatf("%s: the DPH reached the hub %0d times with %0d resends, expected 2 and 1", where,
                   packet.in_at.size(), partner.resends - resends));
  end
  seq_expect(ingress, lbads, 0, 1, 1, where);
  if (ports[egress].link.watch_headers != 1 || ports[egress].link.watch_dpp_status != DppGood) begin
    fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, expected once and good", where, egress,
                   ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status));
  end
  ports[egress].link.watch_id = 0;
endtask

// the same stray DPP with no wait in progress
task automatic seq_stray_round(int ingress, string where);
  lnh_tb_link partner;
  int lbads;
  int retries;

  partner = ports[ingress].link;
  wait_idle(100_000, where);
  ignore_before(ingress, lbads, retries);
  seq_push_stray(partner, SeqStrayBytes);
  for (int waited = 0; partner.txq.size() != 0 && waited < 20_000; waited++) cycles(1);
  cycles(2000);
  seq_expect(ingress, lbads, 1, 0, 0, where);
endtask

// A good DPH is acknowledged while its DPP is still on the way, and the partner then starts Recovery or takes
// the link down. The DPP counts once after Recovery and not after DOWN. Where the DPH may go cut-through, the cut
// waits until it has reached its egress, because a DPH from port 0 still queued when port 0 goes down is
// discarded.
task automatic seq_cut_round(int ingress, bit down, string where);
  lnh_tb_link partner;
  lnh_tb_packet packet;
  int egress;
  int lbads;
  int retries;
  int left;
  bit cut_through;
  bit reached;

  partner = ports[ingress].link;
  egress = ignore_dest(ingress);
  cut_through = ports[ingress].ltssm.gen2 || !ports[egress].ltssm.gen2;
  wait_idle(100_000, where);
  ignore_before(ingress, lbads, retries);
  sb.clean = 0;

  packet = ports[ingress].agent.make_to(egress, TypeDph, SubData, SeqCutBytes, '0);
  ignore_watch(egress, packet);
  partner.queue(packet);
  for (int waited = 0; (packet.in_at.size() == 0 || seq_unacked(partner, packet) ||
                        (cut_through && ports[egress].link.watch_headers == 0)) && waited < 20_000; waited++) begin
    cycles(1);
  end
  reached = packet.in_at.size() != 0 && !seq_unacked(partner, packet) && seq_dpp_queued(partner) &&
            (!cut_through || ports[egress].link.watch_headers != 0);
  left = partner.txq.size();
  if (down) ports[ingress].ltssm.hold_down = 1;
  else ports[ingress].ltssm.partner_recovery = 1;
  if (!reached) begin
    fail($sformatf("%s: case not reached, the DPH %s, %s its egress, and its DPP %s", where,
                   seq_unacked(partner, packet) ? string'("was not acknowledged") : string'("was acknowledged"),
                   ports[egress].link.watch_headers != 0 ? string'("reached") : string'("had not reached"),
                   seq_dpp_queued(partner) ? string'("was still queued") : string'("had left")));
  end
  $display("%s: the link left U0 %0d cycles after the DPH's last symbol, with %0d symbols of the DPP unsent and the DPH %s",
           where, packet.in_at.size() != 0 ? lnh_tb_now - packet.in_at[0] : 0, left,
           ports[egress].link.watch_headers != 0 ? string'("at its egress") : string'("not yet forwarded"));

  if (down) begin
    wait_state(ingress, LNH_LS_DOWN, 1000, where);
    cycles(100);
    ports[ingress].ltssm.hold_down = 0;
  end
  wait_ready(0, NumDs, 200_000);
  wait_idle(200_000, where);
  sb.clean = 1;
  seq_expect(ingress, lbads, down ? 0 : 1, 0, 0, where);
  if (ports[egress].link.watch_headers != 1 || ports[egress].link.watch_dpp_status == DppGood ||
      (!down && ports[egress].link.watch_dpp_status != DppAbort)) begin
    fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, expected once and %s", where, egress,
                   ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status,
                   down ? string'("not good") : string'("DPPABORT")));
  end
  ports[egress].link.watch_id = 0;
endtask

task automatic seq_rounds(int ingress, string mode);
  int lengths[2] = '{16, 1024};
  ignore_control(ingress, $sformatf("control, port %0d at %s", ingress, mode));
  rules_answers(0);
  foreach (lengths[i]) begin
    seq_ahead_round(ingress, lengths[i], 0, $sformatf("case 1, sequence ahead, port %0d at %s", ingress, mode));
  end
  seq_ahead_round(ingress, 200, 1, $sformatf("case 2, stray DPP before LRTY, port %0d at %s", ingress, mode));
  seq_stray_round(ingress, $sformatf("case 2, stray DPP after LRTY, port %0d at %s", ingress, mode));
  seq_cut_round(ingress, 0, $sformatf("case 3, DPP cut by Recovery, port %0d at %s", ingress, mode));
  seq_cut_round(ingress, 1, $sformatf("case 3, DPP cut by DOWN, port %0d at %s", ingress, mode));
  rules_answers(1);
endtask

task automatic test_dpp_bad_seq();
  // port 2 at Gen 1x1, every other port at Gen 2x1
  start_hub(8'b1111_1011);
  seq_rounds(2, "Gen 1x1");
  seq_rounds(1, "Gen 2x1");
  seq_rounds(0, "Gen 2x1");
  x2_mode(1, 1, "host to Gen 2x2");
  seq_rounds(0, "Gen 2x2");
  wait_idle(100_000, "after the rounds");
  sb.check_drained("DPP_BAD around sequence errors");
  check_partners("DPP_BAD around sequence errors");
endtask

// rules group
initial begin
  wait (tests_go);
  case (test)
    "top_periodic_gen1": begin
      test_claimed = 1'b1;
      test_periodic_gen1();
      tests_done = 1'b1;
    end
    "top_skipped_dpp": begin
      test_claimed = 1'b1;
      test_skipped_dpp();
      tests_done = 1'b1;
    end
    "top_hub_depth": begin
      test_claimed = 1'b1;
      test_hub_depth();
      tests_done = 1'b1;
    end
    "top_lpm_hold": begin
      test_claimed = 1'b1;
      test_lpm_hold();
      tests_done = 1'b1;
    end
    "top_speed_at_down": begin
      test_claimed = 1'b1;
      test_speed_at_down();
      tests_done = 1'b1;
    end
    "top_down_at_handover": begin
      test_claimed = 1'b1;
      test_down_at_handover();
      tests_done = 1'b1;
    end
    "top_down_back_to_back": begin
      test_claimed = 1'b1;
      test_down_back_to_back();
      tests_done = 1'b1;
    end
    "top_dpp_bad_ignore": begin
      test_claimed = 1'b1;
      test_dpp_bad_ignore();
      tests_done = 1'b1;
    end
    "top_dpp_bad_seq": begin
      test_claimed = 1'b1;
      test_dpp_bad_seq();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
