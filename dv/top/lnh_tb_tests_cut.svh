// cut-through under load

lnh_tb_pcs_limit cut_pcs[MaxPorts];
lnh_tb_packet cut_watch[MaxPorts];
lnh_tb_packet cut_sent[int unsigned];
bit cut_monitor_on;
int cut_streams_open;
int cut_lbads_sent;

// per speed pair, indexed by {ingress gen2, egress gen2}
int cut_dpps[4];
int cut_early[4];
int cut_bad;
bit [3:0] cut_pairs_run;
string cut_pair_names[4] = '{"gen 1 to gen 1", "gen 1 to gen 2", "gen 2 to gen 1", "gen 2 to gen 2"};

// a DPH whose start set leaves before the ingress can have delivered its whole DPP at a word per cycle, for
// 1,024 bytes in words of four symbols
localparam int CutDppCycles = 259;
int cut_slow_early;

function automatic int cut_ingress(lnh_tb_packet packet);
  return int'(packet.dw2[31:28]);
endfunction

function automatic int cut_pair(int ingress, int egress);
  return 2 * int'(ports[ingress].ltssm.gen2) + int'(ports[egress].ltssm.gen2);
endfunction

function automatic int cut_symbol_rate(int port);
  return lnh_ref_rate(port, int'(ports[port].ltssm.gen2), int'(ports[port].ltssm.x2)) * lnh_ref_lanes(port);
endfunction

// a DPH from a slower port waits for its whole DPP
function automatic void cut_dpp_start(int egress, lnh_tb_packet packet);
  int ingress;
  lnh_tb_packet sent;
  ingress = cut_ingress(packet);
  if (ingress >= NumPorts || !cut_sent.exists(packet.id())) return;
  sent = cut_sent[packet.id()];
  if (sent.in_at.size() != 0 && packet.start_at < sent.in_at[0] + CutDppCycles * LNH_LANES / lnh_ref_lanes(ingress)) begin
    cut_early[cut_pair(ingress, egress)]++;
    if (cut_symbol_rate(ingress) < cut_symbol_rate(egress)) begin
      cut_slow_early++;
      fail($sformatf("DPH %08h from port %0d left port %0d at %0d, before its DPP from the slower port could be in",
                     packet.id(), ingress, egress, packet.start_at));
    end
  end
endfunction

function automatic void cut_dpp_end(int egress, lnh_tb_packet packet);
  int ingress;
  int first_diff;
  string outcome;
  ingress = cut_ingress(packet);
  if (ingress >= NumPorts || !cut_sent.exists(packet.id())) return;
  cut_dpps[cut_pair(ingress, egress)]++;
  cut_sent.delete(packet.id());
  if (packet.dpp_status == DppGood) return;

  cut_bad++;
  first_diff = -1;
  foreach (packet.data[i]) if (first_diff < 0 && packet.data[i] != lnh_tb_payload(packet.id(), i)) first_diff = i;
  case (packet.dpp_status)
    DppAbort: outcome = "DPPABORT";
    DppCrc: outcome = "a bad CRC-32";
    default: outcome = "its framing lost";
  endcase
  fail($sformatf("DPP of %08h from port %0d to port %0d (%s, start set at %0d) ended with %s after %0d bytes, first wrong byte %0d",
                 packet.id(), ingress, egress, cut_pair_names[cut_pair(ingress, egress)], packet.start_at, outcome,
                 packet.data.size(), first_diff));
endfunction

// the partner holds a DPH's packet while its DPP arrives and drops it once the DPP has ended
always @(negedge clk) begin
  if (cut_monitor_on) begin
    #3ps;
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].link.dpp_owner != cut_watch[p]) begin
        if (cut_watch[p] != null) cut_dpp_end(p, cut_watch[p]);
        if (ports[p].link.dpp_owner != null) cut_dpp_start(p, ports[p].link.dpp_owner);
        cut_watch[p] = ports[p].link.dpp_owner;
      end
    end
  end
end

task automatic cut_limit_pcs();
  for (int p = 0; p < NumPorts; p++) begin
    cut_pcs[p] = new(64'(seed) * 1000 + 64'(p) + 500);
    cut_pcs[p].name = p == 0 ? "host" : $sformatf("device %0d", p);
    cut_pcs[p].set_mode(p, ports[p].ltssm.gen2, ports[p].ltssm.x2);
    cut_pcs[p].skp_ppm = 20_000;
    cut_pcs[p].stall_ppm = 1500;
    cut_pcs[p].stall_max = 600;
    cut_pcs[p].wire_ppm = 300;
    ports[p].pcs = cut_pcs[p];
  end
endtask

