// forwarding from a gen 1 port to port 0 at gen 1x1, and acknowledgments on loaded links of each speed

// the first start set offered on port 0 since the last clear
int unsigned up_start_offered_at;
bit up_start_watch;

always @(negedge clk) begin
  #2ps;
  if (up_start_watch && up_start_offered_at == 0 && tx_sym[0].valid) begin
    for (int lane = 0; lane < int'(tx_sym[0].count); lane++) begin
      if (tx_sym[0].word.kind[lane] inside {LNH_K_SHP, LNH_K_DPHP}) up_start_offered_at = lnh_tb_now;
    end
  end
end

// One DPH at a time from port 2 to the host, both links at Gen 1x1. Port 2's partner sends no SKP and port 0's
// PCS sets tx_ready_i at the full Gen 1x1 rate, so a start set can wait up to 7 cycles for it. The DPP length
// and the idle time between DPs are drawn so that the DPH meets every phase of tx_ready_i.
task automatic test_forward_gen1();
  lnh_tb_rng rng = new(64'(seed) + 41);
  int dphs;
  int latency;
  int offered;
  int least;
  int most;
  int most_offered;
  int over;
  int waited;

  dphs = count > 0 ? count : 30;
  start_hub(8'h00);
  if (ports[0].ltssm.gen2 || ports[2].ltssm.gen2) fail("ports 0 and 2 did not train at Gen 1");
  ports[2].pcs.skp_ppm = 0;
  cycles(500);
  least = 0;
  most = 0;
  most_offered = 0;
  over = 0;
  up_start_watch = 1'b1;
  for (int i = 0; i < dphs; i++) begin
    int length;
    length = 16 + rng.below(1009);
    up_start_offered_at = 0;
    ports[0].first_header_out_at = 0;
    device_up(2, 1, length);
    waited = 0;
    while (ports[0].first_header_out_at == 0 && waited < 20_000) begin
      cycles(1);
      waited++;
    end
    if (waited >= 20_000) begin
      fail($sformatf("DPH %0d of %0d bytes never left port 0", i, length));
      break;
    end

    latency = int'(ports[0].first_header_out_at) - int'(ports[2].last_header_in_at);
    offered = int'(up_start_offered_at) - int'(ports[2].last_header_in_at);
    if (lnh_tb_debug || latency > 40) begin
      $display("%0d DPH of %0d bytes: last symbol in at %0d, start set offered at %0d and taken at %0d, %0d cycles",
               lnh_tb_now, length, ports[2].last_header_in_at, up_start_offered_at, ports[0].first_header_out_at,
               latency);
    end
    if (i == 0 || latency < least) least = latency;
    if (latency > most) most = latency;
    if (offered > most_offered) most_offered = offered;
    if (latency > 40) over++;
    wait_idle(100_000, "Gen 1 to Gen 1x1 forwarding");
    cycles(rng.below(16));
  end
  up_start_watch = 1'b0;

  $display("DPH from Gen 1 to port 0 at Gen 1x1: %0d samples, %0d to %0d cycles to the take, at most %0d to the offer",
           dphs, least, most, most_offered);
  $display("METRIC forward_dph_gen1_to_gen1x1_port0 %0d cycles 40", most);
  if (over != 0) fail($sformatf("%0d of %0d DPHs from Gen 1 to port 0 at Gen 1x1 took over 40 cycles, the longest %0d",
                                over, dphs, most));
  sb.check_drained("Gen 1 to Gen 1x1 forwarding");
  check_partners("Gen 1 to Gen 1x1 forwarding");
endtask

// speed of a port's link, as it is reported
function automatic int ack_speed(int p);
  if (!ports[p].ltssm.gen2) return 0;
  return ports[p].ltssm.x2 ? 2 : 1;
endfunction

// Every partner keeps 1,024-byte DPs queued, the host to every downstream port and each device to the host, for
// the given cycles. It also sends a TP at random times, about every 100 cycles while it has none queued and holds
// a credit for it, because a header that waits for a credit leaves when the LCRD_x arrives, which is between two
// packets of the hub. With bad set, one header in 20 that a partner starts fails its CRC-16, the first of them
// among its first three.
task automatic ack_load(lnh_tb_rng rng, int load_cycles, bit bad);
  int started[MaxPorts];
  int unsigned load_end;
  int next_dest;
  lnh_tb_packet packet;

  foreach (started[p]) started[p] = 20 - p % 3;
  next_dest = 1;
  load_end = lnh_tb_now + 32'(load_cycles);
  while (lnh_tb_now < load_end) begin
    while (ports[0].link.outq_t2.size() < NumDs) begin
      packet = ports[0].agent.start(1, next_dest, 1024);
      if (bad && started[0]++ % 20 == 0) packet.fault = FaultHeaderCrc;
      next_dest = next_dest % NumDs + 1;
    end
    for (int p = 1; p < NumPorts; p++) begin
      while (ports[p].link.outq_t2.size() < 2) begin
        packet = ports[p].agent.start(1, 0, 1024);
        if (bad && started[p]++ % 20 == 0) packet.fault = FaultHeaderCrc;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].link.outq_t1.size() != 0 || ports[p].link.remote[0] == 0 || rng.below(10) != 0) continue;
      packet = ports[p].agent.start(0, p == 0 ? 1 + rng.below(NumDs) : 0, 0);
      if (bad && started[p]++ % 20 == 0) packet.fault = FaultHeaderCrc;
    end
    cycles(10);
  end
endtask

// Acknowledgment and LBAD latency with every link carrying maximum-size DPs in both directions. The speeds
// default to port 0 at Gen 2 and the downstream ports at Gen 2 and Gen 1 in turn (+speeds and +up_mode change
// them). Each figure is the worst over the links of one speed, counted to the cycle in which the partner holds
// the whole command.
task automatic test_ack_loaded();
  lnh_tb_rng rng = new(64'(seed) + 53);
  string speed_names[3] = '{"gen1", "gen2", "gen2x2"};
  int deadlines[3] = '{1350, 675, 675};
  int load_cycles;
  int ack_worst[3];
  int ack_open[3];
  int acks[3];
  int lbad_worst[3];
  int lbads[3];
  int links[3];
  int speed;

  load_cycles = count > 0 ? count : 30_000;
  start_hub(8'b1010_1011);
  cycles(500);
  foreach (ack_worst[s]) begin
    ack_worst[s] = 0;
    ack_open[s] = 0;
    acks[s] = 0;
    lbad_worst[s] = 0;
    lbads[s] = 0;
    links[s] = 0;
  end
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].link.ack_worst = 0;
    ports[p].link.ack_open_worst = 0;
    ports[p].link.ack_samples = 0;
    ports[p].link.ack_open_samples = 0;
    ports[p].link.measure_acks = 1;
  end
  ack_load(rng, load_cycles, 0);

  // the bad headers follow on the same load
  for (int p = 0; p < NumPorts; p++) begin
    ports[p].link.measure_acks = 0;
    ports[p].link.lbad_worst = 0;
    ports[p].link.lbad_samples = 0;
    ports[p].link.measure_lbad = 1;
  end
  ack_load(rng, load_cycles, 1);
  for (int p = 0; p < NumPorts; p++) ports[p].link.measure_lbad = 0;
  wait_idle(3_000_000, "loaded acknowledgments");

  for (int p = 0; p < NumPorts; p++) begin
    speed = ack_speed(p);
    links[speed]++;
    acks[speed] += ports[p].link.ack_samples;
    lbads[speed] += ports[p].link.lbad_samples;
    if (ports[p].link.ack_worst > ack_worst[speed]) ack_worst[speed] = ports[p].link.ack_worst;
    if (ports[p].link.ack_open_worst > ack_open[speed]) ack_open[speed] = ports[p].link.ack_open_worst;
    if (ports[p].link.lbad_worst > lbad_worst[speed]) lbad_worst[speed] = ports[p].link.lbad_worst;
    $display("port %0d at %s: worst LGOOD_n %0d over %0d, worst LBAD %0d over %0d", p, speed_names[speed],
             ports[p].link.ack_worst, ports[p].link.ack_samples, ports[p].link.lbad_worst,
             ports[p].link.lbad_samples);
    if (ports[p].link.ack_samples == 0) fail($sformatf("port %0d: no LGOOD_n was measured under load", p));
  end

  for (int s = 0; s < 3; s++) begin
    if (links[s] == 0) continue;
    if (lbads[s] == 0) fail($sformatf("no LBAD was measured on %s links under load", speed_names[s]));
    $display("METRIC ack_latency_loaded_%s %0d cycles 120 (%0d LGOOD_n on %0d links, worst %0d with no packet in progress)",
             speed_names[s], ack_worst[s], acks[s], links[s], ack_open[s]);
    $display("METRIC lbad_latency_loaded_%s %0d cycles 120 (%0d LBAD)", speed_names[s], lbad_worst[s], lbads[s]);
    if (ack_worst[s] > 120) fail($sformatf("worst LGOOD_n on %s links %0d cycles under load, target 120",
                                           speed_names[s], ack_worst[s]));
    if (lbad_worst[s] > 120) fail($sformatf("worst LBAD on %s links %0d cycles under load, target 120",
                                            speed_names[s], lbad_worst[s]));
    if (ack_worst[s] > deadlines[s] || lbad_worst[s] > deadlines[s]) begin
      fail($sformatf("LGOOD_n or LBAD on %s links past the deadline of %0d cycles of the specification",
                     speed_names[s], deadlines[s]));
    end
  end
  sb.check_drained("loaded acknowledgments");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_forward_gen1": begin
      test_claimed = 1'b1;
      test_forward_gen1();
      tests_done = 1'b1;
    end
    "top_ack_loaded": begin
      test_claimed = 1'b1;
      test_ack_loaded();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
