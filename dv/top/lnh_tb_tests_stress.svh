// streaming, wire rate, ECC and timer stress

localparam bit [11:0] RegHsDrop = 12'h06c;
localparam bit [11:0] CntTxEdb = 12'h20;
localparam bit [11:0] CntEccCorr = 12'h24;
localparam bit [11:0] CntEccUncorr = 12'h28;

task automatic retrain_all(bit [7:0] gen2_mask);
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
  cycles(100);
  set_speeds(gen2_mask);
  for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 100_000);
endtask

function automatic int total_retries();
  int total = 0;
  for (int p = 0; p < NumPorts; p++) total += ports[p].agent.retries;
  return total;
endfunction

task automatic read_counters(bit [11:0] offset, output int values[MaxPorts]);
  for (int p = 0; p < MaxPorts; p++) values[p] = 0;
  for (int p = 0; p < NumPorts; p++) counter(p, offset, values[p]);
endtask

task automatic expect_counter_zero(bit [11:0] offset, string label, string where);
  int values[MaxPorts];
  read_counters(offset, values);
  for (int p = 0; p < NumPorts; p++) begin
    if (values[p] != 0) fail($sformatf("%s: %s of port %0d is %0d", where, label, p, values[p]));
  end
endtask

// 1,024-byte DPs both ways on every downstream port at once, with SKP inside every DPP
task automatic stream_phase(bit [7:0] gen2_mask, int transfers, string where);
  int aborts_before;
  int good_before;
  int retries_before;
  int unsigned start_cycle;
  longint bytes_before;
  real rate;

  retrain_all(gen2_mask);

  // SKP in 2 % of the lanes, held inside each DPP to the margin of the rate rules
  for (int p = 0; p < NumPorts; p++) begin
    lnh_tb_pcs_limit pcs;
    pcs = new(64'(seed) * 1000 + 64'(p) + 700);
    pcs.set_mode(p, ports[p].ltssm.gen2, ports[p].ltssm.x2);
    pcs.skp_ppm = 20_000;
    pcs.burst_pct = 0;
    ports[p].pcs = pcs;
  end
  for (int p = 0; p < NumPorts; p++) begin
    int value;
    counter(p, CntTxEdb, value);
    counter(p, CntDppBad, value);
  end
  aborts_before = sb.clean_aborts;
  good_before = sb.dpp_good;
  retries_before = total_retries();
  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  for (int i = 0; i < transfers; i++) begin
    for (int p = 1; p <= NumDs; p++) begin
      while (ports[0].link.backlog() > 16 || ports[p].link.backlog() > 4) cycles(10);
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
    end
  end
  wait_idle(3_000_000, where);
  rate = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  $display("%s: %0d good DPPs, %0.3f GB/s through the hub", where, sb.dpp_good - good_before, rate);

  if (sb.clean_aborts != aborts_before) begin
    fail($sformatf("%s: %0d DPPs ended with DPPABORT or a bad CRC-32 on clean links", where,
                   sb.clean_aborts - aborts_before));
  end
  if (sb.dpp_good - good_before != 2 * NumDs * transfers) begin
    fail($sformatf("%s: %0d good DPPs, expected %0d", where, sb.dpp_good - good_before, 2 * NumDs * transfers));
  end
  if (total_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", where,
                                                         total_retries() - retries_before));
  expect_counter_zero(CntTxEdb, "TX_EDB", where);
  expect_counter_zero(CntDppBad, "DPP_BAD", where);
  check_counters_zero(where);
  sb.check_drained(where);
endtask

