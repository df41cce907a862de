// power management entry while headers wait for a port or are on their way to it

localparam bit [10:0] PeLxu = 11'b01_10_0000000;
localparam int PeNoAnswer = -1;
localparam int PeAnswerLxu = 0;
localparam int PeAnswerLau = 1;

localparam int PeBeforeHeader = 0;
localparam int PeUnacknowledged = 1;
localparam int PeDppLeaving = 2;
localparam int PeAfterDpp = 3;

// wire records

// the hub's first LAU or LXU on a port from a cycle on
function automatic int pe_answer(int port, int unsigned after, output int unsigned at);
  at = 0;
  foreach (pm_events[i]) begin
    if (pm_events[i].port != port || pm_events[i].to_hub || pm_events[i].kind != PmEvCommand) continue;
    if (pm_events[i].first_at < after) continue;
    if (pm_events[i].info == PmLau || pm_events[i].info == PeLxu) begin
      at = pm_events[i].first_at;
      return pm_events[i].info == PmLau ? PeAnswerLau : PeAnswerLxu;
    end
  end
  return PeNoAnswer;
endfunction

// the cycle the last symbol of the partner's LGOOD_n for a header is on rx_sym_i, 0 while none has come
function automatic int unsigned pe_lgood_in(int port, int unsigned after, bit [3:0] seq);
  foreach (pm_events[i]) begin
    if (pm_events[i].port == port && pm_events[i].to_hub && pm_events[i].kind == PmEvCommand &&
        pm_events[i].first_at >= after && pm_events[i].info == {7'd0, seq}) begin
      return pm_events[i].last_at;
    end
  end
  return 0;
endfunction

// An LAU given without FORCE_PM_ACCEPT means that the port was not busy when it decided, so every header it had
// started on the link must have been acknowledged before the LAU left.
task automatic pe_check_lau_idle(int port, int unsigned since, int unsigned lau_at, string where);
  foreach (pm_events[i]) begin
    int unsigned acked;
    if (pm_events[i].port != port || pm_events[i].to_hub || pm_events[i].kind != PmEvHeader) continue;
    if (pm_events[i].first_at < since || pm_events[i].first_at >= lau_at) continue;
    acked = pe_lgood_in(port, pm_events[i].last_at, pm_events[i].lcw[3:0]);
    if (acked == 0 || acked >= lau_at) begin
      fail($sformatf("%s: LAU left at %0d while header %08h, started at %0d, was unacknowledged (LGOOD_n in at %0d)",
                     where, lau_at, pm_events[i].dw2, pm_events[i].first_at, acked));
    end
  end
endtask

// A U1, U2 or U3 request is held until the LTSSM reports the state. The LTSSM model acts on it only after
// request_delay cycles, so a request that drops early is seen as a change before the entry.
task automatic pe_check_held(int port, int unsigned since, lnh_link_req_e req, string where);
  int raised = -1;
  foreach (pm_events[i]) begin
    if (pm_events[i].port != port || pm_events[i].kind != PmEvRequest || pm_events[i].first_at < since) continue;
    if (raised < 0) begin
      if (pm_events[i].info == 11'(req)) raised = i;
      continue;
    end
    if (pm_events[i].first_at < ports[port].link.lpm.entered_at) begin
      fail($sformatf("%s: link_req_o of port %0d went from %s to %s %0d cycles after it rose, before the link left U0",
                     where, port, req.name(), lnh_link_req_e'(pm_events[i].info),
                     pm_events[i].first_at - pm_events[raised].first_at));
    end
    return;
  end
  if (raised < 0) fail($sformatf("%s: port %0d never requested %s", where, port, req.name()));
endtask

// a request of the partner, with the answer the rule gives
task automatic pe_request(int port, lnh_link_state_e state, bit accept, string where, output bit accepted);
  int lau;
  int lxu;
  int waited;
  lau = ports[port].link.lpm.lau_received;
  lxu = ports[port].link.lpm.lxu_received;
  accepted = 0;
  if (!ports[port].link.lpm.request(state)) begin
    fail($sformatf("%s: the partner of port %0d could not send LGO for %s", where, port, state.name()));
    return;
  end
  waited = 0;
  while (ports[port].link.lpm.lau_received == lau && ports[port].link.lpm.lxu_received == lxu && waited++ < 2000) begin
    cycles(1);
  end
  accepted = ports[port].link.lpm.lau_received != lau;
  if (!accepted && ports[port].link.lpm.lxu_received == lxu) begin
    fail($sformatf("%s: port %0d answered LGO for %s with neither LAU nor LXU", where, port, state.name()));
  end else if (accept && !accepted) begin
    fail($sformatf("%s: port %0d answered LGO for %s with LXU, expected LAU", where, port, state.name()));
  end else if (!accept && accepted) begin
    fail($sformatf("%s: port %0d answered LGO for %s with LAU, expected LXU", where, port, state.name()));
  end
  if (accepted) wait_state(port, state, 20_000, where);
endtask

// a downstream port entering U2 while a DP is forwarded to it

function automatic bit pe_settled(int port);
  return sb.pending_total() == 0 && ports[0].link.backlog() == 0 && ports[port].link.backlog() == 0 &&
      ports[port].link.lpm.phase == lnh_tb_lpm::Idle && ports[port].ltssm.state inside {LNH_LS_U0, LNH_LS_U2};
endfunction

task automatic pe_settle(int port, string where);
  int waited = 0;
  while (!pe_settled(port)) begin
    cycles(1);
    if (++waited > 100_000) begin
      fail($sformatf("%s: the DP was not delivered, port %0d in %s", where, port, ports[port].ltssm.state.name()));
      return;
    end
  end
  cycles(100);
  if (ports[port].ltssm.state == LNH_LS_U2) wake(port, where);
  wait_ready(port, port);
  cycles(300);
endtask

// The device sends LGO_U2 offset cycles after the DPH's start set is due on the hub's tx_sym_o, lead being the
// forwarding time of a round without a request. The stage is where the LGO_U2's last symbol found the DP.
task automatic pe_forward_round(int port, int length, int lead, int offset, string where, ref int tally[4][2]);
  string label;
  lnh_tb_packet dp;
  int unsigned since;
  int unsigned lgo_in;
  int unsigned lgood_in;
  int unsigned answer_at;
  int answer;
  int stage;
  int lgo;
  int dph;
  int dpp_end;
  int entries;
  label = $sformatf("%s, LGO_U2 %0d cycles from the DPH", where, offset);
  pm_watch_on(MaxPorts'(1) << port);
  since = lnh_tb_now;
  entries = ports[port].link.lpm.u2_entries;
  dp = ports[0].agent.make_to(port, TypeDph, SubData, length, '0);
  ports[0].link.queue(dp);
  if (lead + offset > 0) cycles(lead + offset);
  if (!ports[port].link.lpm.request(LNH_LS_U2)) begin
    fail($sformatf("%s: the device could not send LGO_U2", label));
    return;
  end
  pe_settle(port, label);

  lgo = pm_find(port, 1, PmEvCommand, since, PmLgoU2);
  if (lgo < 0) begin
    fail($sformatf("%s: the LGO_U2 never reached the hub", label));
    return;
  end
  lgo_in = pm_events[lgo].last_at;
  answer = pe_answer(port, pm_events[lgo].first_at, answer_at);
  if (answer == PeNoAnswer) begin
    fail($sformatf("%s: port %0d answered the LGO_U2 with neither LAU nor LXU", label, port));
    return;
  end

  // where the request found the DP
  dph = pm_find(port, 0, PmEvHeader, since, '0, dp.id());
  dpp_end = -1;
  stage = PeBeforeHeader;
  if (dph >= 0 && pm_events[dph].first_at <= lgo_in) begin
    lgood_in = pe_lgood_in(port, pm_events[dph].last_at, pm_events[dph].lcw[3:0]);
    dpp_end = pm_find(port, 0, PmEvDppEnd, pm_events[dph].last_at);
    if (lgood_in == 0 || lgood_in >= lgo_in) stage = PeUnacknowledged;
    else if (dpp_end < 0 || pm_events[dpp_end].last_at >= lgo_in) stage = PeDppLeaving;
    else stage = PeAfterDpp;
  end
  tally[stage][answer]++;
  if (lnh_tb_debug) begin
    $display("%s: stage %0d, answer %0d at %0d, LGO_U2 in at %0d", label, stage, answer, answer_at, lgo_in);
  end

  // Once the DPH is acknowledged nothing is queued, picked or unacknowledged for the port, and the device sends
  // nothing of its own, so the port is not busy and must accept. A DPP still leaving is not in the list.
  if (stage >= PeDppLeaving && answer != PeAnswerLau) begin
    fail($sformatf("%s: port %0d answered LXU with its DPH acknowledged %0d cycles before the LGO_U2 and nothing queued (%s)",
                   label, port, lgo_in - lgood_in, stage == PeDppLeaving ? "DPP still leaving" : "DPP ended"));
  end
  if (answer == PeAnswerLau) begin
    pe_check_lau_idle(port, since, answer_at, label);
    if (dph >= 0 && pm_events[dph].first_at < answer_at && !pm_events[dph].lcw[10] &&
        (dpp_end < 0 || pm_events[dpp_end].last_at >= answer_at)) begin
      fail($sformatf("%s: LAU left at %0d inside the DPP of the DPH started at %0d", label, answer_at,
                     pm_events[dph].first_at));
    end
    if (ports[port].link.lpm.u2_entries != entries + 1) begin
      fail($sformatf("%s: port %0d entered U2 %0d times after its LAU", label, port,
                     ports[port].link.lpm.u2_entries - entries));
    end
    pe_check_held(port, since, LNH_REQ_U2, label);
  end else if (ports[port].link.lpm.u2_entries != entries) begin
    fail($sformatf("%s: port %0d entered U2 after its LXU", label, port));
  end
endtask

task automatic pe_forward_port(int port, int length);
  string where;
  string stages[4] = '{"before the DPH", "DPH unacknowledged", "DPP leaving", "after the DPP"};
  lnh_tb_packet dp;
  int tally[4][2];
  int unsigned queued_at;
  int lead;
  int span;
  int dph;
  int dpp_end;
  int step;
  where = $sformatf("port %0d at Gen %0d, %0d-byte DP", port, ports[port].link.gen2 ? 2 : 1, length);
  tally = '{default: 0};

  // forwarding time and DPP length without a request
  pm_watch_on(MaxPorts'(1) << port);
  dp = ports[0].agent.make_to(port, TypeDph, SubData, length, '0);
  queued_at = lnh_tb_now;
  ports[0].link.queue(dp);
  pe_settle(port, where);
  dph = pm_find(port, 0, PmEvHeader, queued_at, '0, dp.id());
  if (dph < 0) begin
    fail($sformatf("%s: the calibration DP did not reach the device", where));
    return;
  end
  dpp_end = pm_find(port, 0, PmEvDppEnd, pm_events[dph].last_at);
  if (dpp_end < 0) begin
    fail($sformatf("%s: the calibration DPP has no end set", where));
    return;
  end
  lead = int'(pm_events[dph].first_at - queued_at);
  span = int'(pm_events[dpp_end].last_at - pm_events[dph].first_at);
  step = (span + 40) / 24;
  if (step < 1) step = 1;

  for (int offset = -20; offset <= span + 20; offset += step) pe_forward_round(port, length, lead, offset, where, tally);
  $display("%s: DPH %0d cycles after the host queued it, DPP end %0d cycles after the DPH, offsets -20 to %0d in steps of %0d",
           where, lead, span, span + 20, step);
  foreach (stages[s]) $display("%s: LGO_U2 %s, %0d LAU and %0d LXU", where, stages[s], tally[s][1], tally[s][0]);

  // the sweep must reach the DP in each stage and see both answers
  foreach (stages[s]) begin
    if (tally[s][0] + tally[s][1] == 0) fail($sformatf("%s: case not reached, no LGO_U2 arrived %s", where, stages[s]));
  end
  if (tally[PeUnacknowledged][0] == 0) fail($sformatf("%s: case not reached, no LXU with the DPH unacknowledged", where));
endtask

// the LPM counters of a port against the LAU and LXU its partner sent and received
task automatic pe_check_counts(int port, int entries, int rejects, string where);
  int value;
  counter(port, CntLpmEntry, value);
  if (value != ports[port].link.lpm.lau_sent + ports[port].link.lpm.lau_received - entries) begin
    fail($sformatf("%s: LPM_ENTRY of port %0d is %0d, its partner saw %0d LAU", where, port, value,
                   ports[port].link.lpm.lau_sent + ports[port].link.lpm.lau_received - entries));
  end
  counter(port, CntLpmReject, value);
  if (value != ports[port].link.lpm.lxu_sent + ports[port].link.lpm.lxu_received - rejects) begin
    fail($sformatf("%s: LPM_REJECT of port %0d is %0d, its partner saw %0d LXU", where, port, value,
                   ports[port].link.lpm.lxu_sent + ports[port].link.lpm.lxu_received - rejects));
  end
endtask

task automatic test_pm_forward();
  int entries[MaxPorts];
  int rejects[MaxPorts];
  int value;
  start_hub(8'b0000_0011);
  sb.tolerate_deferrals = 1;
  for (int p = 1; p <= 2; p++) begin
    ports[p].ltssm.recovery_cycles = 300;
    ports[p].ltssm.request_delay = 40;
    ports[p].agent.answer = 0;
    lpm_cfg(p, 0, TimeoutAcceptOnly);
    counter(p, CntLpmEntry, value);
    counter(p, CntLpmReject, value);
    entries[p] = ports[p].link.lpm.lau_sent + ports[p].link.lpm.lau_received;
    rejects[p] = ports[p].link.lpm.lxu_sent + ports[p].link.lpm.lxu_received;
  end
  pe_forward_port(1, 256);
  pe_forward_port(2, 128);
  pm_watch = '0;
  for (int p = 1; p <= 2; p++) begin
    pe_check_counts(p, entries[p], rejects[p], "U2 during forwarding");
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent words to port %0d outside U0", p));
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("hub started headers on port %0d with its entry gate set", p));
  end
  sb.check_drained("U2 during forwarding");
  check_partners("U2 during forwarding");
endtask

// entry with a header waiting for a credit of the port

// The device keeps its LCRD_x while the host uses up the hub's Type 1 credits of the link with TPs. Every TP is
// acknowledged, so the port is not busy by them.
task automatic pe_use_credits(int port, string where);
  int received;
  int waited;
  ports[port].link.hold_credits = 1;
  received = ports[port].link.headers_received;
  for (int k = 0; k < ports[port].link.capacity[0]; k++) begin
    ports[0].link.queue(ports[0].agent.make_to(port, TypeTp, SubData, 0, '0));
  end
  waited = 0;
  while ((ports[port].link.headers_received < received + ports[port].link.capacity[0] ||
          ports[0].link.backlog() != 0) && waited++ < 20_000) begin
    cycles(1);
  end
  if (ports[port].link.headers_received != received + ports[port].link.capacity[0]) begin
    fail($sformatf("%s: device %0d received %0d of the %0d TPs that use up its credits", where, port,
                   ports[port].link.headers_received - received, ports[port].link.capacity[0]));
  end
  cycles(300);
endtask

// a controller LMP for a port, returned with the DW2 that names it
int pe_lmps_sent;

task automatic pe_lmp_send(int port, output bit [31:0] id);
  bit [2:0][31:0] words;
  bit [31:0] status;
  int waited;
  pe_lmps_sent++;
  words = lmp_pattern(50 + pe_lmps_sent, port);
  words[0][8:0] = {4'(lnh_tb_lmp::LmpVendorTest), TypeLmp};
  for (int i = 0; i < 3; i++) reg_write(RegLmpTx + 12'(4 * i), words[i]);
  reg_write(RegLmpTxCtrl, 32'(port));
  waited = 0;
  do begin
    reg_read(RegLmpTxStatus, status);
    cycles(1);
  end while (status[0] && ++waited < 1000);
  if (status[0]) fail($sformatf("LMP_TX_STATUS stayed busy for port %0d", port));
  id = words[2];
endtask

function automatic bit pe_lmp_seen(int port, bit [31:0] id);
  foreach (ports[port].link.lmp.received[i]) if (ports[port].link.lmp.received[i].dw2 == id) return 1;
  return 0;
endfunction

function automatic bit pe_itp_seen(int port, lnh_tb_packet itp);
  return sb.itp.delivered_ids.exists(sb.itp.key(port, itp.id()));
endfunction

function automatic bit pe_header_seen(int port, lnh_tb_packet packet, bit [31:0] lmp_id);
  if (packet == null) return pe_lmp_seen(port, lmp_id);
  foreach (ports[port].link.rx_ids[i]) if (ports[port].link.rx_ids[i] == packet.id()) return 1;
  return 0;
endfunction

// the copy of an ITP withdrawn from a port that left U0 is no longer awaited
function automatic void pe_itp_withdrawn(int port, lnh_tb_packet itp);
  lnh_ref_forget(itp.id());
  foreach (sb.itp.expected[port][i]) begin
    if (sb.itp.expected[port][i] == itp.id()) begin
      sb.itp.expected[port].delete(i);
      return;
    end
  end
endfunction

// An ITP copy that waits for a credit does not make the port busy, so the device's LGO_U1 is accepted, the link
// stays in U1 and the copy is withdrawn unsent and uncounted. With U3_REQ the port sends LGO_U3 with the copy
// queued, and the copy is withdrawn at U3.
task automatic pe_itp_round(int port, bit suspend, string where);
  lnh_tb_packet itp;
  bit accepted;
  int value;
  int waited;
  where = $sformatf("%s, ITP copy waiting for a credit, %s", where, suspend ? "U3_REQ" : "LGO_U1 from the device");
  counter(port, CntItpMiss, value);
  pe_use_credits(port, where);
  itp = itp_send(16);
  waited = 0;
  for (int p = 1; p <= NumDs; p++) begin
    while (p != port && sb.itp.pending(p) != 0 && waited++ < 20_000) cycles(1);
  end
  cycles(300);
  if (pe_itp_seen(port, itp) || sb.itp.pending(port) != 1) begin
    fail($sformatf("%s: case not reached, the copy for port %0d was sent or never queued", where, port));
  end

  if (suspend) begin
    lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .u3_req(1));
    wait_state(port, LNH_LS_U3, 20_000, where);
  end else begin
    pe_request(port, LNH_LS_U1, 1, where, accepted);
  end

  // not busy in U1, so no wake from the hub
  for (waited = 0; waited < 2000 && ports[port].ltssm.state != LNH_LS_U0; waited++) cycles(1);
  if (ports[port].ltssm.state == LNH_LS_U0 || ports[port].ltssm.state == LNH_LS_RECOVERY) begin
    fail($sformatf("%s: port %0d left %s on its own with only the ITP copy for it", where, port,
                   suspend ? "U3" : "U1"));
  end
  ports[port].link.hold_credits = 0;
  if (suspend) begin
    lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .resume(1));
    wait_ready(port, port);
  end else begin
    wake(port, where);
  end
  cycles(3000);
  if (pe_itp_seen(port, itp)) fail($sformatf("%s: the withdrawn copy reached port %0d after it returned to U0", where,
                                             port));
  pe_itp_withdrawn(port, itp);
  counter(port, CntItpMiss, value);
  if (value != 0) fail($sformatf("%s: ITP_MISS of port %0d counts the withdrawn copy (%0d)", where, port, value));
  itp_settle(where);
  wait_idle(100_000, where);
endtask

// A TP or LMP that waits for a credit is a queued header, so LGO_U1 is refused. With FORCE_PM_ACCEPT it is
// accepted, and the port, busy in U1, requests U0 at once and sends the header after the wake.
task automatic pe_queued_round(int port, bit lmp, string where);
  lnh_tb_packet tp;
  bit [31:0] lmp_id;
  bit accepted;
  int waited;
  int wakes;
  where = $sformatf("%s, %s waiting for a credit", where, lmp ? "LMP" : "TP");
  pe_use_credits(port, where);
  ports[port].link.rx_ids.delete();
  ports[port].link.record_classes = 1;
  tp = null;
  lmp_id = '0;
  if (lmp) pe_lmp_send(port, lmp_id);
  else begin
    tp = ports[0].agent.make_to(port, TypeTp, SubData, 0, '0);
    ports[0].link.queue(tp);
  end
  for (waited = 0; ports[0].link.backlog() != 0 && waited < 20_000; waited++) cycles(1);
  cycles(300);
  if (pe_header_seen(port, tp, lmp_id)) fail($sformatf("%s: case not reached, the header left without a credit",
                                                       where));

  pe_request(port, LNH_LS_U1, 0, where, accepted);
  cycles(200);
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .force_accept(1));
  wakes = ports[port].ltssm.recoveries;
  pe_request(port, LNH_LS_U1, 1, where, accepted);
  ports[port].link.hold_credits = 0;
  for (waited = 0; waited < 3000 && !port_ready(port); waited++) cycles(1);
  if (!port_ready(port) || ports[port].ltssm.recoveries != wakes + 1) begin
    fail($sformatf("%s: port %0d did not wake its link from U1 with a header queued (link in %s)", where, port,
                   ports[port].ltssm.state.name()));
    wake(port, where);
  end
  for (waited = 0; waited < 20_000 && !pe_header_seen(port, tp, lmp_id); waited++) cycles(1);
  if (!pe_header_seen(port, tp, lmp_id)) fail($sformatf("%s: the header never reached port %0d after the wake", where,
                                                        port));
  ports[port].link.record_classes = 0;
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wait_idle(100_000, where);
endtask

// An LMP waiting for a credit does not hold back LGO_U3, because headers may stay queued, and is not returned
// upstream at U3. The port does not wake on it, and it leaves after RESUME.
task automatic pe_suspend_lmp_round(int port, string where);
  bit [31:0] lmp_id;
  int waited;
  where = $sformatf("%s, LMP waiting for a credit, U3_REQ", where);
  pe_use_credits(port, where);
  pe_lmp_send(port, lmp_id);
  cycles(300);
  if (pe_lmp_seen(port, lmp_id)) fail($sformatf("%s: case not reached, the LMP left without a credit", where));
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .u3_req(1));
  wait_state(port, LNH_LS_U3, 20_000, where);
  for (waited = 0; waited < 2000 && ports[port].ltssm.state == LNH_LS_U3; waited++) cycles(1);
  if (ports[port].ltssm.state != LNH_LS_U3) fail($sformatf("%s: port %0d left U3 without RESUME", where, port));
  ports[port].link.hold_credits = 0;
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .resume(1));
  wait_ready(port, port);
  for (waited = 0; waited < 20_000 && !pe_lmp_seen(port, lmp_id); waited++) cycles(1);
  if (!pe_lmp_seen(port, lmp_id)) fail($sformatf("%s: the LMP never reached port %0d after RESUME", where, port));
  wait_idle(100_000, where);
endtask

// On the upstream port an LMP waiting for the host's credit refuses LGO_U1, and LGO_U3 is accepted whatever the
// traffic. The LMP leaves after the host's wake.
task automatic pe_upstream_lmp_round(string where);
  bit [31:0] lmp_id;
  bit accepted;
  int received;
  int waited;
  where = $sformatf("%s, port 0, LMP waiting for a credit", where);
  ports[0].link.hold_credits = 1;
  received = ports[0].link.headers_received;
  for (int k = 0; k < ports[0].link.capacity[0]; k++) ports[1].link.queue(ports[1].agent.make_to(0, TypeTp, SubData, 0, '0));
  for (waited = 0; ports[0].link.headers_received < received + ports[0].link.capacity[0] && waited < 20_000; waited++) begin
    cycles(1);
  end
  cycles(300);
  pe_lmp_send(0, lmp_id);
  cycles(300);
  if (ports[0].link.headers_received != received + ports[0].link.capacity[0] || pe_lmp_seen(0, lmp_id)) begin
    fail($sformatf("%s: case not reached, the host received %0d headers", where,
                   ports[0].link.headers_received - received));
  end
  pe_request(0, LNH_LS_U1, 0, where, accepted);
  cycles(200);
  pe_request(0, LNH_LS_U3, 1, where, accepted);
  for (waited = 0; waited < 2000 && ports[0].ltssm.state == LNH_LS_U3; waited++) cycles(1);
  if (ports[0].ltssm.state != LNH_LS_U3) fail($sformatf("%s: port 0 left U3 without a wake", where));
  ports[0].link.hold_credits = 0;
  wake(0, where);
  for (waited = 0; waited < 20_000 && !pe_lmp_seen(0, lmp_id); waited++) cycles(1);
  if (!pe_lmp_seen(0, lmp_id)) fail($sformatf("%s: the LMP never reached the host after the wake", where));
  wait_idle(100_000, where);
endtask

// LGO_U1 from the device once the LRTY of its LBAD has arrived, with the hub resending three DPs. The resends
// are unacknowledged, so the port refuses. With FORCE_PM_ACCEPT it accepts, the resends still leave, because
// the link layer took them before the gate, and U1 is requested only once they have.
task automatic pe_replay_round(int port, bit force_accept, string where);
  bit accepted;
  int lrty;
  int received;
  int waited;
  where = $sformatf("%s, LGO_U1 during a replay%s", where, force_accept ? ", FORCE_PM_ACCEPT" : "");
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, .force_accept(force_accept));
  ports[port].link.lpm.resend_passes_gate = force_accept;
  lrty = ports[port].link.lrty_received;
  received = ports[port].link.headers_received;
  ports[port].link.rx_corrupt_headers = 1;
  for (int k = 0; k < 3; k++) ports[0].link.queue(ports[0].agent.make_to(port, TypeDph, SubData, 512, '0));
  for (waited = 0; ports[port].link.lrty_received == lrty && waited < 20_000; waited++) cycles(1);
  if (ports[port].link.lrty_received == lrty) begin
    fail($sformatf("%s: case not reached, no LRTY after the device's LBAD", where));
    return;
  end
  if (ports[port].link.headers_received != received) begin
    fail($sformatf("%s: case not reached, %0d resends had arrived at the LRTY", where,
                   ports[port].link.headers_received - received));
  end
  pe_request(port, LNH_LS_U1, force_accept, where, accepted);
  if (accepted) begin
    if (ports[port].link.headers_received != received + 3) begin
      fail($sformatf("%s: port %0d entered U1 with %0d of the 3 resends received", where, port,
                     ports[port].link.headers_received - received));
    end
    wake(port, where);
  end
  ports[port].link.lpm.resend_passes_gate = 0;
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wait_idle(100_000, where);
  if (ports[port].link.headers_received != received + 3) begin
    fail($sformatf("%s: device %0d received %0d headers, expected the 3 DPs", where, port,
                   ports[port].link.headers_received - received));
  end
endtask

task automatic test_pm_replay();
  int entries[MaxPorts];
  int rejects[MaxPorts];
  int value;
  start_hub(8'b0000_0011);
  for (int p = 1; p <= 2; p++) begin
    ports[p].ltssm.recovery_cycles = 300;
    ports[p].agent.answer = 0;
    lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
    counter(p, CntLpmEntry, value);
    counter(p, CntLpmReject, value);
    entries[p] = ports[p].link.lpm.lau_sent + ports[p].link.lpm.lau_received;
    rejects[p] = ports[p].link.lpm.lxu_sent + ports[p].link.lpm.lxu_received;
  end
  for (int p = 1; p <= 2; p++) begin
    string where;
    where = $sformatf("port %0d at Gen %0d", p, ports[p].link.gen2 ? 2 : 1);
    pe_replay_round(p, 0, where);
    pe_replay_round(p, 1, where);
  end
  for (int p = 1; p <= 2; p++) begin
    pe_check_counts(p, entries[p], rejects[p], "entry during a replay");
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent words to port %0d outside U0", p));
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("hub started headers on port %0d with its entry gate set", p));
  end
  sb.check_drained("entry during a replay");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("entry during a replay: port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("entry during a replay: port %0d partner saw a bad LCRD", p));
    if (ports[p].link.lbad_sent != (p inside {1, 2} ? 2 : 0)) begin
      fail($sformatf("entry during a replay: port %0d partner sent %0d LBAD", p, ports[p].link.lbad_sent));
    end
  end
endtask

task automatic test_pm_queued();
  int entries[MaxPorts];
  int rejects[MaxPorts];
  int value;
  start_hub(8'b0000_0011);
  itp_clear_counters();
  for (int p = 0; p <= 2; p++) begin
    ports[p].ltssm.recovery_cycles = 300;
    lpm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
    counter(p, CntLpmEntry, value);
    counter(p, CntLpmReject, value);
    entries[p] = ports[p].link.lpm.lau_sent + ports[p].link.lpm.lau_received;
    rejects[p] = ports[p].link.lpm.lxu_sent + ports[p].link.lpm.lxu_received;
  end
  for (int p = 1; p <= 2; p++) begin
    string where;
    where = $sformatf("port %0d at Gen %0d", p, ports[p].link.gen2 ? 2 : 1);
    pe_itp_round(p, 0, where);
    pe_itp_round(p, 1, where);
    pe_queued_round(p, 0, where);
    pe_queued_round(p, 1, where);
    pe_suspend_lmp_round(p, where);
  end
  pe_upstream_lmp_round("Gen 2x1");
  for (int p = 0; p <= 2; p++) begin
    pe_check_counts(p, entries[p], rejects[p], "entry with headers queued");
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent words to port %0d outside U0", p));
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("hub started headers on port %0d with its entry gate set", p));
  end
  sb.check_drained("entry with headers queued");
  check_partners("entry with headers queued");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_pm_forward": begin
      test_claimed = 1'b1;
      test_pm_forward();
      tests_done = 1'b1;
    end
    "top_pm_queued": begin
      test_claimed = 1'b1;
      test_pm_queued();
      tests_done = 1'b1;
    end
    "top_pm_replay": begin
      test_claimed = 1'b1;
      test_pm_replay();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
