// LUP and LDN across a stalled PCS

localparam int StallNothing = 0;
localparam int StallHeader = 1;
localparam int StallCommand = 2;
localparam int StallDpp = 3;
string stall_names[4] = '{"nothing", "a header", "a link command", "a DPP"};

// parser of the words taken from the hub
localparam int ParseIdle = 0;
localparam int ParseHeader = 1;
localparam int ParseDpp = 2;
localparam int ParseCommand = 3;

bit stall_watch[MaxPorts];
bit stall_hold[MaxPorts];
int stall_idle_us;
int stall_us_cycles;

// offer and take history per port
int unsigned stall_last_take[MaxPorts];
int unsigned stall_offer_at[MaxPorts];
lnh_up_tx_sym_t stall_offer_word[MaxPorts];
bit stall_offer_in_hold[MaxPorts];
bit stall_late_seen[MaxPorts];

int stall_parse[MaxPorts];
int stall_left[MaxPorts];
int stall_header_length[MaxPorts];
bit [7:0] stall_header_type[MaxPorts];
bit stall_dpp_due[MaxPorts];
lnh_kind_e stall_set_kind[MaxPorts];
int stall_set_length[MaxPorts];
bit [7:0] stall_command_bytes[MaxPorts][4];
int unsigned stall_command_offer[MaxPorts];
int unsigned stall_command_prev[MaxPorts];
bit stall_command_shared[MaxPorts];
bit stall_command_in_hold[MaxPorts];

// results
int stall_idle_checked[MaxPorts];
int stall_idle_held[MaxPorts];
int stall_held[MaxPorts][4];
int stall_crossed[MaxPorts];
int stall_closest[MaxPorts];

// the last words taken, printed with a failing LUP or LDN
lnh_up_tx_sym_t stall_history_word[MaxPorts][$];
int unsigned stall_history_offer[MaxPorts][$];
int unsigned stall_history_take[MaxPorts][$];

function automatic int stall_least();
  return stall_idle_us * stall_us_cycles + 1;
endfunction

// the 4 cycles are the allowance of the Timers section past the (T+1)-th tick
function automatic int stall_most();
  return (stall_idle_us + 1) * stall_us_cycles + 4;
endfunction

function automatic void stall_reset_port(int p);
  stall_last_take[p] = 0;
  stall_offer_at[p] = 0;
  stall_late_seen[p] = 0;
  stall_parse[p] = ParseIdle;
  stall_set_length[p] = 0;
  stall_command_prev[p] = 0;
  stall_dpp_due[p] = 0;
endfunction