// 1,024-byte DPs from one port to another in runs of one to four, with pauses that end and start the runs at
// random points of the packets on other links
task automatic cut_stream(int ingress, int egress, int transfers, int unsigned stream_seed);
  lnh_tb_rng rng = new(64'(stream_seed));
  lnh_tb_packet packet;
  int limit;
  int sent;
  limit = ingress == 0 ? 3 * NumDs : 5;
  cycles(rng.below(1500));
  sent = 0;
  while (sent < transfers) begin
    int run;
    run = 1 + rng.below(4);
    for (int i = 0; i < run && sent < transfers; i++) begin
      while (ports[ingress].link.backlog() > limit) cycles(1 + rng.below(16));
      packet = ports[ingress].agent.start(1, ingress == 0 ? egress : 0, 1024);
      cut_sent[packet.id()] = packet;
      sent++;
    end
    cycles(rng.below(2500));
  end
endtask

// a partner takes one header in a while as damaged, so that the hub replays DPPs whose ingress may still be
// writing them
task automatic cut_lbads(int unsigned lbad_seed);
  lnh_tb_rng rng = new(64'(lbad_seed));
  while (cut_streams_open != 0) begin
    int port;
    cycles(1500 + rng.below(3000));
    port = rng.below(NumPorts);
    if (ports[port].link.rx_corrupt_headers == 0 && !ports[port].link.ignoring) begin
      ports[port].link.rx_corrupt_headers = 1;
      cut_lbads_sent++;
    end
  end
endtask

task automatic cut_phase(bit [7:0] gen2_mask, int transfers, bit lbads, string where);
  int dpps_before[4];
  int early_before[4];
  int good_before;
  int retries_before;
  int skips;
  int skips_most;
  int gaps;
  int stalls;
  int longest;
  int wires;
  int lbads_before[MaxPorts];
  int replays;

  retrain_all(gen2_mask);
  for (int p = 0; p < NumPorts; p++) begin
    int value;
    counter(p, CntTxEdb, value);
    counter(p, CntDppBad, value);
    counter(p, CntReplay, value);
    lbads_before[p] = ports[p].link.lbad_sent;
  end
  cut_lbads_sent = 0;
  dpps_before = cut_dpps;
  early_before = cut_early;
  good_before = sb.dpp_good;
  retries_before = total_retries();
  for (int p = 0; p < NumPorts; p++) begin
    cut_pcs[p].skips_total = 0;
    cut_pcs[p].skips_most = 0;
    cut_pcs[p].gaps_total = 0;
    cut_pcs[p].stalls = 0;
    cut_pcs[p].longest_stall = 0;
    cut_pcs[p].wire_stretches = 0;
    cut_pcs[p].rule_breaks = 0;
  end

  cut_streams_open = 2 * NumDs;
  for (int p = 1; p <= NumDs; p++) begin
    automatic int port = p;
    fork
      begin
        cut_stream(0, port, transfers, seed * 100 + 2 * port);
        cut_streams_open--;
      end
      begin
        cut_stream(port, 0, transfers, seed * 100 + 2 * port + 1);
        cut_streams_open--;
      end
    join_none
  end
  if (lbads) begin
    fork
      cut_lbads(seed * 100 + 99);
    join_none
  end
  wait (cut_streams_open == 0);
  wait_idle(4_000_000, where);

  skips = 0;
  skips_most = 0;
  gaps = 0;
  stalls = 0;
  longest = 0;
  wires = 0;
  for (int p = 0; p < NumPorts; p++) begin
    skips += cut_pcs[p].skips_total;
    gaps += cut_pcs[p].gaps_total;
    stalls += cut_pcs[p].stalls;
    wires += cut_pcs[p].wire_stretches;
    if (cut_pcs[p].skips_most > skips_most) skips_most = cut_pcs[p].skips_most;
    if (cut_pcs[p].longest_stall > longest) longest = cut_pcs[p].longest_stall;
  end
  $display("%s: %0d SKP symbols and %0d empty cycles inside DPPs (up to %0d symbols in one DPP), %0d egress stalls of up to %0d cycles, %0d stretches at a word per cycle",
           where, skips, gaps, skips_most, stalls, longest, wires);
  foreach (cut_dpps[pair]) begin
    if (cut_dpps[pair] != dpps_before[pair]) begin
      $display("%s: %s, %0d DPPs, %0d DPHs started before their DPP was in", where, cut_pair_names[pair],
               cut_dpps[pair] - dpps_before[pair], cut_early[pair] - early_before[pair]);
    end
  end

  // the stimulus itself
  for (int p = 0; p < NumPorts; p++) begin
    if (cut_pcs[p].rule_breaks != 0) begin
      fail($sformatf("%s: the PCS model of port %0d broke the rate rule inside a DPP %0d times, first at cycle %0d",
                     where, p, cut_pcs[p].rule_breaks, cut_pcs[p].first_break_at));
    end
  end
  for (int pair = 0; pair < 4; pair++) begin
    cut_pair_check(pair, cut_dpps[pair] - dpps_before[pair], where);
  end

  // the hub
  if (sb.dpp_good - good_before != 2 * NumDs * transfers) begin
    fail($sformatf("%s: %0d good DPPs, expected %0d", where, sb.dpp_good - good_before, 2 * NumDs * transfers));
  end
  if (total_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", where,
                                                         total_retries() - retries_before));
  replays = 0;
  for (int p = 0; p < NumPorts; p++) begin
    int value;
    counter(p, CntReplay, value);
    replays += value;
    if (value != ports[p].link.lbad_sent - lbads_before[p]) begin
      fail($sformatf("%s: REPLAY of port %0d is %0d after %0d LBADs from its partner", where, p, value,
                     ports[p].link.lbad_sent - lbads_before[p]));
    end
  end
  if (lbads) begin
    $display("%s: %0d headers taken as damaged by the partners, %0d replays", where, cut_lbads_sent, replays);
    if (replays == 0) fail($sformatf("%s: the hub replayed nothing", where));
  end
  expect_counter_zero(CntTxEdb, "TX_EDB", where);
  expect_counter_zero(CntDppBad, "DPP_BAD", where);
  check_counters_zero(where);
  sb.check_drained(where);
endtask

// the speeds the links trained at, which +up_mode can make differ from the mask for port 0
function automatic void cut_pair_check(int pair, int dpps, string where);
  bit present;
  present = 0;
  for (int p = 1; p <= NumDs; p++) begin
    if (cut_pair(0, p) == pair || cut_pair(p, 0) == pair) present = 1;
  end
  if (present) cut_pairs_run[pair] = 1;
  if (present && dpps == 0) fail($sformatf("%s: no DPP went %s", where, cut_pair_names[pair]));
endfunction

task automatic cut_start();
  int idle_us;
  start_hub(8'hff);
  if ($value$plusargs("idle_us=%d", idle_us)) reg_write(RegIdleUs, 32'(idle_us));

  // the first retrain must not meet a word leaving the hub, which the partner would see outside U0
  cycles(2000);
  cut_limit_pcs();
  cut_monitor_on = 1;
  stall_monitor_start(lnh_tb_idle_us, lnh_tb_us_cycles);
endtask

task automatic cut_finish(string where);
  cut_monitor_on = 0;
  stall_monitor_stop(where);
  if (cut_bad != 0) fail($sformatf("%s: %0d DPPs ended bad on clean links", where, cut_bad));
  if (sb.clean_aborts != 0) begin
    fail($sformatf("%s: the scoreboard counted %0d DPPs ended bad on clean links", where, sb.clean_aborts));
  end
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lgood_errors != 0) fail($sformatf("%s: port %0d partner saw LGOOD out of order", where, p));
    if (ports[p].link.lcrd_errors != 0) fail($sformatf("%s: port %0d partner saw a bad LCRD", where, p));
  end
endtask

// a gen 2 host with gen 1 and gen 2 devices, a gen 1 host with the same devices, then gen 2 throughout
task automatic test_cut_stress();
  int transfers;
  transfers = count > 0 ? count : 10;
  cut_start();
  cut_phase(8'b0101_0101, transfers, 0, "gen 2 upstream");

  // with port 0's mode fixed by +up_mode this phase would repeat the first
  if (up_mode == "") cut_phase(8'b0101_0100, transfers, 0, "gen 1 upstream");
  cut_phase(8'b1111_1111, transfers, 0, "gen 2 throughout");

  // a loaded egress can hold every DPH of a phase until its DPP is in, so the early starts count over the test
  for (int pair = 0; pair < 4; pair++) begin
    if (pair != 1 && cut_pairs_run[pair] && cut_early[pair] == 0) begin
      fail($sformatf("no DPH went %s before its DPP was in", cut_pair_names[pair]));
    end
  end
  cut_finish("cut stress");
  check_partners("cut stress");
endtask

// the same streams on mixed speeds while the partners draw replays, each partner checking the LRTY and the
// resend that answer its LBAD
task automatic test_cut_replay();
  int checked;
  int answered;
  cut_start();
  for (int p = 0; p < NumPorts; p++) ports[p].link.check_replay = 1;
  cut_phase(8'b0110_0101, count > 0 ? count : 8, 1, "replays");
  checked = 0;
  answered = 0;
  for (int p = 0; p < NumPorts; p++) begin
    checked += ports[p].link.replays_checked;
    answered += ports[p].link.lrty_samples;
  end
  $display("replays: %0d LBADs answered with LRTY, %0d resent headers checked", answered, checked);
  if (answered == 0) fail("replays: no LRTY answered an LBAD of a partner");
  if (checked == 0) fail("replays: no resent header was checked");
  cut_finish("cut replay");
endtask
