// throughput, DP spacing, forwarding latency and ITP cost with port 0 at gen 2x2

// DP spacing at port 0's egress. A gap runs from the word that ends a DPP to the first word of the next start
// set and counts the cycles in which tx_ready_i was set and nothing was offered. It is counted only when the next
// DP's DPP had been whole on rx_sym_i of its ingress for at least 20 cycles when the previous DPP ended, because a
// DPH into port 0 at x2 waits for its DPP. Each DPH is matched to its ingress by the origin field of its dw2.
localparam int GapStored = 20;

bit gap_watch;
int gap_samples[$];
int gap_skipped;
int unsigned gap_whole_at[MaxPorts][$];
int gap_end_run[MaxPorts];
int gap_idle;
bit gap_open;
int unsigned gap_end_at;
bit gap_pending;
int gap_pending_idle;
int unsigned gap_pending_end;
int unsigned gap_pending_start;
int gap_set_left;
int gap_header_byte;
int gap_most;
int unsigned gap_most_end;
int unsigned gap_most_whole;
int unsigned gap_most_start;

task automatic gap_reset();
  gap_samples.delete();
  gap_skipped = 0;
  foreach (gap_whole_at[p]) gap_whole_at[p].delete();
  foreach (gap_end_run[p]) gap_end_run[p] = 0;
  gap_idle = 0;
  gap_open = 1'b0;
  gap_pending = 1'b0;
  gap_set_left = 0;
  gap_header_byte = -1;
  gap_most = -1;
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

// byte 11 of the header holds the origin port in its upper half
function automatic void gap_origin(int origin);
  int unsigned whole;
  if (origin < 1 || origin >= NumPorts || gap_whole_at[origin].size() == 0) begin
    fail($sformatf("%0d a DPH from port %0d left port 0 with no DPP of that port whole", lnh_tb_now, origin));
    gap_pending = 1'b0;
    return;
  end
  whole = gap_whole_at[origin].pop_front();
  if (!gap_pending) return;
  gap_pending = 1'b0;
  if (whole + GapStored > gap_pending_end) begin
    gap_skipped++;
    return;
  end
  gap_samples.push_back(gap_pending_idle);
  if (lnh_tb_debug) begin
    $display("%0d dp gap of %0d idle cycles at port 0, DPP ended at %0d, next DP whole at %0d", gap_pending_start,
             gap_pending_idle, gap_pending_end, whole);
  end
  if (gap_pending_idle > gap_most) begin
    gap_most = gap_pending_idle;
    gap_most_end = gap_pending_end;
    gap_most_whole = whole;
    gap_most_start = gap_pending_start;
  end
endfunction

