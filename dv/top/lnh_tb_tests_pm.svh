// power management timers, LPM_CFG enables and the U3 return

localparam int PmEvCommand = 0;
localparam int PmEvHeader = 1;
localparam int PmEvDppStart = 2;
localparam int PmEvDppEnd = 3;
localparam int PmEvRequest = 4;

localparam int PmIdle = 0;
localparam int PmHeader = 1;
localparam int PmCommand = 2;
localparam int PmData = 3;

localparam bit [10:0] PmLgoU1 = 11'b01_00_0000001;
localparam bit [10:0] PmLgoU2 = 11'b01_00_0000010;
localparam bit [10:0] PmLgoU3 = 11'b01_00_0000011;
localparam bit [10:0] PmLau = 11'b01_01_0000000;

localparam int LpmU1Enable = 19;
localparam int LpmU2Enable = 20;

typedef struct {
  int port;
  bit to_hub;
  int kind;
  int unsigned first_at;
  int unsigned last_at;
  bit [10:0] info;
  bit [31:0] dw0;
  bit [31:0] dw2;
  bit [15:0] lcw;
} pm_event_t;

// symbols on the wire of the watched ports, in both directions, and the requests to their LTSSMs
pm_event_t pm_events[$];
bit [MaxPorts-1:0] pm_watch;
int pm_state[2][MaxPorts];
lnh_kind_e pm_kinds[2][MaxPorts][4];
int unsigned pm_times[2][MaxPorts][4];
int pm_fill[2][MaxPorts];
int unsigned pm_start[2][MaxPorts];
bit [7:0] pm_body[2][MaxPorts][16];
int pm_count[2][MaxPorts];
lnh_link_req_e pm_last_req[MaxPorts];
int pm_us = 45;

function automatic lnh_kind_e pm_set_of(int dir, int p);
  lnh_kind_e sets[6] = '{LNH_K_SHP, LNH_K_DPHP, LNH_K_SDP, LNH_K_END, LNH_K_EDB, LNH_K_SLC};
  foreach (sets[i]) begin
    int hits;
    hits = int'(pm_kinds[dir][p][0] == sets[i]) + int'(pm_kinds[dir][p][1] == sets[i]) +
        int'(pm_kinds[dir][p][2] == sets[i]) + int'(pm_kinds[dir][p][3] == LNH_K_EPF);
    if (hits >= 3) return sets[i];
  end
  return LNH_K_DATA;
endfunction

function automatic void pm_record(int dir, int p, int kind, bit [10:0] info);
  pm_event_t event_entry;
  event_entry.port = p;
  event_entry.to_hub = dir == 1;
  event_entry.kind = kind;
  event_entry.first_at = pm_start[dir][p];
  event_entry.last_at = lnh_tb_now;
  event_entry.info = info;
  event_entry.dw0 = {pm_body[dir][p][3], pm_body[dir][p][2], pm_body[dir][p][1], pm_body[dir][p][0]};
  event_entry.dw2 = {pm_body[dir][p][11], pm_body[dir][p][10], pm_body[dir][p][9], pm_body[dir][p][8]};
  event_entry.lcw = {pm_body[dir][p][15], pm_body[dir][p][14]};
  pm_events.push_back(event_entry);
endfunction

