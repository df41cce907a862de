module lnh_lpm_tb
  import lnh_pkg::*;
#(
    parameter bit          UPSTREAM = 1'b0,
    parameter int unsigned SEED     = 1
);

  localparam int unsigned TickCycles = 10;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned PmLcUs = 4;
  localparam int unsigned PmEntryUs = 8;
  localparam int unsigned PmLcX2Us = 8;
  localparam int unsigned PmEntryX2Us = 16;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            link_reset;
  lnh_link_state_e link_state;
  logic            x2;
  logic            tick;
  lnh_lpm_cfg_t    cfg;
  lnh_lc_info_t    rx_lc;
  logic            rx_lc_valid;
  logic            busy;
  logic            inflight;
  logic            ds_u1;
  logic            ds_u2;
  lnh_lc_info_t    pm_lc;
  logic            pm_valid;
  logic            pm_ready;
  lnh_lc_info_t    pm_sent_lc;
  logic            pm_sent;
  logic            gate;
  lnh_link_req_e   req;
  logic            recovery;
  logic            lpm_entry;
  logic            lpm_reject;

  lnh_lpm #(
      .UPSTREAM     (UPSTREAM),
      .SETTLE_CYCLES(SettleCycles),
      .QUIET_CYCLES (QuietCycles)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_reset_i (link_reset),
      .link_state_i (link_state),
      .x2_i         (x2),
      .tick_i       (tick),
      .cfg_i        (cfg),
      .rx_lc_i      (rx_lc),
      .rx_lc_valid_i(rx_lc_valid),
      .busy_i       (busy),
      .inflight_i   (inflight),
      .ds_u1_i      (ds_u1),
      .ds_u2_i      (ds_u2),
      .pm_lc_o      (pm_lc),
      .pm_valid_o   (pm_valid),
      .pm_ready_i   (pm_ready),
      .pm_sent_lc_i (pm_sent_lc),
      .pm_sent_i    (pm_sent),
      .gate_o       (gate),
      .req_o        (req),
      .recovery_o   (recovery),
      .lpm_entry_o  (lpm_entry),
      .lpm_reject_o (lpm_reject)
  );

  always #5 clk = !clk;

  string name = "lpm";
  int errors = 0;
  string first_error;

  function automatic void fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    $display("ERROR %s: %s", name, reason);
  endfunction

  // microsecond tick

  int cycle = 0;
  int tick_count = 0;
  int tick_phase = 0;

  always @(negedge clk) begin
    tick_phase <= (tick_phase == TickCycles - 1) ? 0 : tick_phase + 1;
    tick <= rst_n && tick_phase == TickCycles - 1;
  end

  // monitor: samples at the rising edge, so it sees every value of the cycle that ends there, and the
  // framer model takes pm commands at a random rate and keeps every one

  typedef struct {
    lnh_lc_info_t lc;
    int           cycle;
    int           ticks;
    int           gate_age;
    int           gate_ticks;
    bit           busy_at_decision;
    bit           force_accept;
    int           index;
  } lnh_tb_take_t;

  // wire model: a command leaves a few cycles after the take, or much later when it waits behind a DP
  typedef struct {
    lnh_lc_info_t lc;
    int           index;
    int           leave;
  } lnh_tb_wire_t;

  lnh_tb_wire_t on_wire[$];
  int left_at[int];
  int left_cycle[int];
  int take_index = 0;

  lnh_tb_take_t taken[$];
  int ready_percent = 60;

  int gate_rise = 0;
  int gate_rise_ticks = 0;
  bit gate_prev = 1'b0;
  bit inflight_prev = 1'b0;
  lnh_link_state_e link_prev = LNH_LS_DOWN;
  lnh_link_req_e req_prev = LNH_REQ_NONE;
  bit trace = 1'b0;
  bit visited[lnh_link_state_e];
  bit busy_hist[int];
  int inflight_fall = 0;
  int entry_seen = 0;
  int reject_seen = 0;
  int recovery_seen = 0;
  int recovery_tick = 0;
  int recovery_cycle = 0;
  lnh_lc_info_t offer_lc;
  bit offer_open = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tick) tick_count <= tick_count + 1;
    busy_hist[cycle] = busy;
    if (busy_hist.exists(cycle - 64)) busy_hist.delete(cycle - 64);
    if (gate && !gate_prev) begin
      gate_rise = cycle;
      gate_rise_ticks = tick_count + int'(tick);
    end
    if (!inflight && inflight_prev) inflight_fall = cycle;
    visited[link_state] = 1'b1;
    if (!rst_n) begin
      offer_open = 1'b0;
    end else begin
      if (pm_sent) begin
        if (on_wire.size() == 0) fail($sformatf("cycle %0d: wire model out of step", cycle));
        else begin
          left_at[on_wire[0].index] = tick_count + int'(tick);
          left_cycle[on_wire.pop_front().index] = cycle;
        end
      end
      if (lpm_entry) entry_seen++;
      if (lpm_reject) reject_seen++;
      if (recovery) begin
        recovery_seen++;
        recovery_tick = tick_count + int'(tick);
        recovery_cycle = cycle;
      end

      // an offer stays until it is taken, unless the link has left U0
      if (offer_open && link_state == LNH_LS_U0 && !link_reset) begin
        if (!pm_valid || pm_lc != offer_lc) fail($sformatf("cycle %0d: pm offer withdrawn or changed", cycle));
      end
      offer_open = pm_valid && !pm_ready;
      offer_lc = pm_lc;

      // like the framer, a command offered as the link leaves U0 is dropped, not taken
      if (pm_valid && pm_ready && link_state == LNH_LS_U0 && !link_reset) begin
        lnh_tb_take_t item;
        item.lc = pm_lc;
        item.cycle = cycle;
        item.ticks = tick_count + int'(tick);
        item.gate_age = cycle - gate_rise;
        item.gate_ticks = gate_rise_ticks;
        item.busy_at_decision = busy_hist.exists(gate_rise + SettleCycles) ?
            busy_hist[gate_rise+SettleCycles] : 1'b1;
        item.force_accept = cfg.force_accept;
        item.index = ++take_index;
        taken.push_back(item);
        on_wire.push_back('{lc: pm_lc, index: item.index,
                         leave: cycle + ($urandom_range(99) < 30 ? $urandom_range(10, 40) : $urandom_range(2, 5))});

        // the gate is set, and has been for the settle time, whenever LGO_Ux or LAU leaves
        if (pm_lc inside {LNH_LC_LGO_U1, LNH_LC_LGO_U2, LNH_LC_LGO_U3, LNH_LC_LAU}) begin
          if (!gate) fail($sformatf("cycle %0d: %03h taken with the gate clear", cycle, pm_lc));
          else if (cycle - gate_rise < int'(SettleCycles))
            fail($sformatf("cycle %0d: %03h only %0d cycles after the gate", cycle, pm_lc, cycle - gate_rise));
        end
        if (pm_lc == LNH_LC_LGO_U3) begin
          if (UPSTREAM) fail("LGO_U3 sent by the upstream port");
          if (inflight || cycle - inflight_fall < int'(QuietCycles))
            fail($sformatf("cycle %0d: LGO_U3 with a header in flight", cycle));
        end
      end

      // requests only from the states the specification allows
      unique case (req)
        LNH_REQ_U1, LNH_REQ_U3:
        if (link_prev != LNH_LS_U0) fail($sformatf("cycle %0d: request %s outside U0", cycle, req.name()));
        LNH_REQ_U2:
        if (!(link_prev inside {LNH_LS_U0, LNH_LS_U1}))
          fail($sformatf("cycle %0d: request U2 from %s", cycle, link_prev.name()));
        LNH_REQ_U0:
        if (link_prev inside {LNH_LS_U0, LNH_LS_DOWN, LNH_LS_POLLING})
          fail($sformatf("cycle %0d: request U0 in %s", cycle, link_prev.name()));
        LNH_REQ_NONE: ;
        default: fail($sformatf("cycle %0d: request %s", cycle, req.name()));
      endcase
    end
    if (trace && (link_state != link_prev || gate != gate_prev || req != req_prev || (pm_valid && pm_ready) ||
                  rx_lc_valid))
      $display("%0d: link %s req %s gate %0b take %03h rx %03h busy %0b", cycle, link_state.name(), req.name(),
               gate, (pm_valid && pm_ready) ? pm_lc : 11'h0, rx_lc_valid ? rx_lc : 11'h0, busy);
    gate_prev = gate;
    inflight_prev = inflight;
    link_prev = link_state;
    req_prev = req;
  end

  always @(negedge clk) pm_ready <= $urandom_range(99) < ready_percent;

  // functional coverage of the handshakes, followed from the commands at the ports. The timer is the one the
  // port runs in its role, PM_LC_TIMER as initiator and PM_ENTRY_TIMER as responder.
  localparam int OutcomeAccept = 0;
  localparam int OutcomeReject = 1;
  localparam int OutcomeTimer = 2;
  localparam int OutcomeCrossing = 3;

  covergroup lnh_lpm_tb_handshake_cg with function sample (bit upstream, bit hub_initiated, int target, int outcome);
    cp_side: coverpoint upstream {bins downstream = {0}; bins upstream = {1};}
    cp_initiator: coverpoint hub_initiated {bins partner = {0}; bins hub = {1};}
    cp_target: coverpoint target {bins u1 = {1}; bins u2 = {2}; bins u3 = {3};}
    cp_outcome: coverpoint outcome {
      bins accept = {OutcomeAccept};
      bins reject = {OutcomeReject};
      bins timer = {OutcomeTimer};
      bins crossing = {OutcomeCrossing};
    }
    x_handshake: cross cp_side, cp_initiator, cp_target, cp_outcome;
  endgroup

  lnh_lpm_tb_handshake_cg handshake_cg = new();
  int hub_target = 0;
  int partner_target = 0;
  bit partner_accepted = 1'b0;

  function automatic int lgo_target(input lnh_lc_info_t lc);
    case (lc)
      LNH_LC_LGO_U1: return 1;
      LNH_LC_LGO_U2: return 2;
      LNH_LC_LGO_U3: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic void handshake(input bit hub_initiated, input int target, input int outcome);
    if (trace) $display("%0d: handshake %0d %0d %0d", cycle, hub_initiated, target, outcome);
    handshake_cg.sample(UPSTREAM, hub_initiated, target, outcome);
  endfunction

  // the ltssm model may leave U0 on the recovery request in the same time step
  always @(posedge clk) begin
    if (rst_n && recovery && hub_target != 0) begin
      handshake(1'b1, hub_target, OutcomeTimer);
      hub_target = 0;
    end
    if (!rst_n || link_reset || link_state != LNH_LS_U0) begin
      hub_target = 0;
      partner_target = 0;
      partner_accepted = 1'b0;
    end else begin
      if (pm_valid && pm_ready) begin
        if (lgo_target(pm_lc) != 0) begin
          if (partner_target != 0) begin
            handshake(1'b1, lgo_target(pm_lc), OutcomeCrossing);
            handshake(1'b0, partner_target, OutcomeCrossing);
          end
          hub_target = lgo_target(pm_lc);
        end else if (pm_lc == LNH_LC_LAU && partner_target != 0) begin
          partner_accepted = 1'b1;
        end else if (pm_lc == LNH_LC_LXU && partner_target != 0) begin
          handshake(1'b0, partner_target, OutcomeReject);
          partner_target = 0;
        end
      end
      if (rx_lc_valid) begin
        if (lgo_target(rx_lc) != 0) begin
          if (hub_target != 0) begin
            handshake(1'b1, hub_target, OutcomeCrossing);
            handshake(1'b0, lgo_target(rx_lc), OutcomeCrossing);
          end
          partner_target = lgo_target(rx_lc);
          partner_accepted = 1'b0;
        end else if (rx_lc == LNH_LC_LAU && hub_target != 0) begin
          handshake(1'b1, hub_target, OutcomeAccept);
          hub_target = 0;
        end else if (rx_lc == LNH_LC_LXU && hub_target != 0) begin
          handshake(1'b1, hub_target, OutcomeReject);
          hub_target = 0;
        end else if (rx_lc == LNH_LC_LPMA && partner_accepted) begin
          handshake(1'b0, partner_target, OutcomeAccept);
          partner_target = 0;
          partner_accepted = 1'b0;
        end
      end
      if (partner_accepted && int'(req) == partner_target) begin
        handshake(1'b0, partner_target, OutcomeTimer);
        partner_target = 0;
        partner_accepted = 1'b0;
      end
    end
  end

  // like the framer, commands not yet on the wire are dropped when the link leaves U0
  always @(negedge clk) begin
    pm_sent <= 1'b0;
    if (link_state != LNH_LS_U0 || link_reset) begin
      on_wire.delete();
    end else if (on_wire.size() != 0 && on_wire[0].leave <= cycle) begin
      pm_sent <= 1'b1;
      pm_sent_lc <= on_wire[0].lc;
    end
  end

  // timer lengths of the mode the link entered U0 in
  function automatic int pm_lc_us();
    return x2 ? PmLcX2Us : PmLcUs;
  endfunction

  function automatic int pm_entry_us();
    return x2 ? PmEntryX2Us : PmEntryUs;
  endfunction

  // a timer of length us, started when its command left, acts within the window of the specification
  function automatic void check_window(input string what, input int length_us, input int start, input int stop);
    int lowest;
    int highest;
    lowest = length_us * TickCycles + 1;
    highest = (length_us + 1) * TickCycles + 4;
    if (stop - start < lowest || stop - start > highest)
      fail($sformatf("%s: expiry %0d cycles after the command left, expected %0d to %0d", what, stop - start,
                     lowest, highest));
  endfunction

  // the tick count at which a taken command left
  task automatic left_ticks(input lnh_tb_take_t item, output int ticks, input string what);
    int waited = 0;
    while (!left_at.exists(item.index) && waited < 80) begin
      step();
      waited++;
    end
    if (!left_at.exists(item.index)) begin
      fail($sformatf("%s: %03h never left", what, item.lc));
      ticks = tick_count;
    end else begin
      ticks = left_at[item.index];
    end
  endtask

  // ltssm model: follows the requests, and goes through Recovery for a wake or a recovery

  bit ltssm_auto = 1'b1;
  int ltssm_wait = 0;
  int recovery_left = 0;

  always @(negedge clk) begin
    if (rst_n && ltssm_auto) begin
      if (recovery_left > 0) begin
        recovery_left <= recovery_left - 1;
        if (recovery_left == 1) link_state <= LNH_LS_U0;
      end else if (recovery) begin
        link_state <= LNH_LS_RECOVERY;
        recovery_left <= 6;
      end else if (link_state == LNH_LS_U0 && req inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3}) begin
        if (ltssm_wait == 2) begin
          ltssm_wait <= 0;
          link_state <= (req == LNH_REQ_U1) ? LNH_LS_U1 : (req == LNH_REQ_U2) ? LNH_LS_U2 : LNH_LS_U3;
        end else begin
          ltssm_wait <= ltssm_wait + 1;
        end
      end else if (link_state inside {LNH_LS_U1, LNH_LS_U2, LNH_LS_U3} && req == LNH_REQ_U0) begin
        link_state <= LNH_LS_RECOVERY;
        recovery_left <= 6;
      end else if (link_state == LNH_LS_U1 && req == LNH_REQ_U2) begin
        link_state <= LNH_LS_U2;
      end
    end
  end

  // stimulus tasks

  int exp_entry = 0;
  int exp_reject = 0;
  int exp_recovery = 0;

  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_lc(input lnh_lc_info_t lc);
    @(negedge clk);
    rx_lc = lc;
    rx_lc_valid = 1'b1;
    @(negedge clk);
    rx_lc_valid = 1'b0;
  endtask

  // waits for the next command taken by the framer and checks it
  task automatic expect_take(input lnh_lc_info_t lc, input int limit, output lnh_tb_take_t item,
                             input string what);
    int waited = 0;
    while (taken.size() == 0 && waited < limit) begin
      step();
      waited++;
    end
    if (taken.size() == 0) begin
      fail($sformatf("%s: nothing sent in %0d cycles, expected %03h", what, limit, lc));
      item = '{lc: '0, cycle: cycle, ticks: tick_count, gate_age: 0, gate_ticks: 0, busy_at_decision: 0,
                force_accept: 0, index: 0};
    end else begin
      item = taken.pop_front();
      if (item.lc != lc) fail($sformatf("%s: sent %03h, expected %03h", what, item.lc, lc));
    end
  endtask

  task automatic expect_silence(input int cycles, input string what);
    int start;
    start = taken.size();
    step(cycles);
    if (taken.size() != start) fail($sformatf("%s: unexpected command %03h", what, taken[start].lc));
  endtask

  // a state counts once the link has been in it since the last clear_visits, however briefly
  task automatic clear_visits();
    visited.delete();
  endtask

  task automatic wait_state(input lnh_link_state_e state, input int limit, input string what);
    int waited = 0;
    while (!visited.exists(state) && waited < limit) begin
      step();
      waited++;
    end
    if (!visited.exists(state))
      fail($sformatf("%s: link in %s, expected %s", what, link_state.name(), state.name()));
  endtask

  task automatic wait_req(input lnh_link_req_e value, input int limit, input string what);
    int waited = 0;
    while (req != value && waited < limit) begin
      step();
      waited++;
    end
    if (req != value) fail($sformatf("%s: request %s, expected %s", what, req.name(), value.name()));
  endtask

  task automatic pulse_cfg(input bit u3, input bit resume);
    @(negedge clk);
    cfg.u3_req = u3;
    cfg.resume_req = resume;
    @(negedge clk);
    cfg.u3_req = 1'b0;
    cfg.resume_req = 1'b0;
  endtask

  // a link in U1, U2 or U3 is brought back by traffic or RESUME
  task automatic wake_to_u0(input string what);
    int waited = 0;
    if (link_state == LNH_LS_U3) begin
      pulse_cfg(1'b0, 1'b1);
      wait_req(LNH_REQ_U0, 20, what);
    end else if (link_state inside {LNH_LS_U1, LNH_LS_U2}) begin
      busy = 1'b1;
      wait_req(LNH_REQ_U0, 20, what);
    end
    while (link_state != LNH_LS_U0 && waited < 40) begin
      step();
      waited++;
    end
    if (link_state != LNH_LS_U0) fail($sformatf("%s: not back in U0", what));
    busy = 1'b0;
    step(3);
    if (req != LNH_REQ_NONE) fail($sformatf("%s: request %s after the wake", what, req.name()));
    if (gate) fail($sformatf("%s: gate set back in U0", what));
  endtask

  task automatic check_counts(input string what);
    step(3);
    if (entry_seen != exp_entry) fail($sformatf("%s: LPM_ENTRY events %0d, expected %0d", what, entry_seen, exp_entry));
    if (reject_seen != exp_reject)
      fail($sformatf("%s: LPM_REJECT events %0d, expected %0d", what, reject_seen, exp_reject));
    if (recovery_seen != exp_recovery)
      fail($sformatf("%s: recoveries %0d, expected %0d", what, recovery_seen, exp_recovery));
    if (taken.size() != 0) fail($sformatf("%s: %0d commands left unchecked", what, taken.size()));
  endtask

  task automatic set_cfg(input logic [7:0] u1, input logic [7:0] u2, input bit force_accept);
    @(negedge clk);
    cfg.u1_timeout = u1;
    cfg.u2_timeout = u2;
    cfg.force_accept = force_accept;
  endtask

  // a responder answers LAU when the state is enabled and the port is idle at the decision, or forced
  function automatic bit lau_expected(input lnh_lc_info_t lgo, input lnh_tb_take_t item);
    if (lgo == LNH_LC_LGO_U3) return UPSTREAM;
    if (item.force_accept) return 1'b1;
    if (item.busy_at_decision) return 1'b0;
    return (lgo == LNH_LC_LGO_U1) ? cfg.u1_timeout != 0 : cfg.u2_timeout != 0;
  endfunction

  task automatic answer_check(input lnh_lc_info_t lgo, input string what, output bit lau,
                              output lnh_tb_take_t item);
    int waited = 0;
    while (taken.size() == 0 && waited < 60) begin
      step();
      waited++;
    end
    if (taken.size() == 0) begin
      fail($sformatf("%s: no answer to %03h", what, lgo));
      lau = 1'b0;
      item.ticks = tick_count;
      return;
    end
    item = taken.pop_front();
    lau = lau_expected(lgo, item);
    if (item.lc != (lau ? LNH_LC_LAU : LNH_LC_LXU))
      fail($sformatf("%s: answered %03h to %03h, expected %s", what, item.lc, lgo, lau ? "LAU" : "LXU"));
    if (lau) exp_entry++;
    else exp_reject++;
  endtask

  // responder: LGO_Ux, the answer, then LPMA or PM_ENTRY_TIMER and the request
  task automatic respond_case(input lnh_lc_info_t lgo, input bit send_lpma, input string what);
    bit lau;
    int lau_ticks;
    lnh_tb_take_t item;
    lnh_link_req_e want;
    lnh_link_state_e reached;
    send_lc(lgo);
    answer_check(lgo, what, lau, item);
    if (!lau) begin
      step(4);
      if (gate) fail($sformatf("%s: gate still set after LXU", what));
      return;
    end
    clear_visits();
    want = (lgo == LNH_LC_LGO_U1) ? LNH_REQ_U1 : (lgo == LNH_LC_LGO_U2) ? LNH_REQ_U2 : LNH_REQ_U3;
    reached = (lgo == LNH_LC_LGO_U1) ? LNH_LS_U1 : (lgo == LNH_LC_LGO_U2) ? LNH_LS_U2 : LNH_LS_U3;
    if (send_lpma) begin
      step(30);
      if (req != LNH_REQ_NONE) fail($sformatf("%s: request %s before LPMA", what, req.name()));
      if (!gate) fail($sformatf("%s: gate clear while waiting for LPMA", what));
      send_lc(LNH_LC_LPMA);
      wait_req(want, 6, what);
    end else begin
      // PM_ENTRY_TIMER of T us expires on the T+1-th tick after LAU has left
      left_ticks(item, lau_ticks, what);
      while (req != want && tick_count - lau_ticks <= pm_entry_us() + 2) step();
      if (req != want) begin
        fail($sformatf("%s: no request after PM_ENTRY_TIMER", what));
      end else begin
        if (tick_count - lau_ticks != pm_entry_us() + 1)
          fail($sformatf("%s: PM_ENTRY_TIMER expired after %0d ticks", what, tick_count - lau_ticks));
        check_window(what, pm_entry_us(), left_cycle[item.index], cycle);
      end
    end
    wait_state(reached, 10, what);
    step(5);
    wake_to_u0(what);
  endtask

  // initiator: waits for LGO_Ux after the timeout and answers it
  task automatic initiate_case(input lnh_lc_info_t lgo, input int timeout_us, input lnh_lc_info_t answer,
                               input int idle_start, input string what);
    lnh_tb_take_t item;
    lnh_link_state_e reached;
    expect_take(lgo, (timeout_us + 3) * TickCycles + 40, item, what);
    if (item.gate_ticks - idle_start != timeout_us + 1)
      fail($sformatf("%s: gate set after %0d ticks of inactivity, expected %0d", what,
                     item.gate_ticks - idle_start, timeout_us + 1));
    step($urandom_range(20));
    if (answer == '0) return;
    send_lc(answer);
    if (answer == LNH_LC_LXU) begin
      exp_reject++;
      step(3);
      if (gate) fail($sformatf("%s: gate still set after LXU", what));
      return;
    end
    exp_entry++;
    clear_visits();
    expect_take(LNH_LC_LPMA, 60, item, what);
    reached = (lgo == LNH_LC_LGO_U1) ? LNH_LS_U1 : (lgo == LNH_LC_LGO_U2) ? LNH_LS_U2 : LNH_LS_U3;
    wait_state(reached, 10, what);
  endtask

  // the settings change while the port is busy, so the inactivity count starts afresh; returns the ticks
  // counted before the first idle cycle. The upstream port gets the U1 enable unless told otherwise.
  task automatic idle_restart(input logic [7:0] u1, input logic [7:0] u2, output int idle_start,
                              input bit u1_enable = UPSTREAM, input bit u2_enable = 1'b0);
    @(negedge clk);
    busy = 1'b1;
    cfg.u1_timeout = u1;
    cfg.u2_timeout = u2;
    cfg.force_accept = 1'b0;
    cfg.u1_enable = u1_enable;
    cfg.u2_enable = u2_enable;
    step(2);
    busy = 1'b0;
    idle_start = tick_count;
    @(posedge clk);
    @(negedge clk);
  endtask

  // tests

  task automatic test_reset_values();
    bit lau;
    set_cfg(8'h00, 8'h00, 1'b0);
    expect_silence(60 * TickCycles, "reset values, idle");
    respond_case(LNH_LC_LGO_U1, 1'b1, "reset values, LGO_U1");
    respond_case(LNH_LC_LGO_U2, 1'b1, "reset values, LGO_U2");
    respond_case(LNH_LC_LGO_U3, 1'b1, "reset values, LGO_U3");
    check_counts("reset values");
  endtask

  task automatic test_responder();
    set_cfg(8'hff, 8'hff, 1'b0);
    respond_case(LNH_LC_LGO_U1, 1'b1, "responder, LGO_U1 with LPMA");
    respond_case(LNH_LC_LGO_U2, 1'b0, "responder, LGO_U2 without LPMA");
    expect_silence(40 * TickCycles, "responder, FFh never initiates");

    // busy before the LGO, inside the settle window, and only before the gate
    busy = 1'b1;
    respond_case(LNH_LC_LGO_U1, 1'b1, "responder, busy");
    busy = 1'b0;
    step(5);
    fork
      send_lc(LNH_LC_LGO_U2);
      begin
        step(3);
        busy = 1'b1;
        step(6);
        busy = 1'b0;
      end
    join
    begin
      bit lau;
      lnh_tb_take_t item;
      answer_check(LNH_LC_LGO_U2, "responder, busy inside the settle window", lau, item);
      if (item.lc != LNH_LC_LXU) fail("responder, busy inside the settle window: no LXU");
    end
    step(20);

    set_cfg(8'hff, 8'h00, 1'b0);
    respond_case(LNH_LC_LGO_U2, 1'b1, "responder, U2 disabled");
    set_cfg(8'h00, 8'h05, 1'b0);
    respond_case(LNH_LC_LGO_U1, 1'b1, "responder, U1 disabled");
    set_cfg(8'h00, 8'h00, 1'b1);
    busy = 1'b1;
    step(2);
    respond_case(LNH_LC_LGO_U1, 1'b1, "responder, forced with traffic");
    busy = 1'b1;
    step(2);
    respond_case(LNH_LC_LGO_U2, 1'b0, "responder, forced U2");
    busy = 1'b0;
    respond_case(LNH_LC_LGO_U3, 1'b1, "responder, forced LGO_U3");
    set_cfg(8'h00, 8'h00, 1'b0);

    // commands with nothing outstanding are ignored
    send_lc(LNH_LC_LAU);
    send_lc(LNH_LC_LXU);
    send_lc(LNH_LC_LPMA);
    expect_silence(30, "stray LAU, LXU, LPMA");
    if (req != LNH_REQ_NONE || gate) fail("stray LAU, LXU, LPMA: request or gate");
    check_counts("responder");
  endtask

  // PM_LC_TIMER expiry requests Recovery and nothing more is sent in U0
  task automatic lc_expiry_case(input string what);
    lnh_tb_take_t item;
    int idle_start;
    int lgo_ticks;
    ltssm_auto = 1'b0;
    ds_u1 = 1'b1;
    idle_restart(8'd1, 8'h00, idle_start);
    expect_take(LNH_LC_LGO_U1, 6 * TickCycles + 40, item, what);
    left_ticks(item, lgo_ticks, what);
    while (recovery_seen == exp_recovery && tick_count - lgo_ticks <= pm_lc_us() + 2) step();
    exp_recovery++;
    if (recovery_seen != exp_recovery) begin
      fail($sformatf("%s: no recovery", what));
    end else begin
      if (recovery_tick - lgo_ticks != pm_lc_us() + 1)
        fail($sformatf("%s: expired after %0d ticks", what, recovery_tick - lgo_ticks));
      check_window(what, pm_lc_us(), left_cycle[item.index], recovery_cycle);
    end
    step(3);
    if (!gate) fail($sformatf("%s: gate clear before the link left U0", what));
    expect_silence(8 * TickCycles, $sformatf("%s, still in U0", what));
    if (!gate) fail($sformatf("%s: gate clear before the link left U0", what));
    link_state = LNH_LS_RECOVERY;
    step(10);
    if (gate) fail($sformatf("%s: gate set in Recovery", what));
    set_cfg(8'h00, 8'h00, 1'b0);
    link_state = LNH_LS_U0;
    ltssm_auto = 1'b1;
    step(10);
  endtask

  task automatic test_initiator();
    lnh_tb_take_t item;
    int idle_start;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    idle_restart(8'd3, 8'h00, idle_start);
    initiate_case(LNH_LC_LGO_U1, 3, LNH_LC_LAU, idle_start, "initiator, U1 timeout");
    step(20);
    wake_to_u0("initiator, U1 timeout");

    // LXU: no second LGO_U1, and on a downstream port LGO_U2 follows on the U2 timeout that kept counting.
    // The upstream port without its U2 enable sends no LGO_U2 for U2_TIMEOUT.
    idle_restart(8'd2, 8'd1, idle_start);
    initiate_case(LNH_LC_LGO_U1, 2, LNH_LC_LXU, idle_start, "initiator, refused U1");
    if (UPSTREAM) begin
      expect_silence(300 * TickCycles, "initiator, U2_TIMEOUT without the U2 enable");
    end else begin
      expect_take(LNH_LC_LGO_U2, 300 * TickCycles, item, "initiator, U2 after a refused U1");
      if (item.gate_ticks - idle_start != 257)
        fail($sformatf("initiator, U2 after a refused U1: gate after %0d ticks, expected 257",
                       item.gate_ticks - idle_start));
      clear_visits();
      send_lc(LNH_LC_LAU);
      exp_entry++;
      expect_take(LNH_LC_LPMA, 60, item, "initiator, U2 after a refused U1");
      wait_state(LNH_LS_U2, 10, "initiator, U2 after a refused U1");
      wake_to_u0("initiator, U2 after a refused U1");
    end

    // busy at the decision: the gate drops and nothing is sent
    idle_restart(8'd1, 8'h00, idle_start);
    while (!gate) step();
    step(1);
    busy = 1'b1;
    step(8);
    if (gate) fail("initiator, busy in the settle window: gate still set");
    busy = 1'b0;
    if (taken.size() != 0) fail("initiator, busy in the settle window: command sent");
    set_cfg(8'h00, 8'h00, 1'b0);
    step(40);
    taken.delete();

    lc_expiry_case("initiator, PM_LC_TIMER");

    // U2 inactivity in U1 moves a downstream link to U2
    idle_restart(8'd1, 8'd1, idle_start);
    begin
      int idle_ticks;
      idle_ticks = idle_start;
      initiate_case(LNH_LC_LGO_U1, 1, LNH_LC_LAU, idle_start, "initiator, U1 then U2");
      clear_visits();
      while (req != LNH_REQ_U2 && tick_count - idle_ticks < 300) step();
      if (req != LNH_REQ_U2) fail("initiator, U1 then U2: no U2 request");
      else if (tick_count - idle_ticks != 257)
        fail($sformatf("initiator, U1 then U2: U2 after %0d ticks, expected 257", tick_count - idle_ticks));
      wait_state(LNH_LS_U2, 10, "initiator, U1 then U2");
    end
    set_cfg(8'h00, 8'h00, 1'b0);
    wake_to_u0("initiator, U1 then U2");
    check_counts("initiator");
  endtask

  task automatic test_upstream_condition();
    lnh_tb_take_t item;
    int idle_start;
    ds_u1 = 1'b0;
    ds_u2 = 1'b0;
    idle_restart(8'd1, 8'd1, idle_start, 1'b1, 1'b1);
    expect_silence(20 * TickCycles, "upstream, downstream ports in U0");
    ds_u1 = 1'b1;
    expect_take(LNH_LC_LGO_U1, 60, item, "upstream, downstream ports in U1");
    send_lc(LNH_LC_LXU);
    exp_reject++;
    expect_silence(260 * TickCycles, "upstream, U2 with downstream ports in U1");
    ds_u2 = 1'b1;
    expect_take(LNH_LC_LGO_U2, 60, item, "upstream, downstream ports in U2");
    send_lc(LNH_LC_LXU);
    exp_reject++;

    // neither enable: the timeouts alone start nothing
    idle_restart(8'd1, 8'd1, idle_start, 1'b0, 1'b0);
    expect_silence(300 * TickCycles, "upstream, timeouts without the enables");

    // the U2 enable alone, with the host's U2 timeout of 00h written as FFh, after U1_TIMEOUT
    idle_restart(8'd2, 8'hff, idle_start, 1'b0, 1'b1);
    initiate_case(LNH_LC_LGO_U2, 2, LNH_LC_LXU, idle_start, "upstream, U2 enable alone");
    expect_silence(40 * TickCycles, "upstream, U2 enable alone after LXU");

    // the U1 enable alone: LGO_U1 and never LGO_U2, even with U2_TIMEOUT set
    idle_restart(8'd2, 8'd1, idle_start, 1'b1, 1'b0);
    initiate_case(LNH_LC_LGO_U1, 2, LNH_LC_LXU, idle_start, "upstream, U1 enable alone");
    expect_silence(300 * TickCycles, "upstream, U1 enable alone after LXU");

    // the U2 enable with U2 refused
    idle_restart(8'd2, 8'h00, idle_start, 1'b0, 1'b1);
    expect_silence(40 * TickCycles, "upstream, U2 enable with U2_TIMEOUT 00h");

    // an enable with U1_TIMEOUT FFh
    idle_restart(8'hff, 8'hff, idle_start, 1'b1, 1'b1);
    expect_silence(300 * TickCycles, "upstream, enables with U1_TIMEOUT FFh");
    cfg.u1_enable = 1'b0;
    cfg.u2_enable = 1'b0;
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("upstream condition");
  endtask

  // both timeouts due at once: LGO_U2 goes first, and LGO_U1 follows its refusal
  task automatic test_priority();
    lnh_tb_take_t item;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    set_cfg(8'h00, 8'h00, 1'b0);
    step(300 * TickCycles);
    @(negedge clk);
    cfg.u1_enable = UPSTREAM;
    cfg.u2_enable = UPSTREAM;
    set_cfg(8'h01, 8'h01, 1'b0);
    expect_take(LNH_LC_LGO_U2, 20 * TickCycles, item, "both timeouts due");
    send_lc(LNH_LC_LXU);
    exp_reject++;
    expect_take(LNH_LC_LGO_U1, 20 * TickCycles, item, "both timeouts due, after LXU to LGO_U2");
    send_lc(LNH_LC_LXU);
    exp_reject++;
    cfg.u1_enable = 1'b0;
    cfg.u2_enable = 1'b0;
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("both timeouts due");
  endtask

  // the enables mean nothing on a downstream port
  task automatic test_downstream_enables();
    int idle_start;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    idle_restart(8'hff, 8'hff, idle_start, 1'b1, 1'b1);
    expect_silence(300 * TickCycles, "downstream, enables with timeouts FFh");
    cfg.u1_enable = 1'b0;
    cfg.u2_enable = 1'b0;
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("downstream enables");
  endtask

  // headers stay queued for the whole U3 request
  task automatic test_u3();
    lnh_tb_take_t item;
    inflight = 1'b1;
    busy = 1'b1;
    pulse_cfg(1'b1, 1'b0);
    if (UPSTREAM) begin
      expect_silence(100, "U3_REQ on the upstream port");
      inflight = 1'b0;
      expect_silence(100, "U3_REQ on the upstream port");
      if (gate) fail("U3_REQ on the upstream port: gate set");
      busy = 1'b0;
      return;
    end
    step(6);
    if (!gate) fail("U3_REQ: gate clear while waiting");
    expect_silence(50, "U3_REQ with a header in flight");
    inflight = 1'b0;
    step(3);
    inflight = 1'b1;
    expect_silence(20, "U3_REQ with a header in flight again");
    inflight = 1'b0;
    expect_take(LNH_LC_LGO_U3, 40, item, "U3_REQ, queued headers allowed");
    clear_visits();
    send_lc(LNH_LC_LAU);
    exp_entry++;
    expect_take(LNH_LC_LPMA, 60, item, "U3_REQ");
    wait_state(LNH_LS_U3, 10, "U3_REQ");
    step(100);
    if (link_state != LNH_LS_U3) fail("U3: woken by queued headers");
    busy = 1'b0;
    wake_to_u0("RESUME");

    // U3_REQ in U1 wakes the link first
    set_cfg(8'hff, 8'h00, 1'b0);
    send_lc(LNH_LC_LGO_U1);
    expect_take(LNH_LC_LAU, 60, item, "U3_REQ in U1");
    exp_entry++;
    clear_visits();
    send_lc(LNH_LC_LPMA);
    wait_state(LNH_LS_U1, 20, "U3_REQ in U1");
    pulse_cfg(1'b1, 1'b0);
    wait_req(LNH_REQ_U0, 10, "U3_REQ in U1");
    wait_state(LNH_LS_U0, 20, "U3_REQ in U1");
    expect_take(LNH_LC_LGO_U3, 60, item, "U3_REQ in U1");
    send_lc(LNH_LC_LXU);
    exp_reject++;
    step(5);
    if (gate) fail("U3_REQ refused: gate still set");
    expect_silence(100, "U3_REQ refused");

    // RESUME outside U3 is ignored
    pulse_cfg(1'b0, 1'b1);
    step(5);
    if (req != LNH_REQ_NONE) fail("RESUME in U0: request");
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("U3");
  endtask

  task automatic test_crossing();
    lnh_tb_take_t item;
    int idle_start;
    bit lau;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    idle_restart(8'd2, 8'hff, idle_start);
    expect_take(LNH_LC_LGO_U1, 8 * TickCycles, item, "crossing");
    send_lc(LNH_LC_LGO_U2);
    if (!UPSTREAM) begin
      expect_take(LNH_LC_LXU, 40, item, "crossing, downstream refuses");
      exp_reject++;
      send_lc(LNH_LC_LAU);
      exp_entry++;
      clear_visits();
      expect_take(LNH_LC_LPMA, 40, item, "crossing, own request accepted");
      wait_state(LNH_LS_U1, 10, "crossing, own request accepted");
    end else begin
      expect_silence(20, "crossing, upstream holds the request");
      send_lc(LNH_LC_LXU);
      exp_reject++;
      clear_visits();
      answer_check(LNH_LC_LGO_U2, "crossing, upstream answers after LXU", lau, item);
      if (!lau) fail("crossing, upstream answers after LXU: LXU");
      send_lc(LNH_LC_LPMA);
      wait_state(LNH_LS_U2, 10, "crossing, partner request accepted");
    end
    step(10);
    wake_to_u0("crossing");

    // a crossing request dropped when the own request is accepted (upstream) or refused (downstream)
    idle_restart(8'd2, 8'hff, idle_start);
    expect_take(LNH_LC_LGO_U1, 8 * TickCycles, item, "crossing, second");
    send_lc(LNH_LC_LGO_U1);
    if (!UPSTREAM) begin
      expect_take(LNH_LC_LXU, 40, item, "crossing, second");
      exp_reject++;
      send_lc(LNH_LC_LXU);
      exp_reject++;
      expect_silence(60, "crossing, both refused");
      if (gate) fail("crossing, both refused: gate set");
    end else begin
      step(10);
      send_lc(LNH_LC_LAU);
      exp_entry++;
      clear_visits();
      expect_take(LNH_LC_LPMA, 40, item, "crossing, own request accepted");
      wait_state(LNH_LS_U1, 10, "crossing, own request accepted");
      expect_silence(30, "crossing, held request dropped");
      wake_to_u0("crossing, held request dropped");
    end
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("crossing");
  endtask

  // outcomes left by the other tests: LGO_U2 from the port refused, crossed and unanswered, and the partner's
  // requests ended by PM_ENTRY_TIMER or by LPMA
  // LGO_U2 from the port: a downstream port after U2_TIMEOUT, the upstream port on U2_ENABLE after U1_TIMEOUT
  task automatic u2_restart(output int idle_start, output int timeout_us);
    if (UPSTREAM) begin
      idle_restart(8'd1, 8'd1, idle_start, 1'b0, 1'b1);
      timeout_us = 1;
    end else begin
      idle_restart(8'h00, 8'd1, idle_start);
      timeout_us = 256;
    end
  endtask

  task automatic test_outcomes();
    lnh_tb_take_t item;
    int idle_start;
    int u2_us;
    int lgo_ticks;
    bit lau;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;

    // refused
    u2_restart(idle_start, u2_us);
    initiate_case(LNH_LC_LGO_U2, u2_us, LNH_LC_LXU, idle_start, "outcomes, refused U2");
    set_cfg(8'h00, 8'h00, 1'b0);
    expect_silence(40, "outcomes, refused U2");

    // accepted, with LPMA
    u2_restart(idle_start, u2_us);
    initiate_case(LNH_LC_LGO_U2, u2_us, LNH_LC_LAU, idle_start, "outcomes, accepted U2");
    set_cfg(8'h00, 8'h00, 1'b0);
    step(10);
    wake_to_u0("outcomes, accepted U2");

    // crossed by LGO_U1 from the partner
    u2_restart(idle_start, u2_us);
    expect_take(LNH_LC_LGO_U2, 300 * TickCycles, item, "outcomes, crossed U2");
    send_lc(LNH_LC_LGO_U1);
    if (!UPSTREAM) begin
      expect_take(LNH_LC_LXU, 40, item, "outcomes, crossed U2, downstream refuses");
      exp_reject++;
      send_lc(LNH_LC_LAU);
      exp_entry++;
      clear_visits();
      expect_take(LNH_LC_LPMA, 40, item, "outcomes, crossed U2, own request accepted");
      wait_state(LNH_LS_U2, 10, "outcomes, crossed U2, own request accepted");
      set_cfg(8'h00, 8'h00, 1'b0);
      step(10);
      wake_to_u0("outcomes, crossed U2");
    end else begin
      expect_silence(20, "outcomes, crossed U2, upstream holds the request");
      send_lc(LNH_LC_LXU);
      exp_reject++;
      set_cfg(8'h00, 8'h00, 1'b0);
      answer_check(LNH_LC_LGO_U1, "outcomes, crossed U2, upstream answers after LXU", lau, item);
      if (lau) fail("outcomes, crossed U2: LAU with U1 disabled");
      step(4);
    end
    expect_silence(40, "outcomes, crossed U2");

    // unanswered, PM_LC_TIMER requests Recovery
    ltssm_auto = 1'b0;
    u2_restart(idle_start, u2_us);
    expect_take(LNH_LC_LGO_U2, 300 * TickCycles, item, "outcomes, unanswered U2");
    left_ticks(item, lgo_ticks, "outcomes, unanswered U2");
    while (recovery_seen == exp_recovery && tick_count - lgo_ticks <= pm_lc_us() + 2) step();
    exp_recovery++;
    if (recovery_seen != exp_recovery) fail("outcomes, unanswered U2: no recovery");
    else if (recovery_tick - lgo_ticks != pm_lc_us() + 1)
      fail($sformatf("outcomes, unanswered U2: PM_LC_TIMER expired after %0d ticks", recovery_tick - lgo_ticks));
    link_state = LNH_LS_RECOVERY;
    step(10);
    set_cfg(8'h00, 8'h00, 1'b0);
    link_state = LNH_LS_U0;
    ltssm_auto = 1'b1;
    step(10);

    // the partner's requests
    set_cfg(8'hff, 8'hff, 1'b0);
    respond_case(LNH_LC_LGO_U1, 1'b0, "outcomes, LGO_U1 without LPMA");
    respond_case(LNH_LC_LGO_U2, 1'b1, "outcomes, LGO_U2 with LPMA");
    if (UPSTREAM) respond_case(LNH_LC_LGO_U3, 1'b0, "outcomes, LGO_U3 without LPMA");
    set_cfg(8'h00, 8'h00, 1'b0);

    // U3 crossed by LGO_U1 from the device, and LGO_U3 from the host crossing LGO_U1 of the upstream port
    if (!UPSTREAM) begin
      pulse_cfg(1'b1, 1'b0);
      expect_take(LNH_LC_LGO_U3, 60 + int'(QuietCycles), item, "outcomes, crossed U3");
      send_lc(LNH_LC_LGO_U1);
      expect_take(LNH_LC_LXU, 40, item, "outcomes, crossed U3, downstream refuses");
      exp_reject++;
      clear_visits();
      send_lc(LNH_LC_LAU);
      exp_entry++;
      expect_take(LNH_LC_LPMA, 60, item, "outcomes, crossed U3, own request accepted");
      wait_state(LNH_LS_U3, 10, "outcomes, crossed U3, own request accepted");
      step(20);
      wake_to_u0("outcomes, crossed U3");
    end else begin
      idle_restart(8'd2, 8'hff, idle_start);
      expect_take(LNH_LC_LGO_U1, 8 * TickCycles, item, "outcomes, LGO_U3 crossing");
      send_lc(LNH_LC_LGO_U3);
      expect_silence(20, "outcomes, LGO_U3 crossing, upstream holds the request");
      send_lc(LNH_LC_LXU);
      exp_reject++;
      set_cfg(8'h00, 8'h00, 1'b0);
      clear_visits();
      answer_check(LNH_LC_LGO_U3, "outcomes, LGO_U3 crossing, answered after LXU", lau, item);
      if (!lau) fail("outcomes, LGO_U3 crossing: LXU");
      send_lc(LNH_LC_LPMA);
      wait_state(LNH_LS_U3, 10, "outcomes, LGO_U3 crossing, accepted");
      step(20);
      wake_to_u0("outcomes, LGO_U3 crossing");
    end
    check_counts("outcomes");
  endtask

  // an LGO_Ux that arrives before the own one is sent ends the initiation and is answered
  task automatic test_settle_request();
    lnh_tb_take_t item;
    int idle_start;
    bit lau;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    idle_restart(8'd1, 8'h00, idle_start);
    while (!gate) step();
    clear_visits();
    send_lc(LNH_LC_LGO_U1);
    answer_check(LNH_LC_LGO_U1, "LGO_U1 in the settle time", lau, item);
    if (!lau) fail("LGO_U1 in the settle time: refused");
    send_lc(LNH_LC_LPMA);
    wait_state(LNH_LS_U1, 20, "LGO_U1 in the settle time");
    set_cfg(8'h00, 8'h00, 1'b0);
    wake_to_u0("LGO_U1 in the settle time");

    if (!UPSTREAM) begin
      set_cfg(8'hff, 8'h00, 1'b0);
      inflight = 1'b1;
      pulse_cfg(1'b1, 1'b0);
      step(10);
      clear_visits();
      send_lc(LNH_LC_LGO_U1);
      answer_check(LNH_LC_LGO_U1, "LGO_U1 in the quiet wait", lau, item);
      if (!lau) fail("LGO_U1 in the quiet wait: refused");
      send_lc(LNH_LC_LPMA);
      wait_state(LNH_LS_U1, 20, "LGO_U1 in the quiet wait");
      inflight = 1'b0;
      wait_req(LNH_REQ_U0, 20, "held U3_REQ in U1");
      wait_state(LNH_LS_U0, 40, "held U3_REQ in U1");
      expect_take(LNH_LC_LGO_U3, 60, item, "held U3_REQ after the wake");
      send_lc(LNH_LC_LXU);
      exp_reject++;
      step(5);
      set_cfg(8'h00, 8'h00, 1'b0);
    end
    check_counts("LGO_Ux before the own request");
  endtask

  // the start condition is checked again at the decision
  task automatic test_decision();
    int idle_start;
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    idle_restart(8'd1, 8'h00, idle_start);
    while (!gate) step();
    set_cfg(8'h00, 8'h00, 1'b0);
    expect_silence(60, "U1_TIMEOUT written to 00h in the settle time");
    if (gate) fail("U1_TIMEOUT written to 00h in the settle time: gate still set");
    if (UPSTREAM) begin
      idle_restart(8'd1, 8'h00, idle_start);
      while (!gate) step();
      step(1);
      ds_u1 = 1'b0;
      expect_silence(60, "downstream port left U1 in the settle time");
      if (gate) fail("downstream port left U1 in the settle time: gate still set");
      set_cfg(8'h00, 8'h00, 1'b0);
    end
    step(20);
    taken.delete();
    check_counts("decision");
  endtask

  // offers the framer reports ready in the first cycle out of U0; pm_ready is driven after the model's
  // own update, so the take lands in that cycle exactly
  task automatic ready_at_exit(input lnh_lc_info_t lc, input string what);
    int waited = 0;
    while (!(pm_valid && pm_lc == lc) && waited < 200) begin
      step();
      waited++;
    end
    if (!(pm_valid && pm_lc == lc)) begin
      fail($sformatf("%s: %03h never offered", what, lc));
      return;
    end
    ltssm_auto = 1'b0;
    @(negedge clk);
    #1;
    pm_ready = 1'b1;
    link_state = LNH_LS_RECOVERY;
    step(10);
    if (recovery_seen != exp_recovery) fail($sformatf("%s: recovery event", what));
    if (taken.size() != 0) fail($sformatf("%s: %03h counted as sent", what, taken[0].lc));
    link_state = LNH_LS_U0;
    ltssm_auto = 1'b1;
  endtask

  // a command offered as the link leaves U0 is not sent, and U3_REQ outlives it and a lost answer
  task automatic test_take_at_exit();
    lnh_tb_take_t item;
    bit lau;
    int lgo_ticks;
    set_cfg(8'hff, 8'h00, 1'b0);
    ready_percent = 0;
    send_lc(LNH_LC_LGO_U1);
    ready_at_exit(LNH_LC_LAU, "LAU offered as the link leaves U0");
    ready_percent = 60;
    step(2 * pm_entry_us() * TickCycles);
    if (req != LNH_REQ_NONE || gate) fail("LAU offered as the link leaves U0: request or gate afterwards");
    check_counts("LAU offered as the link leaves U0");
    if (UPSTREAM) return;

    ready_percent = 0;
    pulse_cfg(1'b1, 1'b0);
    ready_at_exit(LNH_LC_LGO_U3, "LGO_U3 offered as the link leaves U0");
    ready_percent = 60;
    expect_take(LNH_LC_LGO_U3, 60 + int'(QuietCycles), item, "U3_REQ after a dropped LGO_U3");

    // no answer: PM_LC_TIMER, Recovery, and LGO_U3 again
    left_ticks(item, lgo_ticks, "U3_REQ, lost answer");
    while (recovery_seen == exp_recovery && tick_count - lgo_ticks <= pm_lc_us() + 2) step();
    exp_recovery++;
    if (recovery_seen != exp_recovery) fail("U3_REQ, lost answer: no recovery");
    else if (recovery_tick - lgo_ticks != pm_lc_us() + 1)
      fail($sformatf("U3_REQ, lost answer: PM_LC_TIMER expired after %0d ticks", recovery_tick - lgo_ticks));
    expect_take(LNH_LC_LGO_U3, 20 * TickCycles, item, "U3_REQ after PM_LC_TIMER expiry");
    clear_visits();
    send_lc(LNH_LC_LAU);
    exp_entry++;
    expect_take(LNH_LC_LPMA, 60, item, "U3_REQ after PM_LC_TIMER expiry");
    wait_state(LNH_LS_U3, 10, "U3_REQ after PM_LC_TIMER expiry");
    step(20);
    wake_to_u0("U3_REQ after PM_LC_TIMER expiry");
    expect_silence(20 * TickCycles, "U3_REQ dropped in U3");

    // a partner that never answers: the second expiry in a row ends U3_REQ
    pulse_cfg(1'b1, 1'b0);
    for (int round = 0; round < 2; round++) begin
      string what;
      what = $sformatf("U3_REQ unanswered, LGO_U3 %0d", round + 1);
      expect_take(LNH_LC_LGO_U3, 20 * TickCycles, item, what);
      left_ticks(item, lgo_ticks, what);
      while (recovery_seen == exp_recovery && tick_count - lgo_ticks <= pm_lc_us() + 2) step();
      exp_recovery++;
      if (recovery_seen != exp_recovery) fail("U3_REQ unanswered: no recovery");
    end
    expect_silence(30 * TickCycles, "U3_REQ after two expiries");
    if (link_state != LNH_LS_U0 || gate) fail("U3_REQ after two expiries: link or gate");
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("LGO_U3 offered as the link leaves U0");
  endtask

  // link down in the middle of a handshake clears it
  // a new training through link down and Polling, with the lane count of the next U0
  task automatic retrain(input bit lanes_x2, input string what);
    ltssm_auto = 1'b0;
    link_reset = 1'b1;
    link_state = LNH_LS_DOWN;
    step(10);
    x2 = lanes_x2;
    link_state = LNH_LS_POLLING;
    step(5);
    link_reset = 1'b0;
    link_state = LNH_LS_U0;
    ltssm_auto = 1'b1;
    step(10);
    if (gate || req != LNH_REQ_NONE) fail($sformatf("%s: gate or request after training", what));
  endtask

  // port 0 at x2: both pm timers take the x2 lengths, and the x1 lengths again after a new training at x1
  task automatic test_x2_timers();
    ds_u1 = 1'b1;
    ds_u2 = 1'b1;
    retrain(1'b1, "x2");
    set_cfg(8'hff, 8'hff, 1'b0);
    respond_case(LNH_LC_LGO_U1, 1'b0, "x2, PM_ENTRY_TIMER after LAU to LGO_U1");
    respond_case(LNH_LC_LGO_U2, 1'b0, "x2, PM_ENTRY_TIMER after LAU to LGO_U2");
    lc_expiry_case("x2, PM_LC_TIMER");
    check_counts("x2 timers");

    retrain(1'b0, "back to x1");
    set_cfg(8'hff, 8'hff, 1'b0);
    respond_case(LNH_LC_LGO_U1, 1'b0, "x1 after x2, PM_ENTRY_TIMER");
    lc_expiry_case("x1 after x2, PM_LC_TIMER");
    check_counts("x1 after x2");
  endtask

  task automatic test_link_down();
    lnh_tb_take_t item;
    set_cfg(8'hff, 8'h00, 1'b0);
    send_lc(LNH_LC_LGO_U1);
    expect_take(LNH_LC_LAU, 60, item, "link down");
    exp_entry++;
    ltssm_auto = 1'b0;
    link_reset = 1'b1;
    link_state = LNH_LS_DOWN;
    step(20);
    if (gate || req != LNH_REQ_NONE) fail("link down: gate or request");
    link_state = LNH_LS_POLLING;
    step(5);
    link_reset = 1'b0;
    link_state = LNH_LS_U0;
    ltssm_auto = 1'b1;
    expect_silence(20 * TickCycles, "link down, back in U0");
    if (gate || req != LNH_REQ_NONE) fail("link down, back in U0: gate or request");
    set_cfg(8'h00, 8'h00, 1'b0);
    check_counts("link down");
  endtask

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    trace = $test$plusargs("trace");
    link_reset = 1'b0;
    link_state = LNH_LS_U0;
    x2 = 1'b0;
    cfg = '0;
    rx_lc = '0;
    rx_lc_valid = 1'b0;
    busy = 1'b0;
    inflight = 1'b0;
    ds_u1 = 1'b0;
    ds_u2 = 1'b0;
    tick = 1'b0;
    pm_ready = 1'b0;
    pm_sent = 1'b0;
    pm_sent_lc = '0;

    step(4);
    rst_n = 1'b1;
    step(4);

    test_reset_values();
    test_responder();
    test_initiator();
    if (UPSTREAM) test_upstream_condition();
    else test_downstream_enables();
    test_priority();
    test_u3();
    test_crossing();
    test_outcomes();
    test_settle_request();
    test_decision();
    test_take_at_exit();
    test_link_down();
    test_x2_timers();

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(10 * 400000);
    $display("FAIL %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