function automatic void gap_egress(lnh_kind_e kind, bit [7:0] data);
  if (gap_dpp_end(0, kind)) begin
    gap_open = 1'b1;
    gap_idle = 0;
    gap_end_at = lnh_tb_now;
  end
  if (gap_header_byte >= 0 && kind == LNH_K_DATA) begin
    if (gap_header_byte == 11) begin
      gap_header_byte = -1;
      gap_origin(int'(data[7:4]));
    end else begin
      gap_header_byte++;
    end
    return;
  end
  if (gap_set_left > 0) begin
    if (kind == LNH_K_EPF) begin
      gap_set_left = 0;
      gap_header_byte = 0;
    end
    return;
  end
  if (kind != LNH_K_DPHP) return;
  gap_set_left = 3;
  if (gap_open) begin
    gap_pending = 1'b1;
    gap_pending_idle = gap_idle;
    gap_pending_end = gap_end_at;
    gap_pending_start = lnh_tb_now;
  end
  gap_open = 1'b0;
endfunction

always @(negedge clk) begin
  if (gap_watch) begin
    #2ps;
    for (int p = 1; p < NumPorts; p++) begin
      if (!rx_sym[p].valid) continue;
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        if (gap_dpp_end(p, rx_sym[p].word.kind[lane])) gap_whole_at[p].push_back(lnh_tb_now);
      end
    end
    if (tx_sym[0].valid && tx_ready[0]) begin
      for (int lane = 0; lane < int'(tx_sym[0].count); lane++) begin
        gap_egress(tx_sym[0].word.kind[lane], tx_sym[0].word.data[lane]);
      end
    end else if (tx_ready[0] && gap_open) begin
      gap_idle++;
    end
  end
end

task automatic gap_report();
  int least;
  int over;
  int histogram[int];
  string text;
  least = gap_samples.size() != 0 ? gap_samples[0] : 0;
  over = 0;
  foreach (gap_samples[i]) begin
    if (gap_samples[i] < least) least = gap_samples[i];
    if (gap_samples[i] > 2) over++;
    if (histogram.exists(gap_samples[i])) histogram[gap_samples[i]]++;
    else histogram[gap_samples[i]] = 1;
  end
  text = "";
  foreach (histogram[idle]) text = {text, $sformatf(" %0d:%0d", idle, histogram[idle])};
  $display("dp gaps at port 0: %0d timed, min %0d, max %0d, %0d over 2 idle cycles, %0d with the next DP whole too late",
           gap_samples.size(), least, gap_most, over, gap_skipped);
  $display("dp gaps at port 0 by idle cycles (idle:count):%s", text);
  if (gap_most >= 0) begin
    $display("longest gap: DPP ended at %0d, next DP whole since %0d, its start set taken at %0d", gap_most_end,
             gap_most_whole, gap_most_start);
  end
  $display("METRIC dp_gap_x2 %0d cycles 2", gap_most);
  if (gap_samples.size() < 20) fail($sformatf("only %0d gaps between DPs were timed at port 0", gap_samples.size()));
  if (gap_most > 2) fail($sformatf("%0d of %0d gaps between DPs at port 0 exceed 2 idle cycles, the longest is %0d",
                                   over, gap_samples.size(), gap_most));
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
task automatic perf_bulk_in(int sources, string label, real target);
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

  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  perf_feed_in(sources, transfers);
  rate = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  $display("METRIC %s %0.3f GB/s %0.2f", label, rate, target);
  if (rate < target) fail($sformatf("%s %0.3f GB/s, target %0.2f", label, rate, target));

  wait_idle(1_000_000, label);
  if (sb.clean_aborts != aborts_before) fail($sformatf("%s: %0d DPPs ended bad on clean links", label,
                                                       sb.clean_aborts - aborts_before));
  if (total_retries() != retries_before) fail($sformatf("%s: %0d transfers were retried", label,
                                                         total_retries() - retries_before));
  check_partners(label);
  check_counters_zero(label);
  sb.check_drained(label);
endtask

// Ports 1 and 2 at Gen 2x1 each send 100 DPs of 1,024 bytes to the host, with no SKP toward the hub. The host
// frees each of its seven buffers per class as soon as it takes the header, so that port 0's egress is limited
// only by its link. The throughput is taken after the first eight DPs of each port.
task automatic test_x2_perf_dp_gap();
  int transfers;
  int retries_before;
  longint bytes_before;
  int unsigned start_cycle;
  real rate;
  transfers = count > 0 ? count : 100;
  perf_start(8'hff);
  ports[0].link.process_cycles = 0;
  for (int p = 1; p <= 2; p++) ports[p].pcs.skp_ppm = 0;
  retries_before = total_retries();
  gap_reset();
  gap_watch = 1'b1;
  perf_feed_in(2, 8);
  bytes_before = sb.good_bytes;
  start_cycle = lnh_tb_now;
  perf_feed_in(2, transfers - 8);
  rate = real'(sb.good_bytes - bytes_before) / real'(lnh_tb_now - start_cycle) * 0.45;
  wait_idle(1_000_000, "DP spacing");
  gap_watch = 1'b0;
  $display("METRIC bulk_in_x2_from_two_gen2x1_no_skp %0.3f GB/s 2.20", rate);
  if (rate < 2.20) fail($sformatf("bulk IN without SKP %0.3f GB/s, target 2.20", rate));
  gap_report();
  if (total_retries() != retries_before) fail($sformatf("DP spacing: %0d transfers were retried",
                                                         total_retries() - retries_before));
  check_partners("DP spacing");
  check_counters_zero("DP spacing");
  sb.check_drained("DP spacing");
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
      perf_bulk_in(2, "bulk_in_x2_from_two_gen2x1", 2.20);
      tests_done = 1'b1;
    end
    "top_x2_perf_dp_gap": begin
      test_claimed = 1'b1;
      test_x2_perf_dp_gap();
      tests_done = 1'b1;
    end
    "top_x2_perf_bulk_in1": begin
      test_claimed = 1'b1;
      perf_bulk_in(1, "bulk_in_x2_from_one_gen2x1", 1.10);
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
