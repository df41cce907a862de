// link layer rules of port 0 in the mode of +up_mode (gen 2x2 unless told), and across changes of mode

localparam int LrUsCycles = 45;

task automatic lr_start();
  if (up_mode == "") up_mode = "2x2";
  x2_watch_on();
  start_hub(8'hff);
  cycles(500);
endtask

function automatic int lr_count_commands(bit to_hub, int unsigned since, bit [10:0] info);
  int total = 0;
  foreach (x2_events[i]) begin
    if (x2_events[i].kind == X2Command && x2_events[i].to_hub == to_hub && x2_events[i].first_at >= since &&
        x2_events[i].info == info) begin
      total++;
    end
  end
  return total;
endfunction

// the first Recovery request of port 0 since a cycle, timed from an event of the wire
task automatic lr_check_expiry(string where, int start, int unsigned since, int least, int most);
  int request;
  int elapsed;
  request = x2_find(0, X2Request, since, 11'(LNH_REQ_RECOVERY));
  if (start < 0 || request < 0) begin
    fail($sformatf("%s: case not reached, the start event or the Recovery request was not seen", where));
    return;
  end
  elapsed = int'(x2_events[request].first_at - x2_events[start].last_at);
  $display("%s: %0d cycles at US_CYCLES %0d, allowed %0d to %0d", where, elapsed, lnh_tb_us_cycles, least, most);
  if (x2_events[request].first_at < x2_events[start].last_at || elapsed < least || elapsed > most) begin
    fail($sformatf("%s: Recovery requested %0d cycles after the start, allowed %0d to %0d", where, elapsed, least,
                   most));
  end
endtask

// 1: PENDING_HP_TIMER of port 0

// started on the wire by the header, which the host never acknowledges
task automatic lr_pending_start(string where);
  int earlier;
  int unsigned since;
  bit seen;
  wait_idle(100_000, where);
  earlier = ports[0].ltssm.hub_recoveries;
  since = lnh_tb_now;
  ports[0].link.hold_lgood = 1;
  device_up(1, 0, 0);
  wait_hub_recovery(0, earlier, 30 * lnh_tb_us_cycles + 2000, where, seen);
  lr_check_expiry(where, x2_find(0, X2Header, since), since, 10 * lnh_tb_us_cycles + 1,
                  11 * lnh_tb_us_cycles + 4);
  wait_ready(0, 0);
  wait_idle(100_000, where);
endtask

// Two headers leave, and the LGOOD_n of the first reaches the hub 5 ticks later. It leaves the second
// outstanding, so the timer starts again from that LGOOD_n. The hub decodes the command after its last symbol,
// so 20 cycles are allowed past the upper end of the window.
task automatic lr_pending_restart(string where);
  int first;
  int second;
  int earlier;
  int unsigned since;
  int unsigned due;
  bit seen;
  wait_idle(100_000, where);
  earlier = ports[0].ltssm.hub_recoveries;
  since = lnh_tb_now;
  ports[0].link.hold_acks = 1;
  device_up(1, 0, 0);
  device_up(2, 0, 0);
  x2_wait_headers(0, since, 2, 5000);
  first = x2_find(0, X2Header, since);
  second = first < 0 ? -1 : x2_find(0, X2Header, x2_events[first].first_at + 1);
  if (second < 0) begin
    fail($sformatf("%s: case not reached, two headers did not leave", where));
    ports[0].link.release_acks();
    return;
  end
  due = x2_events[first].last_at + 32'(5 * lnh_tb_us_cycles);
  while (lnh_tb_now < due) cycles(1);
  for (int waited = 0; ports[0].link.held_acks.size() < 2 && waited < 1000; waited++) cycles(1);
  if (ports[0].link.held_acks.size() < 2) fail($sformatf("%s: the host holds %0d LGOOD_n, expected 2", where,
                                                         ports[0].link.held_acks.size()));
  else ports[0].link.ackq.push_back(ports[0].link.held_acks.pop_front());
  wait_hub_recovery(0, earlier, 30 * lnh_tb_us_cycles + 2000, where, seen);
  lr_check_expiry(where, x2_find(1, X2Command, since, LcLgood | 11'(x2_events[first].lcw[3:0])), since,
                  10 * lnh_tb_us_cycles + 1, 11 * lnh_tb_us_cycles + 24);
  ports[0].link.release_acks();
  wait_ready(0, 0);
  wait_idle(100_000, where);
endtask

// The host takes the header as damaged and its PCS then takes no word from the hub for 13 ticks after the
// header left. The timer is stopped from the LBAD until the resend leaves, so no Recovery may follow.
task automatic lr_pending_lbad(string where);
  int earlier;
  int lbads;
  int header;
  int lbad;
  int unsigned since;
  int unsigned hold_end;
  wait_idle(100_000, where);
  earlier = ports[0].ltssm.hub_recoveries;
  lbads = ports[0].link.lbad_sent;
  since = lnh_tb_now;
  ports[0].link.rx_corrupt_headers = 1;
  device_up(1, 0, 0);
  for (int waited = 0; ports[0].link.lbad_sent == lbads && waited < 5000; waited++) cycles(1);
  ports[0].pcs.backpressure_pct = 100;
  header = x2_find(0, X2Header, since);
  lbad = x2_find(1, X2Command, since, LcLbad);
  for (int waited = 0; lbad < 0 && waited < 2000; waited++) begin
    cycles(1);
    lbad = x2_find(1, X2Command, since, LcLbad);
  end
  if (header < 0 || lbad < 0) begin
    fail($sformatf("%s: case not reached, the header or the LBAD was not seen", where));
    ports[0].pcs.backpressure_pct = 0;
    return;
  end
  if (x2_headers(0, 1, since) != 0 || x2_events[lbad].last_at > x2_events[header].last_at + 32'(5 * lnh_tb_us_cycles)) begin
    fail($sformatf("%s: case not reached, the LBAD reached the hub %0d cycles after the header left", where,
                   x2_events[lbad].last_at - x2_events[header].last_at));
  end
  hold_end = x2_events[header].last_at + 32'(13 * lnh_tb_us_cycles);
  while (lnh_tb_now < hold_end) cycles(1);
  if (ports[0].ltssm.hub_recoveries != earlier) begin
    fail($sformatf("%s: Recovery requested while the hub waited to send the resend after LBAD", where));
  end
  ports[0].pcs.backpressure_pct = 0;
  wait_idle(100_000, where);
  if (ports[0].ltssm.hub_recoveries != earlier) fail($sformatf("%s: Recovery requested after the resend", where));
  if (lr_count_commands(0, since, LcLrty) != 1) fail($sformatf("%s: the hub sent %0d LRTY, expected 1", where,
                                                               lr_count_commands(0, since, LcLrty)));
  if (x2_headers(0, 1, since) != 1) fail($sformatf("%s: the hub resent %0d headers, expected 1", where,
                                                   x2_headers(0, 1, since)));
endtask

// the host damages both copies of its advertisement after a Recovery of its own
task automatic lr_pending_entry(string where);
  int earlier;
  int waited;
  int unsigned entry_at;
  bit seen;
  wait_idle(100_000, where);
  earlier = ports[0].ltssm.hub_recoveries;
  ports[0].link.tx_drop_lgood = (int'(ports[0].link.rx_expect) + ports[0].link.modulus() - 1) %
      ports[0].link.modulus();
  ports[0].ltssm.partner_recovery = 1;
  for (waited = 0; ports[0].ltssm.state != LNH_LS_RECOVERY && waited < 1000; waited++) cycles(1);
  for (; ports[0].ltssm.state != LNH_LS_U0 && waited < 20_000; waited++) cycles(1);
  entry_at = lnh_tb_now;
  wait_hub_recovery(0, earlier, 30 * lnh_tb_us_cycles + 2000, where, seen);
  if (ports[0].link.tx_drop_lgood != -1) fail($sformatf("%s: the host never sent its advertisement", where));

  // the timer starts as the hub sees U0, a cycle or two after the model
  if (seen) begin
    check_window(where, int'(ports[0].ltssm.recovery_at - entry_at), 10 * lnh_tb_us_cycles,
                 11 * lnh_tb_us_cycles + 20);
  end
  wait_ready(0, 0);
  wait_idle(100_000, where);
endtask

task automatic test_lr_pending();
  string where;
  lr_start();
  reg_write(RegUsCycles, 32'(LrUsCycles));
  cycles(4 * LrUsCycles);
  x2_clear_counters();
  where = $sformatf("PENDING_HP_TIMER at %s", up_mode);
  lr_pending_start({where, ", started by a header"});
  lr_pending_restart({where, ", restarted by LGOOD_n"});
  lr_pending_lbad({where, ", stopped by LBAD"});
  lr_pending_entry({where, ", advertisement awaited"});
  expect_count(0, CntRecovery, 3, "RECOVERY", where);
  expect_count(0, CntLcmdDrop, 1, "LCMD_DROP", where);
  expect_count(0, CntReplay, 1, "REPLAY", where);
  expect_count(0, CntNoCredit, 0, "NO_CREDIT", where);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("%s: port %0d partner saw LGOOD out of order", where, p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("%s: port %0d partner saw a bad LCRD", where, p));
  end
  reg_write(RegUsCycles, 32'd450);
  sb.check_drained(where);
endtask

// 2: LBAD with nothing unacknowledged draws one LRTY and no resend

task automatic test_lr_lbad_idle();
  string where;
  int unsigned since;
  lr_start();
  where = $sformatf("LBAD with nothing unacknowledged at %s", up_mode);
  for (int round = 0; round < 3; round++) begin
    wait_idle(100_000, where);
    if (ports[0].link.unacked.size() != 0) fail($sformatf("%s: case not reached, headers unacknowledged", where));
    x2_clear_counters();
    since = lnh_tb_now;
    ports[0].link.inject.push_back(lnh_tb_lc_word(LcLbad));
    ports[0].link.inject.push_back(lnh_tb_lc_word(LcLbad));
    cycles(2000);
    if (lr_count_commands(0, since, LcLrty) != 1) fail($sformatf("%s: the hub sent %0d LRTY, expected 1", where,
                                                                 lr_count_commands(0, since, LcLrty)));
    if (x2_headers(0, 1, since) != 0) fail($sformatf("%s: the hub resent %0d headers", where,
                                                     x2_headers(0, 1, since)));
    expect_count(0, CntReplay, 1, "REPLAY", where);
    expect_count(0, CntRecovery, 0, "RECOVERY", where);

    // traffic both ways after the LRTY
    for (int p = 1; p <= NumDs; p++) begin
      host_to(p, 0, 0);
      device_up(p, 1, 64);
    end
  end
  wait_idle(100_000, where);
  sb.check_drained(where);
  check_partners(where);
endtask

// 3: changes of mode of port 0 across an entry to U0 from Polling, with headers and credits outstanding

// headers toward the host that the host has taken and not acknowledged, the host's credits spent
task automatic lr_outstanding(string where);
  int unsigned since;
  since = lnh_tb_now;
  ports[0].link.hold_acks = 1;
  for (int p = 1; p <= 4; p++) device_up(p, 0, 0);
  for (int p = 1; p <= 4; p++) device_up(p, 1, 32);
  x2_wait_headers(0, since, 8, 5000);
  if (x2_headers(0, 0, since) < 8) fail($sformatf("%s: case not reached, %0d of 8 headers left toward the host",
                                                  where, x2_headers(0, 0, since)));

  // the host's replies reach the devices first, so that no buffer of port 0 is taken at the next entry to U0
  for (int waited = 0; ports[0].link.backlog() != 0 && waited < 2000; waited++) cycles(1);
  cycles(300);
endtask

// The hub's first LGOOD_n after Polling is the modulus minus one. Its LCRD_x before the second LGOOD_n are the
// advertisement, and the headers it sends in this stay in U0 carry 0, 1, 2 and so on.
task automatic lr_check_entry(bit gen2, string where);
  int counted[2];
  int lgoods;
  int first;
  int seqs[$];
  counted = '{0, 0};
  lgoods = 0;
  first = -1;
  foreach (x2_events[i]) begin
    if (x2_events[i].epoch != x2_epoch || x2_events[i].to_hub || x2_events[i].kind != X2Command) continue;
    if (x2_events[i].info[10:4] == 7'd0) begin
      if (++lgoods == 1) first = int'(x2_events[i].info[3:0]);
      else break;
    end
    if (x2_is_lcrd(x2_events[i].info)) counted[x2_events[i].info[3]]++;
  end
  if (first != (gen2 ? 15 : 7)) begin
    fail($sformatf("%s: the hub's first LGOOD_n after Polling is LGOOD_%0d, expected LGOOD_%0d", where, first,
                   gen2 ? 15 : 7));
  end
  for (int c = 0; c < 2; c++) begin
    if (counted[c] != lnh_ref_hub_credits(0, int'(gen2), c)) begin
      fail($sformatf("%s: the hub advertised %0d LCRD%0d_x on port 0, expected %0d", where, counted[c], c + 1,
                     lnh_ref_hub_credits(0, int'(gen2), c)));
    end
  end
  seqs.delete();
  foreach (x2_events[i]) begin
    if (x2_events[i].epoch == x2_epoch && x2_events[i].kind == X2Header && !x2_events[i].to_hub) begin
      seqs.push_back(int'(x2_events[i].lcw[3:0]));
    end
  end
  foreach (seqs[i]) begin
    if (seqs[i] != i % (gen2 ? 16 : 8)) begin
      fail($sformatf("%s: header %0d after Polling carries sequence %0d, expected %0d", where, i, seqs[i],
                     i % (gen2 ? 16 : 8)));
      break;
    end
  end
  if (seqs.size() == 0) fail($sformatf("%s: case not reached, no header left after Polling", where));
endtask

// The host holds its LGOOD_n while its LCRD_x flow, so only the sequence window stops the hub. Each device
// can source one TP and two DPs toward the host.
task automatic lr_window(bit gen2, string where);
  int unsigned since;
  int expected;
  int sent;
  int stable;
  expected = 3 * NumDs < lnh_ref_seq_window(int'(gen2)) ? 3 * NumDs : lnh_ref_seq_window(int'(gen2));
  wait_idle(200_000, where);
  since = lnh_tb_now;
  ports[0].link.hold_acks = 1;
  x2_held_burst(1, NumDs, 2 * NumDs, 32);
  sent = 0;
  stable = 0;
  for (int waited = 0; waited < 3000 && stable < 600; waited++) begin
    cycles(1);
    if (x2_headers(0, 0, since) == sent) stable++;
    else stable = 0;
    sent = x2_headers(0, 0, since);
  end
  $display("%s: %0d headers sent toward the host with every LGOOD_n held, window %0d", where, sent,
           lnh_ref_seq_window(int'(gen2)));
  if (sent != expected) fail($sformatf("%s: the hub sent %0d headers with every LGOOD_n held, expected %0d", where,
                                       sent, expected));
  ports[0].link.release_acks();
  wait_idle(200_000, where);
endtask

// An LCRD_x that raises the hub's count above the maximum of the mode, and one whose letter is not the next of
// the mode, each request Recovery.
task automatic lr_credit_fault(int cls, bit over, bit x2, string where);
  int earlier;
  int letter;
  bit seen;
  wait_idle(100_000, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;
  if (!over) begin
    ports[0].link.hold_credits = 1;
    if (cls == 0) device_up(1, 0, 0);
    else device_up(1, 1, 32);
    for (int waited = 0; ports[0].link.lcrd_pending[cls] == 0 && waited < 5000; waited++) cycles(1);
    if (ports[0].link.lcrd_pending[cls] == 0) fail($sformatf("%s: case not reached, the host never owed an LCRD", where));
  end else if (ports[0].link.free_buffers[cls] != lnh_ref_credit_max(int'(x2)) || ports[0].link.lcrd_pending[cls] != 0) begin
    fail($sformatf("%s: case not reached, %0d of the host's buffers of class %0d are free and %0d LCRD_x owed", where,
                   ports[0].link.free_buffers[cls], cls + 1, ports[0].link.lcrd_pending[cls]));
  end

  // in x1 a letter of E or later is never the next, in x2 the one after the next is used
  letter = ports[0].link.lcrd_letter[cls];
  if (!over) letter = x2 ? (letter + 1) % lnh_ref_credit_max(1) : letter + 4;
  ports[0].link.send_lcrd(cls, letter);
  wait_hub_recovery(0, earlier, 2000, where, seen);
  ports[0].link.hold_credits = 0;
  wait_ready(0, 0);
  host_to(1, 0, 0);
  host_to(2, 1, 100);
  device_up(1, 0, 0);
  device_up(2, 1, 100);
  wait_idle(200_000, where);
  expect_count(0, CntRecovery, 1, "RECOVERY", where);
  expect_count(0, CntNoCredit, 0, "NO_CREDIT", where);
endtask

task automatic lr_mode_step(bit gen2, bit x2, string where);
  int modulus;
  int value;
  modulus = lnh_ref_credit_max(int'(x2));
  lr_outstanding(where);
  sb.tolerate_deferrals = 1;

  // a header that reaches the hub for port 0 while it is down is discarded, which the reference model does not
  // follow, so the devices send nothing until port 0 is back
  for (int p = 1; p <= NumDs; p++) ports[p].link.paused = 1;
  x2_mode(gen2, x2, where, 0);
  wait_ready(0, 0, 200_000);
  for (int p = 1; p <= NumDs; p++) ports[p].link.paused = 0;
  wait_ready(0, NumDs, 200_000);
  x2_expect_state(LNH_LS_U0, gen2, x2, where);
  x2_clear_counters();

  // the hub spends the host's credits of the new mode and wraps its letters
  ports[0].link.process_cycles = 600;
  x2_upstream_burst(12, 12, 64);
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 64);
  wait_idle(300_000, where);
  ports[0].link.process_cycles = 20;
  lr_window(gen2, where);
  lr_check_entry(gen2, where);
  for (int c = 0; c < (gen2 ? 2 : 1); c++) begin
    x2_check_letters(where, 0, c, modulus, 0);
    x2_check_letters(where, 1, c, modulus, modulus + 1);
  end
  if (!gen2) begin
    int letters[$];
    x2_letters(0, 1, x2_epoch, letters);
    if (letters.size() != 0) fail($sformatf("%s: the hub sent %0d LCRD2_x at Gen 1", where, letters.size()));
  end
  counter(0, CntRecovery, value);
  if (value != 0) fail($sformatf("%s: RECOVERY of port 0 is %0d after the change of mode", where, value));
  for (int c = 0; c < (gen2 ? 2 : 1); c++) begin
    lr_credit_fault(c, 1, x2, $sformatf("%s, LCRD%0d_x over %0d", where, c + 1, modulus));
    lr_credit_fault(c, 0, x2, $sformatf("%s, LCRD%0d_x out of order", where, c + 1));
  end
  sb.check_drained(where);
endtask

task automatic test_lr_mode();
  x2_start();
  lr_mode_step(1, 0, "Gen 2x2 to Gen 2x1");
  lr_mode_step(1, 1, "Gen 2x1 to Gen 2x2");
  lr_mode_step(0, 0, "Gen 2x2 to Gen 1x1");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("mode: port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lbad_sent != 0) fail($sformatf("mode: port %0d partner sent LBAD", p));
  end
endtask

// 4: the entry to U0 after a Recovery of port 0

// The host starts Recovery and sends nothing after the entry to U0 until the test lets it go, so that the test
// can change what it sends first.
task automatic lr_host_recovery(bit hold, string where);
  int waited;
  ports[0].ltssm.partner_recovery = 1;
  for (waited = 0; ports[0].ltssm.state != LNH_LS_RECOVERY && waited < 1000; waited++) cycles(1);
  if (hold) ports[0].link.paused = 1;
  for (; !(ports[0].ltssm.state == LNH_LS_U0 && ports[0].link.up) && waited < 20_000; waited++) cycles(1);
  if (!ports[0].link.up) fail($sformatf("%s: port 0 did not return to U0", where));
endtask

// the host's LCRD_x go ahead of its advertisement, and the hub must take them and fill every host buffer
task automatic lr_entry_credits_first(bit gen2, string where);
  int unsigned entry_at;
  int lcrds;
  int first_lgood;
  wait_idle(100_000, where);
  lr_host_recovery(1, where);
  entry_at = lnh_tb_now;
  for (int c = 0; c < (gen2 ? 2 : 1); c++) begin
    for (int k = 0; k < ports[0].link.lcrd_pending[c]; k++) ports[0].link.send_lcrd(c, k);
    ports[0].link.lcrd_letter[c] = ports[0].link.lcrd_pending[c] % ports[0].link.credit_max;
    ports[0].link.lcrd_pending[c] = 0;
  end
  ports[0].link.paused = 0;
  cycles(300);
  lcrds = 0;
  first_lgood = -1;
  foreach (x2_events[i]) begin
    if (x2_events[i].kind != X2Command || !x2_events[i].to_hub || x2_events[i].first_at < entry_at) continue;
    if (x2_is_lcrd(x2_events[i].info)) lcrds++;
    if (x2_events[i].info[10:4] == 7'd0) begin
      first_lgood = i;
      break;
    end
  end
  if (first_lgood < 0 || lcrds != (gen2 ? 2 : 1) * ports[0].link.credit_max) begin
    fail($sformatf("%s: case not reached, %0d LCRD_x reached the hub ahead of the advertisement", where, lcrds));
  end

  // the host frees its buffers late, so the hub must spend every credit it took
  x2_used_max = '{0, 0};
  ports[0].link.process_cycles = 600;
  x2_upstream_burst(12, 12, 64);
  wait_idle(300_000, where);
  ports[0].link.process_cycles = 20;
  for (int c = 0; c < (gen2 ? 2 : 1); c++) begin
    if (x2_used_max[c] != ports[0].link.credit_max) begin
      fail($sformatf("%s: the hub filled %0d of the host's %0d buffers of class %0d", where, x2_used_max[c],
                     ports[0].link.credit_max, c + 1));
    end
  end
endtask

// LCRD_x of the hub toward the host in this stay in U0, per class
function automatic void lr_hub_lcrds(int unsigned cutoff, ref int counted[2]);
  counted = '{0, 0};
  foreach (x2_events[i]) begin
    if (x2_events[i].epoch != x2_epoch || x2_events[i].to_hub || x2_events[i].kind != X2Command) continue;
    if (x2_events[i].first_at >= cutoff) continue;
    if (x2_is_lcrd(x2_events[i].info)) counted[x2_events[i].info[3]]++;
  end
endfunction

// A TP from the host waits in its Type 1 buffer while device 2 holds its LGOOD_n. The device lets it go while
// port 0 is in Recovery (freed outside U0) or 300 cycles after the entry to U0 (freed after the advertisement).
// Either way the hub must give the host exactly one credit per buffer in this stay in U0.
task automatic lr_entry_freed(bit gen2, bit after_entry, string where);
  int counted[2];
  int unsigned released_at;
  wait_idle(100_000, where);
  ports[2].link.hold_acks = 1;
  ports[0].link.queue(ports[0].agent.make_to(2, TypeTp, SubData, 0, '0));
  for (int waited = 0; ports[2].link.held_acks.size() == 0 && waited < 5000; waited++) cycles(1);
  if (ports[2].link.held_acks.size() == 0) fail($sformatf("%s: case not reached, device 2 holds no LGOOD_n", where));
  if (!after_entry) begin
    ports[0].ltssm.partner_recovery = 1;
    for (int waited = 0; ports[0].ltssm.state != LNH_LS_RECOVERY && waited < 1000; waited++) cycles(1);
    cycles(100);
    ports[2].link.release_acks();
    released_at = lnh_tb_now;
    for (int waited = 0; !(ports[0].ltssm.state == LNH_LS_U0 && ports[0].link.up) && waited < 20_000; waited++) cycles(1);
  end else begin
    lr_host_recovery(0, where);
    cycles(300);
    ports[2].link.release_acks();
    released_at = lnh_tb_now;
  end
  cycles(2000);
  if (ports[0].ltssm.state != LNH_LS_U0 || ports[2].ltssm.state != LNH_LS_U0) begin
    fail($sformatf("%s: a link left U0 during the round", where));
  end
  lr_hub_lcrds(released_at, counted);
  if (after_entry && counted[0] != lnh_ref_hub_credits(0, int'(gen2), 0) - 1) begin
    fail($sformatf("%s: the advertisement held %0d LCRD1_x with one buffer taken, expected %0d", where, counted[0],
                   lnh_ref_hub_credits(0, int'(gen2), 0) - 1));
  end
  lr_hub_lcrds(lnh_tb_now + 1, counted);
  for (int c = 0; c < (gen2 ? 2 : 1); c++) begin
    if (counted[c] != lnh_ref_hub_credits(0, int'(gen2), c)) begin
      fail($sformatf("%s: the hub sent %0d LCRD%0d_x in this stay in U0, it has %0d buffers", where, counted[c], c + 1,
                     lnh_ref_hub_credits(0, int'(gen2), c)));
    end
    if (ports[0].link.remote[c] != lnh_ref_hub_credits(0, int'(gen2), c)) begin
      fail($sformatf("%s: the host holds %0d credits of class %0d, the hub has %0d buffers", where,
                     ports[0].link.remote[c], c + 1, lnh_ref_hub_credits(0, int'(gen2), c)));
    end
  end
endtask

// The host takes the first of two headers as damaged and ignores the second, and starts Recovery before its
// LBAD leaves. Its advertisement then names a sequence number outside the hub's two unacknowledged headers, which
// acknowledges nothing, so both must be resent.
task automatic lr_entry_outside(string where);
  int unsigned since;
  int unsigned entry_at;
  int first_seq;
  int outside;
  int lbads;
  int seqs[$];
  wait_idle(100_000, where);
  since = lnh_tb_now;
  first_seq = int'(ports[0].link.rx_expect);
  lbads = ports[0].link.lbad_sent;
  ports[0].link.paused = 1;
  ports[0].link.rx_corrupt_headers = 1;
  device_up(1, 0, 0);
  device_up(2, 0, 0);
  x2_wait_headers(0, since, 2, 5000);
  cycles(50);
  if (ports[0].link.lbad_sent != lbads + 1 || x2_headers(0, 0, since) != 2) begin
    fail($sformatf("%s: case not reached, %0d headers left and the host refused %0d", where, x2_headers(0, 0, since),
                   ports[0].link.lbad_sent - lbads));
  end
  lr_host_recovery(1, where);
  entry_at = lnh_tb_now;
  outside = (first_seq + ports[0].link.modulus() / 2) % ports[0].link.modulus();
  if (ports[0].link.ackq.size() != 1 || ports[0].link.ackq[0] != (LcLgood | 11'((first_seq + ports[0].link.modulus() - 1) %
                                                                          ports[0].link.modulus()))) begin
    fail($sformatf("%s: the host's advertisement is not the only command waiting", where));
  end
  ports[0].link.ackq[0] = LcLgood | 11'(outside);
  ports[0].link.paused = 0;
  wait_idle(100_000, where);
  if (lr_count_commands(1, since, LcLbad) != 0) fail($sformatf("%s: case not reached, the host's LBAD left", where));
  x2_header_seqs(0, 1, entry_at, seqs);
  if (seqs.size() != 2 || seqs[0] != first_seq || seqs[1] != (first_seq + 1) % ports[0].link.modulus()) begin
    fail($sformatf("%s: after LGOOD_%0d the hub resent sequence numbers %p, expected %0d and %0d", where, outside, seqs,
                   first_seq, (first_seq + 1) % ports[0].link.modulus()));
  end
endtask

task automatic test_lr_entry();
  string where;
  bit gen2;
  lr_start();
  gen2 = up_mode[0] == "2";
  where = $sformatf("entry to U0 at %s", up_mode);
  x2_clear_counters();
  lr_entry_credits_first(gen2, {where, ", LCRD_x ahead of the advertisement"});
  lr_entry_freed(gen2, 0, {where, ", a buffer freed in Recovery"});
  lr_entry_freed(gen2, 1, {where, ", a buffer freed after the advertisement"});
  lr_entry_outside({where, ", advertisement outside the window"});
  expect_count(0, CntRecovery, 0, "RECOVERY", where);
  expect_count(0, CntLcmdDrop, 0, "LCMD_DROP", where);
  expect_count(0, CntNoCredit, 0, "NO_CREDIT", where);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("%s: port %0d partner saw LGOOD out of order", where, p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("%s: port %0d partner saw a bad LCRD", where, p));
  end
  sb.check_drained(where);
endtask

// 5: the order of link commands at a packet boundary

// While a DPP of 1,024 bytes leaves toward the host, slowed by the PCS, the host sends a TP to device 2 and then
// an LBAD. The TP's LGOOD_n, the LRTY and the LCRD1_x of its freed buffer are all owed when the DPP ends, and
// must leave in that order ahead of the next packet.
task automatic test_lr_order();
  string where;
  int unsigned since;
  int start;
  int finish;
  int tp;
  int lbad;
  int received;
  int unsigned device_at;
  bit [10:0] expected[3];
  bit [10:0] seen[$];
  lr_start();
  where = $sformatf("commands at a packet boundary at %s", up_mode);
  for (int round = 0; round < 2; round++) begin
    wait_idle(100_000, where);
    ports[0].pcs.backpressure_pct = 80;
    since = lnh_tb_now;
    device_up(1, 1, 1024);
    start = -1;
    for (int waited = 0; start < 0 && waited < 20_000; waited++) begin
      cycles(1);
      start = x2_find(0, X2DppStart, since);
    end
    received = ports[2].link.headers_received;
    ports[0].link.queue(ports[0].agent.make_to(2, TypeTp, SubData, 0, '0));
    for (int waited = 0; ports[2].link.headers_received == received && waited < 2000; waited++) cycles(1);
    device_at = lnh_tb_now;
    cycles(150);
    ports[0].link.inject.push_back(lnh_tb_lc_word(LcLbad));
    ports[0].link.inject.push_back(lnh_tb_lc_word(LcLbad));
    finish = -1;
    for (int waited = 0; finish < 0 && waited < 40_000; waited++) begin
      cycles(1);
      finish = x2_find(0, X2DppEnd, since);
    end
    ports[0].pcs.backpressure_pct = 0;
    wait_idle(100_000, where);

    tp = x2_find(1, X2Header, since);
    lbad = x2_find(1, X2Command, since, LcLbad);
    if (start < 0 || finish < 0 || tp < 0 || lbad < 0 || ports[2].link.headers_received == received ||
        x2_events[lbad].last_at + 60 > x2_events[finish].first_at || device_at + 250 > x2_events[finish].first_at) begin
      fail($sformatf("%s: case not reached, the TP, its delivery or the LBAD was not inside the DPP", where));
      continue;
    end
    seen.delete();
    for (int i = finish + 1; i < x2_events.size(); i++) begin
      if (x2_events[i].to_hub || x2_events[i].kind == X2Request) continue;
      if (x2_events[i].kind != X2Command) break;
      seen.push_back(x2_events[i].info);
    end
    expected = '{LcLgood | 11'(x2_events[tp].lcw[3:0]), LcLrty, LcLcrd};
    if (seen.size() < 3 || seen[0] != expected[0] || seen[1] != expected[1] || !x2_is_lcrd(seen[2]) ||
        seen[2][3] != 1'b0) begin
      fail($sformatf("%s: after the DPP the hub sent %p, expected LGOOD_%0d, LRTY and LCRD1_x first", where, seen,
                     x2_events[tp].lcw[3:0]));
    end
  end
  expect_count(0, CntRecovery, 0, "RECOVERY", where);
  sb.check_drained(where);
endtask

// 6: framing

// start sets of the headers from the hub on port 0, with the first cycle of each and the speed of the link
lnh_kind_e lr_set_kinds[4];
int lr_set_fill;
lnh_kind_e lr_starts[$];
int unsigned lr_start_at[$];
bit lr_start_gen2[$];
int unsigned lr_set_times[4];

always @(negedge clk) begin
  if (running) begin
    #3ps;
    if (ports[0].ltssm.state != LNH_LS_U0) lr_set_fill = 0;
    if (x2_watching && tx_sym[0].valid && tx_ready[0]) begin
      for (int lane = 0; lane < int'(tx_sym[0].count) && lane < LNH_UP_LANES; lane++) begin
        if (tx_sym[0].word.kind[lane] == LNH_K_SKP) continue;
        for (int i = 0; i < 3; i++) begin
          lr_set_kinds[i] = lr_set_kinds[i+1];
          lr_set_times[i] = lr_set_times[i+1];
        end
        lr_set_kinds[3] = tx_sym[0].word.kind[lane];
        lr_set_times[3] = lnh_tb_now;
        if (lr_set_fill < 4) lr_set_fill++;
        if (lr_set_fill == 4 && lr_set_kinds[3] == LNH_K_EPF && lr_set_kinds[0] inside {LNH_K_SHP, LNH_K_DPHP} &&
            lr_set_kinds[1] == lr_set_kinds[0] && lr_set_kinds[2] == lr_set_kinds[0]) begin
          lr_starts.push_back(lr_set_kinds[0]);
          lr_start_at.push_back(lr_set_times[0]);
          lr_start_gen2.push_back(link[0].speed == LNH_GEN2);
          lr_set_fill = 0;
        end
      end
    end
  end
end

// A DPH that is not deferred starts with DPHSTART on a Gen 2 link, and every other header with HPSTART.
task automatic lr_check_start_sets(int unsigned since, string where, output int dphs);
  dphs = 0;
  foreach (x2_events[i]) begin
    int found;
    bit dph;
    lnh_kind_e expected;
    if (x2_events[i].kind != X2Header || x2_events[i].to_hub || x2_events[i].first_at < since) continue;
    found = -1;
    foreach (lr_start_at[k]) if (lr_start_at[k] == x2_events[i].first_at) found = k;
    if (found < 0) begin
      fail($sformatf("%s: no start set recorded for header %08h at %0d", where, x2_events[i].dw2, x2_events[i].first_at));
      return;
    end
    dph = x2_events[i].dw0[4:0] == TypeDph && !x2_events[i].lcw[10];
    if (dph) dphs++;
    expected = (lr_start_gen2[found] && dph) ? LNH_K_DPHP : LNH_K_SHP;
    if (lr_starts[found] != expected) begin
      fail($sformatf("%s: header %08h (type %0d, DF %0d) on a Gen %0d link starts with %s, expected %s", where,
                     x2_events[i].dw2, x2_events[i].dw0[4:0], x2_events[i].lcw[10], lr_start_gen2[found] ? 2 : 1,
                     lr_starts[found].name(), expected.name()));
    end
  end
endtask

// A packet from the host goes to the PCS at once, so that its symbols can be changed before they leave. The
// host's queues must be empty and a credit must be held.
task automatic lr_send_now(bit is_dp, int dest, int length, output lnh_tb_packet packet, output int first,
                           output int last);
  for (int waited = 0; waited < 20_000; waited++) begin
    if (ports[0].link.outq_t1.size() == 0 && ports[0].link.outq_t2.size() == 0 && !ports[0].link.replay_active &&
        !ports[0].link.awaiting_entry && ports[0].link.unacked.size() == 0 && ports[0].link.txq.size() == 0 &&
        ports[0].link.remote[ports[0].link.gen2 ? int'(is_dp) : 0] != 0) break;
    cycles(1);
  end
  first = ports[0].link.txq.size();
  packet = ports[0].agent.start(is_dp, dest, length);
  if (!ports[0].link.send_header()) fail("framing: the host could not send its packet at once");
  last = ports[0].link.txq.size() - 1;
endtask

function automatic void lr_damage(int index, lnh_kind_e kind);
  ports[0].link.txq[index].kind = kind;
  ports[0].link.txq[index].data = 8'h00;
endfunction

task automatic test_lr_framing();
  string where;
  lnh_tb_packet packet;
  int first;
  int last;
  int sdp;
  int dphs;
  int value;
  int retries;
  int unsigned since;
  bit gen2;
  lr_start();
  gen2 = up_mode[0] == "2";
  where = $sformatf("framing at %s", up_mode);
  wait_idle(100_000, where);
  x2_clear_counters();
  since = lnh_tb_now;
  retries = ports[0].agent.retries;

  // one symbol of four wrong in HPSTART or DPHSTART, SDPSTART and DPPEND still frames the packet
  for (int position = 0; position < 4; position++) begin
    lr_send_now(0, 1 + position % NumDs, 0, packet, first, last);
    lr_damage(first + position, LNH_K_DATA);
    lr_send_now(1, 1 + (position + 1) % NumDs, 100, packet, first, last);
    sdp = first + 20 + (gen2 ? 4 : 0);
    if (ports[0].link.txq[first].kind != (gen2 ? LNH_K_DPHP : LNH_K_SHP) || ports[0].link.txq[sdp].kind != LNH_K_SDP ||
        ports[0].link.txq[last].kind != LNH_K_EPF || ports[0].link.txq[last-1].kind != LNH_K_END) begin
      fail($sformatf("%s: the DP was not laid out as expected", where));
    end
    lr_damage(first + position, LNH_K_DATA);
    lr_send_now(1, 1 + (position + 2) % NumDs, 100, packet, first, last);
    sdp = first + 20 + (gen2 ? 4 : 0);
    lr_damage(sdp + position, LNH_K_DATA);
    lr_send_now(1, 1 + (position + 3) % NumDs, 100, packet, first, last);
    lr_damage(last - 3 + position, LNH_K_DATA);
  end
  wait_idle(200_000, where);
  expect_count(0, CntHdrErr, 0, "HDR_ERR", where);
  expect_count(0, CntDppBad, 0, "DPP_BAD", where);
  expect_count(0, CntRecovery, 0, "RECOVERY", where);
  if (ports[0].link.lbad_received != 0) fail($sformatf("%s: the hub sent LBAD", where));
  if (ports[0].agent.retries != retries) fail($sformatf("%s: %0d DPs were retried", where,
                                                        ports[0].agent.retries - retries));

  // END END EPF EPF is recognized one symbol early, so the DPP is bad and leaves the hub with DPPABORT
  sb.clean = 0;
  lr_send_now(1, 1, 200, packet, first, last);
  lr_damage(last - 1, LNH_K_EPF);
  ports[1].link.watch_id = packet.id();
  ports[1].link.watch_dpp_status = -1;
  wait_idle(200_000, where);
  if (ports[1].link.watch_dpp_status != DppAbort) begin
    fail($sformatf("%s: the DPP ended by END END EPF EPF reached port 1 with outcome %0d, expected DPPABORT", where,
                   ports[1].link.watch_dpp_status));
  end
  expect_count(0, CntDppBad, 1, "DPP_BAD", where);
  ports[1].link.watch_id = 0;
  sb.clean = 1;

  // a DPHSTART on a Gen 1 link is taken as HPSTART
  if (!gen2) begin
    lr_send_now(1, 2, 300, packet, first, last);
    for (int i = 0; i < 3; i++) ports[0].link.txq[first + i].kind = LNH_K_DPHP;
    ports[2].link.watch_id = packet.id();
    ports[2].link.watch_dpp_status = -1;
    ports[2].link.watch_headers = 0;
    wait_idle(200_000, where);
    if (ports[2].link.watch_headers != 1 || ports[2].link.watch_dpp_status != DppGood) begin
      fail($sformatf("%s: a DPH framed by DPHSTART at Gen 1 reached port 2 %0d times, DPP outcome %0d", where,
                     ports[2].link.watch_headers, ports[2].link.watch_dpp_status));
    end
    ports[2].link.watch_id = 0;
    expect_count(0, CntHdrErr, 0, "HDR_ERR", where);
  end

  // the hub's own start sets toward the host, a deferred DPH among them
  for (int p = 1; p <= NumDs; p++) begin
    device_up(p, 1, 64);
    device_up(p, 0, 0);
  end
  wait_idle(200_000, where);
  ports[NumDs].ltssm.hold_down = 1;
  cycles(200);
  host_to(NumDs, 1, 32);
  cycles(5000);
  if (lnh_ref_pending(0) != 0) fail($sformatf("%s: the DPH deferred from a down port did not come back", where));
  ports[0].agent.outstanding.delete();
  ports[NumDs].ltssm.hold_down = 0;
  wait_ready(NumDs, NumDs, 200_000);
  lr_check_start_sets(since, where, dphs);
  if (dphs < NumDs) fail($sformatf("%s: case not reached, %0d DPHs from the hub", where, dphs));
  counter(0, CntRecovery, value);
  if (value != 0) fail($sformatf("%s: RECOVERY of port 0 is %0d", where, value));
  sb.check_drained(where);
endtask

// 7: headers that the hub refuses

// the host's TP fails its check on the first transmission and on the resends given by fails
task automatic lr_failures(int fails, string where);
  lnh_tb_packet packet;
  packet = ports[0].agent.start(0, 1, 0);
  packet.fault = FaultHeaderCrc;
  for (int i = 1; i < fails; i++) begin
    ports[0].link.tx_corrupt_resend = 0;
    for (int waited = 0; ports[0].link.tx_corrupt_resend == 0 && waited < 20_000; waited++) cycles(1);
    if (ports[0].link.tx_corrupt_resend == 0) fail($sformatf("%s: case not reached, resend %0d never left", where, i));
  end
endtask

task automatic test_lr_receive();
  string where;
  int unsigned since;
  int earlier;
  int pool;
  int held;
  int first;
  int last;
  lnh_tb_packet packet;
  bit gen2;
  bit seen;
  lr_start();
  gen2 = up_mode[0] == "2";

  // the third failure in a row requests Recovery and draws no LBAD
  where = $sformatf("three failures in a row at %s", up_mode);
  wait_idle(100_000, where);
  x2_clear_counters();
  since = lnh_tb_now;
  earlier = ports[0].ltssm.hub_recoveries;
  lr_failures(3, where);
  wait_hub_recovery(0, earlier, 20_000, where, seen);
  wait_idle(100_000, where);
  if (lr_count_commands(0, since, LcLbad) != 2) fail($sformatf("%s: the hub sent %0d LBAD, expected 2", where,
                                                               lr_count_commands(0, since, LcLbad)));
  expect_count(0, CntHdrErr, 3, "HDR_ERR", where);
  expect_count(0, CntLbadSent, 2, "LBAD_SENT", where);
  expect_count(0, CntRecovery, 1, "RECOVERY", where);

  // a good header clears the count, so two more failures draw two LBAD and no Recovery
  where = $sformatf("failure, good header, two failures at %s", up_mode);
  wait_idle(100_000, where);
  x2_clear_counters();
  since = lnh_tb_now;
  lr_failures(1, where);
  wait_idle(100_000, where);
  lr_failures(2, where);
  wait_idle(100_000, where);
  if (lr_count_commands(0, since, LcLbad) != 3) fail($sformatf("%s: the hub sent %0d LBAD, expected 3", where,
                                                               lr_count_commands(0, since, LcLbad)));
  expect_count(0, CntHdrErr, 3, "HDR_ERR", where);
  expect_count(0, CntRecovery, 0, "RECOVERY", where);

  // Device 1 holds its LGOOD_n, so the hub's buffers stay taken. The host is made to believe it holds one more
  // credit, and the header it sends with it is dropped and counted, and Recovery follows.
  where = $sformatf("header without a credit at %s", up_mode);
  wait_idle(100_000, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;
  pool = 0;
  held = ports[0].link.remote[pool];
  ports[1].link.hold_acks = 1;
  for (int i = 0; i < held; i++) ports[0].link.queue(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
  for (int waited = 0; ports[1].link.held_acks.size() < held && waited < 5000; waited++) cycles(1);
  if (held == 0 || ports[1].link.held_acks.size() != held || ports[0].link.remote[pool] != 0) begin
    fail($sformatf("%s: case not reached, device 1 holds %0d of %0d headers", where, ports[1].link.held_acks.size(),
                   held));
  end
  ports[0].link.remote[pool] = 1;
  ports[0].link.queue(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
  wait_hub_recovery(0, earlier, 5000, where, seen);
  ports[1].link.release_acks();
  wait_ready(0, 0);
  wait_idle(100_000, where);
  expect_count(0, CntNoCredit, 1, "NO_CREDIT", where);
  expect_count(0, CntRecovery, 1, "RECOVERY", where);

  // a Gen 2 DPH that fails its CRC-16 with replica copies that differ requests Recovery and draws no LBAD
  if (gen2) begin
    where = $sformatf("failed DPH with a damaged replica at %s", up_mode);
    wait_idle(100_000, where);
    x2_clear_counters();
    since = lnh_tb_now;
    earlier = ports[0].ltssm.hub_recoveries;
    lr_send_now(1, 2, 100, packet, first, last);
    ports[0].link.txq[first + 13].data ^= 8'h04;
    ports[0].link.txq[first + 20].data ^= 8'h01;
    wait_hub_recovery(0, earlier, 5000, where, seen);
    wait_idle(100_000, where);
    if (lr_count_commands(0, since, LcLbad) != 0) fail($sformatf("%s: the hub sent %0d LBAD", where,
                                                                 lr_count_commands(0, since, LcLbad)));
    expect_count(0, CntHdrErr, 1, "HDR_ERR", where);
    expect_count(0, CntRecovery, 1, "RECOVERY", where);
  end
  sb.check_drained(where);
endtask

// link rules group
initial begin
  wait (tests_go);
  case (test)
    "top_lr_pending": begin
      test_claimed = 1'b1;
      test_lr_pending();
      tests_done = 1'b1;
    end
    "top_lr_lbad_idle": begin
      test_claimed = 1'b1;
      test_lr_lbad_idle();
      tests_done = 1'b1;
    end
    "top_lr_entry": begin
      test_claimed = 1'b1;
      test_lr_entry();
      tests_done = 1'b1;
    end
    "top_lr_order": begin
      test_claimed = 1'b1;
      test_lr_order();
      tests_done = 1'b1;
    end
    "top_lr_framing": begin
      test_claimed = 1'b1;
      test_lr_framing();
      tests_done = 1'b1;
    end
    "top_lr_receive": begin
      test_claimed = 1'b1;
      test_lr_receive();
      tests_done = 1'b1;
    end
    "top_lr_mode": begin
      test_claimed = 1'b1;
      test_lr_mode();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
