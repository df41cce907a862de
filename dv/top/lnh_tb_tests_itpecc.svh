// errors in the stored Correction of an ITP copy and in the header store entry of an ITP

localparam int ItpEccEntries = 8;
localparam int ItpEccCorrBits = 19;
localparam int ItpEccCorrRead = 0;
localparam int ItpEccCorrFlip = 1;
localparam int ItpEccStoreRead = 2;
localparam int ItpEccStoreFlip = 3;

event itpecc_go;
int itpecc_op;
int itpecc_port;
int itpecc_entry;
int itpecc_bits[$];
bit itpecc_done;
logic [ItpEccCorrBits-1:0] itpecc_corr[ItpEccEntries];
logic [511:0] itpecc_store[];

`ifdef LNH_GLS
// the netlist has neither the Correction flops by name nor the RAM arrays
always @(itpecc_go) begin
  fail("the Correction and header store backdoors of top_itpecc do not exist in the netlist");
  itpecc_done = 1;
end
`else
for (genvar p = 0; p < NumPorts; p++) begin : g_itpecc_corr
  always @(itpecc_go) begin
    if (itpecc_port == p && itpecc_op == ItpEccCorrRead) begin
      for (int e = 0; e < ItpEccEntries; e++) begin
        itpecc_corr[e] = ItpEccCorrBits'(dut.u_hub.g_port[p].u_port.u_tx_replay.u_hdr_buf.corr_q[e]);
      end
      itpecc_done = 1;
    end else if (itpecc_port == p && itpecc_op == ItpEccCorrFlip) begin
      foreach (itpecc_bits[i]) begin
        dut.u_hub.g_port[p].u_port.u_tx_replay.u_hdr_buf.corr_q[itpecc_entry][itpecc_bits[i]] =
            !dut.u_hub.g_port[p].u_port.u_tx_replay.u_hdr_buf.corr_q[itpecc_entry][itpecc_bits[i]];
      end
      itpecc_done = 1;
    end
  end
end

always @(itpecc_go) begin
  if (itpecc_op == ItpEccStoreRead) begin
    itpecc_store = new[$size(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem)];
    foreach (itpecc_store[a]) itpecc_store[a] = 512'(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem[a]);
    itpecc_done = 1;
  end else if (itpecc_op == ItpEccStoreFlip) begin
    foreach (itpecc_bits[i]) dut.u_hub.u_buf.u_hstore.u_ram.flip_bit(itpecc_entry, itpecc_bits[i]);
    itpecc_done = 1;
  end
