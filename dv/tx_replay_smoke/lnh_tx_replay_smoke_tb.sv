module lnh_tx_replay_smoke_tb;
  import lnh_pkg::*;

  localparam int unsigned WatchdogCycles = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic link_reset = 1'b1;
  logic u0_entry = 1'b0;
  lnh_speed_e speed = LNH_GEN2;
  lnh_link_state_e link_state = LNH_LS_DOWN;
  logic tick = 1'b0;
  lnh_tx_pkt_t pkt = '0;
  logic pkt_valid = 1'b0;
  logic pkt_ready;
  lnh_lc_info_t rx_lc = '0;
  logic rx_lc_valid = 1'b0;
  logic [1:0] wait_credit = '0;
  logic hdr_start = 1'b0;
  logic [1:0][2:0] credit;
  lnh_tx_hdr_t hdr;
  logic hdr_valid;
  logic hdr_ready = 1'b1;
  lnh_lc_info_t rty_lc;
  logic rty_valid;
  logic rty_ready = 1'b1;
  logic [LNH_DESC_W-1:0] release_desc;
  logic release_valid;
  logic recovery;
  logic replay;
  logic idle;
  logic local_ack;

  lnh_tx_replay #(
      .PORT(1)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_reset_i   (link_reset),
      .u0_entry_i     (u0_entry),
      .speed_i        (speed),
      .x2_i           (1'b0),
      .link_state_i   (link_state),
      .tick_i         (tick),
      .pkt_i          (pkt),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .rx_lc_i        (rx_lc),
      .rx_lc_valid_i  (rx_lc_valid),
      .wait_credit_i  (wait_credit),
      .hdr_start_i    (hdr_start),
      .hdr_sent_i     (hdr_start),
      .credit_o       (credit),
      .hdr_o          (hdr),
      .hdr_valid_o    (hdr_valid),
      .hdr_ready_i    (hdr_ready),
      .rty_lc_o       (rty_lc),
      .rty_valid_o    (rty_valid),
      .rty_ready_i    (rty_ready),
      .release_o      (release_desc),
      .release_valid_o(release_valid),
      .recovery_o     (recovery),
      .replay_o       (replay),
      .idle_o         (idle),
      .local_ack_o    (local_ack),
      .corr_wr_i      ('0),
      .corr_wr_valid_i(1'b0)
  );

  // framer model and logs

  typedef struct {
    bit lrty;
    int seq;
    bit dl;
    bit resend;
    int slot;
    int cls;
    int at;
  } sent_t;

  sent_t sent_log[$];
  int released[$];
  int recoveries = 0;
  int cycle = 0;
  bit failed = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    hdr_start <= hdr_valid && hdr_ready;
    if (hdr_valid && hdr_ready) begin
      sent_log.push_back('{lrty: 1'b0, seq: int'(hdr.hdr[3][19:16]), dl: hdr.hdr[3][25],
                         resend: hdr.resend, slot: int'(hdr.slot), cls: int'(hdr.hdr[1][0]),
                         at: cycle});
    end
    if (rty_valid && rty_ready) begin
      if (rty_lc != LNH_LC_LRTY) fail("rty_lc_o is not LRTY");
      sent_log.push_back('{lrty: 1'b1, seq: -1, dl: 1'b0, resend: 1'b0, slot: -1, cls: 0,
                         at: cycle});
    end
    if (release_valid && !random_mode) released.push_back(int'(release_desc));
    if (recovery && !random_mode) recoveries++;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  function automatic void fail(string reason);
    if (!failed) $display("FAIL tx_replay_smoke: %s", reason);
    failed = 1'b1;
    $finish(1);
  endfunction

  always @(posedge clk) begin
    if (rst_n && local_ack) fail("local_ack_o without a local header");
  end

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_lc(lnh_lc_info_t info);
    @(negedge clk);
    rx_lc = info;
    rx_lc_valid = 1'b1;
    @(negedge clk);
    rx_lc_valid = 1'b0;
    step(3);
  endtask

  task automatic lcrd(int type2, int letter);
    send_lc(lnh_lc_lcrd(type2[0], letter[2:0]));
  endtask

  function automatic lnh_tx_pkt_t make_pkt(int desc, lnh_class_e cls);
    lnh_tx_pkt_t p;
    p = '0;
    p.desc = LNH_DESC_W'(desc);
    p.entry.cls = cls;
    p.entry.hdr[0] = {27'(desc), LNH_TYPE_TP};
    p.entry.hdr[1] = {31'd0, cls};
    return p;
  endfunction

  // offers one header and waits for the handshake
  task automatic offer(int desc, lnh_class_e cls = LNH_CLS_T1);
    int waited;
    waited = 0;
    @(negedge clk);
    pkt = make_pkt(desc, cls);
    pkt_valid = 1'b1;
    @(posedge clk);
    while (!pkt_ready) begin
      waited++;
      if (waited > 50) fail($sformatf("header %0d never accepted", desc));
      @(posedge clk);
    end
    @(negedge clk);
    pkt_valid = 1'b0;
  endtask

  task automatic expect_refused(int desc, lnh_class_e cls, int cycles);
    @(negedge clk);
    pkt = make_pkt(desc, cls);
    pkt_valid = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (pkt_ready) fail($sformatf("header %0d accepted without credit or during replay", desc));
    end
    @(negedge clk);
    pkt_valid = 1'b0;
  endtask

  task automatic expect_sent(bit lrty, int seq, bit resend, int slot = -1);
    sent_t s;
    int waited;
    waited = 0;
    while (sent_log.size() == 0) begin
      step();
      waited++;
      if (waited > 100)
        fail($sformatf("expected %s seq %0d, nothing sent", lrty ? "LRTY" : "header", seq));
    end
    s = sent_log.pop_front();
    if (s.lrty != lrty)
      fail($sformatf("expected %s, got %s", lrty ? "LRTY" : "header", s.lrty ? "LRTY" : "header"));
    if (!lrty) begin
      if (s.seq != seq) fail($sformatf("expected sequence %0d, got %0d", seq, s.seq));
      if (s.resend != resend || s.dl != resend)
        fail($sformatf("sequence %0d: resend %0d dl %0d, expected %0d", seq, s.resend, s.dl, resend
             ));
      if (slot >= 0 && s.slot != slot)
        fail($sformatf("sequence %0d: slot %0d, expected %0d", seq, s.slot, slot));
    end
  endtask

  task automatic expect_quiet(int cycles);
    step(cycles);
    if (sent_log.size() != 0)
      fail($sformatf("unexpected transmission (sequence %0d)", sent_log[0].seq));
  endtask

  task automatic expect_release(int desc);
    int waited;
    waited = 0;
    while (released.size() == 0) begin
      step();
      waited++;
      if (waited > 20) fail($sformatf("descriptor %0d not released", desc));
    end
    if (released[0] != desc) fail($sformatf("released %0d, expected %0d", released[0], desc));
    void'(released.pop_front());
  endtask

  // counts pulses since the previous check
  task automatic expect_recovery(string what);
    step(4);
    if (recoveries != 1) fail($sformatf("%s: %0d recovery pulses", what, recoveries));
    recoveries = 0;
  endtask

  task automatic expect_no_recovery(string what);
    if (recoveries != 0) fail($sformatf("%s: unexpected recovery", what));
  endtask

  task automatic enter_u0;
    @(negedge clk);
    link_state = LNH_LS_U0;
    link_reset = 1'b0;
    u0_entry   = 1'b1;
    @(negedge clk);
    u0_entry = 1'b0;
  endtask

  task automatic ticks(int n);
    repeat (n) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
    end
  endtask


  // random phase: a partner receiver with corrupted headers, lost link commands and link resets

  localparam int unsigned WireDelay = 6;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned DownCycles = 40;

  typedef struct {
    lnh_lc_info_t info;
    int at;
  } lc_t;

  typedef enum int {
    DescFree,
    DescBuffered,
    DescDelivered
  } desc_state_e;

  bit random_mode = 1'b0;
  bit offering = 1'b0;
  bit recovering = 1'b0;
  bit link_down = 1'b0;
  int recovery_until = 0;
  int down_until = 0;
  int modulus = 16;
  int rx_expected = 0;
  bit rx_ignoring = 1'b0;
  int rx_strikes = 0;
  int rx_occupied[2];
  int rx_letter[2];
  int free_at[$];
  int free_class[$];
  lc_t lc_queue[$];
  int expected_desc[$];
  int accepted_count = 0;
  int delivered_count = 0;
  int random_recoveries = 0;
  int random_lbads = 0;
  int random_resets = 0;
  desc_state_e desc_state[32];
  int desc_pool[$];

  function automatic void partner_send(lnh_lc_info_t info);
    if ($urandom_range(99) < 2) return;
    lc_queue.push_back('{info: info, at: cycle + WireDelay});
  endfunction

  function automatic int partner_classes();
    return speed == LNH_GEN2 ? 2 : 1;
  endfunction

  function automatic void partner_advertise();
    rx_ignoring = 1'b0;
    rx_strikes  = 0;
    partner_send(lnh_lc_lgood(4'((rx_expected + modulus - 1) % modulus)));
    for (int c = 0; c < partner_classes(); c++) begin
      rx_letter[c] = 0;
      for (int i = rx_occupied[c]; i < 4; i++) begin
        partner_send(lnh_lc_lcrd(c[0], 3'(rx_letter[c])));
        rx_letter[c] = (rx_letter[c] + 1) % 4;
      end
    end
  endfunction

  function automatic void start_recovery();
    if (recovering || link_down) return;
    recovering = 1'b1;
    random_recoveries++;
    recovery_until = cycle + 30;
    sent_log.delete();
    lc_queue.delete();
  endfunction

  // the partner loses its receive state and its buffers, the hub drops every undelivered header
  function automatic void start_link_down();
    if (link_down) return;
    link_down  = 1'b1;
    recovering = 1'b0;
    random_resets++;
    down_until = cycle + DownCycles;
    sent_log.delete();
    lc_queue.delete();
    free_at.delete();
    free_class.delete();
    rx_occupied = '{0, 0};
    rx_expected = 0;
    expected_desc.delete();
  endfunction

  function automatic void partner_header(sent_t s);
    int desc;
    int cls;
    if (rx_ignoring) return;
    if ($urandom_range(99) < 4 || s.seq != rx_expected) begin
      rx_strikes++;
      if (rx_strikes == 3) begin
        start_recovery();
      end else begin
        random_lbads++;
        rx_ignoring = 1'b1;
        partner_send(LNH_LC_LBAD);
      end
      return;
    end
    cls = speed == LNH_GEN2 ? s.cls : 0;
    if (rx_occupied[cls] >= 4) fail($sformatf("sequence %0d arrived without a credit", s.seq));
    desc = 2 * s.slot;
    if (expected_desc.size() == 0 || expected_desc[0] != desc) begin
      fail($sformatf("partner received descriptor %0d out of order", desc));
    end
    void'(expected_desc.pop_front());
    if (desc_state[desc/2] != DescBuffered) fail($sformatf("descriptor %0d delivered twice", desc));
    desc_state[desc/2] = DescDelivered;
    delivered_count++;
    rx_occupied[cls]++;
    rx_strikes  = 0;
    rx_expected = (rx_expected + 1) % modulus;
    partner_send(lnh_lc_lgood(4'(s.seq)));
    free_at.push_back(cycle + $urandom_range(60, 5));
    free_class.push_back(cls);
  endfunction

  always @(posedge clk) begin
    if (random_mode) begin
      tick <= (cycle % 40) == 0;
      u0_entry <= 1'b0;

      // link down, recovery and the way back to u0
      if (offering && $urandom_range(7999) == 0) start_link_down();
      if (recovery) start_recovery();
      if (link_down) begin
        link_state  <= LNH_LS_DOWN;
        link_reset  <= 1'b1;
        rx_lc_valid <= 1'b0;
        if (cycle >= down_until) begin
          link_down = 1'b0;
          link_state <= LNH_LS_U0;
          link_reset <= 1'b0;
          u0_entry   <= 1'b1;
          partner_advertise();
        end
      end else if (recovering) begin
        link_state  <= LNH_LS_RECOVERY;
        rx_lc_valid <= 1'b0;
        if (cycle >= recovery_until) begin
          recovering = 1'b0;
          link_state <= LNH_LS_U0;
          link_reset <= 1'b0;
          u0_entry   <= 1'b1;
          partner_advertise();
        end
      end

      // partner buffers drain, credits go back in u0 only
      for (int i = free_at.size() - 1; i >= 0; i--) begin
        if (free_at[i] <= cycle) begin
          rx_occupied[free_class[i]]--;
          if (!recovering && !link_down && link_state == LNH_LS_U0) begin
            partner_send(lnh_lc_lcrd(free_class[i][0], 3'(rx_letter[free_class[i]])));
            rx_letter[free_class[i]] = (rx_letter[free_class[i]] + 1) % 4;
          end
          free_at.delete(i);
          free_class.delete(i);
        end
      end

      // wire to the partner
      if (!recovering && !link_down && sent_log.size() != 0 && sent_log[0].at + WireDelay <= cycle)
      begin
        sent_t s;
        s = sent_log.pop_front();
        if (s.lrty) rx_ignoring = 1'b0;
        else partner_header(s);
      end

      // partner link commands
      if (!recovering && !link_down) begin
        if (lc_queue.size() != 0 && lc_queue[0].at <= cycle) begin
          rx_lc <= lc_queue[0].info;
          rx_lc_valid <= 1'b1;
          void'(lc_queue.pop_front());
        end else begin
          rx_lc_valid <= 1'b0;
        end
      end

      // framer pace
      hdr_ready <= !recovering && !link_down && $urandom_range(3) != 0;
      rty_ready <= !recovering && !link_down && $urandom_range(3) != 0;

      // releases: only delivered descriptors, except while a link reset drains the buffer
      if (release_valid) begin
        if (desc_state[release_desc/2] == DescFree ||
            (desc_state[release_desc/2] == DescBuffered && !link_reset)) begin
          fail($sformatf("descriptor %0d released before delivery", release_desc));
        end
        desc_state[release_desc/2] = DescFree;
        desc_pool.push_back(int'(release_desc));
      end

      // scheduler
      if (pkt_valid && pkt_ready) begin
        accepted_count++;
        desc_state[pkt.desc/2] = DescBuffered;
        if (!link_down) expected_desc.push_back(int'(pkt.desc));
      end
      if (!pkt_valid || pkt_ready) begin
        if (offering && desc_pool.size() != 0 && $urandom_range(3) == 0) begin
          int pick;
          lnh_class_e cls;
          pick = $urandom_range(desc_pool.size() - 1);
          cls  = lnh_class_e'($urandom_range(1));
          pkt <= make_pkt(desc_pool[pick], cls);
          pkt_valid <= 1'b1;
          desc_pool.delete(pick);
        end else begin
          pkt_valid <= 1'b0;
        end
      end
      wait_credit[0] <= pkt_valid && !pkt_ready && pkt.entry.cls == LNH_CLS_T1 && credit[0] == 0;
      wait_credit[1] <= pkt_valid && !pkt_ready && pkt.entry.cls == LNH_CLS_T2 && credit[1] == 0;
    end
  end

  task automatic run_random(lnh_speed_e run_speed);
    int waited;
    @(negedge clk);
    link_reset = 1'b1;
    link_state = LNH_LS_DOWN;
    step(10);
    speed   = run_speed;
    modulus = run_speed == LNH_GEN2 ? 16 : 8;
    desc_pool.delete();
    for (int d = 0; d < 32; d++) begin
      desc_state[d] = DescFree;
      desc_pool.push_back(2 * d);
    end
    expected_desc.delete();
    accepted_count = 0;
    delivered_count = 0;
    random_recoveries = 0;
    random_lbads = 0;
    random_resets = 0;
    sent_log.delete();
    lc_queue.delete();
    free_at.delete();
    free_class.delete();
    rx_occupied = '{0, 0};
    rx_expected = 0;
    @(negedge clk);
    down_until = cycle + 2;
    link_down = 1'b1;
    offering = 1'b1;
    random_mode = 1'b1;
    step(RandomCycles);
    offering = 1'b0;
    waited   = 0;
    while (!(idle && !link_down && !recovering && expected_desc.size() == 0 &&
             desc_pool.size() == 32 && !pkt_valid)) begin
      step();
      waited++;
      if (waited > 20000) begin
        fail($sformatf(
             "random phase did not drain: %0d headers outstanding, %0d free",
             expected_desc.size(),
             desc_pool.size()
             ));
      end
    end
    random_mode = 1'b0;
    if (delivered_count < 1000) fail($sformatf("only %0d headers delivered", delivered_count));
    $display("random %s: %0d accepted, %0d delivered, %0d LBAD, %0d recoveries, %0d link resets",
             run_speed == LNH_GEN2 ? "gen 2" : "gen 1", accepted_count, delivered_count,
             random_lbads, random_recoveries, random_resets);
  endtask

  int letter_t1 = 0;
  int start_cycle;
  int next_seq;

  initial begin
    step(3);
    rst_n = 1'b1;
    step(4);

    // polling to u0, nothing buffered
    enter_u0();
    if (pkt_ready) fail("ready pulses_before the advertisement");
    send_lc(lnh_lc_lgood(4'd15));
    if (credit[0] != 0 || credit[1] != 0) fail("credit after u0 entry not zero");
    expect_refused(2, LNH_CLS_T1, 4);
    lcrd(0, 0);
    lcrd(0, 1);
    lcrd(0, 2);
    letter_t1 = 3;
    if (credit[0] != 3) fail($sformatf("credit %0d after three LCRD, expected 3", credit[0]));

    // first transmissions
    @(negedge clk);
    start_cycle = cycle;
    offer(2);
    while (!hdr_valid) step();
    if (cycle - start_cycle > 5)
      fail($sformatf("pkt_i to hdr_o took %0d cycles", cycle - start_cycle));
    offer(4);
    offer(6);
    expect_sent(0, 0, 0, 1);
    expect_sent(0, 1, 0, 2);
    expect_sent(0, 2, 0, 3);
    if (credit[0] != 0) fail("credit not consumed");
    expect_refused(8, LNH_CLS_T1, 5);

    // acknowledgments
    send_lc(lnh_lc_lgood(4'd0));
    expect_release(2);
    send_lc(lnh_lc_lgood(4'd1));
    expect_release(4);
    expect_no_recovery("in-order LGOOD");
    send_lc(lnh_lc_lgood(4'd1));
    expect_recovery("LGOOD not the oldest");
    if (released.size() != 0) fail("bad LGOOD released a descriptor");

    // lbad replays the one unacknowledged header
    send_lc(LNH_LC_LBAD);
    expect_sent(1, 0, 0);
    expect_sent(0, 2, 1, 3);
    expect_quiet(10);
    send_lc(lnh_lc_lgood(4'd2));
    expect_release(6);
    step(3);
    if (!idle) fail("not idle with nothing buffered");

    // lbad with nothing unacknowledged
    send_lc(LNH_LC_LBAD);
    expect_sent(1, 0, 0);
    expect_quiet(20);
    expect_no_recovery("lone LBAD");

    // letter order and the four-credit limit
    lcrd(0, 0);
    expect_recovery("LCRD out of order");
    if (credit[0] != 0) fail("out-of-order LCRD counted");
    for (int i = 0; i < 4; i++) lcrd(0, (letter_t1 + i) % 4);
    letter_t1 = (letter_t1 + 4) % 4;
    if (credit[0] != 4) fail($sformatf("credit %0d, expected 4", credit[0]));
    lcrd(0, letter_t1);
    expect_recovery("fifth credit");
    if (credit[0] != 4) fail("credit above four");
    lcrd(1, 0);
    if (credit[1] != 1 || credit[0] != 4) fail("type 2 credit not separate");
    offer(10, LNH_CLS_T2);
    expect_sent(0, 3, 0, 5);
    if (credit[1] != 0) fail("type 2 credit not consumed");
    send_lc(lnh_lc_lgood(4'd3));
    expect_release(10);

    // lbad during a replay in progress
    offer(12);
    offer(14);
    offer(16);
    expect_sent(0, 4, 0);
    expect_sent(0, 5, 0);
    expect_sent(0, 6, 0);
    send_lc(LNH_LC_LBAD);
    expect_sent(1, 0, 0);
    expect_sent(0, 4, 1);
    @(negedge clk);
    hdr_ready = 1'b0;
    step(4);
    send_lc(LNH_LC_LBAD);
    step(4);
    hdr_ready = 1'b1;
    // the header held in hdr_o may still leave before the second LRTY
    while (sent_log.size() == 0) step();
    if (!sent_log[0].lrty) expect_sent(0, 5, 1);
    expect_sent(1, 0, 0);
    expect_sent(0, 4, 1);
    expect_sent(0, 5, 1);
    expect_sent(0, 6, 1);
    expect_quiet(10);
    for (int s = 4; s <= 6; s++) begin
      send_lc(lnh_lc_lgood(4'(s)));
      expect_release(12 + 2 * (s - 4));
    end
    expect_no_recovery("replay restart");

    // walk the sequence up to 15, one credit back per acknowledgment
    next_seq = 7;
    for (int i = 0; i < 3; i++) begin
      lcrd(0, letter_t1);
      letter_t1 = (letter_t1 + 1) % 4;
    end
    while (next_seq != 15) begin
      offer(20);
      expect_sent(0, next_seq, 0);
      send_lc(lnh_lc_lgood(4'(next_seq)));
      expect_release(20);
      lcrd(0, letter_t1);
      letter_t1 = (letter_t1 + 1) % 4;
      next_seq++;
    end
    expect_no_recovery("sequence walk");

    // four headers across the wrap, the acknowledgments of 15 and 0 are lost
    offer(22);
    offer(24);
    offer(26);
    offer(28);
    expect_sent(0, 15, 0);
    expect_sent(0, 0, 0);
    expect_sent(0, 1, 0);
    expect_sent(0, 2, 0);

    // recovery, the partner advertises LGOOD_0
    @(negedge clk);
    link_state = LNH_LS_RECOVERY;
    step(10);
    enter_u0();
    if (credit[0] != 0 || credit[1] != 0) fail("credit not cleared on u0 entry");
    expect_quiet(10);
    send_lc(lnh_lc_lgood(4'd0));
    expect_release(22);
    expect_release(24);
    expect_quiet(10);
    lcrd(0, 0);
    expect_sent(0, 1, 1);
    expect_quiet(10);
    expect_refused(30, LNH_CLS_T1, 3);
    lcrd(0, 1);
    expect_sent(0, 2, 1);
    expect_no_recovery("advertisement");

    // pending_hp_timer: 10 ticks keep quiet, the 11th fires
    ticks(10);
    if (recoveries != 0) fail("pending_hp_timer fired early");
    ticks(1);
    expect_recovery("pending_hp_timer");

    // link reset releases both buffered descriptors in order
    @(negedge clk);
    link_reset = 1'b1;
    link_state = LNH_LS_DOWN;
    expect_release(26);
    expect_release(28);
    step(4);
    if (!idle) fail("not idle after link reset");
    if (credit[0] != 0) fail("credit after link reset");

    // gen 1: one class, sequence restarts at 0 and wraps at 7
    speed = LNH_GEN1;
    step(4);
    enter_u0();
    send_lc(lnh_lc_lgood(4'd7));
    for (int i = 0; i < 4; i++) lcrd(0, i);
    if (credit[0] != 4 || credit[1] != 4) fail("gen 1 credit not reported on both classes");
    for (int s = 0; s < 9; s++) begin
      offer(32, s % 2 ? LNH_CLS_T2 : LNH_CLS_T1);
      expect_sent(0, s % 8, 0);
      send_lc(lnh_lc_lgood(4'(s % 8)));
      expect_release(32);
      lcrd(0, (s + 4) % 4);
    end
    expect_no_recovery("gen 1");

    // an lgood with a header still outstanding restarts pending_hp_timer
    offer(34);
    offer(36);
    expect_sent(0, 1, 0);
    expect_sent(0, 2, 0);
    ticks(6);
    send_lc(lnh_lc_lgood(4'd1));
    expect_release(34);
    ticks(10);
    expect_no_recovery("pending_hp_timer restart");
    ticks(1);
    expect_recovery("pending_hp_timer after restart");
    send_lc(lnh_lc_lgood(4'd2));
    expect_release(36);
    ticks(12);
    expect_no_recovery("pending_hp_timer with nothing outstanding");

    // credit_hp_timer: a waiting header with no credit, 5,000 ticks keep quiet
    offer(38);
    offer(40);
    expect_sent(0, 3, 0);
    expect_sent(0, 4, 0);
    if (credit[0] != 0) fail("gen 1 credit not used up");
    send_lc(lnh_lc_lgood(4'd3));
    expect_release(38);
    send_lc(lnh_lc_lgood(4'd4));
    expect_release(40);
    @(negedge clk);
    wait_credit = 2'b10;
    ticks(5000);
    expect_no_recovery("credit_hp_timer");
    ticks(1);
    expect_recovery("credit_hp_timer");
    @(negedge clk);
    wait_credit = 2'b00;

    // a one-cycle link reset with three headers buffered, u0 entry waits for the releases
    lcrd(0, 1);
    lcrd(0, 2);
    lcrd(0, 3);
    offer(42);
    offer(44);
    offer(46);
    expect_sent(0, 5, 0);
    expect_sent(0, 6, 0);
    expect_sent(0, 7, 0);
    @(negedge clk);
    link_reset = 1'b1;
    link_state = LNH_LS_DOWN;
    enter_u0();
    expect_release(42);
    expect_release(44);
    expect_release(46);
    if (credit[0] != 0) fail("credit after a short link reset");
    send_lc(lnh_lc_lgood(4'd7));
    lcrd(0, 0);
    offer(48);
    expect_sent(0, 0, 0);
    send_lc(lnh_lc_lgood(4'd0));
    expect_release(48);
    expect_no_recovery("short link reset");

    step(5);
    if (released.size() != 0) fail("extra releases");
    expect_no_recovery("end");

    // random traffic against the partner model
    run_random(LNH_GEN2);
    run_random(LNH_GEN1);
    if (!failed) $display("PASS tx_replay_smoke");
    $finish(0);
  end

endmodule
