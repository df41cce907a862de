// upstream port at gen 2x2: credits, sequence window, replay, mode changes and targets

localparam int X2Command = 0;
localparam int X2Header = 1;
localparam int X2Request = 2;
localparam int X2DppStart = 3;
localparam int X2DppEnd = 4;

localparam int X2Scan = 0;
localparam int X2Body = 1;
localparam int X2Skip = 2;

// port 0's state, speed and lane count in one register
localparam bit [11:0] RegUpLink = 12'h058;
localparam int X2LanesBit = 4;

typedef struct {
  bit to_hub;
  int kind;
  int epoch;
  int unsigned first_at;
  int unsigned last_at;
  bit [10:0] info;
  bit [31:0] dw0;
  bit [31:0] dw1;
  bit [31:0] dw2;
  bit [15:0] lcw;
} x2_event_t;

// link commands, headers and requests of port 0, decoded from the wire in both directions
x2_event_t x2_events[$];
bit x2_watching;
int x2_epoch;
lnh_link_state_e x2_state_seen;
lnh_link_req_e x2_req_seen;
lnh_kind_e x2_kinds[2][4];
int unsigned x2_times[2][4];
int x2_fill[2];
int x2_state[2];
int x2_want[2];
bit x2_in_header[2];
bit x2_header_dph[2];
int x2_count[2];
bit [7:0] x2_body[2][16];
int unsigned x2_from[2];
int x2_used_max[2];
int x2_tx_words;

function automatic void x2_record(int dir, int kind, bit [10:0] info);
  x2_event_t entry;
  entry.to_hub = dir == 1;
  entry.kind = kind;
  entry.epoch = x2_epoch;
  entry.first_at = x2_from[dir];
  entry.last_at = lnh_tb_now;
  entry.info = info;
  entry.dw0 = {x2_body[dir][3], x2_body[dir][2], x2_body[dir][1], x2_body[dir][0]};
  entry.dw1 = {x2_body[dir][7], x2_body[dir][6], x2_body[dir][5], x2_body[dir][4]};
  entry.dw2 = {x2_body[dir][11], x2_body[dir][10], x2_body[dir][9], x2_body[dir][8]};
  entry.lcw = {x2_body[dir][15], x2_body[dir][14]};
  x2_events.push_back(entry);
endfunction

