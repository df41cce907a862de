// throughput, DP spacing, forwarding latency and ITP cost with port 0 at gen 2x2

// DP spacing at port 0's egress. A gap runs from the last symbol of a DPP to the first DPHP of the next start
// set and counts the cycles in which tx_ready_i was set and no word was offered. It is counted only when the next
// DP's whole DPP had reached the hub before the previous DPH started to leave, because a DPH into port 0 at x2
// waits for its DPP, so a later DP is late at the source and not at the egress.
bit gap_watch;
int gap_samples[$];
int gap_skipped;
int unsigned gap_dpps_in;
int unsigned gap_dphs_out;
int unsigned gap_in_then;
int unsigned gap_out_then;
int gap_idle;
bit gap_open;
int gap_end_run[MaxPorts];
int gap_start_run;

task automatic gap_reset();
  gap_samples.delete();
  gap_skipped = 0;
  gap_dpps_in = 0;
  gap_dphs_out = 0;
  gap_in_then = 0;
  gap_out_then = 0;
  gap_idle = 0;
  gap_open = 1'b0;
  gap_start_run = 0;
  foreach (gap_end_run[p]) gap_end_run[p] = 0;
endtask

// END END END EPF closes a DPP, SKP may sit anywhere
function automatic bit gap_dpp_end(int p, lnh_kind_e kind);
  if (kind == LNH_K_SKP) return 1'b0;
  if (kind == LNH_K_END) begin
    gap_end_run[p]++;
    return 1'b0;
  end
  if (kind == LNH_K_EPF && gap_end_run[p] >= 3) begin
    gap_end_run[p] = 0;
    return 1'b1;
  end
  gap_end_run[p] = 0;
  return 1'b0;
endfunction

function automatic void gap_egress(lnh_kind_e kind);
  if (gap_dpp_end(0, kind)) begin
    gap_open = 1'b1;
    gap_idle = 0;
  end
  if (kind != LNH_K_DPHP) begin
    gap_start_run = 0;
    return;
  end
  if (gap_start_run++ != 0) return;
  if (gap_open) begin
    if (gap_in_then >= gap_out_then + 2) begin
      gap_samples.push_back(gap_idle);
      if (lnh_tb_debug) $display("%0d dp gap of %0d idle cycles at port 0", lnh_tb_now, gap_idle);
    end else begin
      gap_skipped++;
    end
  end
  gap_open = 1'b0;
  gap_in_then = gap_dpps_in;
  gap_out_then = gap_dphs_out;
  gap_dphs_out++;
endfunction