function automatic void stall_command_done(int p);
  bit [10:0] info;
  bit [10:0] expected;
  int gap;
  info = {stall_command_bytes[p][1][2:0], stall_command_bytes[p][0]};
  if (info != LcLup && info != LcLdn) return;
  expected = p == 0 ? LcLup : LcLdn;
  if (info != expected) begin
    fail($sformatf("port %0d sent %s at %0d", p, info == LcLup ? "LUP" : "LDN", lnh_tb_now));
    return;
  end
  if (stall_command_prev[p] == 0) return;

  // a command that shares its first word with the symbols before it had no idle time at all
  gap = stall_command_shared[p] ? 0 : int'(stall_command_offer[p] - stall_command_prev[p]);
  stall_idle_checked[p]++;
  if (gap < stall_closest[p]) stall_closest[p] = gap;
  if (stall_command_in_hold[p]) stall_idle_held[p]++;
  if (gap < stall_least() || gap > stall_most()) begin
    fail($sformatf("port %0d offered %s at %0d, %0d cycles after the word taken at %0d, allowed %0d to %0d",
                         p, p == 0 ? "LUP" : "LDN", stall_command_offer[p], gap, stall_command_prev[p],
                         stall_least(), stall_most()));
    foreach (stall_history_word[p][i]) begin
      string text;
      text = "";
      for (int lane = 0; lane < int'(stall_history_word[p][i].count) && lane < LNH_UP_LANES; lane++) begin
        text = {text, $sformatf(" %s:%02h", stall_history_word[p][i].word.kind[lane].name(),
                                stall_history_word[p][i].word.data[lane])};
      end
      $display("port %0d gen %0d offered %0d taken %0d:%s", p, ports[p].ltssm.gen2 ? 2 : 1,
               stall_history_offer[p][i], stall_history_take[p][i], text);
    end
  end
endfunction

function automatic void stall_parse_symbol(int p, int lane, lnh_kind_e kind, bit [7:0] data);
  case (stall_parse[p])
    ParseIdle: begin
      if (kind inside {LNH_K_SHP, LNH_K_DPHP, LNH_K_SDP, LNH_K_SLC, LNH_K_END, LNH_K_EDB}) begin
        if (stall_set_length[p] == 0 || kind != stall_set_kind[p]) begin
          stall_set_kind[p] = kind;
          stall_set_length[p] = 1;
          if (stall_dpp_due[p] && kind != LNH_K_SDP) begin
            stall_dpp_due[p] = 0;
            fail($sformatf("port %0d started %s between a DPH and its DPP at %0d", p, kind.name(), lnh_tb_now));
          end
          if (kind == LNH_K_SLC) begin
            stall_command_offer[p] = stall_offer_at[p];
            stall_command_prev[p] = stall_last_take[p];
            stall_command_shared[p] = lane != 0;
            stall_command_in_hold[p] = stall_offer_in_hold[p];
          end
        end else begin
          stall_set_length[p]++;
        end
      end else if (kind == LNH_K_EPF && stall_set_length[p] == 3) begin
        stall_set_length[p] = 0;
        case (stall_set_kind[p])
          LNH_K_SHP: begin
            stall_parse[p] = ParseHeader;
            stall_left[p] = 16;
            stall_header_length[p] = 16;
          end
          LNH_K_DPHP: begin
            stall_parse[p] = ParseHeader;
            stall_left[p] = ports[p].ltssm.gen2 ? 20 : 16;
            stall_header_length[p] = stall_left[p];
          end
          LNH_K_SDP: begin
            stall_parse[p] = ParseDpp;
            stall_dpp_due[p] = 0;
          end
          LNH_K_SLC: begin
            stall_parse[p] = ParseCommand;
            stall_left[p] = 4;
          end
          default: fail($sformatf("port %0d sent a DPP end outside a DPP at %0d", p, lnh_tb_now));
        endcase
      end else begin
        stall_set_length[p] = 0;
        fail($sformatf("port %0d sent %s between packets at %0d", p, kind.name(), lnh_tb_now));
      end
    end
    ParseHeader: begin
      if (kind != LNH_K_DATA) fail($sformatf("port %0d sent %s inside a header at %0d", p, kind.name(), lnh_tb_now));
      if (stall_left[p] == stall_header_length[p]) stall_header_type[p] = data;

      // a DPH that is not deferred (DF, LCW bit 10) is followed by its DPP
      if (stall_left[p] == stall_header_length[p] - 15 && stall_header_type[p][4:0] == TypeDph && !data[2]) begin
        stall_dpp_due[p] = 1;
      end
      stall_left[p]--;
      if (stall_left[p] == 0) stall_parse[p] = ParseIdle;
    end
    ParseCommand: begin
      if (kind != LNH_K_DATA) fail($sformatf("port %0d sent %s inside a link command at %0d", p, kind.name(), lnh_tb_now));
      stall_command_bytes[p][4-stall_left[p]] = data;
      stall_left[p]--;
      if (stall_left[p] == 0) begin
        stall_parse[p] = ParseIdle;
        stall_command_done(p);
      end
    end
    default: begin
      if (!(kind inside {LNH_K_DATA, LNH_K_END, LNH_K_EDB, LNH_K_EPF})) begin
        fail($sformatf("port %0d sent %s inside a DPP at %0d", p, kind.name(), lnh_tb_now));
      end
      if (kind inside {LNH_K_END, LNH_K_EDB}) begin
        stall_set_length[p]++;
      end else if (kind == LNH_K_EPF && stall_set_length[p] == 3) begin
        stall_set_length[p] = 0;
        stall_parse[p] = ParseIdle;
      end else begin
        stall_set_length[p] = 0;
      end
    end
  endcase
endfunction

// after the port models and the take of the cycle
always @(negedge clk) begin
  #2ps;
  for (int p = 0; p < NumPorts; p++) begin
    if (!stall_watch[p] || !rst_n || ports[p].ltssm.state != LNH_LS_U0) begin
      stall_reset_port(p);
      continue;
    end

    if (tx_sym[p].valid) begin
      if (stall_offer_at[p] == 0 || tx_sym[p] != stall_offer_word[p]) begin
        stall_offer_at[p] = lnh_tb_now;
        stall_offer_word[p] = tx_sym[p];
        stall_offer_in_hold[p] = stall_hold[p];
      end
    end else begin
      stall_offer_at[p] = 0;
    end

    if (tx_sym[p].valid && tx_ready[p]) begin
      if (stall_last_take[p] != 0 && int'(stall_offer_at[p] - stall_last_take[p]) < stall_least() &&
          int'(lnh_tb_now - stall_last_take[p]) >= stall_least()) begin
        stall_crossed[p]++;
      end
      stall_history_word[p].push_back(tx_sym[p]);
      stall_history_offer[p].push_back(stall_offer_at[p]);
      stall_history_take[p].push_back(lnh_tb_now);
      if (stall_history_word[p].size() > 12) begin
        void'(stall_history_word[p].pop_front());
        void'(stall_history_offer[p].pop_front());
        void'(stall_history_take[p].pop_front());
      end
      for (int lane = 0; lane < int'(tx_sym[p].count) && lane < LNH_UP_LANES; lane++) begin
        stall_parse_symbol(p, lane, tx_sym[p].word.kind[lane], tx_sym[p].word.data[lane]);
      end
      stall_last_take[p] = lnh_tb_now;
      stall_offer_at[p] = 0;
      stall_late_seen[p] = 0;
    end else if (!tx_sym[p].valid && stall_last_take[p] != 0 && !stall_late_seen[p] &&
                 int'(lnh_tb_now - stall_last_take[p]) > stall_most()) begin
      stall_late_seen[p] = 1;
      fail($sformatf("port %0d offered nothing %0d cycles after the word taken at %0d, allowed %0d", p,
                           lnh_tb_now - stall_last_take[p], stall_last_take[p], stall_most()));
    end
  end
end

// the same watch on every port under the traffic of another test
function automatic void stall_monitor_start(int idle_us, int us_cycles);
  stall_idle_us = idle_us;
  stall_us_cycles = us_cycles;
  for (int p = 0; p < NumPorts; p++) begin
    stall_reset_port(p);
    stall_idle_checked[p] = 0;
    stall_crossed[p] = 0;
    stall_closest[p] = 1 << 30;
    stall_watch[p] = 1;
  end
endfunction

function automatic void stall_monitor_stop(string where);
  int checked;
  int crossed;
  int closest;
  checked = 0;
  crossed = 0;
  closest = 1 << 30;
  for (int p = 0; p < NumPorts; p++) begin
    stall_watch[p] = 0;
    checked += stall_idle_checked[p];
    crossed += stall_crossed[p];
    if (stall_closest[p] < closest) closest = stall_closest[p];
  end
  if (checked == 0) begin
    $display("%s: no LUP or LDN timed from the word before it to its offer, %0d words offered before the earliest expiry and taken after it",
             where, crossed);
  end else begin
    $display("%s: %0d LUP and LDN timed from the word before them to their offer, closest %0d cycles (%0d allowed), %0d words offered before the earliest expiry and taken after it",
             where, checked, closest, stall_least(), crossed);
  end
endfunction

function automatic void stall_set_hold(int p, bit on);
  stall_hold[p] = on;
  ports[p].pcs.backpressure_pct = on ? 100 : 0;
endfunction

// what the hold keeps back at its end, counted when it was offered before the earliest expiry
function automatic void stall_classify(int p);
  lnh_up_tx_sym_t word;
  int found;
  word = tx_sym[p];
  if (!word.valid || stall_offer_at[p] == 0) return;
  if (int'(stall_offer_at[p] - stall_last_take[p]) >= stall_least()) return;
  found = StallNothing;
  case (stall_parse[p])
    ParseHeader: found = StallHeader;
    ParseDpp: found = StallDpp;
    ParseCommand: found = StallCommand;
    default: begin
      case (word.word.kind[0])
        LNH_K_SHP, LNH_K_DPHP: found = StallHeader;
        LNH_K_SDP: found = StallDpp;
        LNH_K_SLC: found = StallCommand;
        default: ;
      endcase
    end
  endcase
  stall_held[p][found]++;
endfunction

// each kind of item reaches the port under test from the link that this picks
task automatic stall_inject(int p, int kind, int source, int length);
  case (kind)
    StallHeader: begin
      if (p == 0) device_up(source, 0, 0);
      else host_to(p, 0, 0);
    end
    StallCommand: begin
      if (p == 0) host_to(source, 0, 0);
      else device_up(p, 0, 0);
    end
    StallDpp: begin
      if (p == 0) device_up(source, 1, length);
      else host_to(p, 1, length);
    end
    default: ;
  endcase
endtask

// traffic drained, then the next LUP or LDN of the port taken
task automatic stall_quiet(int p, string where);
  int checked;
  int waited;
  waited = 0;
  while (open_transfers() != 0) begin
    cycles(1);
    if (++waited > 200_000) begin
      fail($sformatf("%s: %0d transfers still open after %0d cycles", where, open_transfers(), waited));
      return;
    end
  end
  checked = stall_idle_checked[p];
  waited = 0;
  while (stall_idle_checked[p] == checked) begin
    cycles(1);
    if (++waited > 4 * stall_most()) begin
      fail($sformatf("%s: port %0d sent no %s in %0d cycles", where, p, p == 0 ? "LUP" : "LDN", waited));
      return;
    end
  end
endtask

// the item goes in inject_at cycles after the LUP or LDN, and the PCS holds the link from hold_at for longer than
// a whole interval, so that the interval ends inside the hold whatever the item did
task automatic stall_round(int p, int kind, int source, int length, int inject_at, int hold_at, string where);
  stall_quiet(p, where);
  fork
    begin
      if (kind != StallNothing) begin
        cycles(inject_at);
        stall_inject(p, kind, source, length);
      end
    end
    begin
      cycles(hold_at);
      stall_set_hold(p, 1);
      cycles(stall_most() + 60);
      stall_classify(p);
      stall_set_hold(p, 0);
    end
  join
endtask

task automatic stall_phase(bit [7:0] gen2_mask, int step, int length, string phase);
  int ports_under_test[3] = '{0, 1, 2};
  int source;
  int interval;
  retrain_all(gen2_mask);
  reg_write(RegUsCycles, 32'(stall_us_cycles));
  reg_write(RegIdleUs, 32'(stall_idle_us));

  // the specification does not say when a written value takes effect, so two intervals pass unwatched
  cycles(2 * stall_most() + 100);
  interval = stall_idle_us * stall_us_cycles;
  for (int p = 0; p < NumPorts; p++) begin
    stall_reset_port(p);
    stall_idle_checked[p] = 0;
    stall_idle_held[p] = 0;
    for (int kind = 0; kind < 4; kind++) stall_held[p][kind] = 0;
    stall_watch[p] = 1;
  end

  // port 0 takes its items from port 2, which runs at its speed
  source = 2;
  foreach (ports_under_test[i]) begin
    int p;
    string where;
    p = ports_under_test[i];
    where = $sformatf("%s, port %0d at gen %0d", phase, p, ports[p].ltssm.gen2 ? 2 : 1);

    // nothing to send, the interval ends inside the hold
    for (int hold_at = 10; hold_at < interval; hold_at += interval / 3) begin
      stall_round(p, StallNothing, source, length, 0, hold_at, where);
    end

    // the item reaches the port on either side of the expiry, inside a hold that starts half an interval early
    for (int kind = StallHeader; kind <= StallDpp; kind++) begin
      for (int inject_at = 0; inject_at <= interval + 30; inject_at += step) begin
        stall_round(p, kind, source, length, inject_at, interval / 2, where);
      end
    end

    // the hold starts while the DP leaves, so that it holds a word of the DPP
    for (int hold_at = 20; hold_at <= 20 * length / 16 + 100; hold_at += 2 * step) begin
      stall_round(p, StallDpp, source, length, 0, hold_at, where);
    end
    stall_quiet(p, where);

    $display("%s: %0d %s checked, %0d of them offered during a hold, held across the expiry: %0d headers, %0d link commands, %0d DPPs",
             where, stall_idle_checked[p], p == 0 ? "LUP" : "LDN", stall_idle_held[p], stall_held[p][StallHeader],
             stall_held[p][StallCommand], stall_held[p][StallDpp]);
    if (stall_idle_held[p] == 0) fail($sformatf("%s: no %s fell due during a hold", where, p == 0 ? "LUP" : "LDN"));
    for (int kind = StallHeader; kind <= StallDpp; kind++) begin
      if (stall_held[p][kind] == 0) fail($sformatf("%s: the PCS never held %s across the expiry", where, stall_names[kind]));
    end
  end
  for (int p = 0; p < NumPorts; p++) stall_watch[p] = 0;
  reg_write(RegUsCycles, 32'd450);
  reg_write(RegIdleUs, 32'd10);
endtask

task automatic test_idle_stall();
  int step;
  int length;
  stall_idle_us = 2;
  stall_us_cycles = 100;
  step = 25;
  length = 512;
  void'($value$plusargs("idle_us=%d", stall_idle_us));
  void'($value$plusargs("us_cycles=%d", stall_us_cycles));
  void'($value$plusargs("step=%d", step));
  void'($value$plusargs("length=%d", length));
  start_hub(8'b1111_1101);
  $display("IDLE_US %0d at US_CYCLES %0d: LUP and LDN allowed %0d to %0d cycles after the word before them",
           stall_idle_us, stall_us_cycles, stall_least(), stall_most());

  // each phase has a gen 1 and a gen 2 downstream port under test, and the upstream port at the other speed
  stall_phase(8'b1111_1101, step, length, "gen 2 upstream");
  stall_phase(8'b1111_1010, step, length, "gen 1 upstream");
  wait_idle(200_000, "idle stall");
  sb.check_drained("idle stall");
  check_partners("idle stall");
  check_counters_zero("idle stall");
endtask
