// link layer edges: a forced LAU ahead of a resend, a return to U0 right after link down, a short Recovery

localparam int EdgeUsCycles = 100;
localparam int EdgeHoldCycles = 600;
localparam int EdgeRequestLimit = 2000;

function automatic bit edge_partners_free();
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.release_at.size() != 0 || ports[p].link.lcrd_pending[0] != 0 ||
        ports[p].link.lcrd_pending[1] != 0 || ports[p].link.receiving()) begin
      return 0;
    end
  end
  return 1;
endfunction

// every partner idle, in U0, with every buffer of its own returned and holding the hub's full advertisement
task automatic edge_settle(int limit, string where);
  wait_ready(0, NumDs, limit);
  for (int waited = 0; (open_transfers() != 0 || sb.pending_total() != 0 || !edge_partners_free()) && waited < limit;
       waited++) begin
    cycles(1);
  end
  if (open_transfers() != 0 || sb.pending_total() != 0 || !edge_partners_free()) begin
    fail($sformatf("%s: %0d transfers and %0d headers still open or a partner buffer still taken after %0d cycles",
                   where, open_transfers(), sb.pending_total(), limit));
  end
  cycles(20);
  for (int waited = 0; !rules_credits_back() && waited < 2000; waited++) cycles(1);
  check_idle_credits(where);
endtask

// 1: a forced LAU ahead of a resend that waits for a credit