end
`endif

// bit 2 for a single-bit error, bits 2 and 4 for a double-bit error, as in top_ecc and top_txecc
task automatic itpecc_backdoor(int op, int port, int entry, int flips);
  itpecc_op = op;
  itpecc_port = port;
  itpecc_entry = entry;
  itpecc_bits.delete();
  if (flips >= 1) itpecc_bits.push_back(2);
  if (flips >= 2) itpecc_bits.push_back(4);
  itpecc_done = 0;
  ->itpecc_go;
  wait (itpecc_done);
endtask

function automatic logic [511:0] itpecc_mask(int flips);
  logic [511:0] mask;
  mask = '0;
  mask[2] = 1'b1;
  if (flips == 2) mask[4] = 1'b1;
  return mask;
endfunction

// DW0 to DW2 of the ITP in a row in the data of the first two codewords (doc/units/buf.rst, Header store)
function automatic bit itpecc_holds(logic [511:0] word, lnh_tb_packet packet);
  logic [127:0] entry;
  entry = {word[72+:64], word[0+:64]};
  for (int offset = 0; offset <= 32; offset++) begin
    if (entry[offset+:96] == {packet.dw2, packet.dw1, packet.dw0}) return 1;
  end
  return 0;
endfunction

function automatic int itpecc_others_pending(int port);
  int total = 0;
  for (int p = 1; p <= NumDs; p++) if (p != port) total += sb.itp.pending(p);
  return total;
endfunction

// a copy lost with its link is no longer expected on that port
function automatic void itpecc_forget(int port, int unsigned id);
  foreach (sb.itp.expected[port][i]) begin
    if (sb.itp.expected[port][i] == id) begin
      sb.itp.expected[port].delete(i);
      break;
    end
  end
  lnh_ref_forget(id);
endfunction

task automatic itpecc_counters(int port, int corr_due, int uncorr_due, string where);
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  bit [31:0] word;
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);
  $display("%s: ECC_CORR %p, ECC_UNCORR %p, HS_DROP %0d", where, corr, uncorr, word[15:0]);
  for (int p = 0; p < NumPorts; p++) begin
    if (corr[p] != (p == port ? corr_due : 0)) begin
      fail($sformatf("%s: ECC_CORR of port %0d is %0d, expected %0d", where, p, corr[p], p == port ? corr_due : 0));
    end
    if (uncorr[p] != (p == port ? uncorr_due : 0)) begin
      fail($sformatf("%s: ECC_UNCORR of port %0d is %0d, expected %0d", where, p, uncorr[p],
                     p == port ? uncorr_due : 0));
    end
  end
  if (word[15:0] != 0) fail($sformatf("%s: HS_DROP reads %0d, expected 0", where, word[15:0]));
endtask

// The partner of the port counts the copy of one ITP as damaged and, while paused, answers nothing, so the
// copy waits in the Tx header buffer with its Correction written back. Its entry is the one Correction that
// changed. After the flip the partner's LBAD makes the hub read the entry again for the resend.
task automatic itpecc_corr_round(int port, int flips, string where);
  lnh_tb_link partner;
  lnh_tb_packet itp;
  logic [ItpEccCorrBits-1:0] snapshot[ItpEccEntries];
  logic [ItpEccCorrBits-1:0] written;
  logic [ItpEccCorrBits-1:0] mask;
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int downs_before[MaxPorts];
  int recoveries_before[MaxPorts];
  int lbad_before[MaxPorts];
  int retrains_before;
  int starts_before;
  int received_before;
  int resent_before;
  int entry;
  int changed;
  int waited;
  bit [31:0] word;

  partner = ports[port].link;
  wait_idle(200_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);
  check_counters_zero({where, ", before"});
  reg_write(RegIrqStatus, 32'h1);
  for (int p = 0; p < NumPorts; p++) begin
    downs_before[p] = ports[p].ltssm.downs;
    recoveries_before[p] = ports[p].ltssm.recoveries;
    lbad_before[p] = ports[p].link.lbad_sent;
  end
  retrains_before = ports[port].ltssm.retrains;
  received_before = partner.headers_received;
  resent_before = sb.itp.resent_copies;
  itpecc_backdoor(ItpEccCorrRead, port, 0, 0);
  snapshot = itpecc_corr;

  // one copy held, every other downstream port takes its own
  partner.paused = 1;
  partner.rx_corrupt_headers = 1;
  starts_before = txecc_starts[port];
  itp = itp_send(1 + itp_rng.below('h1000));
  waited = 0;
  while ((partner.rx_corrupt_headers != 0 || itpecc_others_pending(port) != 0) && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  cycles(20);
  if (partner.rx_corrupt_headers != 0) fail($sformatf("%s: no copy reached the partner of port %0d", where, port));
  if (txecc_starts[port] - starts_before != 3) begin
    fail($sformatf("%s: %0d header start symbols left port %0d, expected the 3 of one copy", where,
                   txecc_starts[port] - starts_before, port));
  end
  if (!sb.itp.first_start.exists(sb.itp.key(port, itp.id()))) begin
    fail($sformatf("%s: the partner of port %0d saw no good first transmission of the copy", where, port));
  end
  if (itpecc_others_pending(port) != 0) fail({where, ": the other downstream ports are missing their copies"});

  // the entry of the copy
  itpecc_backdoor(ItpEccCorrRead, port, 0, 0);
  entry = -1;
  changed = 0;
  for (int e = 0; e < ItpEccEntries; e++) begin
    if (itpecc_corr[e] !== snapshot[e]) begin
      changed++;
      entry = e;
    end
  end
  if (changed != 1) begin
    fail($sformatf("%s: %0d stored Corrections of port %0d changed with the copy's first start, expected 1", where,
                   changed, port));
    partner.paused = 0;
    partner.rx_corrupt_headers = 0;
    return;
  end

  // the flip, read back two cycles later to catch a rewrite
  written = itpecc_corr[entry];
  mask = ItpEccCorrBits'(itpecc_mask(flips));
  itpecc_backdoor(ItpEccCorrFlip, port, entry, flips);
  cycles(2);
  itpecc_backdoor(ItpEccCorrRead, port, 0, 0);
  if (itpecc_corr[entry] !== (written ^ mask)) begin
    fail($sformatf("%s: entry %0d of port %0d holds %05h after the flip of %05h, expected %05h", where, entry, port,
                   itpecc_corr[entry], written, written ^ mask));
  end
  $display("%s: Correction entry %0d of port %0d, %05h flipped to %05h", where, entry, port, written,
           itpecc_corr[entry]);

  // an uncorrectable read takes the link down, so the copy is lost and nothing else may wait for the port
  if (flips == 2) begin
    itpecc_forget(port, itp.id());
    if (lnh_ref_pending(port) != 0) begin
      fail($sformatf("%s: %0d headers besides the copy wait for port %0d", where, lnh_ref_pending(port), port));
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
    while (sb.itp.pending(port) != 0 && waited < 20_000) begin
      cycles(1);
      waited++;
    end
    if (sb.itp.pending(port) != 0) fail($sformatf("%s: port %0d never accepted the resent copy", where, port));
    if (sb.itp.resent_copies - resent_before != 1) begin
      fail($sformatf("%s: %0d resent copies accepted, expected 1", where, sb.itp.resent_copies - resent_before));
    end
    if (partner.headers_received - received_before != 1) begin
      fail($sformatf("%s: the partner accepted %0d headers, expected the copy", where,
                     partner.headers_received - received_before));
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
      $display("%s: RETRAIN %0d cycles after the partner was let go, DOWN %0d cycles later", where,
               txecc_retrain_at - (lnh_tb_now - waited), txecc_down_at - txecc_retrain_at);
      if (txecc_starts_at_down != starts_before) begin
        fail($sformatf("%s: %0d header start symbols left port %0d after the flip", where,
                       txecc_starts_at_down - starts_before, port));
      end
    end
    if (txecc_retrain_gaps != 0) fail({where, ": RETRAIN dropped before the link went down"});
    if (partner.headers_received != received_before) fail({where, ": the copy reached the partner"});
    wait_ready(port, port, 100_000);
    if (!txecc_polling_seen) fail({where, ": the link did not return through Polling"});
    if (ports[port].ltssm.retrains != retrains_before + 1 || ports[port].ltssm.downs != downs_before[port] + 1) begin
      fail($sformatf("%s: %0d retrains and %0d falls to DOWN, expected one each", where,
                     ports[port].ltssm.retrains - retrains_before, ports[port].ltssm.downs - downs_before[port]));
    end
  end
  txecc_watch = 0;

  wait_idle(200_000, where);
  itp_settle(where);
  itpecc_counters(port, flips == 1 ? 1 : 0, flips == 2 ? 1 : 0, where);
  for (int p = 0; p < NumPorts; p++) begin
    if (p != port && ports[p].ltssm.downs != downs_before[p]) fail($sformatf("%s: port %0d went down", where, p));
    if (ports[p].ltssm.recoveries != recoveries_before[p]) fail($sformatf("%s: port %0d entered Recovery", where, p));
    if (ports[p].link.lbad_sent - lbad_before[p] != (p == port ? 1 : 0)) begin
      fail($sformatf("%s: the partner of port %0d sent %0d LBADs", where, p, ports[p].link.lbad_sent - lbad_before[p]));
    end
  end
  if (flips == 1 && ports[port].ltssm.downs != downs_before[port]) fail({where, ": the port went down"});
  ecc_irq(flips == 2, where);
  check_counters_zero(where);
  itp_check_misses(where);
  check_idle_credits(where);
endtask

// tx_ready_i is held low on every downstream port from before the ITP arrives until every header store
// entry has taken a double-bit error, so no copy can start before the flips. The hub may write no entry for
// an ITP at all, so every entry is hit, the ITP's included if there is one. A TP afterwards shows that the
// backdoor sees the entries the hub writes.
task automatic itpecc_store_round(string where);
  lnh_tb_packet itp;
  lnh_tb_packet tp;
  logic [511:0] snapshot[];
  logic [511:0] written[];
  logic [511:0] mask;
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int starts_before[MaxPorts];
  int earlier;
  int address;
  int changed;
  int lost;
  int waited;
  bit [31:0] word;

  wait_idle(200_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);
  reg_write(RegIrqStatus, 32'h1);
  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  snapshot = itpecc_store;
  for (int p = 1; p <= NumDs; p++) ports[p].pcs.backpressure_pct = 100;
  cycles(10);
  for (int p = 1; p <= NumDs; p++) starts_before[p] = txecc_starts[p];
  earlier = sb.itp.windows;

  itp = itp_send(1 + itp_rng.below('h1000));
  waited = 0;
  while (ports[0].link.backlog() != 0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (ports[0].link.backlog() != 0) fail({where, ": the hub did not acknowledge the ITP"});
  cycles(100);

  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  address = -1;
  changed = 0;
  foreach (itpecc_store[a]) begin
    if (itpecc_store[a] !== snapshot[a]) changed++;
    if (itpecc_holds(itpecc_store[a], itp)) address = a;
  end
  $display("%s: %0d header store entries written since the ITP arrived, %0s", where, changed,
           address < 0 ? "none holds the ITP" : $sformatf("entry %0d holds the ITP", address));

  // every entry flipped and read back
  mask = itpecc_mask(2);
  written = itpecc_store;
  foreach (written[a]) itpecc_backdoor(ItpEccStoreFlip, 0, a, 2);
  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  foreach (written[a]) begin
    if (itpecc_store[a] !== (written[a] ^ mask)) fail($sformatf("%s: header store entry %0d missed its flip", where, a));
  end
  for (int p = 1; p <= NumDs; p++) begin
    if (txecc_starts[p] != starts_before[p]) fail($sformatf("%s: a header left port %0d before the flips", where, p));
    ports[p].pcs.backpressure_pct = 0;
  end

  // the copies leave from the ITP that lnh_itp holds, so every eligible port still gets one
  itp_settle(where);
  itp_expect_windows(where, earlier, NumDs);
  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  lost = 0;
  foreach (written[a]) if (itpecc_store[a] !== (written[a] ^ mask)) lost++;
  if (lost != 0) fail($sformatf("%s: %0d header store entries were rewritten before every copy had left", where, lost));
  foreach (written[a]) itpecc_backdoor(ItpEccStoreFlip, 0, a, 2);
  wait_idle(200_000, where);
  itpecc_counters(0, 0, 0, where);
  ecc_irq(0, where);

  // a TP written after the round is found by the same scan
  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  snapshot = itpecc_store;
  tp = ports[0].agent.start(0, 1, 0);
  wait_idle(100_000, where);
  itpecc_backdoor(ItpEccStoreRead, 0, 0, 0);
  address = -1;
  foreach (itpecc_store[a]) if (itpecc_store[a] !== snapshot[a] && itpecc_holds(itpecc_store[a], tp)) address = a;
  if (address < 0) fail({where, ": the scan found no header store entry written for a TP"});
  check_counters_zero(where);
  itp_check_misses(where);
  check_idle_credits(where);
endtask

// Headers from a device wait unacknowledged in the upstream port's Tx header buffer as in top_txecc, and
// every stored Correction of the port takes a double-bit error. None of the headers is an ITP copy, so the
// resends must not check the Correction store (doc/units/tx_replay.rst, Check bits).
task automatic itpecc_upstream_round(string where);
  lnh_tb_link partner;
  lnh_tb_packet held[$];
  logic [ItpEccCorrBits-1:0] written[ItpEccEntries];
  logic [ItpEccCorrBits-1:0] mask;
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int downs_before[MaxPorts];
  int starts_before;
  int received_before;
  int waited;
  bit [31:0] word;

  partner = ports[0].link;
  wait_idle(200_000, where);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);
  reg_write(RegIrqStatus, 32'h1);
  for (int p = 0; p < NumPorts; p++) downs_before[p] = ports[p].ltssm.downs;
  received_before = partner.headers_received;
  starts_before = txecc_starts[0];

  partner.paused = 1;
  partner.rx_corrupt_headers = 1;
  held.push_back(ports[1].agent.start(0, 0, 0));
  held.push_back(ports[2].agent.start(1, 0, 64));
  waited = 0;
  while (txecc_starts[0] - starts_before < 3 * held.size() && waited < 3000) begin
    cycles(1);
    waited++;
  end
  if (txecc_starts[0] - starts_before != 3 * held.size()) begin
    fail($sformatf("%s: %0d header start symbols left the upstream port, expected %0d", where,
                   txecc_starts[0] - starts_before, 3 * held.size()));
  end
  cycles(20);

  mask = ItpEccCorrBits'(itpecc_mask(2));
  itpecc_backdoor(ItpEccCorrRead, 0, 0, 0);
  written = itpecc_corr;
  for (int e = 0; e < ItpEccEntries; e++) itpecc_backdoor(ItpEccCorrFlip, 0, e, 2);
  cycles(2);
  itpecc_backdoor(ItpEccCorrRead, 0, 0, 0);
  for (int e = 0; e < ItpEccEntries; e++) begin
    if (itpecc_corr[e] !== (written[e] ^ mask)) begin
      fail($sformatf("%s: Correction entry %0d of the upstream port does not hold the flipped bits", where, e));
    end
  end
  partner.paused = 0;

  waited = 0;
  while (partner.headers_received - received_before < held.size() && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (partner.headers_received - received_before != held.size()) begin
    fail($sformatf("%s: the host accepted %0d of the %0d held headers", where,
                   partner.headers_received - received_before, held.size()));
  end
  wait_idle(200_000, where);
  itpecc_counters(0, 0, 0, where);
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].ltssm.downs != downs_before[p]) fail($sformatf("%s: port %0d went down", where, p));
  end
  ecc_irq(0, where);
  check_counters_zero(where);
  check_idle_credits(where);
endtask

task automatic test_itpecc();
  int earlier;

  start_hub(8'hff);
  reg_write(RegIrqStatus, 32'hff);
  reg_write(RegIrqEnable, 32'h1);
  itp_clear_counters();
  itpecc_corr_round(2, 1, "single-bit Correction error on port 2");
  itpecc_corr_round(2, 2, "double-bit Correction error on port 2");
  itpecc_store_round("double-bit error in the header store entry of an ITP");
  itpecc_upstream_round("double-bit errors in the Corrections of the upstream port");

  // every path once more
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    device_up(p, 1, 256);
  end
  earlier = sb.itp.windows;
  itp_one("after the ITP errors", itp_rng.below('h1000));
  itp_expect_windows("after the ITP errors", earlier, NumDs);
  wait_idle(200_000, "after the ITP errors");
  check_idle_credits("after the ITP errors");
  reg_write(RegIrqEnable, 32'h0);
  sb.check_drained("itpecc");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("itpecc: port %0d partner saw LGOOD out of order", p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("itpecc: port %0d partner saw a bad LCRD", p));
  end
endtask

initial begin
  wait (tests_go);
  if (test == "top_itpecc") begin
    test_claimed = 1'b1;
    test_itpecc();
    tests_done = 1'b1;
  end
end