always @(negedge clk) begin
  if (gap_watch) begin
    #2ps;
    for (int p = 1; p < NumPorts; p++) begin
      if (!rx_sym[p].valid) continue;
      for (int lane = 0; lane < LNH_LANES; lane++) if (gap_dpp_end(p, rx_sym[p].word.kind[lane])) gap_dpps_in++;
    end
    if (tx_sym[0].valid && tx_ready[0]) begin
      for (int lane = 0; lane < int'(tx_sym[0].count); lane++) gap_egress(tx_sym[0].word.kind[lane]);
    end else if (tx_ready[0] && gap_open) begin
      gap_idle++;
    end
  end
end

task automatic gap_report(bit checked);
  int least;
  int most;
  int over;
  least = gap_samples.size() != 0 ? gap_samples[0] : 0;
  most = 0;
  over = 0;
  foreach (gap_samples[i]) begin
    if (gap_samples[i] < least) least = gap_samples[i];
    if (gap_samples[i] > most) most = gap_samples[i];
    if (gap_samples[i] > 2) over++;
  end
  $display("dp gaps at port 0: %0d timed, min %0d, max %0d, %0d over 2 idle cycles, %0d with the next DP not yet stored",
           gap_samples.size(), least, most, over, gap_skipped);
  if (!checked) begin
    $display("METRIC dp_gap_x2 %0d cycles 2 (checked by top_x2_perf_dp_gap)", most);
    return;
  end
  $display("METRIC dp_gap_x2 %0d cycles 2", most);
  if (gap_samples.size() < 20) fail($sformatf("only %0d gaps between DPs were timed at port 0", gap_samples.size()));
  if (most > 2) fail($sformatf("%0d of %0d gaps between DPs at port 0 exceed 2 idle cycles, the longest is %0d",
                               over, gap_samples.size(), most));
endtask

// port 0 at gen 2x2, the downstream ports at the speeds of the mask
task automatic perf_start(bit [7:0] gen2_mask);
  void'(ports[0].set_mode(1, 1));
  start_hub(gen2_mask);
  if (!x2_mode_is(1, 1)) x2_mode(1, 1, "start");
  cycles(500);
endtask

task automatic perf_feed_in(int sources, int transfers);
  for (int i = 0; i < transfers; i++) begin
    for (int p = 1; p <= sources; p++) begin
      while (ports[p].link.backlog() > 12) cycles(10);
      device_up(p, 1, 1024);
    end
  end
endtask

task automatic perf_feed_out(int sinks, int transfers);
  for (int i = 0; i < transfers; i++) begin
    for (int p = 1; p <= sinks; p++) begin
      while (ports[0].link.backlog() > 16) cycles(10);
      host_to(p, 1, 1024);
    end
  end
endtask

// Bulk IN from the first sources downstream ports, measured over a window that starts and ends with every
// source queue full
task automatic perf_bulk_in(int sources, string label, real target, bit gap_checked);
  int transfers;
  int retries_before;
  int aborts_before;
  longint bytes_before;
  int unsigned start_cycle;
  real rate;
  transfers = count > 0 ? count : 60;
  perf_start(8'hff);
  retries_before = total_retries();
  aborts_before = sb.clean_aborts;
  perf_feed_in(sources, 8);

  gap_reset();
  gap_watch = sources > 1;
  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  perf_feed_in(sources, transfers);
  rate = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  gap_watch = 1'b0;

  if (target > 0.0) begin
    $display("METRIC %s %0.3f GB/s %0.2f", label, rate, target);
    if (rate < target) fail($sformatf("%s %0.3f GB/s, target %0.2f", label, rate, target));
  end else begin
    $display("METRIC %s %0.3f GB/s 2.20 (checked by top_x2_perf_bulk_in2)", label, rate);
  end
  if (sources > 1) gap_report(gap_checked);

  wait_idle(1_000_000, label);
  if (sb.clean_aborts != aborts_before) fail($sformatf("%s: %0d DPPs ended bad on clean links", label,
                                                       sb.clean_aborts - aborts_before));
  if (total_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", label,
                                                         total_retries() - retries_before));
  check_partners(label);
  check_counters_zero(label);
  sb.check_drained(label);
endtask

// OUT from port 0 to the first sinks downstream ports, timed from the first transfer to the last good DPP
task automatic perf_out_window(int sinks, int transfers, string label, output int unsigned elapsed,
                               output longint bytes);
  longint start_bytes[MaxPorts];
  int unsigned start_cycle;
  int unsigned last_at;
  int waited;
  bit streaming;
  for (int p = 1; p <= sinks; p++) start_bytes[p] = ports[p].agent.good_bytes;
  start_cycle = lnh_tb_now;
  last_at = start_cycle;
  bytes = 0;
  fork
    perf_feed_out(sinks, transfers);
    begin
      waited = 0;
      do begin
        longint total;
        cycles(1);
        total = 0;
        for (int p = 1; p <= sinks; p++) total += ports[p].agent.good_bytes - start_bytes[p];
        if (total != bytes) begin
          bytes = total;
          last_at = lnh_tb_now;
        end
        streaming = bytes < longint'(sinks) * transfers * 1024;
        if (++waited > 2_000_000) begin
          fail($sformatf("%s: the OUT stream did not finish within 2,000,000 cycles", label));
          streaming = 1'b0;
        end
      end while (streaming);
    end
  join
  elapsed = last_at - start_cycle;
endtask

task automatic test_x2_perf_out2();
  int transfers;
  int unsigned elapsed;
  longint bytes;
  longint start_bytes[3];
  real rate;
  transfers = count > 0 ? count : 60;
  perf_start(8'hff);
  perf_feed_out(2, 8);
  for (int p = 1; p <= 2; p++) start_bytes[p] = ports[p].agent.good_bytes;
  perf_out_window(2, transfers, "OUT to two ports", elapsed, bytes);
  rate = real'(bytes) / real'(elapsed) * 0.45;
  $display("METRIC out_throughput_x2_to_two_gen2x1 %0.3f GB/s - (%0d Type 2 receive buffers on port 0)", rate,
           int'(Cfg.up_type2));
  for (int p = 1; p <= 2; p++) begin
    $display("METRIC out_throughput_x2_to_port%0d %0.3f GB/s -", p,
             real'(ports[p].agent.good_bytes - start_bytes[p]) / real'(elapsed) * 0.45);
  end
  wait_idle(1_000_000, "OUT to two ports");
  check_partners("OUT to two ports");
  check_counters_zero("OUT to two ports");
  sb.check_drained("OUT to two ports");
endtask

// A DPH into port 0 at x2 waits for its whole DPP, so this latency is printed and not checked
task automatic perf_dph_into_x2(int ingress, string label);
  int latency;
  int waited = 0;
  ports[0].first_header_out_at = 0;
  device_up(ingress, 1, 1024);
  while (ports[0].first_header_out_at == 0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  latency = int'(ports[0].first_header_out_at) - int'(ports[ingress].last_header_in_at);
  $display("METRIC %s %0d cycles 40 (listed miss, not checked)", label, latency);
  if (waited >= 20_000) fail({label, ": header never left the hub"});
  wait_idle(100_000, label);
endtask

// port 1 at gen 2x1 and port 2 at gen 1x1, hub idle between headers
task automatic test_x2_perf_forward();
  perf_start(8'b1111_1011);
  if (!ports[1].ltssm.gen2 || ports[2].ltssm.gen2) fail("ports 1 and 2 did not train at gen 2 and gen 1");
  measure_latency(0, 1, 1, "forward_dph_gen2x2_to_gen2x1");
  measure_latency(0, 2, 1, "forward_dph_gen2x2_to_gen1x1");
  measure_latency(0, 1, 0, "forward_tp_gen2x2_to_gen2x1");
  measure_latency(1, 0, 0, "forward_tp_gen2x1_to_gen2x2");
  measure_latency(0, 2, 0, "forward_tp_gen2x2_to_gen1x1");
  measure_latency(2, 0, 0, "forward_tp_gen1x1_to_gen2x2");
  perf_dph_into_x2(1, "forward_dph_gen2x1_to_gen2x2");
  measure_latency(2, 0, 1, "forward_dph_gen1x1_to_gen2x2");
  sb.check_drained("forward");
endtask

// The same OUT load to port 1 alone, whose egress then sets the pace, without ITPs, with the ITP stream and
// without ITPs again. The lengthening of the window over the ITPs sent in it is the cost of one ITP, against 5
// cycles for a copy on the wire. The two windows without ITPs show the spread from the PCS models alone.
task automatic test_x2_perf_itp();
  int transfers;
  int unsigned clean[2];
  int unsigned loaded;
  longint bytes;
  int sent_before;
  int itps;
  real lengthening;
  transfers = count > 0 ? count : 60;
  perf_start(8'hff);
  perf_out_window(1, transfers, "ITP, no ITPs", clean[0], bytes);
  wait_idle(1_000_000, "ITP, no ITPs");

  itp_stream_start();
  sent_before = sb.itp.sent;
  perf_out_window(1, transfers, "ITP, stream", loaded, bytes);
  itps = sb.itp.sent - sent_before;
  wait_idle(1_000_000, "ITP, stream");
  itp_stream_stop("ITP on a loaded egress");

  perf_out_window(1, transfers, "ITP, no ITPs again", clean[1], bytes);
  wait_idle(1_000_000, "ITP, no ITPs again");

  lengthening = itps > 0 ? (real'(loaded) - (real'(clean[0]) + real'(clean[1])) / 2.0) / real'(itps) : 0.0;
  $display("loaded window %0d and %0d cycles without ITPs, %0d cycles with %0d ITPs", clean[0], clean[1], loaded,
           itps);
  $display("METRIC itp_window_lengthening_x2 %0.1f cycles -", lengthening);
  if (itps < 4) fail($sformatf("only %0d ITPs were sent in the loaded window", itps));
  check_partners("ITP on a loaded egress");
  sb.check_drained("ITP on a loaded egress");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_x2_perf_bulk_in2": begin
      test_claimed = 1'b1;
      perf_bulk_in(2, "bulk_in_x2_from_two_gen2x1", 2.20, 0);
      tests_done = 1'b1;
    end
    "top_x2_perf_dp_gap": begin
      test_claimed = 1'b1;
      perf_bulk_in(2, "bulk_in_x2_from_two_gen2x1", 0.0, 1);
      tests_done = 1'b1;
    end
    "top_x2_perf_bulk_in1": begin
      test_claimed = 1'b1;
      perf_bulk_in(1, "bulk_in_x2_from_one_gen2x1", 1.10, 0);
      tests_done = 1'b1;
    end
    "top_x2_perf_out2": begin
      test_claimed = 1'b1;
      test_x2_perf_out2();
      tests_done = 1'b1;
    end
    "top_x2_perf_forward": begin
      test_claimed = 1'b1;
      test_x2_perf_forward();
      tests_done = 1'b1;
    end
    "top_x2_perf_itp": begin
      test_claimed = 1'b1;
      test_x2_perf_itp();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
