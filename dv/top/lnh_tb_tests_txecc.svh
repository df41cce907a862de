// check bits of the Tx header buffer, flipped through the RAM model of each port's replay buffer

function automatic int txecc_words(int port);
  return port == 0 ? LNH_UP_TX_HDRS : LNH_TX_HDRS;
endfunction

event txecc_go;
int txecc_port;
int txecc_bits[$];
bit txecc_done;

`ifdef LNH_GLS
// the netlist has no RAM arrays to reach
always @(txecc_go) begin
  fail("the Tx header buffer backdoor of top_txecc does not exist in the netlist");
  txecc_done = 1;
end
`else
for (genvar p = 0; p < NumPorts; p++) begin : g_txecc_backdoor
  always @(txecc_go) begin
    if (txecc_port == p) begin
      for (int a = 0; a < txecc_words(p); a++) begin
        foreach (txecc_bits[i]) dut.u_hub.g_port[p].u_port.u_tx_replay.u_hdr_buf.u_buffer.flip_bit(a, txecc_bits[i]);
      end
      txecc_done = 1;
    end
  end
end
`endif

// header start sets per port, and the RETRAIN request of the watched port up to its fall to DOWN
int txecc_starts[MaxPorts];
bit txecc_offered[MaxPorts];
bit txecc_watch;
int txecc_watch_port;
int unsigned txecc_retrain_at;
int unsigned txecc_down_at;
int txecc_starts_at_down;
int txecc_retrain_gaps;
bit txecc_polling_seen;

always @(negedge clk) begin
  #2ps;
  if (running) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (tx_sym[p].valid && tx_ready[p]) begin
        for (int lane = 0; lane < int'(tx_sym[p].count) && lane < LNH_UP_LANES; lane++) begin
          if (tx_sym[p].word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) txecc_starts[p]++;
        end
      end
      if (tx_sym[p].valid && !tx_ready[p]) begin
        for (int lane = 0; lane < int'(tx_sym[p].count) && lane < LNH_UP_LANES; lane++) begin
          if (tx_sym[p].word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) txecc_offered[p] = 1;
        end
      end
    end
  end
  if (txecc_watch) begin
    if (link_req[txecc_watch_port] == LNH_REQ_RETRAIN && txecc_retrain_at == 0) txecc_retrain_at = lnh_tb_now;
    if (txecc_retrain_at != 0 && txecc_down_at == 0) begin
      if (ports[txecc_watch_port].ltssm.state == LNH_LS_DOWN) begin
        txecc_down_at = lnh_tb_now;
        txecc_starts_at_down = txecc_starts[txecc_watch_port];
      end else if (link_req[txecc_watch_port] != LNH_REQ_RETRAIN) begin
        txecc_retrain_gaps++;
      end
    end
    if (txecc_down_at != 0 && ports[txecc_watch_port].ltssm.state == LNH_LS_POLLING) txecc_polling_seen = 1;
  end
end

task automatic txecc_flip(int port, int flips);
  txecc_port = port;
  txecc_bits.delete();
  txecc_bits.push_back(2);
  if (flips == 2) txecc_bits.push_back(4);
  txecc_done = 0;
  ->txecc_go;
  wait (txecc_done);
endtask

function automatic int txecc_retries();
  int total = 0;
  for (int p = 0; p < NumPorts; p++) total += ports[p].agent.retries;
  return total;
endfunction

// The partner of the port counts the first header it receives as damaged and, while paused, sends neither
// LBAD nor LGOOD_n, so every header the hub sends it waits unacknowledged in the Tx header buffer. Bits 2
// and 4 of a buffer word lie in its data and in one codeword. After the flip the partner's LBAD makes the
// hub read every waiting word again.
task automatic txecc_round(int port, int flips, string where);
  lnh_tb_packet held[$];
  lnh_tb_link partner;
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int downs_before[MaxPorts];
  int recoveries_before[MaxPorts];
  int lbad_before[MaxPorts];
  int retrains_before;
  int starts_before;
  int received_before;
  int retries_before;
  int aborts_before;
  int late_before;
  int waited;
  int needed;
  bit stop;

  partner = ports[port].link;
  wait_idle(200_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  check_counters_zero({where, ", before"});
  reg_write(RegIrqStatus, 32'h1);
  for (int p = 0; p < NumPorts; p++) begin
    downs_before[p] = ports[p].ltssm.downs;
    recoveries_before[p] = ports[p].ltssm.recoveries;
    lbad_before[p] = ports[p].link.lbad_sent;
  end
  retrains_before = ports[port].ltssm.retrains;
  retries_before = txecc_retries();
  aborts_before = sb.clean_aborts;
  late_before = sb.late;
  received_before = partner.headers_received;
  starts_before = txecc_starts[port];

  // headers held in the buffer, one Type 1 and two Type 2 from the host or two of each from three devices
  partner.paused = 1;
  partner.rx_corrupt_headers = 1;
  if (port == 0) begin
    for (int d = 1; d <= 3; d++) begin
      held.push_back(ports[d].agent.start(0, 0, 0));
      held.push_back(ports[d].agent.start(1, 0, 64));
    end
  end else begin
    held.push_back(ports[0].agent.start(0, port, 0));
    held.push_back(ports[0].agent.start(1, port, 64));
    held.push_back(ports[0].agent.start(1, port, 96));
  end
  needed = 3 * held.size();
  waited = 0;
  while (txecc_starts[port] - starts_before < needed && waited < 3000) begin
    cycles(1);
    waited++;
  end
  if (txecc_starts[port] - starts_before < needed) begin
    fail($sformatf("%s: %0d of %0d header start sets left port %0d before the flip", where,
                   (txecc_starts[port] - starts_before) / 3, held.size(), port));
  end
  cycles(100);
  if (partner.headers_received != received_before) fail({where, ": the partner accepted a held header"});
  if (lnh_ref_pending(port) != held.size()) begin
    fail($sformatf("%s: the reference model waits for %0d headers on port %0d, expected the %0d held", where,
                   lnh_ref_pending(port), port, held.size()));
  end

  // traffic on the other downstream ports while the port is hit, its host part behind the held host buffers
  stop = 0;
  fork
    if (port != 0) begin
      while (!stop) begin
        for (int p = 1; p <= NumDs; p++) begin
          if (p != port && ports[p].link.backlog() < 3) begin
            device_up(p, 1, 128);
            host_to(p, 0, 0);
          end
        end
        cycles(200);
      end
    end
    begin
      txecc_flip(port, flips);

      // by the rule every held header is lost with the link on an uncorrectable error, and nothing else is
      // queued for the port, or for any port when it is the upstream one
      if (flips == 2) begin
        foreach (held[i]) lnh_ref_forget(held[i].id());
        for (int p = 0; p < NumPorts; p++) begin
          if ((port == 0 || p == port) && lnh_ref_pending(p) != 0) begin
            fail($sformatf("%s: %0d headers besides the held ones wait for port %0d", where, lnh_ref_pending(p), p));
          end
        end
      end
      txecc_retrain_at = 0;
      txecc_down_at = 0;
      txecc_retrain_gaps = 0;
      txecc_polling_seen = 0;
      txecc_watch_port = port;
      txecc_watch = 1;
      starts_before = txecc_starts[port];
      partner.paused = 0;

      if (flips == 1) begin
        waited = 0;
        while (partner.headers_received - received_before < held.size() && waited < 20_000) begin
          cycles(1);
          waited++;
        end
        if (partner.headers_received - received_before != held.size()) begin
          fail($sformatf("%s: the partner accepted %0d of the %0d held headers", where,
                         partner.headers_received - received_before, held.size()));
        end
      end else begin
        waited = 0;
        while (txecc_down_at == 0 && waited < 20_000) begin
          cycles(1);
          waited++;
        end
        if (txecc_retrain_at == 0) fail($sformatf("%s: port %0d never requested RETRAIN", where, port));
        else if (txecc_down_at == 0) fail($sformatf("%s: port %0d did not go down", where, port));
        else begin
          $display("%s: RETRAIN %0d cycles after the partner's LBAD was released, DOWN %0d cycles later", where,
                   txecc_retrain_at - (lnh_tb_now - waited), txecc_down_at - txecc_retrain_at);
          if (txecc_starts_at_down != starts_before) begin
            fail($sformatf("%s: %0d header start sets left port %0d after the flip", where,
                           (txecc_starts_at_down - starts_before) / 3, port));
          end
        end
        if (txecc_retrain_gaps != 0) fail($sformatf("%s: RETRAIN dropped before the link went down", where));
        if (partner.headers_received != received_before) fail({where, ": a held header reached the partner"});
        wait_ready(port, port, 100_000);
        if (!txecc_polling_seen) fail({where, ": the link did not return through Polling"});
        if (ports[port].ltssm.retrains != retrains_before + 1 || ports[port].ltssm.downs != downs_before[port] + 1) begin
          fail($sformatf("%s: %0d retrains and %0d falls to DOWN, expected one each", where,
                         ports[port].ltssm.retrains - retrains_before, ports[port].ltssm.downs - downs_before[port]));
        end
        foreach (held[i]) begin
          int key;
          key = int'(held[i].dw2[15:0]);
          ports[port == 0 ? int'(held[i].dw2[31:28]) : 0].agent.outstanding.delete(key);
        end
      end
      txecc_watch = 0;
      cycles(2000);
      stop = 1;
    end
  join

  wait_idle(500_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  $display("%s: %0d headers held on port %0d, ECC_CORR %p, ECC_UNCORR %p", where, held.size(), port, corr, uncorr);
  for (int p = 0; p < NumPorts; p++) begin
    int corr_due;
    int uncorr_due;
    corr_due = (p == port && flips == 1) ? held.size() : 0;
    uncorr_due = (p == port && flips == 2) ? 1 : 0;
    if (corr[p] != corr_due) fail($sformatf("%s: ECC_CORR of port %0d is %0d, expected %0d", where, p, corr[p], corr_due));
    if (uncorr[p] != uncorr_due) begin
      fail($sformatf("%s: ECC_UNCORR of port %0d is %0d, expected %0d", where, p, uncorr[p], uncorr_due));
    end
    if (p != port && ports[p].ltssm.downs != downs_before[p]) fail($sformatf("%s: port %0d went down", where, p));
    if (ports[p].ltssm.recoveries != recoveries_before[p]) fail($sformatf("%s: port %0d entered Recovery", where, p));
    if (ports[p].link.lbad_sent - lbad_before[p] != (p == port ? 1 : 0)) begin
      fail($sformatf("%s: the partner of port %0d sent %0d LBADs", where, p, ports[p].link.lbad_sent - lbad_before[p]));
    end
  end
  if (flips == 1 && ports[port].ltssm.downs != downs_before[port]) fail({where, ": the port went down"});
  ecc_irq(flips == 2, where);
  check_counters_zero(where);
  if (txecc_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", where,
                                                         txecc_retries() - retries_before));
  if (sb.clean_aborts != aborts_before) fail($sformatf("%s: %0d DPPs arrived bad", where, sb.clean_aborts - aborts_before));
  if (sb.late != late_before) fail($sformatf("%s: %0d discarded headers arrived later", where, sb.late - late_before));
  check_idle_credits(where);
  sb.check_drained(where);
endtask

// First transmissions. The PCS of the port holds tx_ready_i low while headers for it are queued, so the framer
// keeps the first, the output register of the replay unit the second, and the rest wait unread in the buffer
// when every word is flipped. No LBAD and no replay follow, so every event comes from a first read.
task automatic txecc_first_round(int port, int flips, string where);
  lnh_tb_packet held[$];
  lnh_tb_link partner;
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int replays[MaxPorts];
  int downs_before[MaxPorts];
  int recoveries_before[MaxPorts];
  int lbad_before[MaxPorts];
  int retrains_before;
  int received_before;
  int starts_before;
  int retries_before;
  int aborts_before;
  int late_before;
  int sources;
  int waited;
  int unread_least;
  int unread_most;
  int left;

  partner = ports[port].link;
  wait_idle(200_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  read_counters(CntReplay, replays);
  check_counters_zero({where, ", before"});
  reg_write(RegIrqStatus, 32'h1);
  for (int p = 0; p < NumPorts; p++) begin
    downs_before[p] = ports[p].ltssm.downs;
    recoveries_before[p] = ports[p].ltssm.recoveries;
    lbad_before[p] = ports[p].link.lbad_sent;
  end
  retrains_before = ports[port].ltssm.retrains;
  retries_before = txecc_retries();
  aborts_before = sb.clean_aborts;
  late_before = sb.late;
  received_before = partner.headers_received;

  // egress stalled, then as many headers as the partner's credits and the ingress buffers allow
  ports[port].pcs.backpressure_pct = 100;
  cycles(4);
  txecc_offered[port] = 0;
  starts_before = txecc_starts[port];
  if (port == 0) begin
    sources = partner.gen2 ? 4 : 2;
    for (int d = 1; d <= sources; d++) begin
      held.push_back(ports[d].agent.start(0, 0, 0));
      held.push_back(ports[d].agent.start(1, 0, 64));
    end
  end else begin
    sources = 0;
    held.push_back(ports[0].agent.start(0, port, 0));
    held.push_back(ports[0].agent.start(1, port, 64));
    held.push_back(ports[0].agent.start(1, port, 96));
  end

  // every header acknowledged at its ingress, so written into the buffer well before the flip
  waited = 0;
  while (waited < 20_000) begin
    int waiting = 0;
    for (int p = 0; p < NumPorts; p++) if (p != port) waiting += ports[p].link.backlog();
    if (waiting == 0) break;
    cycles(1);
    waited++;
  end
  if (waited >= 20_000) fail({where, ": the held headers were not all acknowledged at their ingress"});
  cycles(500);
  if (txecc_starts[port] != starts_before) fail({where, ": a header start set was taken with tx_ready_i low"});
  if (partner.headers_received != received_before) fail({where, ": the partner received a header with tx_ready_i low"});
  if (lnh_ref_pending(port) != held.size()) begin
    fail($sformatf("%s: the reference model waits for %0d headers on port %0d, expected the %0d held", where,
                   lnh_ref_pending(port), port, held.size()));
  end

  // The framer's holding register and the output register of the replay unit read at most two headers
  // ahead. A start set offered on tx_sym_o shows that the first of them was read before the flip.
  unread_least = held.size() - 2;
  unread_most = txecc_offered[port] ? held.size() - 1 : held.size();
  txecc_flip(port, flips);

  txecc_retrain_at = 0;
  txecc_down_at = 0;
  txecc_retrain_gaps = 0;
  txecc_polling_seen = 0;
  txecc_watch_port = port;
  txecc_watch = 1;
  if (flips == 2) sb.clean = 0;
  ports[port].pcs.backpressure_pct = 0;

  if (flips == 1) begin
    waited = 0;
    while (partner.headers_received - received_before < held.size() && waited < 20_000) begin
      cycles(1);
      waited++;
    end
    if (partner.headers_received - received_before != held.size()) begin
      fail($sformatf("%s: the partner received %0d of the %0d held headers", where,
                     partner.headers_received - received_before, held.size()));
    end
  end else begin
    waited = 0;
    while (txecc_down_at == 0 && waited < 20_000) begin
      cycles(1);
      waited++;
    end
    if (txecc_retrain_at == 0) begin
      fail($sformatf("%s: port %0d never requested RETRAIN, so the flip was not found on a first read", where, port));
    end else if (txecc_down_at == 0) begin
      fail($sformatf("%s: port %0d did not go down", where, port));
    end else begin
      left = (txecc_starts_at_down - starts_before + 2) / 3;
      $display("%s: %0d of %0d held headers began before DOWN, RETRAIN %0d cycles after the release", where, left,
               held.size(), txecc_retrain_at - (lnh_tb_now - waited));
      if (left > held.size() - unread_least) begin
        fail($sformatf("%s: %0d header start sets left port %0d, at most the %0d read before the flip may", where,
                       left, port, held.size() - unread_least));
      end
    end
    if (txecc_retrain_gaps != 0) fail($sformatf("%s: RETRAIN dropped before the link went down", where));
    if (partner.headers_received - received_before > held.size() - unread_least) begin
      fail($sformatf("%s: the partner received %0d held headers, at most %0d were read before the flip", where,
                     partner.headers_received - received_before, held.size() - unread_least));
    end
    wait_ready(port, port, 100_000);
    if (!txecc_polling_seen) fail({where, ": the link did not return through Polling"});
    if (ports[port].ltssm.retrains != retrains_before + 1 || ports[port].ltssm.downs != downs_before[port] + 1) begin
      fail($sformatf("%s: %0d retrains and %0d falls to DOWN, expected one each", where,
                     ports[port].ltssm.retrains - retrains_before, ports[port].ltssm.downs - downs_before[port]));
    end

    // the discarded headers end their transfers, and the replies to those that arrived may be lost too
    foreach (held[i]) begin
      int key;
      key = int'(held[i].dw2[15:0]);
      ports[port == 0 ? int'(held[i].dw2[31:28]) : 0].agent.outstanding.delete(key);
    end
  end
  txecc_watch = 0;

  wait_idle(500_000, where);
  sb.clean = 1;
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  read_counters(CntReplay, replays);
  $display("%s: %0d headers held on port %0d, %0d to %0d of them unread, ECC_CORR %p, ECC_UNCORR %p", where,
           held.size(), port, unread_least, unread_most, corr, uncorr);
  if (flips == 1 && corr[port] < unread_least) begin
    fail($sformatf("%s: ECC_CORR of port %0d is %0d, so a flip of the %0d unread words was lost", where, port,
                   corr[port], unread_least));
  end
  if (flips == 1 && corr[port] > unread_most) begin
    fail($sformatf("%s: ECC_CORR of port %0d is %0d, more than the %0d words read after the flip", where, port,
                   corr[port], unread_most));
  end
  for (int p = 0; p < NumPorts; p++) begin
    if ((p != port || flips == 2) && corr[p] != 0) begin
      fail($sformatf("%s: ECC_CORR of port %0d is %0d, expected 0", where, p, corr[p]));
    end
    if (uncorr[p] != ((p == port && flips == 2) ? 1 : 0)) begin
      fail($sformatf("%s: ECC_UNCORR of port %0d is %0d, expected %0d", where, p, uncorr[p],
                     (p == port && flips == 2) ? 1 : 0));
    end
    if (replays[p] != 0) fail($sformatf("%s: REPLAY of port %0d is %0d, so a read was a resend", where, p, replays[p]));
    if (p != port && ports[p].ltssm.downs != downs_before[p]) fail($sformatf("%s: port %0d went down", where, p));
    if (ports[p].ltssm.recoveries != recoveries_before[p]) fail($sformatf("%s: port %0d entered Recovery", where, p));
    if (ports[p].link.lbad_sent != lbad_before[p]) begin
      fail($sformatf("%s: the partner of port %0d sent %0d LBADs", where, p, ports[p].link.lbad_sent - lbad_before[p]));
    end
  end
  if (flips == 1 && ports[port].ltssm.downs != downs_before[port]) fail({where, ": the port went down"});
  ecc_irq(flips == 2, where);
  check_counters_zero(where);
  if (txecc_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", where,
                                                         txecc_retries() - retries_before));
  if (flips == 1 && sb.clean_aborts != aborts_before) begin
    fail($sformatf("%s: %0d DPPs arrived bad", where, sb.clean_aborts - aborts_before));
  end
  if (sb.late != late_before) fail($sformatf("%s: %0d discarded headers arrived later", where, sb.late - late_before));
  check_idle_credits(where);
  sb.check_drained(where);
endtask

// the port goes down and trains again at the other speed
task automatic txecc_speed(int port, bit gen2);
  ports[port].ltssm.hold_down = 1;
  wait_state(port, LNH_LS_DOWN, 1000, "speed change");
  cycles(100);
  ports[port].set_speed(gen2);
  ports[port].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 200_000);
  cycles(500);
endtask

task automatic test_txecc();
  start_hub(8'hff);
  reg_write(RegIrqStatus, 32'hff);
  reg_write(RegIrqEnable, 32'h1);
  txecc_round(2, 1, "single-bit error on port 2");
  txecc_round(2, 2, "double-bit error on port 2");
  txecc_round(0, 1, "single-bit error on the upstream port");
  txecc_round(0, 2, "double-bit error on the upstream port");

  // first transmissions at Gen 2, then at Gen 1
  txecc_first_round(2, 1, "single-bit error before the first transmission on port 2 at Gen 2");
  txecc_first_round(2, 2, "double-bit error before the first transmission on port 2 at Gen 2");
  txecc_first_round(0, 1, "single-bit error before the first transmission on the upstream port at Gen 2");
  txecc_first_round(0, 2, "double-bit error before the first transmission on the upstream port at Gen 2");
  wait_idle(200_000, "before the speed change");
  txecc_speed(2, 0);
  txecc_speed(0, 0);
  txecc_first_round(2, 1, "single-bit error before the first transmission on port 2 at Gen 1");
  txecc_first_round(2, 2, "double-bit error before the first transmission on port 2 at Gen 1");
  txecc_first_round(0, 1, "single-bit error before the first transmission on the upstream port at Gen 1");
  txecc_first_round(0, 2, "double-bit error before the first transmission on the upstream port at Gen 1");

  // every path once more
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    host_to(p, 1, 256);
    device_up(p, 1, 256);
  end
  wait_idle(500_000, "after the Tx buffer errors");
  check_idle_credits("after the Tx buffer errors");
  reg_write(RegIrqEnable, 32'h0);
  sb.check_drained("txecc");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("txecc: port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("txecc: port %0d partner saw a bad LCRD", p));
  end
endtask

initial begin
  wait (tests_go);
  if (test == "top_txecc") begin
    test_claimed = 1'b1;
    test_txecc();
    tests_done = 1'b1;
  end
end