// one symbol other than SKP, dir 0 from the hub and 1 toward it
function automatic void x2_symbol(int dir, lnh_kind_e kind, bit [7:0] data);
  lnh_kind_e set;
  bit [15:0] first;
  bit [15:0] second;
  if (x2_state[dir] != X2Scan) begin
    if (x2_state[dir] == X2Body) x2_body[dir][x2_count[dir]] = data;
    x2_count[dir]++;
    if (x2_count[dir] < x2_want[dir]) return;
    x2_fill[dir] = 0;
    if (x2_state[dir] == X2Skip) begin
      x2_state[dir] = X2Scan;
    end else if (x2_in_header[dir]) begin
      x2_record(dir, X2Header, '0);
      x2_in_header[dir] = 0;
      x2_state[dir] = X2Scan;
      // a gen 2 DPH carries a replica of four symbols
      if (x2_header_dph[dir]) begin
        x2_state[dir] = X2Skip;
        x2_want[dir] = 4;
        x2_count[dir] = 0;
      end
    end else begin
      x2_state[dir] = X2Scan;
      first = {x2_body[dir][1], x2_body[dir][0]};
      second = {x2_body[dir][3], x2_body[dir][2]};
      if (lnh_tb_lc_ok(first)) x2_record(dir, X2Command, first[10:0]);
      else if (lnh_tb_lc_ok(second)) x2_record(dir, X2Command, second[10:0]);
    end
    return;
  end

  for (int i = 0; i < 3; i++) begin
    x2_kinds[dir][i] = x2_kinds[dir][i+1];
    x2_times[dir][i] = x2_times[dir][i+1];
  end
  x2_kinds[dir][3] = kind;
  x2_times[dir][3] = lnh_tb_now;
  if (x2_fill[dir] < 4) x2_fill[dir]++;
  if (x2_fill[dir] < 4 || x2_kinds[dir][3] != LNH_K_EPF) return;
  set = x2_kinds[dir][0];
  if (x2_kinds[dir][1] != set || x2_kinds[dir][2] != set) return;
  x2_from[dir] = x2_times[dir][0];
  if (set inside {LNH_K_SDP, LNH_K_END, LNH_K_EDB}) begin
    x2_record(dir, set == LNH_K_SDP ? X2DppStart : X2DppEnd, '0);
    x2_fill[dir] = 0;
    return;
  end
  if (!(set inside {LNH_K_SHP, LNH_K_DPHP, LNH_K_SLC})) return;
  x2_state[dir] = X2Body;
  x2_count[dir] = 0;
  x2_in_header[dir] = set != LNH_K_SLC;
  x2_header_dph[dir] = set == LNH_K_DPHP && link[0].speed == LNH_GEN2;
  x2_want[dir] = set == LNH_K_SLC ? 4 : 16;
endfunction

function automatic void x2_reset_parse();
  for (int dir = 0; dir < 2; dir++) begin
    x2_state[dir] = X2Scan;
    x2_fill[dir] = 0;
    x2_in_header[dir] = 0;
  end
endfunction

// sampled after the port models take the words, so the times match theirs
always @(negedge clk) begin
  if (running) begin
    #2ps;
    if (x2_watching) begin
      if (ports[0].ltssm.state == LNH_LS_U0 && x2_state_seen != LNH_LS_U0) x2_epoch++;
      if (ports[0].ltssm.state != LNH_LS_U0) x2_reset_parse();
      x2_state_seen = ports[0].ltssm.state;
      if (tx_sym[0].valid && tx_ready[0]) begin
        for (int lane = 0; lane < int'(tx_sym[0].count) && lane < LNH_UP_LANES; lane++) begin
          if (tx_sym[0].word.kind[lane] != LNH_K_SKP) x2_symbol(0, tx_sym[0].word.kind[lane], tx_sym[0].word.data[lane]);
        end
      end
      if (rx_sym[0].valid) begin
        for (int lane = 0; lane < LNH_UP_LANES; lane++) begin
          if (rx_sym[0].word.kind[lane] != LNH_K_SKP) x2_symbol(1, rx_sym[0].word.kind[lane], rx_sym[0].word.data[lane]);
        end
      end
      if (link_req[0] != x2_req_seen) begin
        x2_event_t entry;
        entry.kind = X2Request;
        entry.epoch = x2_epoch;
        entry.first_at = lnh_tb_now;
        entry.last_at = lnh_tb_now;
        entry.info = 11'(link_req[0]);
        x2_events.push_back(entry);
        x2_req_seen = link_req[0];
      end
      for (int c = 0; c < 2; c++) begin
        int used;
        used = ports[0].link.capacity[c] - ports[0].link.free_buffers[c];
        if (used > x2_used_max[c]) x2_used_max[c] = used;
      end
    end
    if (tx_sym[0].valid) x2_tx_words++;
  end
end

task automatic x2_watch_on();
  x2_events.delete();
  x2_reset_parse();
  x2_state_seen = ports[0].ltssm.state;
  x2_req_seen = link_req[0];
  x2_used_max = '{0, 0};
  x2_watching = 1;
endtask

// event lookup

function automatic int x2_find(bit to_hub, int kind, int unsigned after, bit [10:0] info = '0);
  foreach (x2_events[i]) begin
    if (x2_events[i].kind != kind || x2_events[i].first_at < after) continue;
    if (kind != X2Request && x2_events[i].to_hub != to_hub) continue;
    if (kind != X2Header && x2_events[i].info != info) continue;
    return i;
  end
  return -1;
endfunction

function automatic bit x2_is_lcrd(bit [10:0] info);
  return info[10:7] == 4'b0001 && info[6:4] == 3'd0;
endfunction

// LCRD letters of one class in one stay in U0
function automatic void x2_letters(bit to_hub, int cls, int epoch, ref int letters[$]);
  letters.delete();
  foreach (x2_events[i]) begin
    if (x2_events[i].kind != X2Command || x2_events[i].to_hub != to_hub || x2_events[i].epoch != epoch) continue;
    if (!x2_is_lcrd(x2_events[i].info) || int'(x2_events[i].info[3]) != cls) continue;
    letters.push_back(int'(x2_events[i].info[2:0]));
  end
endfunction

// headers first sent (DL clear) or resent (DL set) from one side since a cycle
function automatic int x2_headers(bit to_hub, bit resent, int unsigned after);
  int total = 0;
  foreach (x2_events[i]) begin
    if (x2_events[i].kind == X2Header && x2_events[i].to_hub == to_hub && x2_events[i].first_at >= after &&
        x2_events[i].lcw[9] == resent) begin
      total++;
    end
  end
  return total;
endfunction

function automatic void x2_header_seqs(bit to_hub, bit resent, int unsigned after, ref int seqs[$]);
  seqs.delete();
  foreach (x2_events[i]) begin
    if (x2_events[i].kind == X2Header && x2_events[i].to_hub == to_hub && x2_events[i].first_at >= after &&
        x2_events[i].lcw[9] == resent) begin
      seqs.push_back(int'(x2_events[i].lcw[3:0]));
    end
  end
endfunction

// letters of a class run A, B, ... in order of the mode from the advertisement on
task automatic x2_check_letters(string where, bit to_hub, int cls, int modulus, int least);
  int letters[$];
  string side;
  side = to_hub ? "host" : "hub";
  x2_letters(to_hub, cls, x2_epoch, letters);
  if (letters.size() < least) begin
    fail($sformatf("%s: the %s sent %0d LCRD%0d_x, %0d needed to reach the wrap", where, side, letters.size(),
                   cls + 1, least));
  end
  foreach (letters[i]) begin
    if (letters[i] != i % modulus) begin
      fail($sformatf("%s: LCRD%0d_x number %0d from the %s has letter %0d, expected %0d", where, cls + 1, i, side,
                     letters[i], i % modulus));
      break;
    end
  end
  $display("%s: %0d LCRD%0d_x from the %s in letter order modulo %0d", where, letters.size(), cls + 1, side,
           modulus);
endtask

task automatic x2_check_seqs(string where, int seqs[$], int first, int total);
  if (seqs.size() != total) begin
    fail($sformatf("%s: %0d headers, expected %0d", where, seqs.size(), total));
    return;
  end
  foreach (seqs[i]) begin
    if (seqs[i] != (first + i) % 16) begin
      fail($sformatf("%s: header %0d carries sequence %0d, expected %0d", where, i, seqs[i], (first + i) % 16));
      return;
    end
  end
endtask

// mode of port 0

function automatic bit x2_mode_is(bit gen2, bit x2);
  return ports[0].ltssm.gen2 == gen2 && link[0].lanes == (x2 ? LNH_X2 : LNH_X1);
endfunction

task automatic x2_port_state(output lnh_link_state_e state, output bit gen2, output bit x2);
  bit [31:0] value;
  bit [31:0] up_value;
  reg_read(RegPortState, value);
  reg_read(RegUpLink, up_value);
  state = lnh_link_state_e'(up_value[2:0]);
  gen2 = up_value[3];
  x2 = up_value[X2LanesBit];
  if (up_value[3:0] != value[3:0]) begin
    fail($sformatf("UP_LINK reads %02h and port 0 of PORT_STATE %01h", up_value[4:0], value[3:0]));
  end
endtask

task automatic x2_expect_state(lnh_link_state_e state, bit gen2, bit x2, string where);
  lnh_link_state_e seen;
  bit seen_gen2;
  bit seen_x2;
  x2_port_state(seen, seen_gen2, seen_x2);
  if (seen != state || seen_gen2 != gen2 || seen_x2 != x2) begin
    fail($sformatf("%s: UP_LINK shows %s, speed %0d, lanes x%0d, expected %s, %0d, x%0d", where,
                   seen.name(), seen_gen2, seen_x2 ? 2 : 1, state.name(), gen2, x2 ? 2 : 1));
  end
endtask

// takes port 0 down, trains it in the given mode and waits for every port
task automatic x2_mode(bit gen2, bit x2, string where, bit wait_all = 1);
  ports[0].ltssm.hold_down = 1;
  cycles(100);
  if (!ports[0].set_mode(gen2, x2)) fail($sformatf("%s: the mode was not taken with the link down", where));
  ports[0].ltssm.hold_down = 0;
  if (!wait_all) return;
  wait_ready(0, NumDs, 200_000);
  if (!x2_mode_is(gen2, x2)) fail($sformatf("%s: port 0 did not train in the requested mode", where));
endtask

// the watch runs from the start, so that the letters of each stay in U0 are seen from the advertisement on
task automatic x2_start();
  x2_watch_on();
  void'(ports[0].set_mode(1, 1));
  start_hub(8'hff);
  if (!x2_mode_is(1, 1)) x2_mode(1, 1, "start");
  cycles(500);
endtask

// The hub's advertisement on port 0: one Type 1 buffer and the build's Type 2 buffers in Gen 2 modes. A buffer
// freed later follows the LGOOD_n of its header, so the advertisement is what comes before the second LGOOD_n.
// A buffer still taken at the entry to U0 is left out and returned later, so after mid-traffic it is at most that.
task automatic x2_check_advertisement(string where, bit exact = 1);
  int counted[2];
  int lgoods;
  counted = '{0, 0};
  lgoods = 0;
  foreach (x2_events[i]) begin
    if (x2_events[i].epoch != x2_epoch || x2_events[i].to_hub || x2_events[i].kind != X2Command) continue;
    if (x2_events[i].info[10:4] == 7'd0 && ++lgoods == 2) break;
    if (x2_is_lcrd(x2_events[i].info)) counted[x2_events[i].info[3]]++;
  end
  if (exact ? (counted[0] != lnh_ref_hub_credits(0, 1, 0) || counted[1] != lnh_ref_hub_credits(0, 1, 1)) :
      (counted[0] > lnh_ref_hub_credits(0, 1, 0) || counted[1] > lnh_ref_hub_credits(0, 1, 1))) begin
    fail($sformatf("%s: the hub advertised %0d LCRD1_x and %0d LCRD2_x on port 0, expected %0d and %0d", where,
                   counted[0], counted[1], lnh_ref_hub_credits(0, 1, 0), lnh_ref_hub_credits(0, 1, 1)));
  end
endtask

// queues one TP after another from device 1 until the hub's next sequence number to the host is the one given
task automatic x2_seq_to(int seq, string where);
  for (int guard = 0; guard < 20 && int'(ports[0].link.rx_expect) != seq; guard++) begin
    ports[1].link.queue(ports[1].agent.make_to(0, TypeTp, SubData, 0, '0));
    wait_idle(50_000, where);
  end
  if (int'(ports[0].link.rx_expect) != seq) fail($sformatf("%s: the hub's next sequence number is %0d, expected %0d",
                                                           where, ports[0].link.rx_expect, seq));
endtask

// one header of each class from the devices to the host, spread over the devices
task automatic x2_upstream_burst(int tps, int dps, int length);
  for (int i = 0; i < tps || i < dps; i++) begin
    if (i < tps) device_up(1 + i % NumDs, 0, 0);
    if (i < dps) device_up(1 + (i + 1) % NumDs, 1, length);
  end
endtask

// Every header toward the host keeps its ingress buffer until the host acknowledges it, so with acknowledgments
// held a device can source one TP and two DPs. The first device and the counts are the caller's.
task automatic x2_held_burst(int first_device, int tps, int dps, int length);
  for (int i = 0; i < tps; i++) device_up(first_device + i, 0, 0);
  for (int i = 0; i < dps; i++) device_up(1 + i % NumDs, 1, length);
endtask

// headers that can wait unacknowledged toward the host: one Type 1 per device, seven Type 2 within the credits
function automatic int x2_held_limit();
  int type1;
  type1 = NumDs < lnh_ref_credit_max(1) ? NumDs : lnh_ref_credit_max(1);
  return type1 + lnh_ref_credit_max(1);
endfunction

task automatic x2_wait_headers(bit to_hub, int unsigned since, int total, int limit);
  for (int waited = 0; x2_headers(to_hub, 0, since) < total && waited < limit; waited++) cycles(1);
endtask

task automatic x2_clear_counters();
  int value;
  for (int i = 0; i < 8; i++) counter(0, 12'(4 * i), value);
endtask

// 1: LCRD letters to G and the wrap to A in both classes and both directions

task automatic test_x2_credit_letters();
  string where = "credit letters";
  int letters;
  letters = lnh_ref_credit_max(1);
  x2_start();
  x2_check_advertisement(where);
  x2_clear_counters();

  // the hub returns a credit for each header from the host
  for (int i = 0; i < 16; i++) begin
    host_to(1 + i % NumDs, 0, 0);
    host_to(1 + (i + 2) % NumDs, 1, 64);
  end
  wait_idle(300_000, where);

  // the host frees its buffers late, so the hub must spend all seven credits of a class
  ports[0].link.process_cycles = 600;
  x2_upstream_burst(16, 16, 64);
  wait_idle(300_000, where);
  ports[0].link.process_cycles = 20;

  for (int c = 0; c < 2; c++) begin
    x2_check_letters(where, 0, c, letters, letters + 2);
    x2_check_letters(where, 1, c, letters, letters + 2);
    $display("%s: the hub held up to %0d host buffers of class %0d", where, x2_used_max[c], c + 1);
    if (x2_used_max[c] != letters) fail($sformatf("%s: the hub filled %0d of the host's %0d buffers of class %0d",
                                                  where, x2_used_max[c], letters, c + 1));
  end
  expect_count(0, CntRecovery, 0, "RECOVERY", where);
  expect_count(0, CntLcmdDrop, 0, "LCMD_DROP", where);
  sb.check_drained(where);
  check_partners(where);
endtask

// 2: an LCRD_x over seven and one out of letter order

task automatic x2_lcrd_fault_round(int cls, bit over, string where);
  int letters[$];
  int letter;
  int earlier;
  bit seen;

  wait_idle(100_000, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;
  x2_letters(1, cls, x2_epoch, letters);
  letter = letters.size() % lnh_ref_credit_max(1);
  if (!over) begin
    // one header of the class takes a credit, and its LCRD_x is held back
    ports[0].link.hold_credits = 1;
    if (cls == 0) device_up(1, 0, 0);
    else device_up(1, 1, 32);
    for (int waited = 0; ports[0].link.lcrd_pending[cls] == 0 && waited < 5000; waited++) cycles(1);
    if (ports[0].link.lcrd_pending[cls] == 0) fail($sformatf("%s: the host never owed an LCRD", where));
    letter = (letter + 1) % lnh_ref_credit_max(1);
  end
  ports[0].link.send_lcrd(cls, letter);
  wait_hub_recovery(0, earlier, 2000, where, seen);
  ports[0].link.hold_credits = 0;
  wait_ready(0, 0);

  // traffic flows again in both directions
  host_to(1, 0, 0);
  host_to(2, 1, 100);
  device_up(1, 0, 0);
  device_up(2, 1, 100);
  wait_idle(200_000, where);
  expect_count(0, CntRecovery, 1, "RECOVERY", where);
  expect_count(0, CntNoCredit, 0, "NO_CREDIT", where);
endtask

task automatic test_x2_credit_faults();
  x2_start();
  x2_lcrd_fault_round(0, 1, "LCRD1_x over seven");
  x2_lcrd_fault_round(1, 1, "LCRD2_x over seven");
  x2_lcrd_fault_round(0, 0, "LCRD1_x out of order");
  x2_lcrd_fault_round(1, 0, "LCRD2_x out of order");
  sb.check_drained("credit faults");
  check_partners("credit faults");
endtask

// 3: fourteen headers outstanding toward the host across the wrap from 15 to 0, and a lost LGOOD_n. The small
// build has four devices, so eleven headers are the most it can hold toward the host.

task automatic test_x2_window14();
  string where = "fourteen outstanding";
  int seqs[$];
  int total;
  int earlier;
  int unsigned since;
  int unsigned recovered_at;
  bit seen;

  x2_start();
  x2_seq_to(8, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;
  total = x2_held_limit();

  // the host holds its LGOOD_n and LCRD_x while the headers arrive
  ports[0].link.hold_acks = 1;
  ports[0].link.hold_credits = 1;
  since = lnh_tb_now;
  x2_held_burst(1, total - lnh_ref_credit_max(1), lnh_ref_credit_max(1), 64);
  x2_wait_headers(0, since, total, 20_000);
  cycles(200);
  x2_header_seqs(0, 0, since, seqs);
  $display("%s: %0d headers outstanding toward the host", where, seqs.size());
  x2_check_seqs(where, seqs, 8, total);

  // LGOOD_15 is damaged in both copies, so LGOOD_0 reaches the hub out of order
  ports[0].link.tx_drop_lgood = 15;
  ports[0].link.release_acks();
  ports[0].link.hold_credits = 0;
  wait_hub_recovery(0, earlier, 2000, where, seen);
  recovered_at = lnh_tb_now;
  wait_ready(0, 0);
  wait_idle(200_000, where);

  // the advertisement after Recovery covers every header, so nothing is sent again
  if (x2_headers(0, 1, recovered_at) != 0) begin
    fail($sformatf("%s: the hub resent %0d headers after the advertisement covered them all", where,
                   x2_headers(0, 1, recovered_at)));
  end
  if (ports[0].link.tx_drop_lgood != -1) fail($sformatf("%s: the host never sent LGOOD_15", where));
  expect_count(0, CntRecovery, 1, "RECOVERY", where);
  expect_count(0, CntLcmdDrop, 1, "LCMD_DROP", where);
  sb.check_drained(where);
  check_partners(where);
endtask

// 4: two lost LGOOD_n whose LCRD_x arrive, then a burst against the sequence window of 15

task automatic test_x2_window_g2();
  string where = "window after two lost LGOOD_n";
  int seqs[$];
  int earlier;
  int outstanding;
  int expected;
  int unsigned since;
  int unsigned recovered_at;
  bit seen;

  x2_start();
  x2_seq_to(2, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;

  // headers 2 and 3, whose LGOOD_n are damaged in both copies while their LCRD_x go out
  since = lnh_tb_now;
  ports[0].link.hold_acks = 1;
  device_up(1, 0, 0);
  device_up(2, 0, 0);
  x2_wait_headers(0, since, 2, 20_000);
  for (int waited = 0; ports[0].link.held_acks.size() < 2 && waited < 2000; waited++) cycles(1);
  foreach (ports[0].link.held_acks[i]) begin
    bit [15:0] word;
    word = lnh_tb_lc_word(ports[0].link.held_acks[i]);
    ports[0].link.inject.push_back(word ^ 16'h0800);
    ports[0].link.inject.push_back(word ^ 16'h1000);
  end
  ports[0].link.held_acks.delete();
  cycles(200);

  // The host's acknowledgments of the burst stay within 1.5 us while its LCRD_x flow. The large build has more
  // headers ready than the window, and the small build's twelve sources cannot reach it.
  x2_held_burst(3, NumDs - 2, 2 * NumDs, 32);
  expected = 3 * NumDs < lnh_ref_seq_window(1) ? 3 * NumDs : lnh_ref_seq_window(1);
  for (int waited = 0; waited < 600 && x2_headers(0, 0, since) < expected + 1; waited++) cycles(1);
  outstanding = x2_headers(0, 0, since);
  x2_header_seqs(0, 0, since, seqs);
  $display("%s: %0d headers outstanding at the hub before any LGOOD_n arrived, window %0d", where, outstanding,
           lnh_ref_seq_window(1));
  if (outstanding > lnh_ref_seq_window(1)) begin
    fail($sformatf("%s: the hub had %0d unacknowledged headers, window %0d", where, outstanding, lnh_ref_seq_window(1)));
  end else if (outstanding != expected) begin
    fail($sformatf("%s: %0d headers outstanding, expected %0d", where, outstanding, expected));
  end
  x2_check_seqs(where, seqs, 2, outstanding);

  // LGOOD_4 is out of order at the hub, and the advertisement LGOOD_0 after Recovery covers all fifteen
  ports[0].link.release_acks();
  wait_hub_recovery(0, earlier, 2000, where, seen);
  recovered_at = lnh_tb_now;
  wait_ready(0, 0);
  wait_idle(200_000, where);
  if (x2_headers(0, 1, recovered_at) != 0) begin
    fail($sformatf("%s: the hub resent %0d headers after the advertisement covered them all", where,
                   x2_headers(0, 1, recovered_at)));
  end
  expect_count(0, CntRecovery, 1, "RECOVERY", where);
  expect_count(0, CntLcmdDrop, 2, "LCMD_DROP", where);
  sb.check_drained(where);
  check_partners(where);
endtask

// 5: LBAD during a replay of fourteen headers

task automatic test_x2_lbad_replay();
  string where = "LBAD during a replay";
  int unsigned since;
  int first_lrty;
  int second_lrty;
  int between;
  int seqs[$];
  int first_seq;
  int total;
  bit armed;

  x2_start();
  x2_clear_counters();
  ports[0].link.check_replay = 1;

  // the host's transmitter is stopped while fourteen headers arrive (eleven in the small build), the first damaged
  total = x2_held_limit();
  ports[0].link.paused = 1;
  ports[0].link.rx_corrupt_headers = 1;
  first_seq = int'(ports[0].link.rx_expect);
  since = lnh_tb_now;
  x2_held_burst(1, total - lnh_ref_credit_max(1), lnh_ref_credit_max(1), 64);
  x2_wait_headers(0, since, total, 20_000);
  cycles(100);
  if (x2_headers(0, 0, since) != total) fail($sformatf("%s: %0d headers outstanding, expected %0d", where,
                                                      x2_headers(0, 0, since), total));

  // the LBAD leaves, and the fifth header of the replay is damaged as well
  ports[0].link.paused = 0;
  armed = 0;
  for (int waited = 0; waited < 20_000 && !armed; waited++) begin
    cycles(1);
    if (x2_headers(0, 1, since) >= 4) begin
      ports[0].link.rx_corrupt_headers = 1;
      armed = 1;
    end
  end
  wait_idle(300_000, where);

  // the first replay is cut short by the second LBAD, and the second resends all but the four acknowledged
  first_lrty = x2_find(0, X2Command, since, LcLrty);
  second_lrty = first_lrty < 0 ? -1 : x2_find(0, X2Command, x2_events[first_lrty].last_at + 1, LcLrty);
  if (!armed || second_lrty < 0) begin
    fail($sformatf("%s: case not reached, the hub sent fewer than two LRTY", where));
  end else begin
    between = x2_headers(0, 1, x2_events[first_lrty].last_at) - x2_headers(0, 1, x2_events[second_lrty].last_at);
    $display("%s: %0d headers resent before the second LRTY", where, between);
    if (between < 5 || between >= total) fail($sformatf("%s: case not reached, %0d headers resent before the second LRTY",
                                                      where, between));
    x2_header_seqs(0, 1, x2_events[first_lrty].last_at, seqs);
    seqs = seqs[0:between-1];
    x2_check_seqs({where, ", first replay"}, seqs, first_seq, between);
    x2_header_seqs(0, 1, x2_events[second_lrty].last_at, seqs);
    x2_check_seqs({where, ", second replay"}, seqs, first_seq + 4, total - 4);
  end
  $display("%s: %0d headers started after an LBAD and before its LRTY, the latest %0d cycles after it", where,
           ports[0].link.lbad_starts, ports[0].link.lbad_start_worst);
  if (ports[0].link.lbad_sent != 2) fail($sformatf("%s: the host sent %0d LBAD, expected 2", where,
                                                   ports[0].link.lbad_sent));
  if (ports[0].link.lrty_received != 2) fail($sformatf("%s: the host received %0d LRTY, expected 2", where,
                                                       ports[0].link.lrty_received));
  ports[0].link.check_replay = 0;
  expect_count(0, CntReplay, 2, "REPLAY", where);
  expect_count(0, CntRecovery, 0, "RECOVERY", where);
  sb.check_drained(where);
endtask

// 6: headers back to back from the host

// the host queues its headers in one cycle, so they leave back to back; returns the gaps between their ends
task automatic x2_back_to_back(lnh_tb_packet packets[$], int unsigned since, string where, output int gaps[$]);
  int ends[$];
  foreach (packets[i]) ports[0].link.queue(packets[i]);
  x2_wait_headers(1, since, packets.size(), 5000);
  foreach (x2_events[i]) begin
    if (x2_events[i].kind == X2Header && x2_events[i].to_hub && x2_events[i].first_at >= since) begin
      ends.push_back(int'(x2_events[i].last_at));
    end
  end
  gaps.delete();
  for (int i = 1; i < ends.size() && i < packets.size(); i++) gaps.push_back(ends[i] - ends[i-1]);
  $display("%s: cycles between header ends %p", where, gaps);
endtask

// every header acknowledged with LGOOD_n in order, once
task automatic x2_check_acks(int unsigned since, int first_seq, int total, string where);
  int found = 0;
  foreach (x2_events[i]) begin
    if (x2_events[i].kind != X2Command || x2_events[i].to_hub || x2_events[i].first_at < since) continue;
    if (x2_events[i].info[10:4] != 7'd0) continue;
    if (found < total && int'(x2_events[i].info[3:0]) != (first_seq + found) % 16) begin
      fail($sformatf("%s: LGOOD_%0d where LGOOD_%0d was due", where, x2_events[i].info[3:0],
                     (first_seq + found) % 16));
      return;
    end
    found++;
  end
  if (found < total) fail($sformatf("%s: %0d of %0d headers acknowledged", where, found, total));
endtask

task automatic test_x2_tp_burst();
  string where;
  lnh_tb_packet packets[$];
  int gaps[$];
  int first_seq;
  int earlier;
  int value;
  int unsigned since;
  bit seen;

  x2_start();
  for (int p = 1; p <= NumDs; p++) ports[p].agent.answer = 0;

  // the PCS hands over a word in every cycle and inserts no SKP, so headers reach the hub at eight symbols a cycle
  ports[0].pcs.word_per_cycle();
  ports[0].pcs.skp_ppm = 0;
  ports[0].link.back_to_back = 1;

  // one TP and two DPHs use the one Type 1 and two Type 2 credits of the hub
  where = "TP and two DPHs back to back";
  wait_idle(50_000, where);
  x2_clear_counters();
  since = lnh_tb_now;
  first_seq = int'(ports[0].link.tx_seq);
  packets.delete();
  packets.push_back(ports[0].agent.make_to(1, TypeTp, SubData, 0, '0));
  packets.push_back(ports[0].agent.make_to(2, TypeDph, SubData, 0, '0));
  packets.push_back(ports[0].agent.make_to(3, TypeDph, SubData, 0, '0));
  x2_back_to_back(packets, since, where, gaps);
  if (gaps.size() < 1 || gaps[0] > 3) fail($sformatf("%s: case not reached, the first two headers ended %0d cycles apart",
                                                     where, gaps.size() < 1 ? -1 : gaps[0]));
  wait_idle(50_000, where);
  x2_check_acks(since, first_seq, 3, where);
  expect_count(0, CntRecovery, 0, "RECOVERY", where);

  // Three TPs back to back need three Type 1 credits, and the hub advertises one. The host is made to believe it
  // holds three, so the second TP arrives without a credit: it is dropped and the port requests Recovery, and
  // the host sends the second and third again after it. What the third draws before the Recovery is not
  // stated, so only the first LGOOD_n is checked.
  where = "three TPs back to back";
  wait_idle(50_000, where);
  x2_clear_counters();
  earlier = ports[0].ltssm.hub_recoveries;
  since = lnh_tb_now;
  first_seq = int'(ports[0].link.tx_seq);
  if (ports[0].link.remote[0] != 1) fail($sformatf("%s: the host holds %0d Type 1 credits, expected 1", where,
                                                   ports[0].link.remote[0]));
  ports[0].link.remote[0] = 3;
  packets.delete();
  for (int i = 0; i < 3; i++) packets.push_back(ports[0].agent.make_to(1 + i, TypeTp, SubData, 0, '0));
  x2_back_to_back(packets, since, where, gaps);
  if (gaps.size() < 2 || gaps[0] + gaps[1] != 5 || gaps[0] < 2 || gaps[1] < 2) begin
    fail($sformatf("%s: case not reached, header ends %p cycles apart, expected 2 and 3", where, gaps));
  end
  wait_hub_recovery(0, earlier, 5000, where, seen);
  wait_ready(0, 0);
  wait_idle(50_000, where);
  x2_check_acks(since, first_seq, 1, where);
  counter(0, CntNoCredit, value);
  if (value < 1) fail($sformatf("%s: NO_CREDIT of port 0 is %0d", where, value));
  expect_count(0, CntRecovery, 1, "RECOVERY", where);

  for (int p = 1; p <= NumDs; p++) ports[p].agent.answer = 1;
  sb.check_drained("back to back");
  check_partners("back to back");
endtask

// 7: x2 to x1 and back through link down in mid-traffic

task automatic x2_mode_phase(bit x2, lnh_tb_rng rng, string where);
  int unsigned since;
  int modulus;
  int most;
  modulus = lnh_ref_credit_max(int'(x2));
  most = modulus;
  random_traffic(rng, 30, 1024, 0);
  cycles(1500);
  sb.tolerate_deferrals = 1;

  // A header that reaches the hub for port 0 while it is down is discarded, which the reference model does not
  // follow, so the devices send nothing from the moment port 0 goes down until it is configured again.
  for (int p = 1; p <= NumDs; p++) ports[p].link.paused = 1;
  x2_mode(1, x2, where, 0);
  wait_ready(0, 0, 200_000);
  for (int p = 1; p <= NumDs; p++) ports[p].link.paused = 0;
  wait_ready(0, NumDs, 200_000);
  x2_expect_state(LNH_LS_U0, 1, x2, where);
  x2_check_advertisement(where, 0);
  x2_used_max = '{0, 0};

  since = lnh_tb_now;
  ports[0].link.process_cycles = 600;
  x2_upstream_burst(12, 12, 64);
  random_traffic(rng, 30, 1024, 0);
  wait_idle_since(since, 1_500_000, where);
  ports[0].link.process_cycles = 20;

  // once idle the host holds a credit for every buffer of the hub
  for (int c = 0; c < 2; c++) begin
    if (ports[0].link.remote[c] != lnh_ref_hub_credits(0, 1, c)) begin
      fail($sformatf("%s: the host holds %0d credits of class %0d at idle, the hub has %0d buffers", where,
                     ports[0].link.remote[c], c + 1, lnh_ref_hub_credits(0, 1, c)));
    end
  end
  for (int c = 0; c < 2; c++) begin
    x2_check_letters(where, 0, c, modulus, 0);
    x2_check_letters(where, 1, c, modulus, most + 2);
    if (x2_used_max[c] != most) fail($sformatf("%s: the hub filled %0d of the host's %0d buffers of class %0d", where,
                                               x2_used_max[c], most, c + 1));
  end
  sb.check_drained(where);
endtask

task automatic test_x2_mode_change();
  lnh_tb_rng rng = new(64'(seed) + 21);
  x2_start();
  sb.clean = 0;
  x2_mode_phase(0, rng, "x2 to x1 in mid-traffic");
  x2_mode_phase(1, rng, "x1 to x2 in mid-traffic");
  check_partners("mode change");
endtask

// 8: each reset alone in mid-traffic

task automatic test_x2_resets();
  lnh_tb_rng rng = new(64'(seed) + 23);
  bit [31:0] value;
  bit slverr;
  int unsigned since;
  int downs;
  x2_start();
  sb.clean = 0;

  // the upstream link goes down
  random_traffic(rng, 40, 1024, 0);
  cycles(3000);
  sb.tolerate_deferrals = 1;
  ports[0].ltssm.hold_down = 1;
  cycles(2000);
  ports[0].ltssm.hold_down = 0;
  while (ports[0].ltssm.state == LNH_LS_DOWN) cycles(1);
  apb_access(1'b0, RegPortState, 32'd0, value, slverr);
  if (slverr) fail("PORT_STATE read as port 0 leaves DOWN answered with pslverr");
  wait_ready(0, NumDs, 200_000);
  x2_expect_state(LNH_LS_U0, 1, 1, "after link down");
  since = lnh_tb_now;
  random_traffic(rng, 40, 1024, 0);
  wait_idle_since(since, 1_500_000, "traffic after link down at x2");
  sb.check_drained("after link down at x2");

  // the core reset, and an access in the first cycle after it
  random_traffic(rng, 40, 1024, 0);
  cycles(4000);
  downs = ports[0].ltssm.downs;
  @(negedge clk);
  rst_n <= 1'b0;
  sb.flush_all();
  cycles(10);
  rst_n <= 1'b1;

  // the deassertion takes effect two cycles after rst_ni rises
  cycles(2);
  apb_access(1'b0, RegId, 32'd0, value, slverr);
  if (value != 32'h4c4e_4801 || slverr) fail($sformatf("ID in the first cycle after reset reads %08h", value));
  configure(0, 1);
  wait_ready(0, NumDs, 200_000);
  x2_expect_state(LNH_LS_U0, 1, 1, "after core reset");
  if (ports[0].ltssm.downs == downs) fail("port 0 did not go down at the core reset");
  since = lnh_tb_now;
  random_traffic(rng, 40, 1024, 0);
  wait_idle_since(since, 2_000_000, "after core reset at x2");
  sb.check_drained("after core reset at x2");
endtask

// 9: gen 1x2 is treated as a link that is down

task automatic test_x2_gen1x2();
  string where = "gen 1x2";
  int words_before;
  int state;
  int unsigned entered;
  x2_start();

  x2_mode(0, 1, where, 0);
  words_before = x2_tx_words;
  for (int waited = 0; ports[0].ltssm.state != LNH_LS_U0 && waited < 20_000; waited++) cycles(1);
  if (ports[0].ltssm.state != LNH_LS_U0) fail($sformatf("%s: the host model did not reach U0", where));
  entered = lnh_tb_now;
  cycles(4 * CyclesPerUs);
  x2_expect_state(LNH_LS_U0, 0, 1, where);
  lmp_state_of(0, state);
  if (state != 0) fail($sformatf("%s: LMP_STATE of port 0 is %0d, expected IDLE", where, state));
  if (x2_tx_words != words_before) begin
    fail($sformatf("%s: the hub offered %0d words on port 0 since the link went down, %0d cycles in U0", where,
                   x2_tx_words - words_before, lnh_tb_now - entered));
  end

  // back to gen 2x2 with traffic
  x2_mode(1, 1, where);
  x2_expect_state(LNH_LS_U0, 1, 1, where);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 0, 0);
    host_to(p, 1, 300);
    device_up(p, 1, 300);
  end
  wait_idle(300_000, where);
  sb.check_drained(where);
  check_partners(where);
endtask

// 9b: a core reset while port 0 reports Gen 1x2 in U0, to an LTSSM that acts on RETRAIN 40 cycles late. The
// port must hold RETRAIN from the reset until its LTSSM reports DOWN, whatever the mode.

task automatic test_x2_gen1x2_reset();
  string where = "core reset at gen 1x2";
  int unsigned dropped_at;
  int waited;
  x2_start();

  x2_mode(0, 1, where, 0);
  for (waited = 0; ports[0].ltssm.state != LNH_LS_U0 && waited < 20_000; waited++) cycles(1);
  if (ports[0].ltssm.state != LNH_LS_U0) fail($sformatf("%s: the host model did not reach U0", where));
  cycles(200);

  ports[0].ltssm.retrain_delay = 40;
  @(negedge clk);
  rst_n <= 1'b0;
  sb.flush_all();
  cycles(2);
  rst_n <= 1'b1;

  dropped_at = 0;
  for (waited = 0; ports[0].ltssm.state != LNH_LS_DOWN && waited < 400; waited++) begin
    @(negedge clk);
    // the models step at this edge too, possibly after this check, so a drop counts only while the state seen
    // last is not DOWN
    if (link_req[0] != LNH_REQ_RETRAIN && ports[0].ltssm.state != LNH_LS_DOWN && dropped_at == 0)
      dropped_at = lnh_tb_now;
  end
  if (ports[0].ltssm.state != LNH_LS_DOWN)
    fail($sformatf("%s: port 0 is still %s %0d cycles after the reset, request %s since cycle %0d", where,
                   ports[0].ltssm.state.name(), waited, link_req[0].name(), dropped_at));
  else if (dropped_at != 0)
    fail($sformatf("%s: RETRAIN dropped at cycle %0d, before the LTSSM reported DOWN", where, dropped_at));

  ports[0].ltssm.retrain_delay = 0;
  configure(0, 1);
  x2_mode(1, 1, where);
  x2_expect_state(LNH_LS_U0, 1, 1, where);
endtask

// 10: forwarding and acknowledgment targets at x2

// a packet from the hub is on the wire toward the host in this cycle
function automatic bit x2_hub_busy(int unsigned at);
  int unsigned dpp_from;
  bit dpp_open;
  dpp_open = 0;
  foreach (x2_events[i]) begin
    if (x2_events[i].to_hub || x2_events[i].first_at > at) continue;
    if (x2_events[i].kind == X2Header && x2_events[i].last_at >= at) return 1;
    if (x2_events[i].kind == X2DppStart) begin
      dpp_open = 1;
      dpp_from = x2_events[i].first_at;
    end
    if (x2_events[i].kind == X2DppEnd) dpp_open = 0;
  end
  return dpp_open && dpp_from <= at;
endfunction

// Acknowledgments of the host's headers from the wire: the worst LGOOD_n with no packet from the hub in progress
// at the header's last symbol, and what the hub started in between.
task automatic x2_wire_acks(int unsigned since, string label, output int worst);
  int worst_header;
  int worst_ack;
  int started;
  worst = -1;
  worst_header = -1;
  worst_ack = -1;
  foreach (x2_events[i]) begin
    int latency;
    if (x2_events[i].kind != X2Header || !x2_events[i].to_hub || x2_events[i].first_at < since) continue;
    if (x2_hub_busy(x2_events[i].last_at)) continue;
    for (int k = i + 1; k < x2_events.size(); k++) begin
      if (x2_events[k].kind != X2Command || x2_events[k].to_hub) continue;
      if (x2_events[k].info != (LcLgood | 11'(x2_events[i].lcw[3:0])) && x2_events[k].info != LcLbad) continue;
      latency = int'(x2_events[k].first_at - x2_events[i].last_at);
      if (latency > worst) begin
        worst = latency;
        worst_header = i;
        worst_ack = k;
      end
      break;
    end
  end
  $display("METRIC %s %0d cycles 120 (from the wire)", label, worst);
  if (worst_header < 0) return;
  started = 0;
  foreach (x2_events[k]) begin
    if (x2_events[k].to_hub || !(x2_events[k].kind inside {X2Header, X2DppStart})) continue;
    if (x2_events[k].first_at > x2_events[worst_ack].first_at) break;
    if (x2_events[k].first_at > x2_events[worst_header].last_at) started++;
  end
  $display("%s: header %08h with sequence %0d on the wire from cycle %0d to %0d, acknowledged at %0d, %0d packet starts from the hub in between",
           label, x2_events[worst_header].dw2, x2_events[worst_header].lcw[3:0], x2_events[worst_header].first_at,
           x2_events[worst_header].last_at, x2_events[worst_ack].first_at, started);
  foreach (x2_events[k]) begin
    if (x2_events[k].to_hub || x2_events[k].kind == X2Request) continue;
    if (x2_events[k].first_at + 60 < x2_events[worst_header].first_at) continue;
    if (x2_events[k].first_at > x2_events[worst_ack].first_at) break;
    $display("%s: from the hub, %s from cycle %0d to %0d, info %03h", label,
             x2_events[k].kind == X2Header ? "header" : x2_events[k].kind == X2Command ? "command" :
             x2_events[k].kind == X2DppStart ? "DPP start" : "DPP end", x2_events[k].first_at, x2_events[k].last_at,
             x2_events[k].info);
  end
endtask

task automatic test_x2_targets();
  int unsigned since;
  int worst;
  lnh_tb_packet packet;
  x2_start();

  // port 1 runs gen 2x1
  measure_latency(0, 1, 0, "forward_tp_gen2x2_to_gen2x1");
  measure_latency(1, 0, 0, "forward_tp_gen2x1_to_gen2x2");
  measure_latency(0, 1, 1, "forward_dph_gen2x2_to_gen2x1");

  // acknowledgments of the host's headers with no packet in progress toward the host
  ports[0].link.measure_acks = 1;
  ports[0].link.measure_lbad = 1;
  ports[0].link.ack_limit = 120;
  since = lnh_tb_now;
  for (int i = 0; i < 24; i++) begin
    packet = ports[0].agent.start(0, 1 + i % NumDs, 0);
    if (i % 4 == 3) packet.fault = FaultHeaderCrc;
    cycles(300);
  end
  wait_idle(100_000, "acknowledgments, idle");
  $display("METRIC ack_latency_x2_no_packet_in_progress %0d cycles 120", ports[0].link.ack_open_worst);
  $display("METRIC lbad_latency_x2_no_packet_in_progress %0d cycles 120", ports[0].link.lbad_open_worst);
  ports[0].link.ack_limit = 0;
  x2_wire_acks(since, "ack_latency_x2_idle", worst);
  if (worst > 120) fail($sformatf("LGOOD_n or LBAD of an idle link %0d cycles after the header, target 120", worst));
  if (ports[0].link.ack_open_samples < 12) fail($sformatf("%0d acknowledgments timed on an idle link",
                                                          ports[0].link.ack_open_samples));
  if (ports[0].link.lbad_open_samples < 4) fail($sformatf("%0d LBAD timed on an idle link",
                                                          ports[0].link.lbad_open_samples));

  // loaded: DPs toward the host while the host sends, printed and not checked (review case R9)
  ports[0].link.ack_worst = 0;
  ports[0].link.ack_open_worst = 0;
  since = lnh_tb_now;
  for (int i = 0; i < 12; i++) begin
    for (int p = 1; p <= NumDs; p++) begin
      device_up(p, 1, 1024);
      host_to(p, 1, 1024);
      host_to(p, 0, 0);
    end
  end
  wait_idle(3_000_000, "acknowledgments, loaded");
  $display("METRIC ack_latency_x2_loaded %0d cycles 120 (listed miss, not checked)", ports[0].link.ack_worst);
  $display("METRIC ack_latency_x2_loaded_no_packet_in_progress %0d cycles 120 (not checked)", ports[0].link.ack_open_worst);
  x2_wire_acks(since, "ack_latency_x2_loaded_no_packet_in_progress", worst);
  ports[0].link.measure_acks = 0;
  ports[0].link.measure_lbad = 0;
  sb.check_drained("targets");
endtask

// 11: PM_LC_TIMER and PM_ENTRY_TIMER at x2, full length

task automatic x2_check_timer(string label, int unsigned left_at, int unsigned effect_at, int length_us,
                              bit entry_request);
  int elapsed;
  int least;
  int most;
  elapsed = int'(effect_at - left_at);
  least = length_us * lnh_tb_us_cycles + 1;
  most = entry_request ? (3 * length_us * lnh_tb_us_cycles) / 2 : (length_us + 1) * lnh_tb_us_cycles + 4;
  $display("%s: %0d cycles at US_CYCLES %0d, allowed %0d to %0d", label, elapsed, lnh_tb_us_cycles, least, most);
  if (effect_at < left_at || elapsed < least || elapsed > most) begin
    fail($sformatf("%s took %0d cycles, allowed %0d to %0d", label, elapsed, least, most));
  end
endtask

task automatic test_x2_pm_timers();
  string where;
  int lgo_index;
  int lau_index;
  int request_index;
  int earlier;
  int unsigned since;
  bit seen;
  x2_start();
  if (lnh_tb_us_cycles != 450) fail($sformatf("US_CYCLES is %0d, the long timers run at 450", lnh_tb_us_cycles));
  x2_clear_counters();

  // PM_LC_TIMER: with every downstream port down the upstream port sends LGO_U1, which the host never answers
  where = "PM_LC_TIMER at x2";
  for (int p = 1; p <= NumDs; p++) ports[p].ltssm.hold_down = 1;
  ports[0].link.lpm.answer = 0;
  earlier = ports[0].ltssm.hub_recoveries;
  since = lnh_tb_now;
  lpm_cfg(0, 2, 0, .u1_enable(1));
  wait_hub_recovery(0, earlier, 40 * CyclesPerUs, where, seen);
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  ports[0].link.lpm.answer = 1;
  lgo_index = x2_find(0, X2Command, since, 11'b01_00_0000001);
  request_index = x2_find(0, X2Request, since, 11'(LNH_REQ_RECOVERY));
  if (lgo_index < 0 || request_index < 0) fail($sformatf("%s: LGO_U1 or the Recovery request was not seen", where));
  else x2_check_timer(where, x2_events[lgo_index].last_at, x2_events[request_index].first_at, lnh_ref_pm_lc_us(1), 0);
  wait_ready(0, 0);
  expect_count(0, CntRecovery, 1, "RECOVERY", where);

  // PM_ENTRY_TIMER: the hub accepts the host's LGO_U1 and the host sends no LPMA
  where = "PM_ENTRY_TIMER at x2";
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly, 1);
  ports[0].link.lpm.send_lpma = 0;
  cycles(200);
  since = lnh_tb_now;
  if (!ports[0].link.lpm.request(LNH_LS_U1)) fail($sformatf("%s: the host could not send LGO_U1", where));
  wait_state(0, LNH_LS_U1, 40 * CyclesPerUs, where);
  ports[0].link.lpm.send_lpma = 1;
  lpm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  lau_index = x2_find(0, X2Command, since, 11'b01_01_0000000);
  request_index = x2_find(0, X2Request, since, 11'(LNH_REQ_U1));
  if (lau_index < 0 || request_index < 0) fail($sformatf("%s: LAU or the U1 request was not seen", where));
  else x2_check_timer(where, x2_events[lau_index].last_at, x2_events[request_index].first_at, lnh_ref_pm_entry_us(1), 1);
  wake(0, where);

  for (int p = 1; p <= NumDs; p++) ports[p].ltssm.hold_down = 0;
  wait_ready(0, NumDs, 200_000);
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 200);
  wait_idle(200_000, "pm timers at x2");
  sb.check_drained("pm timers at x2");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_x2_credit_letters": begin
      test_claimed = 1'b1;
      test_x2_credit_letters();
      tests_done = 1'b1;
    end
    "top_x2_credit_faults": begin
      test_claimed = 1'b1;
      test_x2_credit_faults();
      tests_done = 1'b1;
    end
    "top_x2_window14": begin
      test_claimed = 1'b1;
      test_x2_window14();
      tests_done = 1'b1;
    end
    "top_x2_window_g2": begin
      test_claimed = 1'b1;
      test_x2_window_g2();
      tests_done = 1'b1;
    end
    "top_x2_lbad_replay": begin
      test_claimed = 1'b1;
      test_x2_lbad_replay();
      tests_done = 1'b1;
    end
    "top_x2_tp_burst": begin
      test_claimed = 1'b1;
      test_x2_tp_burst();
      tests_done = 1'b1;
    end
    "top_x2_mode_change": begin
      test_claimed = 1'b1;
      test_x2_mode_change();
      tests_done = 1'b1;
    end
    "top_x2_resets": begin
      test_claimed = 1'b1;
      test_x2_resets();
      tests_done = 1'b1;
    end
    "top_x2_gen1x2": begin
      test_claimed = 1'b1;
      test_x2_gen1x2();
      tests_done = 1'b1;
    end
    "top_x2_gen1x2_reset": begin
      test_claimed = 1'b1;
      test_x2_gen1x2_reset();
      tests_done = 1'b1;
    end
    "top_x2_targets": begin
      test_claimed = 1'b1;
      test_x2_targets();
      tests_done = 1'b1;
    end
    "top_x2_pm_timers": begin
      test_claimed = 1'b1;
      test_x2_pm_timers();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