// every speed pair: a gen 2 host with gen 1 and gen 2 devices, then a gen 1 host with the same devices
task automatic test_stream();
  int transfers;
  transfers = count > 0 ? count : 6;
  start_hub(8'b0101_0101);
  stream_phase(8'b0101_0101, transfers, "gen 2 upstream");
  stream_phase(8'b0101_0100, transfers, "gen 1 upstream");
  check_partners("stream");
endtask

// a PCS that delivers a word in every cycle while its partner has symbols, and an egress that takes one
int wire_burst[MaxPorts];
int wire_longest[MaxPorts];
longint wire_words[MaxPorts];
bit wire_watch;

always @(negedge clk) begin
  if (wire_watch) begin
    #2ps;
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_sym[p].valid) begin
        wire_words[p]++;
        wire_burst[p]++;
        if (wire_burst[p] > wire_longest[p]) wire_longest[p] = wire_burst[p];
      end else begin
        wire_burst[p] = 0;
      end
    end
  end
end

task automatic test_wire_rate();
  int transfers;
  int good_before;
  int retries_before;
  int unsigned start_cycle;
  int unsigned span;

  start_hub(8'hff);
  if (NumDs < 7) fail("top_wire_rate runs on the large build");
  transfers = count > 0 ? count : 12;
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].pcs.word_per_cycle();
    ports[p].pcs.skp_ppm = 0;
    wire_burst[p] = 0;
    wire_longest[p] = 0;
    wire_words[p] = 0;
  end
  good_before = sb.dpp_good;
  retries_before = total_retries();
  start_cycle = lnh_tb_now;
  wire_watch = 1'b1;
  for (int i = 0; i < transfers; i++) begin
    for (int p = 1; p <= NumDs; p++) begin
      while (ports[0].link.backlog() > 24 || ports[p].link.backlog() > 6) cycles(4);
      host_to(p, 1, 1024);
      device_up(p, 1, 1024);
    end
  end
  wait_idle(3_000_000, "wire rate");
  wire_watch = 1'b0;
  span = lnh_tb_now - start_cycle;

  for (int p = 0; p < NumPorts; p++) begin
    $display("wire rate: port %0d received a word in %0d of %0d cycles, longest burst %0d cycles", p, wire_words[p],
             span, wire_longest[p]);
    if (wire_longest[p] < 260) fail($sformatf("wire rate: port %0d had no burst of a whole DPP (longest %0d cycles)", p,
                                              wire_longest[p]));
  end
  if (sb.dpp_good - good_before != 2 * NumDs * transfers) begin
    fail($sformatf("wire rate: %0d good DPPs, expected %0d", sb.dpp_good - good_before, 2 * NumDs * transfers));
  end
  if (total_retries() != retries_before) fail($sformatf("wire rate: %0d transfers were retried",
                                                         total_retries() - retries_before));
  expect_counter_zero(CntTxEdb, "TX_EDB", "wire rate");
  expect_counter_zero(CntDppBad, "DPP_BAD", "wire rate");
  check_counters_zero("wire rate");
  sb.check_drained("wire rate");
  check_partners("wire rate");
endtask

// ECC backdoor through the behavioural arrays of the pool banks and the header store
localparam int EccSnapshot = 0;
localparam int EccFlipChanged = 1;
localparam int EccFlipAll = 2;
localparam int EccPool = 0;
localparam int EccStore = 1;

event ecc_go;
int ecc_op;
int ecc_target;
int ecc_bits[$];
int ecc_done;
int ecc_flipped;
logic [511:0] ecc_shadow[longint];

function automatic bit ecc_flip_here(logic [511:0] word, longint slot);
  if (ecc_op == EccFlipAll) return 1;
  if (ecc_op == EccFlipChanged) return !ecc_shadow.exists(slot) || ecc_shadow[slot] != word;
  return 0;
endfunction

`ifdef LNH_GLS
// the netlist has no RAM arrays to reach
always @(ecc_go) begin
  fail("the RAM backdoor of test_ecc does not exist in the netlist");
  ecc_done += int'(Cfg.pool_banks) + 1;
end
`else
for (genvar b = 0; b < int'(Cfg.pool_banks); b++) begin : g_pool_backdoor
  always @(ecc_go) begin
    if (ecc_target == EccPool) begin
      for (int a = 0; a < $size(dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.g_array.mem); a++) begin
        logic [511:0] word;
        longint slot;
        word = 512'(dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.g_array.mem[a]);
        slot = (longint'(b) << 32) | longint'(a);
        if (ecc_op == EccSnapshot) ecc_shadow[slot] = word;
        else if (ecc_flip_here(word, slot)) begin
          foreach (ecc_bits[i]) dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.flip_bit(a, ecc_bits[i]);
          ecc_flipped++;
        end
      end
    end
    ecc_done++;
  end
end

always @(ecc_go) begin
  if (ecc_target == EccStore) begin
    for (int a = 0; a < $size(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem); a++) begin
      logic [511:0] word;
      longint slot;
      word = 512'(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem[a]);
      slot = (longint'(100) << 32) | longint'(a);
      if (ecc_op == EccSnapshot) ecc_shadow[slot] = word;
      else if (ecc_flip_here(word, slot)) begin
        foreach (ecc_bits[i]) dut.u_hub.u_buf.u_hstore.u_ram.flip_bit(a, ecc_bits[i]);
        ecc_flipped++;
      end
    end
  end
  ecc_done++;
end
`endif

// bits 2 and 4 lie in the first codeword of a RAM word under a plain or a two-way interleaved layout
task automatic ecc_apply(int target, int op, int flips, output int flipped);
  ecc_target = target;
  ecc_op = op;
  ecc_bits.delete();
  if (flips >= 1) ecc_bits.push_back(2);
  if (flips >= 2) ecc_bits.push_back(4);
  if (op == EccSnapshot) ecc_shadow.delete();
  ecc_done = 0;
  ecc_flipped = 0;
  ->ecc_go;
  wait (ecc_done == int'(Cfg.pool_banks) + 1);
  flipped = ecc_flipped;
  if (op != EccSnapshot && flipped != 0) sb.cov.ecc(target == EccStore, flips);
endtask

function automatic int sum_of(int values[MaxPorts]);
  int total = 0;
  foreach (values[p]) total += values[p];
  return total;
endfunction

// port 1 is held in Recovery, so that what the host sends it stays stored while the test corrupts it
task automatic ecc_park(int port);
  int waited = 0;
  ports[port].ltssm.recovery_cycles = 1_000_000;
  ports[port].ltssm.partner_recovery = 1;
  while (ports[port].ltssm.state != LNH_LS_RECOVERY && waited < 1000) begin
    cycles(1);
    waited++;
  end
  if (ports[port].ltssm.state != LNH_LS_RECOVERY) fail($sformatf("port %0d did not enter Recovery", port));
endtask

task automatic ecc_release(int port);
  ports[port].ltssm.recovery_cycles = 1350;
  wait_ready(port, port);
endtask

task automatic ecc_wait_stored(string where);
  int waited = 0;
  while (ports[0].link.backlog() != 0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (waited >= 20_000) fail($sformatf("%s: the hub did not acknowledge the host's header", where));
  cycles(1500);
endtask

task automatic ecc_irq(bit expected, string where);
  bit [31:0] word;
  reg_read(RegIrqStatus, word);
  if (word[0] != expected) fail($sformatf("%s: IRQ_STATUS.ECC_UNCORR reads %0d, expected %0d", where, word[0], expected));
  cycles(2);
  if (irq !== expected) fail($sformatf("%s: irq_o is %0b with ECC_UNCORR enabled, expected %0b", where, irq, expected));
  if (expected) begin
    reg_write(RegIrqStatus, 32'h1);
    cycles(2);
    if (irq !== 1'b0) fail($sformatf("%s: irq_o stayed set after ECC_UNCORR was cleared", where));
  end
endtask

task automatic test_ecc();
  lnh_tb_rng rng = new(64'(seed) + 41);
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int flipped;
  int total_flipped;
  int aborts_before;
  int caught_before;
  int retries_before;
  int received_before;
  int completed_before;
  int key;
  bit [31:0] word;
  bit stop;
  lnh_tb_packet packet;

  start_hub(8'hff);
  reg_write(RegIrqStatus, 32'hff);
  reg_write(RegIrqEnable, 32'h1);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);

  // single-bit errors in every stored word of the pool and the header store, in mid-traffic
  retries_before = total_retries();
  aborts_before = sb.clean_aborts;
  total_flipped = 0;
  stop = 0;
  fork
    begin
      for (int i = 0; i < (count > 0 ? count : 24); i++) begin
        for (int p = 1; p <= NumDs; p++) begin
          while (ports[0].link.backlog() + ports[p].link.backlog() > 12) cycles(10);
          host_to(p, 1, 1024);
          device_up(p, 1, 32 + rng.below(993));
          if (rng.below(2) == 0) host_to(p, 0, 0);
        end
      end
      stop = 1;
    end
    while (!stop) begin
      cycles(700 + rng.below(600));
      ecc_apply(EccPool, EccFlipAll, 1, flipped);
      total_flipped += flipped;
      ecc_apply(EccStore, EccFlipAll, 1, flipped);
      total_flipped += flipped;
    end
  join
  wait_idle(2_000_000, "single-bit errors");
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  $display("single-bit errors: %0d words flipped, ECC_CORR %p", total_flipped, corr);
  if (sum_of(corr) == 0) fail("single-bit errors: no port counted ECC_CORR");
  if (sum_of(uncorr) != 0) fail($sformatf("single-bit errors: ECC_UNCORR counted %p", uncorr));
  if (sb.clean_aborts != aborts_before) fail($sformatf("single-bit errors: %0d DPPs arrived bad",
                                                        sb.clean_aborts - aborts_before));
  if (total_retries() != retries_before) fail("single-bit errors: transfers were retried");
  reg_read(RegHsDrop, word);
  if (word[15:0] != 0) fail($sformatf("single-bit errors: HS_DROP reads %0d", word[15:0]));
  ecc_irq(0, "single-bit errors");
  sb.check_drained("single-bit errors");

  // a single-bit error in a stored DPP and in a stored header, each corrected
  ecc_park(1);
  ecc_apply(EccPool, EccSnapshot, 0, flipped);
  ecc_apply(EccStore, EccSnapshot, 0, flipped);
  host_to(1, 1, 1024);
  ecc_wait_stored("single-bit DPP");
  ecc_apply(EccPool, EccFlipChanged, 1, flipped);
  if (flipped == 0) fail("single-bit DPP: no pool word changed while the DP was stored");
  ecc_apply(EccStore, EccFlipChanged, 1, flipped);
  if (flipped == 0) fail("single-bit DPP: no header store word changed while the DPH was stored");
  aborts_before = sb.clean_aborts;
  ecc_release(1);
  wait_idle(100_000, "single-bit DPP");
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  $display("single-bit DPP and header: ECC_CORR %p", corr);
  if (sum_of(corr) == 0) fail("single-bit DPP: no port counted ECC_CORR");
  if (sum_of(uncorr) != 0) fail($sformatf("single-bit DPP: ECC_UNCORR counted %p", uncorr));
  if (sb.clean_aborts != aborts_before) fail("single-bit DPP: the DPP arrived bad");
  ecc_irq(0, "single-bit DPP");

  // a double-bit error in a stored DPP ends it with DPPABORT
  ecc_park(1);
  ecc_apply(EccPool, EccSnapshot, 0, flipped);
  caught_before = sb.dpp_aborts;
  retries_before = total_retries();
  host_to(1, 1, 1024);
  ecc_wait_stored("double-bit DPP");
  ecc_apply(EccPool, EccFlipChanged, 2, flipped);
  if (flipped == 0) fail("double-bit DPP: no pool word changed while the DP was stored");
  ecc_release(1);
  wait_idle(100_000, "double-bit DPP");
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  $display("double-bit DPP: %0d pool words hit, ECC_UNCORR %p", flipped, uncorr);
  if (sb.dpp_aborts - caught_before != 1) fail($sformatf("double-bit DPP: %0d DPPs ended with DPPABORT, expected 1",
                                                         sb.dpp_aborts - caught_before));
  if (uncorr[1] == 0) fail($sformatf("double-bit DPP: ECC_UNCORR of port 1 is 0 (all ports %p)", uncorr));
  if (total_retries() - retries_before != 1) fail($sformatf("double-bit DPP: %0d transfers retried, expected 1",
                                                            total_retries() - retries_before));
  reg_read(RegHsDrop, word);
  if (word[15:0] != 0) fail($sformatf("double-bit DPP: HS_DROP reads %0d", word[15:0]));
  ecc_irq(1, "double-bit DPP");

  // a double-bit error in a stored header drops it, frees its buffer and returns its credit
  ecc_park(1);
  ecc_apply(EccStore, EccSnapshot, 0, flipped);
  received_before = ports[1].link.headers_received;
  completed_before = ports[0].agent.completed;
  packet = ports[0].agent.start(0, 1, 0);
  key = int'(packet.dw2[15:0]);
  ecc_wait_stored("double-bit header");
  ecc_apply(EccStore, EccFlipChanged, 2, flipped);
  if (flipped == 0) fail("double-bit header: no header store word changed while the TP was stored");
  lnh_ref_forget(packet.id());
  ecc_release(1);
  cycles(3000);
  ports[0].agent.outstanding.delete(key);
  if (ports[1].link.headers_received != received_before) begin
    fail($sformatf("double-bit header: port 1 received %0d headers, expected none",
                   ports[1].link.headers_received - received_before));
  end
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  reg_read(RegHsDrop, word);
  $display("double-bit header: %0d header store words hit, HS_DROP %0d, ECC_UNCORR %p", flipped, word[15:0], uncorr);
  if (word[15:0] != 16'd1) fail($sformatf("double-bit header: HS_DROP reads %0d, expected 1", word[15:0]));
  if (uncorr[1] != 1) fail($sformatf("double-bit header: ECC_UNCORR of port 1 is %0d, expected 1 (all ports %p)",
                                     uncorr[1], uncorr));
  ecc_irq(1, "double-bit header");
  wait_idle(100_000, "double-bit header");
  check_idle_credits("double-bit header");

  // traffic carries on with nothing else lost
  retries_before = total_retries();
  aborts_before = sb.clean_aborts;
  for (int i = 0; i < 6; i++) begin
    for (int p = 1; p <= NumDs; p++) begin
      while (ports[0].link.backlog() + ports[p].link.backlog() > 12) cycles(10);
      host_to(p, 0, 0);
      host_to(p, 1, 1024);
      device_up(p, 1, 512);
    end
  end
  wait_idle(1_000_000, "after the ECC errors");
  if (sb.clean_aborts != aborts_before) fail("after the ECC errors: DPPs arrived bad");
  if (total_retries() != retries_before) fail("after the ECC errors: transfers were retried");
  check_idle_credits("after the ECC errors");
  reg_write(RegIrqEnable, 32'h0);
  sb.check_drained("ecc");
endtask

// PENDING_HP_TIMER while the partner's advertisement never arrives: the partner damages both copies of the
// LGOOD_n it sends on entry to U0, so the hub drops it (LCMD_DROP) and must request Recovery
task automatic timer_missing_advertisement();
  int port;
  int value;
  int earlier;
  int waited;
  int unsigned entry_at;
  bit seen;
  port = 3;
  wait_idle(100_000, "missing advertisement");
  counter(port, CntRecovery, value);
  counter(port, CntLcmdDrop, value);
  ports[port].link.tx_drop_lgood = (int'(ports[port].link.rx_expect) + ports[port].link.modulus() - 1) %
      ports[port].link.modulus();
  earlier = ports[port].ltssm.hub_recoveries;
  ports[port].ltssm.partner_recovery = 1;
  waited = 0;
  while (ports[port].ltssm.state != LNH_LS_RECOVERY && waited < 1000) begin
    cycles(1);
    waited++;
  end
  while (ports[port].ltssm.state != LNH_LS_U0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  entry_at = lnh_tb_now;
  wait_hub_recovery(port, earlier, 20 * CyclesPerUs, "missing advertisement", seen);
  if (ports[port].link.tx_drop_lgood != -1) fail("missing advertisement: the partner never sent its LGOOD_n");

  // the timer starts as the hub sees U0, a cycle or two after the model
  if (seen) begin
    check_window("PENDING_HP_TIMER, advertisement missing", int'(ports[port].ltssm.recovery_at - entry_at),
                 10 * CyclesPerUs, 11 * CyclesPerUs + 20);
  end
  wait_ready(port, port);
  for (int i = 0; i < 4; i++) begin
    host_to(port, 0, 0);
    device_up(port, 0, 0);
  end
  wait_idle(100_000, "missing advertisement");
  counter(port, CntRecovery, value);
  if (value != 1) fail($sformatf("missing advertisement: RECOVERY of port %0d is %0d, expected 1", port, value));
  counter(port, CntLcmdDrop, value);
  if (value != 1) fail($sformatf("missing advertisement: LCMD_DROP of port %0d is %0d, expected 1", port, value));
endtask