// The partner takes a TP from the hub as damaged and starts Recovery before its LBAD leaves, so the TP stays in
// the hub's replay buffer. The partner's advertisement then names the header before it and returns no buffer.
// The partner asks for U3 (port 0) or U1 (a downstream port with FORCE_PM_ACCEPT and U1 disabled), which the hub
// must accept whatever its traffic. The resend was taken before the entry gate, so the hub may request the state
// only once it has left, after the partner returns its buffers EdgeHoldCycles after the LAU.
task automatic resend_gate_round(int port, string where);
  lnh_tb_packet tp;
  lnh_tb_link partner;
  lnh_link_state_e state;
  lnh_link_req_e request;
  int source;
  int lbads;
  int laus;
  int resend;
  int raised;
  bit early;
  int unsigned entry_at;
  int unsigned lau_at;
  int unsigned released_at;

  partner = ports[port].link;
  source = port == 0 ? 1 : 0;
  state = port == 0 ? LNH_LS_U3 : LNH_LS_U1;
  request = port == 0 ? LNH_REQ_U3 : LNH_REQ_U1;
  edge_settle(100_000, where);
  pm_watch_on(8'(1 << port) | 8'(1 << source));
  lbads = partner.lbad_sent;

  // the partner refuses the TP and sends nothing more until it starts Recovery
  partner.paused = 1;
  partner.rx_corrupt_headers = 1;
  tp = ports[source].agent.make_to(port, TypeTp, SubData, 0, '0);
  ports[source].link.queue(tp);
  for (int waited = 0; partner.lbad_sent == lbads && waited < 20_000; waited++) cycles(1);
  if (partner.lbad_sent == lbads) begin
    fail($sformatf("%s: case not reached, the partner never received the TP", where));
    partner.paused = 0;
    return;
  end
  partner.hold_credits = 1;
  partner.lpm.resend_passes_gate = 1;
  ports[port].ltssm.partner_recovery = 1;
  wait_state(port, LNH_LS_RECOVERY, 1000, where);
  wait_state(port, LNH_LS_U0, 20_000, where);
  entry_at = lnh_tb_now;
  for (int waited = 0; partner.awaiting_entry && waited < 5000; waited++) cycles(1);
  cycles(200);
  if (partner.awaiting_entry || pm_find(port, 0, PmEvHeader, entry_at, '0, tp.dw2) >= 0 ||
      partner.lcrd_pending[partner.pool_of(tp)] == 0) begin
    fail($sformatf("%s: case not reached, the hub's advertisement is %s, the TP %s resent and %0d credits held",
                   where, partner.awaiting_entry ? "missing" : "in", pm_find(port, 0, PmEvHeader, entry_at, '0,
                   tp.dw2) >= 0 ? "was" : "was not", partner.lcrd_pending[partner.pool_of(tp)]));
  end

  laus = partner.lpm.lau_received;
  if (!partner.lpm.request(state)) fail($sformatf("%s: the partner could not send LGO for %s", where, state.name()));
  for (int waited = 0; partner.lpm.lau_received == laus && waited < 10 * CyclesPerUs; waited++) cycles(1);
  if (partner.lpm.lau_received == laus) begin
    fail($sformatf("%s: the hub did not answer LAU to the partner's LGO for %s", where, state.name()));
  end
  lau_at = lnh_tb_now;
  while (lnh_tb_now < lau_at + EdgeHoldCycles) cycles(1);
  released_at = lnh_tb_now;
  partner.hold_credits = 0;
  for (int waited = 0; pm_find(port, 0, PmEvRequest, entry_at, 11'(request)) < 0 && waited < EdgeRequestLimit;
       waited++) begin
    cycles(1);
  end
  cycles(50);

  // the request may only follow the resend on the wire
  early = 1;
  raised = pm_find(port, 0, PmEvRequest, entry_at, 11'(request));
  resend = pm_find(port, 0, PmEvHeader, entry_at, '0, tp.dw2);
  $display("%s: LAU in at %0d, credits returned at %0d, resend %s, %s raised %s", where, lau_at, released_at,
           resend < 0 ? "not sent" : $sformatf("on the wire %0d to %0d", pm_events[resend].first_at,
                                                pm_events[resend].last_at),
           request.name(), raised < 0 ? "never" : $sformatf("at %0d", pm_events[raised].first_at));
  if (raised < 0) begin
    fail($sformatf("%s: no %s request within %0d cycles of the credits returned at %0d", where, request.name(),
                   EdgeRequestLimit, released_at));
  end else if (resend < 0 || pm_events[resend].last_at >= pm_events[raised].first_at) begin
    fail($sformatf("%s: %s raised at %0d, %0d cycles after the LAU reached the partner, while the resend of the TP taken before the gate had %s",
                   where, request.name(), pm_events[raised].first_at, pm_events[raised].first_at - lau_at,
                   resend < 0 ? "not left in U0" : $sformatf("not left (it left at %0d)", pm_events[resend].last_at)));
  end else begin
    early = 0;
    if (!pm_events[resend].lcw[9]) fail($sformatf("%s: the resend of the TP carries no DL", where));
  end

  if (!early && ports[port].ltssm.state == LNH_LS_U0) wait_state(port, state, 1000, where);
  partner.hold_credits = 0;
  partner.lpm.resend_passes_gate = 0;
  wake(port, where);
  edge_settle(100_000, where);
  expect_count(port, CntNoCredit, 0, "NO_CREDIT", where);
  expect_count(port, CntRecovery, 0, "RECOVERY", where);
  if (partner.lgood_errors != 0 || partner.lcrd_errors != 0 || partner.credit_overruns != 0) begin
    fail($sformatf("%s: the partner saw %0d LGOOD_n out of order, %0d bad LCRD_x and %0d headers without a credit",
                   where, partner.lgood_errors, partner.lcrd_errors, partner.credit_overruns));
  end
endtask

task automatic test_lpm_resend();
  start_hub(8'hff);
  rules_answers(0);
  for (int p = 0; p < NumPorts; p++) pm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
  pm_cfg(1, 0, 0, 1);
  resend_gate_round(0, "LGO_U3 from the host with a resend waiting");
  resend_gate_round(1, "LGO_U1 with FORCE_PM_ACCEPT on port 1 with a resend waiting");
  pm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  rules_answers(1);
  host_to(1, 1, 64);
  device_up(1, 1, 64);
  wait_idle(100_000, "traffic after the rounds");
  pm_watch = '0;
  sb.check_drained("forced LAU with a resend");
endtask

// 2: a return to U0 right after link down

// Device TPs and DPs toward the host wait unacknowledged in port 0's replay buffer, up to the sequence window.
// Port 0 then goes down and trains again with DOWN and Polling reported for the given numbers of cycles, so that
// the host's advertisement reaches the hub a few cycles after the link went down. The hub must take it, send its
// Port Capability LMP on the advertised Type 1 credit and request no Recovery, and it must then fill every buffer
// the host advertised.
task automatic retrain_round(int down, int polling, string where);
  int held;
  int earlier;
  int advertisement;
  int first_header;
  int unsigned down_at;
  int unsigned entry_at;
  int used_max[2];
  int stable;
  int heard;

  edge_settle(100_000, where);
  earlier = ports[0].ltssm.hub_recoveries;
  ports[0].link.hold_acks = 1;
  for (int p = 1; p <= NumDs; p++) begin
    ports[p].link.queue(ports[p].agent.make_to(0, TypeTp, SubData, 0, '0));
    ports[p].link.queue(ports[p].agent.make_to(0, TypeDph, SubData, 32, '0));
    ports[p].link.queue(ports[p].agent.make_to(0, TypeDph, SubData, 32, '0));
  end
  stable = 0;
  heard = 0;
  for (int waited = 0; stable < 100 && waited < 20_000; waited++) begin
    cycles(1);
    if (ports[0].link.held_acks.size() == heard && heard != 0 && !ports[0].link.receiving()) stable++;
    else stable = 0;
    heard = ports[0].link.held_acks.size();
  end
  held = ports[0].link.held_acks.size();
  if (held < 3 * NumDs && held < ports[0].link.seq_window) begin
    fail($sformatf("%s: case not reached, %0d headers wait unacknowledged toward the host", where, held));
  end

  ports[0].ltssm.down_cycles = down;
  ports[0].ltssm.polling_cycles = polling;
  ports[0].ltssm.hold_down = 1;
  for (int waited = 0; ports[0].ltssm.state != LNH_LS_DOWN && waited < 100; waited++) cycles(1);
  down_at = lnh_tb_now;
  ports[0].ltssm.hold_down = 0;
  for (int waited = 0; ports[0].ltssm.state != LNH_LS_U0 && waited < 100; waited++) cycles(1);
  entry_at = lnh_tb_now;
  ports[0].ltssm.down_cycles = 45;
  ports[0].ltssm.polling_cycles = 900;

  // PENDING_HP_TIMER would expire after 10 ticks of EdgeUsCycles without the advertisement
  cycles(15 * EdgeUsCycles);
  advertisement = pm_find(0, 1, PmEvCommand, entry_at, LcLgood | 11'(ports[0].link.modulus() - 1));
  first_header = -1;
  for (int i = 0; i < pm_events.size() && first_header < 0; i++) begin
    if (pm_events[i].port == 0 && !pm_events[i].to_hub && pm_events[i].kind == PmEvHeader &&
        pm_events[i].first_at >= entry_at) begin
      first_header = i;
    end
  end
  $display("%s: %0d headers outstanding, down at %0d, U0 at %0d, advertisement in at %s, first header out at %s, %s",
           where, held, down_at, entry_at,
           advertisement < 0 ? "never" : $sformatf("%0d", pm_events[advertisement].last_at),
           first_header < 0 ? "never" : $sformatf("%0d", pm_events[first_header].first_at),
           ports[0].ltssm.hub_recoveries == earlier ? "no Recovery request" :
           $sformatf("Recovery requested at %0d", ports[0].ltssm.recovery_at));
  if (lnh_tb_debug) begin
    foreach (pm_events[i]) begin
      if (pm_events[i].port == 0 && pm_events[i].kind == PmEvCommand && pm_events[i].first_at >= down_at &&
          pm_events[i].first_at < entry_at + 100) begin
        $display("  %s command %03h on the wire %0d to %0d", pm_events[i].to_hub ? "host" : "hub", pm_events[i].info,
                 pm_events[i].first_at, pm_events[i].last_at);
      end
    end
  end
  if (advertisement < 0) begin
    fail($sformatf("%s: case not reached, the host's advertisement was not seen", where));
  end else if (int'(pm_events[advertisement].last_at - down_at) >= held) begin
    fail($sformatf("%s: case not reached, the advertisement came in %0d cycles after link down with %0d headers outstanding",
                   where, pm_events[advertisement].last_at - down_at, held));
  end
  if (ports[0].ltssm.hub_recoveries != earlier) begin
    fail($sformatf("%s: port 0 requested Recovery %0d cycles after the entry to U0", where,
                   int'(ports[0].ltssm.recovery_at - entry_at)));
  end
  if (first_header < 0) begin
    fail($sformatf("%s: no header left port 0 within %0d cycles of the entry to U0", where, 15 * EdgeUsCycles));
  end
  wait_ready(0, 0, 50_000);

  // the host frees its buffers late, so the hub must spend every advertised credit
  ports[0].link.process_cycles = 600;
  used_max = '{0, 0};
  for (int i = 0; i < 2 * ports[0].link.credit_max; i++) begin
    ports[1 + i % NumDs].link.queue(ports[1 + i % NumDs].agent.make_to(0, TypeTp, SubData, 0, '0));
    ports[1 + (i + 1) % NumDs].link.queue(ports[1 + (i + 1) % NumDs].agent.make_to(0, TypeDph, SubData, 32, '0));
  end
  for (int waited = 0; (open_transfers() != 0 || sb.pending_total() != 0 || waited < 100) && waited < 50_000;
       waited++) begin
    cycles(1);
    for (int c = 0; c < 2; c++) begin
      if (ports[0].link.capacity[c] - ports[0].link.free_buffers[c] > used_max[c]) begin
        used_max[c] = ports[0].link.capacity[c] - ports[0].link.free_buffers[c];
      end
    end
  end
  ports[0].link.process_cycles = 20;
  for (int c = 0; c < 2; c++) begin
    if (used_max[c] != ports[0].link.capacity[c]) begin
      fail($sformatf("%s: after the return the hub filled %0d of the host's %0d buffers of class %0d", where,
                     used_max[c], ports[0].link.capacity[c], c + 1));
    end
  end
  if (ports[0].ltssm.hub_recoveries != earlier) fail($sformatf("%s: port 0 requested Recovery", where));
  sb.check_drained(where);
endtask

task automatic test_fast_retrain();
  start_hub(8'hff);
  rules_answers(0);
  reg_write(RegUsCycles, 32'(EdgeUsCycles));
  cycles(4 * EdgeUsCycles);
  pm_watch_on(8'b0000_0001);
  retrain_round(1, 1, "Gen 2x1, DOWN 1 and Polling 1 cycle");
  retrain_round(1, 4, "Gen 2x1, DOWN 1 and Polling 4 cycles");
  retrain_round(2, 6, "Gen 2x1, DOWN 2 and Polling 6 cycles");
  edge_settle(100_000, "before Gen 2x2");
  x2_mode(1, 1, "to Gen 2x2");
  retrain_round(1, 1, "Gen 2x2, DOWN 1 and Polling 1 cycle");
  retrain_round(2, 6, "Gen 2x2, DOWN 2 and Polling 6 cycles");
  pm_watch = '0;
  rules_answers(1);
  reg_write(RegUsCycles, 32'd450);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 1, 64);
    device_up(p, 1, 64);
  end
  wait_idle(100_000, "traffic after the rounds");
  sb.check_drained("fast retrain");
  expect_count(0, CntNoCredit, 0, "NO_CREDIT", "fast retrain");
  expect_count(0, CntRecovery, 0, "RECOVERY", "fast retrain");
endtask

// 3: a short Recovery right behind a header

// The partner of the port sends a TP and reports Recovery delay + 1 cycles after the cycle in which the TP's last
// symbol is on rx_sym_i, for the given number of cycles, then U0. The TP is whole and good and had a credit, so
// the hub must acknowledge it (before the Recovery or in its advertisement) or leave it to be resent, and must
// neither count NO_CREDIT nor request Recovery. The TP must reach its egress exactly once.
task automatic short_recovery_round(int port, int length, int delay, string where, output bit resent);
  lnh_tb_packet tp;
  lnh_tb_link partner;
  int earlier;
  int resends;
  int value;
  int waited;
  int unsigned recovery_at;

  partner = ports[port].link;
  edge_settle(100_000, where);
  counter(port, CntNoCredit, value);
  earlier = ports[port].ltssm.hub_recoveries;
  resends = partner.resends;
  pm_watch_on(8'(1 << port));
  ports[port].ltssm.recovery_cycles = length;
  ports[port].recovery_after_header = delay;
  tp = ports[port].agent.make_to(port == 0 ? 1 : 0, TypeTp, SubData, 0, '0);
  partner.queue(tp);
  for (waited = 0; tp.in_at.size() == 0 && waited < 5000; waited++) cycles(1);
  for (; ports[port].ltssm.state == LNH_LS_U0 && waited < 5000; waited++) cycles(1);
  for (; !(ports[port].ltssm.state == LNH_LS_U0 && partner.up) && waited < 5000; waited++) cycles(1);
  ports[port].ltssm.recovery_cycles = 1350;
  ports[port].recovery_after_header = -1;
  recovery_at = ports[port].ltssm.recovery_at;
  if (tp.in_at.size() == 0 || int'(recovery_at - tp.in_at[0]) != delay + 1) begin
    fail($sformatf("%s: case not reached, the TP's last symbol at %0d and Recovery at %0d", where,
                   tp.in_at.size() == 0 ? 0 : tp.in_at[0], recovery_at));
  end
  edge_settle(100_000, where);
  resent = partner.resends != resends;
  counter(port, CntNoCredit, value);
  $display("%s: the TP's last symbol in at %0d, Recovery at %0d, %s, NO_CREDIT %0d, %0d Recovery requests, the partner holds %0d and %0d credits",
           where, tp.in_at.size() == 0 ? 0 : tp.in_at[0], recovery_at, resent ? "resent" : "not resent", value,
           ports[port].ltssm.hub_recoveries - earlier, partner.remote[0], partner.remote[1]);
  if (lnh_tb_debug) begin
    foreach (pm_events[i]) begin
      if (pm_events[i].kind == PmEvCommand || pm_events[i].kind == PmEvHeader || pm_events[i].kind == PmEvRequest) begin
        $display("  %s %0d %03h %08h on the wire %0d to %0d", pm_events[i].to_hub ? "partner" : "hub",
                 pm_events[i].kind, pm_events[i].info, pm_events[i].dw2, pm_events[i].first_at, pm_events[i].last_at);
      end
    end
  end
  if (value != 0 || ports[port].ltssm.hub_recoveries != earlier) begin
    fail($sformatf("%s: the TP's last symbol in at %0d, Recovery from %0d for %0d cycles, then NO_CREDIT %0d and %0d Recovery requests of port %0d, the last at %0d",
                   where, tp.in_at[0], recovery_at, length, value, ports[port].ltssm.hub_recoveries - earlier, port,
                   ports[port].ltssm.recovery_at));
  end
  if (partner.lgood_errors != 0 || partner.lcrd_errors != 0 || partner.credit_overruns != 0) begin
    fail($sformatf("%s: the partner saw %0d LGOOD_n out of order, %0d bad LCRD_x and %0d headers without a credit",
                   where, partner.lgood_errors, partner.lcrd_errors, partner.credit_overruns));
  end
endtask

task automatic test_short_recovery();
  bit resent;
  string acked;
  string again;
  start_hub(8'hff);
  rules_answers(0);
  for (int port = 1; port >= 0; port--) begin
    acked = "";
    again = "";
    for (int length = 1; length <= 6; length++) begin
      for (int delay = 0; delay <= 2; delay++) begin
        short_recovery_round(port, length, delay, $sformatf("port %0d, Recovery of %0d cycles %0d cycles after the TP",
                                                            port, length, delay + 1), resent);
        if (resent) again = {again, $sformatf(" %0d/%0d", length, delay + 1)};
        else acked = {acked, $sformatf(" %0d/%0d", length, delay + 1)};
      end
    end
    $display("port %0d, Recovery length/start: TP acknowledged by the hub at%s, resent by the partner at%s", port,
             acked, again);
  end
  rules_answers(1);
  host_to(1, 1, 64);
  device_up(1, 1, 64);
  wait_idle(100_000, "traffic after the rounds");
  sb.check_drained("short Recovery");
endtask

// link edge group
initial begin
  wait (tests_go);
  case (test)
    "top_lpm_resend": begin
      test_claimed = 1'b1;
      test_lpm_resend();
      tests_done = 1'b1;
    end
    "top_fast_retrain": begin
      test_claimed = 1'b1;
      test_fast_retrain();
      tests_done = 1'b1;
    end
    "top_short_recovery": begin
      test_claimed = 1'b1;
      test_short_recovery();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