// one symbol other than SKP, dir 0 from the hub and 1 toward it
function automatic void pm_symbol(int dir, int p, lnh_kind_e kind, bit [7:0] data);
  lnh_kind_e set;
  bit [15:0] first;
  bit [15:0] second;
  if (pm_state[dir][p] == PmHeader || pm_state[dir][p] == PmCommand) begin
    pm_body[dir][p][pm_count[dir][p]] = data;
    pm_count[dir][p]++;
    if (pm_state[dir][p] == PmHeader && pm_count[dir][p] == 16) begin
      pm_record(dir, p, PmEvHeader, '0);
      pm_state[dir][p] = PmIdle;
    end else if (pm_state[dir][p] == PmCommand && pm_count[dir][p] == 4) begin
      first = {pm_body[dir][p][1], pm_body[dir][p][0]};
      second = {pm_body[dir][p][3], pm_body[dir][p][2]};
      if (lnh_tb_lc_ok(first)) pm_record(dir, p, PmEvCommand, first[10:0]);
      else if (lnh_tb_lc_ok(second)) pm_record(dir, p, PmEvCommand, second[10:0]);
      pm_state[dir][p] = PmIdle;
    end
    return;
  end

  for (int i = 0; i < 3; i++) begin
    pm_kinds[dir][p][i] = pm_kinds[dir][p][i+1];
    pm_times[dir][p][i] = pm_times[dir][p][i+1];
  end
  pm_kinds[dir][p][3] = kind;
  pm_times[dir][p][3] = lnh_tb_now;
  if (pm_fill[dir][p] < 4) pm_fill[dir][p]++;
  if (pm_fill[dir][p] < 4) return;
  set = pm_set_of(dir, p);
  if (pm_state[dir][p] == PmData) begin
    if (set == LNH_K_END || set == LNH_K_EDB) begin
      pm_start[dir][p] = pm_times[dir][p][0];
      pm_record(dir, p, PmEvDppEnd, '0);
      pm_state[dir][p] = PmIdle;
      pm_fill[dir][p] = 0;
    end
    return;
  end
  if (set == LNH_K_DATA || set == LNH_K_END || set == LNH_K_EDB) return;
  pm_start[dir][p] = pm_times[dir][p][0];
  pm_fill[dir][p] = 0;
  pm_count[dir][p] = 0;
  case (set)
    LNH_K_SHP, LNH_K_DPHP: pm_state[dir][p] = PmHeader;
    LNH_K_SLC: pm_state[dir][p] = PmCommand;
    default: begin
      pm_state[dir][p] = PmData;
      pm_record(dir, p, PmEvDppStart, '0);
    end
  endcase
endfunction

// sampled as the port models take the words, so the times match theirs
always @(negedge clk) begin
  if (pm_watch != 0) begin
    #2ps;
    for (int p = 0; p < NumPorts; p++) begin
      if (!pm_watch[p]) continue;
      if (ports[p].ltssm.state != LNH_LS_U0) begin
        pm_state[0][p] = PmIdle;
        pm_state[1][p] = PmIdle;
        pm_fill[0][p] = 0;
        pm_fill[1][p] = 0;
      end
      if (tx_sym[p].valid && tx_ready[p]) begin
        for (int lane = 0; lane < int'(tx_sym[p].count) && lane < LNH_UP_LANES; lane++) begin
          if (tx_sym[p].word.kind[lane] != LNH_K_SKP) pm_symbol(0, p, tx_sym[p].word.kind[lane], tx_sym[p].word.data[lane]);
        end
      end
      if (rx_sym[p].valid) begin
        for (int lane = 0; lane < ports[p].pcs.lanes; lane++) begin
          if (rx_sym[p].word.kind[lane] != LNH_K_SKP) pm_symbol(1, p, rx_sym[p].word.kind[lane], rx_sym[p].word.data[lane]);
        end
      end
      if (link_req[p] != pm_last_req[p]) begin
        pm_event_t event_entry;
        event_entry.port = p;
        event_entry.to_hub = 0;
        event_entry.kind = PmEvRequest;
        event_entry.first_at = lnh_tb_now;
        event_entry.last_at = lnh_tb_now;
        event_entry.info = 11'(link_req[p]);
        pm_events.push_back(event_entry);
        pm_last_req[p] = link_req[p];
      end
    end
  end
end

// event lookup, -1 when there is none yet

function automatic int pm_find(int port, bit to_hub, int kind, int unsigned after, bit [10:0] info = '0,
                               bit [31:0] dw2 = '0);
  foreach (pm_events[i]) begin
    if (pm_events[i].port != port || pm_events[i].to_hub != to_hub || pm_events[i].kind != kind) continue;
    if (pm_events[i].first_at < after) continue;
    if ((kind == PmEvCommand || kind == PmEvRequest) && pm_events[i].info != info) continue;
    if (kind == PmEvHeader && pm_events[i].dw2 != dw2) continue;
    return i;
  end
  return -1;
endfunction

task automatic pm_wait(int port, bit to_hub, int kind, int unsigned after, bit [10:0] info, bit [31:0] dw2,
                       int limit, output int index);
  int waited = 0;
  index = pm_find(port, to_hub, kind, after, info, dw2);
  while (index < 0 && waited++ < limit) begin
    cycles(1);
    index = pm_find(port, to_hub, kind, after, info, dw2);
  end
endtask

function automatic int pm_count_of(int port, bit to_hub, int kind, int unsigned after, bit [10:0] info);
  int count = 0;
  foreach (pm_events[i]) begin
    if (pm_events[i].port == port && pm_events[i].to_hub == to_hub && pm_events[i].kind == kind &&
        pm_events[i].first_at >= after && pm_events[i].info == info) begin
      count++;
    end
  end
  return count;
endfunction

task automatic pm_watch_on(bit [MaxPorts-1:0] mask);
  pm_events.delete();
  for (int p = 0; p < NumPorts; p++) begin
    pm_state[0][p] = PmIdle;
    pm_state[1][p] = PmIdle;
    pm_fill[0][p] = 0;
    pm_fill[1][p] = 0;
    pm_last_req[p] = link_req[p];
  end
  pm_watch = mask;
endtask

task automatic pm_set_us(int us_cycles);
  pm_us = us_cycles;
  reg_write(RegUsCycles, 32'(us_cycles));

  // the first tick after the write is not timed
  cycles(2 * CyclesPerUs);
endtask

task automatic pm_cfg(int port, int u1, int u2, bit force_accept = 0, bit u1_enable = 0, bit u2_enable = 0,
                      bit u3_req = 0);
  bit [31:0] value;
  value = {8'd0, 8'(u2), 8'(u1)};
  value[16] = force_accept;
  value[17] = u3_req;
  value[LpmU1Enable] = u1_enable;
  value[LpmU2Enable] = u2_enable;
  reg_write(RegLpmCfg + 12'(4 * port), value);
endtask

task automatic pm_agents_answer(bit on);
  for (int p = 0; p < NumPorts; p++) ports[p].agent.answer = on;
endtask

// timer window of the specification, from the cycle the word with the last symbol is taken
task automatic pm_check_timer(string label, int unsigned left_at, int unsigned effect_at, int length_us,
                              bit entry_request);
  int elapsed;
  int least;
  int most;
  int tolerance;
  elapsed = int'(effect_at - left_at);
  least = length_us * pm_us + 1;
  tolerance = (3 * length_us * pm_us) / 2;
  most = entry_request ? tolerance : (length_us + 1) * pm_us + 4;
  $display("%s: %0d cycles from the wire at US_CYCLES %0d, allowed %0d to %0d (0 to +50 %% is %0d to %0d)", label,
           elapsed, pm_us, least, most, length_us * pm_us, tolerance);
  if (effect_at < left_at) begin
    fail($sformatf("%s: the timer acted %0d cycles before its command or header left", label, left_at - effect_at));
  end else if (elapsed < least || elapsed > most) begin
    fail($sformatf("%s expired %0d cycles after its command or header left, allowed %0d to %0d", label, elapsed, least,
                   most));
  end
endtask

// the DP on the link under test must still be leaving when the command or header is queued, and the command
// or header must follow it on the wire
task automatic pm_check_behind(string label, int unsigned queued_by, int unsigned dpp_end_first,
                               int unsigned dpp_end_last, int unsigned item_first, int max_gap);
  $display("%s: queued by cycle %0d, DPP end set %0d to %0d, first symbol on the wire %0d", label, queued_by,
           dpp_end_first, dpp_end_last, item_first);
  if (queued_by + 40 > dpp_end_first) begin
    fail($sformatf("%s: case not reached, queued %0d cycles before the end of the DPP (40 needed)", label,
                   int'(dpp_end_first) - int'(queued_by)));
  end
  if (item_first < dpp_end_last || int'(item_first - dpp_end_last) > max_gap) begin
    fail($sformatf("%s: case not reached, first symbol %0d cycles after the end of the DPP (1 to %0d needed)", label,
                   int'(item_first) - int'(dpp_end_last), max_gap));
  end
endtask

// timers behind a DP

// PENDING_HP_TIMER for a TP that follows a 1,024-byte DP on the same egress. The TP's source is the host for a
// downstream port and device 1 for the upstream port.
task automatic pm_pending_case(int port, string where);
  lnh_tb_packet dp;
  lnh_tb_packet tp;
  int source;
  int value;
  int dph_index;
  int tp_in_index;
  int tp_index;
  int end_index;
  int request_index;
  int received;
  int unsigned since;

  counter(port, CntRecovery, value);
  pm_watch_on(8'b0000_0111);
  source = port == 0 ? 1 : 0;
  received = ports[port].link.headers_received;
  since = lnh_tb_now;
  dp = ports[source].agent.make_to(port, TypeDph, SubData, 1024, '0);
  tp = ports[source].agent.make_to(port, TypeTp, SubData, 0, '0);
  ports[source].link.queue(dp);

  // a partner sends Type 1 ahead of Type 2, so the TP is queued once the DP has started
  for (int waited = 0; dp.sent_at == 0 && waited < 20_000; waited++) cycles(1);
  ports[source].link.queue(tp);

  pm_wait(port, 0, PmEvHeader, since, '0, dp.id(), 20_000, dph_index);
  if (dph_index < 0) begin
    fail($sformatf("%s: the DPH never reached port %0d", where, port));
    return;
  end

  // the partner takes a Gen 2 DPH only after its replica, so the held LGOOD_n must be armed after that
  for (int waited = 0; ports[port].link.headers_received == received && waited < 2000; waited++) cycles(1);
  ports[port].link.hold_lgood = 1;
  pm_wait(port, 0, PmEvRequest, since, 11'(LNH_REQ_RECOVERY), '0, 40 * pm_us + 20_000, request_index);
  ports[port].link.hold_lgood = 0;
  tp_in_index = pm_find(source, 1, PmEvHeader, since, '0, tp.id());
  tp_index = pm_find(port, 0, PmEvHeader, since, '0, tp.id());
  end_index = pm_find(port, 0, PmEvDppEnd, pm_events[dph_index].first_at);
  if (request_index < 0) fail($sformatf("%s: port %0d requested no Recovery", where, port));
  else if (tp_index < 0 || pm_events[tp_index].first_at > pm_events[request_index].first_at) begin
    fail($sformatf("%s: Recovery requested before the TP left", where));
  end else begin
    pm_check_timer(where, pm_events[tp_index].last_at, pm_events[request_index].first_at, 10, 0);
  end
  if (tp_in_index < 0 || end_index < 0 || tp_index < 0) fail($sformatf("%s: the TP or the DPP was not seen", where));
  else pm_check_behind(where, pm_events[tp_in_index].last_at, pm_events[end_index].first_at,
                       pm_events[end_index].last_at, pm_events[tp_index].first_at, 24);
  wait_ready(port, port);
  wait_idle(100_000, where);
  expect_count(port, CntRecovery, 1, "RECOVERY", where);
endtask

// PM_LC_TIMER for the hub's LGO_U1 decided while a 1,024-byte DP leaves, the partner never answers
task automatic pm_lc_case(int port, string where);
  lnh_tb_packet dp;
  int value;
  int dph_index;
  int lgood_index;
  int lgo_index;
  int end_index;
  int request_index;
  int unsigned since;

  counter(port, CntRecovery, value);
  pm_watch_on(8'b0000_0111);
  ports[port].link.lpm.answer = 0;
  since = lnh_tb_now;
  dp = ports[0].agent.make_to(port, TypeDph, SubData, 1024, '0);
  ports[0].link.queue(dp);
  pm_wait(port, 0, PmEvHeader, since, '0, dp.id(), 20_000, dph_index);
  if (dph_index < 0) begin
    fail($sformatf("%s: the DPH never reached port %0d", where, port));
    ports[port].link.lpm.answer = 1;
    return;
  end
  pm_cfg(port, 1, 0);
  pm_wait(port, 0, PmEvRequest, since, 11'(LNH_REQ_RECOVERY), '0, 20 * pm_us + 20_000, request_index);
  pm_cfg(port, 0, 0);
  ports[port].link.lpm.answer = 1;
  lgo_index = pm_find(port, 0, PmEvCommand, since, PmLgoU1);
  end_index = pm_find(port, 0, PmEvDppEnd, pm_events[dph_index].first_at);
  lgood_index = pm_find(port, 1, PmEvCommand, pm_events[dph_index].last_at, LcLgood | 11'(pm_events[dph_index].lcw[3:0]));
  if (request_index < 0) fail($sformatf("%s: port %0d requested no Recovery", where, port));
  else if (lgo_index < 0 || pm_events[lgo_index].first_at > pm_events[request_index].first_at) begin
    fail($sformatf("%s: Recovery requested before LGO_U1 left", where));
  end else begin
    pm_check_timer(where, pm_events[lgo_index].last_at, pm_events[request_index].first_at, 4, 0);
  end

  // the U1 timeout of 1 µs falls due at most two ticks after the LGOOD_n of the DPH
  if (lgood_index < 0 || end_index < 0 || lgo_index < 0) begin
    fail($sformatf("%s: the LGOOD_n of the DPH, the DPP end or LGO_U1 was not seen", where));
  end else begin
    pm_check_behind(where, pm_events[lgood_index].last_at + 2 * pm_us + 20, pm_events[end_index].first_at,
                    pm_events[end_index].last_at, pm_events[lgo_index].first_at, 24);
  end
  wait_ready(port, port);
  wait_idle(100_000, where);
  expect_count(port, CntRecovery, 1, "RECOVERY", where);
endtask

// PM_ENTRY_TIMER for the hub's LAU to an LGO_U1 that arrives while a 1,024-byte DP leaves, the partner sends
// no LPMA
task automatic pm_entry_case(int port, string where);
  lnh_tb_packet dp;
  int dph_index;
  int lgo_in_index;
  int lau_index;
  int end_index;
  int request_index;
  int unsigned since;

  pm_watch_on(8'b0000_0111);
  pm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly, 1);
  ports[port].link.lpm.send_lpma = 0;
  since = lnh_tb_now;
  dp = ports[0].agent.make_to(port, TypeDph, SubData, 1024, '0);
  ports[0].link.queue(dp);
  pm_wait(port, 0, PmEvHeader, since, '0, dp.id(), 20_000, dph_index);
  if (dph_index < 0) begin
    fail($sformatf("%s: the DPH never reached port %0d", where, port));
    ports[port].link.lpm.send_lpma = 1;
    return;
  end
  cycles(20);
  if (!ports[port].link.lpm.request(LNH_LS_U1)) fail($sformatf("%s: the partner could not send LGO_U1", where));
  pm_wait(port, 0, PmEvRequest, since, 11'(LNH_REQ_U1), '0, 20 * pm_us + 20_000, request_index);
  wait_state(port, LNH_LS_U1, 20_000, where);
  ports[port].link.lpm.send_lpma = 1;
  pm_cfg(port, 0, 0);
  lgo_in_index = pm_find(port, 1, PmEvCommand, since, PmLgoU1);
  lau_index = pm_find(port, 0, PmEvCommand, since, PmLau);
  end_index = pm_find(port, 0, PmEvDppEnd, pm_events[dph_index].first_at);
  if (request_index < 0) fail($sformatf("%s: port %0d never requested U1", where, port));
  else if (lau_index < 0 || pm_events[lau_index].first_at > pm_events[request_index].first_at) begin
    fail($sformatf("%s: U1 requested before LAU left", where));
  end else begin
    pm_check_timer(where, pm_events[lau_index].last_at, pm_events[request_index].first_at, 8, 1);
  end

  // the answer is decided 4 cycles after the LGO_U1 is in
  if (lgo_in_index < 0 || end_index < 0 || lau_index < 0) begin
    fail($sformatf("%s: LGO_U1, the DPP end or LAU was not seen", where));
  end else begin
    pm_check_behind(where, pm_events[lgo_in_index].last_at, pm_events[end_index].first_at,
                    pm_events[end_index].last_at, pm_events[lau_index].first_at, 24);
  end
  wake(port, where);
  wait_idle(100_000, where);
endtask

// Gen 1 on port 1 and Gen 2 elsewhere. The host is Gen 2, so its DP reaches port 1 by cut-through and its TP
// is in the hub long before port 1's DPP ends, and device 1's DP to the host is stored whole before it leaves
// the upstream port, so device 1's TP is in the hub as that DPP starts. The PM_LC_TIMER cases need a U1 timeout
// shorter than a DP, so they run only at a short tick.
task automatic test_pm_timers();
  int us_cycles;
  us_cycles = 45;
  void'($value$plusargs("pm_us_cycles=%d", us_cycles));
  start_hub(8'b1111_1101);
  pm_agents_answer(0);
  pm_set_us(us_cycles);

  pm_pending_case(1, "PENDING_HP_TIMER, gen 1, port 1");
  pm_pending_case(0, "PENDING_HP_TIMER, gen 2, port 0");
  if (pm_us * 2 < 300) begin
    pm_lc_case(1, "PM_LC_TIMER, gen 1, port 1");
    pm_lc_case(2, "PM_LC_TIMER, gen 2, port 2");
  end else begin
    $display("PM_LC_TIMER cases not run at US_CYCLES %0d, because the shortest U1 timeout outlasts a Gen 2 DP", pm_us);
  end
  pm_entry_case(1, "PM_ENTRY_TIMER, gen 1, port 1");
  pm_entry_case(2, "PM_ENTRY_TIMER, gen 2, port 2");

  pm_watch = '0;
  pm_agents_answer(1);
  sb.check_drained("pm timers");
  check_partners("pm timers");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
    if (ports[p].sent_outside_u0 != 0) fail($sformatf("hub sent words to port %0d outside U0", p));
  end
endtask

// the U3 return of a header picked but not yet sent

localparam int U3BehindDp = 0;
localparam int U3Stalled = 1;
localparam int U3Around = 2;

// where one header went: 1 to the device, 2 back to the host, 0 nowhere, 3 both
task automatic u3_outcome(lnh_tb_packet packet, int unsigned since, int unsigned lgo_at, string where,
                          output int outcome);
  int device_index;
  int host_index;
  device_index = pm_find(1, 0, PmEvHeader, since, '0, packet.id());
  host_index = pm_find(0, 0, PmEvHeader, since, '0, packet.id());
  outcome = int'(device_index >= 0) + 2 * int'(host_index >= 0);
  if (outcome == 0) fail($sformatf("%s: header %08h reached neither the device nor the host", where, packet.id()));
  if (outcome == 3) fail($sformatf("%s: header %08h reached the device and came back to the host", where, packet.id()));
  if (device_index >= 0 && pm_events[device_index].first_at > lgo_at) begin
    fail($sformatf("%s: header %08h reached the device after LGO_U3", where, packet.id()));
  end
  if (host_index >= 0) begin
    if (!pm_events[host_index].lcw[10] || pm_events[host_index].lcw[8:6] != 3'(depth)) begin
      fail($sformatf("%s: header %08h came back with DF %0d and Hub Depth %0d", where, packet.id(),
                     pm_events[host_index].lcw[10], pm_events[host_index].lcw[8:6]));
    end
    lnh_ref_forget(packet.id());
  end
endtask

function automatic void u3_report(string where, int unsigned ahead, int outcome, bit has_second, int second_outcome);
  string text;
  string second_text;
  if (outcome == 1) text = "sent to the device before LGO_U3";
  else if (outcome == 2) text = "returned to the host";
  else text = "not accounted for";
  if (second_outcome == 2) second_text = ", the 64-byte DPH returned";
  else second_text = ", the 64-byte DPH sent";
  if (has_second) text = {text, second_text};
  $display("%s: TP in the hub %0d cycles before the write, %s", where, ahead, text);
endfunction

// A TP for port 1 is in the hub with the link in U0 and a credit for it when U3_REQ is written. Behind a
// 1,024-byte DP it waits for the DPP, and a 64-byte DP follows it. With tx_ready_i held low nothing leaves
// until 100 cycles after the write. Around the write, the write follows the TP's last symbol by the offset.
task automatic u3_round(int kind, int offset, string where, inout int reached);
  lnh_tb_packet dp;
  lnh_tb_packet tp;
  lnh_tb_packet second;
  int index;
  int lgo_index;
  int outcome;
  int second_outcome;
  int unsigned since;
  int unsigned tp_in;
  int unsigned write_at;
  int unsigned ready_for;

  wait_idle(100_000, where);
  pm_watch_on(8'b0000_0011);
  since = lnh_tb_now;
  if (kind == U3BehindDp) begin
    dp = ports[0].agent.make_to(1, TypeDph, SubData, 1024, '0);
    ports[0].link.queue(dp);
    for (int waited = 0; dp.sent_at == 0 && waited < 20_000; waited++) cycles(1);
  end
  if (kind == U3Stalled) ports[1].pcs.backpressure_pct = 100;
  tp = ports[0].agent.make_to(1, TypeTp, SubData, 0, '0);
  ports[0].link.queue(tp);
  if (kind == U3BehindDp) begin
    second = ports[0].agent.make_to(1, TypeDph, SubData, 64, '0);
    ports[0].link.queue(second);
  end

  pm_wait(0, 1, PmEvHeader, since, '0, tp.id(), 20_000, index);
  if (index < 0) begin
    fail($sformatf("%s: the TP never reached the hub", where));
    ports[1].pcs.backpressure_pct = 0;
    return;
  end
  tp_in = pm_events[index].last_at;
  case (kind)
    U3BehindDp: begin
      pm_wait(0, 1, PmEvDppEnd, tp_in, '0, '0, 20_000, index);
      cycles(60);
      if (pm_find(1, 0, PmEvDppEnd, since) >= 0) fail($sformatf("%s: the DPP to port 1 ended before the write", where));
    end
    U3Stalled: cycles(200);
    default: cycles(offset);
  endcase
  write_at = lnh_tb_now;
  if (pm_find(1, 0, PmEvHeader, since, '0, tp.id()) >= 0) ready_for = 0;
  else ready_for = write_at - tp_in;
  pm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 0, 1);
  if (kind == U3Stalled) begin
    cycles(100);
    ports[1].pcs.backpressure_pct = 0;
  end
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, where);
  cycles(2000);

  pm_wait(1, 0, PmEvCommand, since, PmLgoU3, '0, 1, lgo_index);
  if (lgo_index < 0) begin
    fail($sformatf("%s: no LGO_U3 on port 1", where));
    return;
  end
  u3_outcome(tp, since, pm_events[lgo_index].first_at, where, outcome);
  second_outcome = 0;
  if (kind == U3BehindDp) u3_outcome(second, since, pm_events[lgo_index].first_at, where, second_outcome);
  foreach (pm_events[i]) begin
    if (pm_events[i].port == 1 && !pm_events[i].to_hub && pm_events[i].kind == PmEvHeader &&
        pm_events[i].first_at > pm_events[lgo_index].first_at) begin
      fail($sformatf("%s: port 1 received header %08h after LGO_U3", where, pm_events[i].dw2));
    end
    if (pm_events[i].port == 0 && !pm_events[i].to_hub && pm_events[i].kind == PmEvDppStart) begin
      fail($sformatf("%s: a DPP reached the host with the returned headers", where));
    end
  end

  // ready means in the hub for 40 cycles, the forwarding target, with port 1 in U0 and holding a credit
  u3_report(where, write_at - tp_in, outcome, kind == U3BehindDp, second_outcome);
  if (outcome == 2 && ready_for >= 40) begin
    reached++;
    $display("%s: reached, a TP ready for %0d cycles and not on the wire at the write came back at U3", where,
             ready_for);
  end

  if (kind == U3Stalled) ports[1].pcs.backpressure_pct = 0;
  wake(1, where);
  wait_idle(100_000, where);
endtask

// The device holds back its LGOOD_n while ITP copies fill the hub's replay window on port 1. The first call
// finds the window, the second fills it exactly, so that the TP and the 64-byte DP that follow are ready with
// credits but cannot be taken for sending, and writes U3_REQ before the LGOOD_n are let go.
task automatic u3_window_round(string where, int window, output int found, inout int reached);
  lnh_tb_packet itp;
  lnh_tb_packet tp;
  lnh_tb_packet second;
  int index;
  int lgo_index;
  int outcome;
  int second_outcome;
  int unsigned since;
  int unsigned sent_at;
  int unsigned tp_in;
  int unsigned write_at;

  wait_idle(100_000, where);
  itp_settle(where);
  pm_watch_on(8'b0000_0011);
  since = lnh_tb_now;
  ports[1].link.hold_acks = 1;
  found = 0;
  for (int i = 0; i < (window == 0 ? 16 : window); i++) begin
    sent_at = lnh_tb_now;
    itp = itp_send(0);
    pm_wait(1, 0, PmEvHeader, sent_at, '0, itp.id(), 400, index);
    if (index < 0) break;
    found++;
  end
  if (window == 0) begin
    $display("%s: %0d ITP copies left on port 1 with the LGOOD_n held back", where, found);
    if (found == 16) fail($sformatf("%s: the replay window never filled", where));
    ports[1].link.release_acks();
    wait_idle(100_000, where);
    itp_settle(where);
    return;
  end
  if (found != window) begin
    fail($sformatf("%s: %0d of %0d ITP copies left on port 1", where, found, window));
    ports[1].link.release_acks();
    return;
  end

  tp = ports[0].agent.make_to(1, TypeTp, SubData, 0, '0);
  second = ports[0].agent.make_to(1, TypeDph, SubData, 64, '0);
  ports[0].link.queue(tp);
  ports[0].link.queue(second);
  pm_wait(0, 1, PmEvHeader, since, '0, tp.id(), 20_000, index);
  if (index < 0) begin
    fail($sformatf("%s: the TP never reached the hub", where));
    ports[1].link.release_acks();
    return;
  end
  tp_in = pm_events[index].last_at;
  pm_wait(0, 1, PmEvHeader, since, '0, second.id(), 20_000, index);
  cycles(100);
  write_at = lnh_tb_now;
  if (pm_find(1, 0, PmEvHeader, since, '0, tp.id()) >= 0) fail($sformatf("%s: the TP left with the window full", where));
  if (ports[1].link.held_acks.size() != window) begin
    fail($sformatf("%s: the device holds %0d LGOOD_n, expected %0d", where, ports[1].link.held_acks.size(), window));
  end
  pm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 0, 0, 1);
  cycles(50);
  ports[1].link.release_acks();
  wait_state(1, LNH_LS_U3, 20 * CyclesPerUs, where);
  cycles(2000);

  pm_wait(1, 0, PmEvCommand, since, PmLgoU3, '0, 1, lgo_index);
  if (lgo_index < 0) begin
    fail($sformatf("%s: no LGO_U3 on port 1", where));
    return;
  end
  u3_outcome(tp, since, pm_events[lgo_index].first_at, where, outcome);
  u3_outcome(second, since, pm_events[lgo_index].first_at, where, second_outcome);
  u3_report(where, write_at - tp_in, outcome, 1, second_outcome);
  if (outcome == 2) begin
    reached++;
    $display("%s: reached, a TP ready for %0d cycles behind a full replay window came back at U3", where,
             write_at - tp_in);
  end
  wake(1, where);
  wait_idle(100_000, where);
  itp_settle(where);
endtask

task automatic test_u3_picked();
  int reached = 0;
  int window;
  int found;
  start_hub(8'b1111_1101, 2);
  pm_agents_answer(0);
  sb.tolerate_deferrals = 1;
  pm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly);
  u3_window_round("replay window probe", 0, window, reached);
  u3_window_round("behind a full replay window", window, found, reached);
  u3_round(U3BehindDp, 0, "behind a DP", reached);
  u3_round(U3Stalled, 0, "tx_ready_i held low", reached);
  for (int offset = 8; offset <= 20; offset += 2) u3_round(U3Around, offset, $sformatf("write %0d cycles after the TP", offset), reached);
  $display("picked but not sent at U3 entry: reached in %0d rounds", reached);
  if (reached == 0) fail("no round returned a TP that was ready and not on the wire at the write of U3_REQ");
  pm_watch = '0;
  pm_agents_answer(1);
  sb.check_drained("u3 picked");
  check_partners("u3 picked");
  if (ports[1].sent_outside_u0 != 0) fail("hub sent words to port 1 outside U0");
  if (ports[1].link.lpm.gate_violations != 0) fail("hub started headers on port 1 with its entry gate set");
endtask

// LPM_CFG of the upstream port

task automatic lpm_readback(int port, bit [31:0] written);
  bit [31:0] value;
  bit [31:0] want;
  reg_write(RegLpmCfg + 12'(4 * port), written);
  reg_read(RegLpmCfg + 12'(4 * port), value);
  want = written & 32'h0019_ffff;
  if (value != want) fail($sformatf("LPM_CFG of port %0d reads %08h after a write of %08h, expected %08h", port, value,
                                    written, want));
  reg_write(RegLpmCfg + 12'(4 * port), 32'd0);
endtask

task automatic lpm_no_lgo(int port, int ticks, string where);
  int sent[4];
  sent = ports[port].link.lpm.lgo_received;
  cycles(ticks * pm_us);
  for (int i = 1; i < 3; i++) begin
    if (ports[port].link.lpm.lgo_received[i] != sent[i]) begin
      fail($sformatf("%s: port %0d sent LGO_U%0d", where, port, i));
    end
  end
endtask

task automatic lpm_all_down(lnh_link_state_e state, string where);
  for (int p = 1; p <= NumDs; p++) begin
    if (ports[p].ltssm.state != state) begin
      if (ports[p].ltssm.state != LNH_LS_U0) wake(p, where);
      partner_request(p, state, 1, where);
    end
  end
endtask

// the upstream port must send the LGO_Ux of its target once it may, and then sit in that state
task automatic lpm_upstream_sends(lnh_link_state_e state, string where);
  int sent[4];
  sent = ports[0].link.lpm.lgo_received;
  wait_state(0, state, 40 * pm_us + 2000, where);
  for (int i = 1; i < 3; i++) begin
    if (ports[0].link.lpm.lgo_received[i] != sent[i] + int'(i == (state == LNH_LS_U1 ? 1 : 2))) begin
      fail($sformatf("%s: port 0 sent %0d LGO_U%0d", where, ports[0].link.lpm.lgo_received[i] - sent[i], i));
    end
  end
endtask

task automatic test_lpm_enable();
  int unsigned since;
  lnh_tb_packet tp;
  start_hub(8'hff);
  pm_set_us(45);
  mailbox_on = 1;

  // every field reads back, the request bits read as zero
  lpm_readback(0, 32'h001f_a5c3);
  lpm_readback(1, 32'h0019_c300);
  lpm_readback(NumDs, 32'h0018_0000);
  for (int p = 1; p <= NumDs; p++) pm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);

  // the host's U2 inactivity timeout with the hub's U1 and U2 disabled: no LGO_Ux with every downstream port in
  // U2, and U1 from the host goes on to U2 on the timeout, counted from a TP to the controller
  lpm_all_down(LNH_LS_U2, "downstream ports to U2");
  pm_cfg(0, 2, 1);
  lpm_no_lgo(0, 300, "U1 and U2 disabled, U2_TIMEOUT 01h");
  since = ports[0].last_header_in_at;
  tp = ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeTp, SubData, 0, '0);
  ports[0].link.queue(tp);
  for (int waited = 0; ports[0].last_header_in_at == since && waited < 20_000; waited++) cycles(1);
  since = ports[0].last_header_in_at;
  for (int waited = 0; ports[0].link.unacked.size() != 0 && waited < 20_000; waited++) cycles(1);
  cycles(100);
  partner_request(0, LNH_LS_U1, 1, "host U1 with U2_TIMEOUT 01h");
  wait_state(0, LNH_LS_U2, 300 * pm_us, "U2 inactivity timeout in U1 on the upstream port");
  check_window("U2 inactivity timeout in U1, upstream port", int'(lnh_tb_now - since), 256 * pm_us,
               257 * pm_us + 100);
  if (ports[0].link.lpm.lgo_received[2] != 0 || ports[0].link.lpm.lgo_received[1] != 0) begin
    fail("port 0 sent LGO_Ux with U1_ENABLE and U2_ENABLE clear");
  end
  pm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(0, "upstream port from U2");

  // U2_ENABLE with the host's timeout of 00h, written as FFh
  pm_cfg(0, 2, TimeoutAcceptOnly, 0, 0, 1);
  lpm_upstream_sends(LNH_LS_U2, "U2_ENABLE, U2_TIMEOUT FFh");
  pm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(0, "upstream port from U2");

  // U2_TIMEOUT of 00h disables U2, so both enables give LGO_U1, and U1 then has no U2 inactivity timeout
  pm_cfg(0, 2, 0, 0, 1, 1);
  lpm_upstream_sends(LNH_LS_U1, "U1_ENABLE and U2_ENABLE, U2_TIMEOUT 00h");
  cycles(300 * pm_us);
  if (ports[0].ltssm.state != LNH_LS_U1) fail($sformatf("U2_TIMEOUT 00h: port 0 left U1 for %s",
                                                         ports[0].ltssm.state.name()));
  pm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(0, "upstream port from U1");

  // U1_ENABLE alone with every downstream port in U1, and no U2 inactivity timeout at FFh
  lpm_all_down(LNH_LS_U1, "downstream ports to U1");
  pm_cfg(0, 2, TimeoutAcceptOnly, 0, 1, 0);
  lpm_upstream_sends(LNH_LS_U1, "U1_ENABLE, U2_TIMEOUT FFh");
  cycles(300 * pm_us);
  if (ports[0].ltssm.state != LNH_LS_U1) fail($sformatf("U2_TIMEOUT FFh: port 0 left U1 for %s",
                                                         ports[0].ltssm.state.name()));
  pm_cfg(0, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(0, "upstream port from U1");

  // the enables are ignored on a downstream port
  wake(1, "port 1 from U1");
  pm_cfg(1, TimeoutAcceptOnly, TimeoutAcceptOnly, 0, 1, 1);
  lpm_no_lgo(1, 40, "U1_ENABLE and U2_ENABLE on a downstream port with U1_TIMEOUT FFh");

  for (int p = 1; p <= NumDs; p++) if (ports[p].ltssm.state != LNH_LS_U0) wake(p, "downstream ports back to U0");
  pm_watch = '0;
  mailbox_on = 0;
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 64);
  wait_idle(100_000, "after the enables");
  sb.check_drained("lpm enable");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
  end
endtask

// review case T6 with U2_TIMEOUT: the device damages its advertisement after a Recovery, with U1 disabled and
// a U2_TIMEOUT of 01h written while the link is in Recovery, and sends LGO_U2 100 cycles after the U0 entry
task automatic lost_advertisement_u2_round(int port, string where);
  int value;
  int earlier;
  int lgo_before;
  int unsigned entry_at;
  int unsigned second_entry_at;
  bit seen;
  lnh_tb_lpm pm;
  pm = ports[port].link.lpm;

  wait_idle(100_000, where);
  counter(port, CntRecovery, value);
  counter(port, CntLcmdDrop, value);
  counter(port, CntLpmReject, value);
  counter(port, CntLpmEntry, value);
  ports[port].link.tx_drop_lgood = (int'(ports[port].link.rx_expect) + ports[port].link.modulus() - 1) %
      ports[port].link.modulus();
  earlier = ports[port].ltssm.hub_recoveries;
  ports[port].ltssm.partner_recovery = 1;
  wait_state(port, LNH_LS_RECOVERY, 1000, where);
  pm_cfg(port, 0, 1);
  wait_state(port, LNH_LS_U0, 20_000, where);
  entry_at = lnh_tb_now;
  lgo_before = pm.lgo_received[2];

  cycles(100);
  partner_request(port, LNH_LS_U2, 0, where);
  wait_hub_recovery(port, earlier, 20 * pm_us, where, seen);
  if (ports[port].link.tx_drop_lgood != -1) fail($sformatf("%s: the device never sent its advertisement", where));
  if (pm.lgo_received[2] != lgo_before) fail($sformatf("%s: the hub sent LGO_U2 with the advertisement missing", where));
  if (seen) begin
    check_window("PENDING_HP_TIMER, advertisement missing", int'(ports[port].ltssm.recovery_at - entry_at),
                 10 * pm_us, 11 * pm_us + 20);
  end

  // with both advertisements in, the U2 timeout leads to LGO_U2
  wait_state(port, LNH_LS_U0, 20_000, where);
  second_entry_at = lnh_tb_now;
  wait_state(port, LNH_LS_U2, 300 * pm_us, where);
  if (pm.lgo_received[2] != lgo_before + 1) begin
    fail($sformatf("%s: the hub sent %0d LGO_U2 after the second Recovery, expected 1", where,
                   pm.lgo_received[2] - lgo_before));
  end else begin
    check_window("U2 timeout after the second Recovery", int'(pm.hub_lgo_at - second_entry_at), 256 * pm_us,
                 257 * pm_us + 100);
  end
  pm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
  wake(port, where);

  host_to(port, 0, 0);
  host_to(port, 1, 128);
  device_up(port, 0, 0);
  device_up(port, 1, 128);
  wait_idle(100_000, where);
  expect_count(port, CntRecovery, 1, "RECOVERY", where);
  expect_count(port, CntLcmdDrop, 1, "LCMD_DROP", where);
  expect_count(port, CntLpmReject, 1, "LPM_REJECT", where);
  expect_count(port, CntLpmEntry, 1, "LPM_ENTRY", where);
endtask

task automatic test_lost_advertisement_u2();
  start_hub(8'b1111_1011);
  pm_set_us(45);
  for (int p = 0; p < NumPorts; p++) pm_cfg(p, TimeoutAcceptOnly, TimeoutAcceptOnly);
  lost_advertisement_u2_round(1, "gen 2, device LGO_U2");
  lost_advertisement_u2_round(2, "gen 1, device LGO_U2");
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p].link.lpm.gate_violations != 0) fail($sformatf("port %0d sent headers with its entry gate set", p));
  end
  sb.check_drained("lost advertisement, U2");
endtask

// power management group
initial begin
  wait (tests_go);
  case (test)
    "top_pm_timers": begin
      test_claimed = 1'b1;
      test_pm_timers();
      tests_done = 1'b1;
    end
    "top_u3_picked": begin
      test_claimed = 1'b1;
      test_u3_picked();
      tests_done = 1'b1;
    end
    "top_lpm_enable": begin
      test_claimed = 1'b1;
      test_lpm_enable();
      tests_done = 1'b1;
    end
    "top_lost_advertisement_u2": begin
      test_claimed = 1'b1;
      test_lost_advertisement_u2();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
