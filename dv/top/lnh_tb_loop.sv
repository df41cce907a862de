module lnh_tb_loop;

  import lnh_pkg::*;
  import lnh_tb_pkg::*;

  localparam int unsigned Watchdog = 3_000_000;

  bit clk = 1'b0;
  always #1111ps clk = !clk;

  string name = "top_models_loopback";
  lnh_tb_sb sb;
  lnh_tb_port host;
  lnh_tb_port device;
  int unsigned cycle_count;
  bit stepping = 1'b0;

  function automatic void fail(string text);
    sb.error(text);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // the host stands in for the hub in the power handshake and requests the state it agreed
  function automatic void step();
    lnh_link_state_e old;
    lnh_up_rx_sym_t word;
    lnh_link_req_e request;
    lnh_tb_now++;
    request = host.link.lpm.phase == lnh_tb_lpm::Entering ? lnh_tb_lpm::req_of(host.link.lpm.target) : LNH_REQ_NONE;
    host.link.lpm.cycle(request);
    device.link.lpm.cycle(request);
    if (host.ltssm.step(request, old)) begin
      host.notify(old, host.ltssm.state);
      device.notify(old, host.ltssm.state);
    end
    host.link.cycle();
    device.link.cycle();
    word = host.rx_word();
    if (word.valid) device.link.rx_word(word.word, host.pcs.lanes);
    word = device.rx_word();
    if (word.valid) host.link.rx_word(word.word, device.pcs.lanes);
  endfunction

  always @(negedge clk) if (stepping) step();

  task automatic wait_u0(int limit);
    int waited = 0;
    while (!(host.link.up && device.link.up && !host.link.awaiting_entry && !device.link.awaiting_entry)) begin
      cycles(1);
      if (++waited > limit) begin
        fail("link did not reach U0 with the advertisement done");
        return;
      end
    end
  endtask

  task automatic wait_idle(int limit, string where);
    int waited = 0;
    while (host.agent.outstanding.size() != 0 || device.agent.outstanding.size() != 0 || host.link.backlog() != 0 ||
           device.link.backlog() != 0) begin
      cycles(1);
      if (++waited > limit) begin
        fail($sformatf("%s: transfers still open after %0d cycles (host %0d, device %0d)", where, limit,
                       host.agent.outstanding.size(), device.agent.outstanding.size()));
        return;
      end
    end
    cycles(200);
  endtask

  // mixed traffic both ways
  task automatic traffic(int count, int max_length, string where);
    lnh_tb_rng rng = new(longint'(count) * 7 + 3);
    for (int i = 0; i < count; i++) begin
      case (rng.below(4))
        0: void'(host.agent.start(1, 1, rng.below(max_length + 1)));
        1: void'(host.agent.start(0, 1, 0));
        2: void'(device.agent.start(1, 0, rng.below(max_length + 1)));
        default: void'(device.agent.start(0, 0, 0));
      endcase
      if (rng.below(4) == 0) cycles(rng.below(300));
    end
    wait_idle(2_000_000, where);
  endtask

  task automatic set_corruption(int ppm);
    host.pcs.corrupt_rx_ppm = ppm;
    device.pcs.corrupt_rx_ppm = ppm;
  endtask

  task automatic run_mode(bit gen2, bit x2);
    int replays_before;
    int recoveries_before;
    string speed = $sformatf("gen %0dx%0d", gen2 ? 2 : 1, x2 ? 2 : 1);

    host.ltssm.hold_down = 1;
    cycles(10);
    void'(host.set_mode(gen2, x2));
    device.apply_mode();
    host.ltssm.hold_down = 0;
    wait_u0(20_000);

    // clean traffic
    replays_before = host.link.lbad_received + device.link.lbad_received;
    traffic(300, 1024, {speed, " clean"});
    if (host.link.lbad_received + device.link.lbad_received != replays_before) fail({speed, ": LBAD on a clean link"});

    // random corruption at one symbol in 10^4
    replays_before = host.link.replays + device.link.replays;
    recoveries_before = host.ltssm.recoveries;
    set_corruption(100);
    traffic(600, 1024, {speed, " corrupted"});
    set_corruption(0);
    if (host.pcs.corrupted_rx + device.pcs.corrupted_rx == 0) fail({speed, ": no symbol was corrupted"});
    if (host.link.replays + device.link.replays == replays_before) fail({speed, ": corruption caused no replay"});
    if (sb.dpp_caught == 0) fail({speed, ": no corrupted DPP was caught"});

    // LBAD while a replay is in progress
    replays_before = host.link.replays;
    device.link.rx_corrupt_headers = 1;
    device.link.rx_corrupt_resends = 1;
    for (int i = 0; i < 6; i++) void'(host.agent.start(0, 1, 0));
    wait_idle(200_000, {speed, " lbad during replay"});
    if (host.link.replays - replays_before < 2) fail({speed, ": second LBAD did not restart the replay"});

    // a header lost whole draws LBAD on the sequence number of the next
    begin
      lnh_tb_packet packet;
      int errors_before = device.link.seq_errors;
      packet = host.agent.start(0, 1, 0);
      packet.fault = FaultStartSet;
      for (int i = 0; i < 3; i++) void'(host.agent.start(0, 1, 0));
      wait_idle(200_000, {speed, " lost header"});
      if (device.link.seq_errors == errors_before) fail({speed, ": a lost header drew no sequence error"});
    end

    // a lost LGOOD at the wrap, from the sender's side
    recoveries_before = host.ltssm.recoveries;
    device.link.tx_drop_lgood = gen2 ? 15 : 7;
    for (int i = 0; i < 24; i++) void'(host.agent.start(0, 1, 0));
    wait_idle(200_000, {speed, " lost lgood"});
    if (device.link.tx_drop_lgood != -1) fail({speed, ": the LGOOD at the wrap was never sent"});
    if (host.ltssm.recoveries == recoveries_before) fail({speed, ": a lost LGOOD caused no Recovery"});

    // copies that disagree, and one bad copy
    begin
      int drops_before = device.link.lcmd_drops;
      int lrty_before = device.link.lrty_received;
      host.link.inject.push_back(lnh_tb_lc_word(LcLrty));
      host.link.inject.push_back(lnh_tb_lc_word(LcLbad));
      host.link.inject.push_back(lnh_tb_lc_word(LcLrty) ^ 16'h0800);
      host.link.inject.push_back(lnh_tb_lc_word(LcLrty));
      cycles(500);
      if (device.link.lcmd_drops != drops_before + 1) fail({speed, ": copies that disagree were not dropped"});
      if (device.link.lrty_received != lrty_before + 1) fail({speed, ": a command with one good copy was lost"});
    end

    // a lost LRTY is cleared by the Recovery that the sender's timer starts
    begin
      lnh_tb_packet packet;
      int expiries_before = host.link.timer_expiries;
      host.link.tx_drop_lrty = 1;
      packet = host.agent.start(0, 1, 0);
      packet.fault = FaultHeaderCrc;
      for (int i = 0; i < 3; i++) void'(host.agent.start(0, 1, 0));
      wait_idle(200_000, {speed, " lost lrty"});
      if (host.link.timer_expiries == expiries_before) fail({speed, ": a lost LRTY did not end in a timer expiry"});
    end

    // commands with one damaged copy are used
    begin
      int drops_before = device.link.lcmd_drops;
      recoveries_before = host.ltssm.recoveries;
      host.link.tx_damage_copies = 12;
      device.link.tx_damage_copies = 12;
      for (int i = 0; i < 6; i++) void'(host.agent.start(1, 1, 40));
      wait_idle(200_000, {speed, " one damaged copy"});
      if (device.link.lcmd_drops != drops_before) fail({speed, ": a command with one damaged copy was dropped"});
      if (host.ltssm.recoveries != recoveries_before) fail({speed, ": one damaged copy caused a Recovery"});
    end

    // hit Length field with an intact replica
    begin
      lnh_tb_packet packet;
      int lbad_before = device.link.lbad_sent;
      packet = host.agent.start(1, 1, 700);
      packet.fault = FaultLength;
      wait_idle(200_000, {speed, " length hit"});
      if (device.link.lbad_sent != lbad_before + 1) fail({speed, ": hit Length field did not draw one LBAD"});
    end
    // the window filled while the receiver holds its LGOODs and returns credits
    begin
      int window;
      window = lnh_ref_seq_window(int'(gen2));
      device.link.hold_acks = 1;
      device.link.window_peak = 0;
      for (int i = 0; i < window + 4; i++) void'(host.agent.start(0, 1, 0));
      cycles(3000);
      if (host.link.unacked.size() != window) begin
        fail($sformatf("%s: %0d headers unacknowledged with the LGOODs held, window %0d", speed,
                       host.link.unacked.size(), window));
      end
      if (device.link.window_peak != window) begin
        fail($sformatf("%s: the receiver saw at most %0d open headers, window %0d", speed, device.link.window_peak,
                       window));
      end
      device.link.release_acks();
      wait_idle(200_000, {speed, " window"});
    end

    // letters run through the mode's last and wrap, and one out of order draws Recovery
    begin
      int letters;
      int errors_before;
      letters = lnh_ref_credit_max(int'(x2));
      if (host.link.remote_letter[0] >= letters || device.link.lcrd_letter[0] >= letters) begin
        fail($sformatf("%s: a letter past the last of %0d", speed, letters));
      end
      recoveries_before = host.ltssm.recoveries;
      errors_before = host.link.lcrd_errors;
      device.link.send_lcrd(0, (host.link.remote_letter[0] + 1) % 8);
      wait_u0(20_000);
      cycles(2000);
      wait_u0(20_000);
      if (host.link.lcrd_errors == errors_before || host.ltssm.recoveries == recoveries_before) begin
        fail({speed, ": an LCRD out of order drew no Recovery"});
      end
      traffic(40, 256, {speed, " after the bad letter"});
    end
    sb.check_drained(speed);
  endtask

  // a mode asked for in U0 waits for the next entry to DOWN
  task automatic check_mode_change();
    if (host.set_mode(1'b1, 1'b1)) fail("mode change: taken in U0");
    cycles(100);
    if (host.ltssm.x2 || host.pcs.rx_num != lnh_ref_rate(0, 0, 0)) fail("mode change: lanes changed in U0");
    host.ltssm.hold_down = 1;
    cycles(10);
    if (!host.ltssm.x2 || !host.link.x2 || host.pcs.rx_num != lnh_ref_rate(0, 1, 1)) begin
      fail("mode change: Gen 2x2 not taken at DOWN");
    end
    device.apply_mode();
    host.ltssm.hold_down = 0;
    wait_u0(20_000);
    traffic(40, 1024, "after the mode change");
    sb.check_drained("mode change");
  endtask

  // the exchange between the two models, one damaged lmp each way
  task automatic run_lmp();
    int waited = 0;
    int host_lbad = host.link.lbad_sent;
    int device_lbad = device.link.lbad_sent;
    host.link.lmp.enabled = 1;
    device.link.lmp.enabled = 1;
    host.link.lmp.hub_payload[lnh_tb_lmp::LmpCapability] = device.link.lmp.own_payload(lnh_tb_lmp::LmpCapability);
    host.link.lmp.hub_payload[lnh_tb_lmp::LmpResponse] = device.link.lmp.own_payload(lnh_tb_lmp::LmpResponse);
    device.link.lmp.hub_payload[lnh_tb_lmp::LmpCapability] = host.link.lmp.own_payload(lnh_tb_lmp::LmpCapability);
    device.link.lmp.hub_payload[lnh_tb_lmp::LmpConfiguration] =
        host.link.lmp.own_payload(lnh_tb_lmp::LmpConfiguration);
    host.link.lmp.corrupt[lnh_tb_lmp::LmpConfiguration] = 1;
    device.link.lmp.corrupt[lnh_tb_lmp::LmpCapability] = 1;
    host.ltssm.hold_down = 1;
    cycles(10);
    host.ltssm.hold_down = 0;
    while (!(host.link.lmp.configured && device.link.lmp.configured)) begin
      cycles(1);
      if (++waited > 50_000) begin
        fail("lmp: the models did not complete the exchange");
        return;
      end
    end
    if (host.link.lmp.received.size() != 2 || device.link.lmp.received.size() != 2) begin
      fail($sformatf("lmp: host received %0d LMPs and device %0d, expected 2 each", host.link.lmp.received.size(),
                     device.link.lmp.received.size()));
    end
    if (host.link.lbad_sent != host_lbad + 1 || device.link.lbad_sent != device_lbad + 1) begin
      fail("lmp: a damaged LMP did not draw one LBAD");
    end
    traffic(60, 512, "lmp");
    sb.check_drained("lmp");
  endtask

  task automatic wait_state(lnh_link_state_e state, string where);
    int waited = 0;
    while (host.ltssm.state != state) begin
      cycles(1);
      if (++waited > 20_000) begin
        fail($sformatf("%s: link in %s, expected %s", where, host.ltssm.state.name(), state.name()));
        return;
      end
    end
  endtask

  // the handshake both ways, a refusal and a request left unanswered
  task automatic run_lpm();
    int recoveries;
    void'(host.link.lpm.request(LNH_LS_U1));
    wait_state(LNH_LS_U1, "host U1");
    host.ltssm.wake = 1;
    wait_u0(20_000);
    void'(device.link.lpm.request(LNH_LS_U2));
    wait_state(LNH_LS_U2, "device U2");
    host.ltssm.wake = 1;
    wait_u0(20_000);
    if (host.link.lpm.entries != 2) fail($sformatf("lpm: %0d entries, expected 2", host.link.lpm.entries));

    device.link.lpm.accept_u1 = 0;
    void'(host.link.lpm.request(LNH_LS_U1));
    cycles(3000);
    if (host.link.lpm.refusals != 1 || host.ltssm.state != LNH_LS_U0) fail("lpm: LXU did not keep the link in U0");
    device.link.lpm.accept_u1 = 1;

    recoveries = host.ltssm.recoveries;
    device.link.lpm.answer = 0;
    void'(host.link.lpm.request(LNH_LS_U2));
    wait_u0(20_000);
    cycles((host.link.lpm.pm_lc_us() + 2) * CyclesPerUs + 300);
    wait_u0(20_000);
    if (host.link.lpm.lc_expiries != 1 || host.ltssm.recoveries != recoveries + 1) begin
      fail("lpm: an unanswered LGO_U2 did not end in one Recovery");
    end
    device.link.lpm.answer = 1;
    traffic(40, 256, "lpm");
    sb.check_drained("lpm");
  endtask

  initial begin
    int code;
    void'($value$plusargs("name=%s", name));
    lnh_tb_debug = $test$plusargs("debug");
    code = lnh_ref_selftest();
    lnh_ref_reset(1);
    sb = new();
    sb.direct = 1;
    sb.num_ds = 1;
    if (code != 0) fail($sformatf("reference crc self test failed with %0d", code));
    host = new(0, 1, sb, 64'd11, 0);
    device = new(1, 0, sb, 64'd23, 0);
    device.ltssm = host.ltssm;
    device.link.ltssm = host.ltssm;
    device.link.lpm.ltssm = host.ltssm;
    host.link.loop_peer = device.link;
    device.link.loop_peer = host.link;
    host.agent.depth = 0;
    stepping = 1'b1;

    run_mode(1'b1, 1'b1);
    run_mode(1'b1, 1'b0);
    run_mode(1'b0, 1'b0);
    check_mode_change();
    run_lmp();
    run_lpm();

    if (host.agent.abandoned + device.agent.abandoned != 0) fail("a transfer ran out of retries");
    if (host.link.credit_overruns + device.link.credit_overruns != 0) fail("a sender overran the credits");
    $display("loopback: %0d headers delivered, %0d DPPs good, %0d caught, %0d lost, %0d replays, %0d recoveries",
             sb.delivered_headers, sb.dpp_good, sb.dpp_caught, sb.dpp_lost, host.link.replays + device.link.replays,
             host.ltssm.recoveries);
    if (sb.errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, sb.first_error, sb.errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    cycles(Watchdog);
    $display("FAIL %s: watchdog after %0d cycles", name, Watchdog);
    $fatal(1);
  end

endmodule
