module lnh_lmp_tb
  import lnh_pkg::*;
#(
    parameter int unsigned PORT   = 1,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 60000
);

  localparam bit Upstream = PORT == 0;
  localparam int unsigned SubCap = 4;
  localparam int unsigned SubCfg = 5;
  localparam int unsigned SubRsp = 6;

  typedef logic [2:0][31:0] words_t;

  // an lmp handed to the link layer, on its way to the partner and back as LGOOD_n
  typedef struct {
    words_t words;
    bit     reply;
    bit     delivered;
    longint deliver_at;
    longint ack_at;
  } flight_t;

  // an lmp the unit owes, in the order it must appear in the send register
  typedef struct {
    words_t words;
    longint due_edge;
  } owed_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset;
  logic u0_entry;
  lnh_link_state_e link_state;
  lnh_lmp_cfg_t lmp_cfg;
  words_t rx;
  logic rx_valid;
  logic rx_traffic;
  lnh_local_hdr_t tx;
  logic tx_valid;
  logic tx_ready;
  logic tx_ack;
  words_t ctl;
  logic ctl_valid;
  logic ctl_ready;
  words_t up;
  logic up_valid;
  logic up_ready;
  lnh_lmp_state_e state;
  logic config_done;
  logic lmp_drop;

  lnh_lmp #(
      .PORT(PORT)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .link_state_i (link_state),
      .lmp_cfg_i    (lmp_cfg),
      .rx_i         (rx),
      .rx_valid_i   (rx_valid),
      .rx_traffic_i (rx_traffic),
      .tx_o         (tx),
      .tx_valid_o   (tx_valid),
      .tx_ready_i   (tx_ready),
      .tx_ack_i     (tx_ack),
      .ctl_i        (ctl),
      .ctl_valid_i  (ctl_valid),
      .ctl_ready_o  (ctl_ready),
      .up_o         (up),
      .up_valid_o   (up_valid),
      .up_ready_i   (up_ready),
      .state_o      (state),
      .config_done_o(config_done),
      .lmp_drop_o   (lmp_drop)
  );

  always #5 clk = !clk;

  string name = "lmp";
  int errors = 0;
  string first_error;
  longint now = 0;

  task automatic fail(input string reason);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", now, reason);
    errors++;
  endtask

  function automatic int subtype_of(words_t words);
    return int'(words[0][8:5]);
  endfunction

  function automatic bit defined_subtype(int subtype);
    return subtype >= 1 && subtype <= 7;
  endfunction

  // an lmp as the specification lays it out: type 00000b, subtype in dw0 8:5
  function automatic words_t make_lmp(words_t payload, int subtype);
    words_t words;
    words = payload;
    words[0][4:0] = 5'b00000;
    words[0][8:5] = 4'(subtype);
    return words;
  endfunction

  function automatic words_t random_words();
    return {$urandom, $urandom, $urandom};
  endfunction

  // model of the unit, from the port configuration rules

  lnh_lmp_state_e m_state;
  bit m_trained;
  bit m_reply_handed;
  owed_t exchange_owed[$];
  owed_t ctl_owed[$];
  flight_t flight[$];
  bit m_up_full;
  words_t captured[$];
  int expected_drops;
  int seen_drops;
  bit m_tx_valid;
  words_t m_tx_words;
  bit m_tx_is_ctl;

  // partner
  words_t partner_queue[$];
  longint partner_at[$];

  // stimulus state
  lnh_link_state_e applied_state;
  lnh_link_state_e previous_state;
  int state_left;
  bit up_stall;
  int session;

  // inputs applied before the coming edge and handshakes seen then
  bit a_rx_valid;
  bit a_traffic;
  words_t a_rx;
  bit a_ack;
  bit a_tx_handed;
  bit a_up_pop;
  bit a_ctl_take;
  words_t a_ctl;
  bit a_link_reset;
  bit a_u0_entry;

  // coverage
  int completed;
  int ignored_config;
  int early_reply;
  int completed_by_traffic;
  int unknown_dropped;
  int full_dropped;
  int ctl_sent;
  int ctl_discarded;
  int down_mid_exchange;
  int recovery_mid_exchange;
  int rsp_behind_other;
  int ctl_ahead_blocked;
  int resets_in_u0;
  bit retrain;

  function automatic words_t own_payload(int subtype);
    case (subtype)
      SubCap:  return lmp_cfg.cap;
      SubCfg:  return lmp_cfg.cfg;
      default: return lmp_cfg.rsp;
    endcase
  endfunction

  function automatic void partner_send(int subtype, int delay);
    partner_queue.push_back(make_lmp(random_words(), subtype));
    partner_at.push_back(now + longint'(delay));
  endfunction

  // the partner acts on an lmp the hub sent, as the exchange requires
  function automatic void partner_receive(words_t words);
    int subtype;
    subtype = subtype_of(words);
    if (Upstream && subtype == SubCap) partner_send(SubCfg, $urandom_range(40, 1));
    if (!Upstream && subtype == SubCfg) partner_send(SubRsp, $urandom_range(40, 1));
  endfunction

  function automatic void link_went_down();
    if (m_state inside {LNH_LMP_CAP, LNH_LMP_CFG}) down_mid_exchange++;
    m_state = LNH_LMP_IDLE;
    m_reply_handed = 0;
    exchange_owed.delete();
    ctl_discarded += ctl_owed.size();
    ctl_owed.delete();
    flight.delete();
    partner_queue.delete();
    partner_at.delete();
    m_tx_valid = 0;
    m_trained  = 1;
  endfunction

  // the edge that just passed, from the inputs and handshakes of the cycle before it
  task automatic account_edge();
    bit complete;
    bit step;
    bit tx_free;
    bit reply_was_handed;
    int subtype;
    flight_t item;
    owed_t owed;

    complete = 0;
    step = 0;
    reply_was_handed = m_reply_handed;
    tx_free = !m_tx_valid || a_tx_handed;

    if (a_tx_handed) begin
      item.words = m_tx_words;
      item.reply = !m_tx_is_ctl && subtype_of(m_tx_words) != SubCap;
      item.delivered = 0;
      if (Upstream && item.reply && flight.size() != 0) rsp_behind_other++;
      item.deliver_at = now + longint'($urandom_range(30, 4));
      item.ack_at = item.deliver_at + longint'($urandom_range(20, 2));

      // a lost LGOOD_n for the response, made good much later by the advertisement after recovery
      if (Upstream && item.reply && $urandom_range(2) == 0) item.ack_at += 3000;
      if (flight.size() != 0 && item.ack_at < flight[$].ack_at) item.ack_at = flight[$].ack_at;
      flight.push_back(item);
      if (item.reply) m_reply_handed = 1;
      if (m_tx_is_ctl) ctl_sent++;
      m_tx_valid = 0;
    end

    // configuration
    if (a_rx_valid) begin
      subtype = subtype_of(a_rx);
      if (!a_link_reset && m_state == LNH_LMP_CAP && subtype == (Upstream ? SubCfg : SubCap))
        step = 1;
      else if (!a_link_reset && !Upstream && m_state == LNH_LMP_CFG && subtype == SubRsp && reply_was_handed)
        complete = 1;
      else if (subtype inside {SubCap, SubCfg, SubRsp}) ignored_config++;
      if (m_state == LNH_LMP_CFG && subtype == (Upstream ? SubCfg : SubRsp) && !reply_was_handed)
        early_reply++;
    end
    if (a_ack) begin
      item = flight.pop_front();
      if (Upstream && item.reply && m_state == LNH_LMP_CFG && !a_link_reset) complete = 1;
    end

    // on the upstream port a tp, dph or itp after the response was handed over completes the exchange
    if (Upstream && a_traffic && m_state == LNH_LMP_CFG && reply_was_handed && !a_link_reset && !complete) begin
      complete = 1;
      completed_by_traffic++;
    end

    // capture toward the controller's queue
    if (a_up_pop) m_up_full = 0;
    if (a_rx_valid) begin
      if (!defined_subtype(subtype_of(a_rx))) begin
        expected_drops++;
        unknown_dropped++;
      end else if (m_up_full) begin
        expected_drops++;
        full_dropped++;
      end else begin
        captured.push_back(a_rx);
        m_up_full = 1;
      end
    end

    if (a_link_reset) begin
      if (a_ctl_take) ctl_discarded++;
      link_went_down();
    end else begin
      if (a_ctl_take) begin
        owed.words = a_ctl;
        owed.words[0][4:0] = 5'b00000;
        owed.due_edge = now;
        ctl_owed.push_back(owed);
      end
      if (a_u0_entry && m_state == LNH_LMP_IDLE && m_trained) begin
        m_state = LNH_LMP_CAP;
        owed.words = make_lmp(own_payload(SubCap), SubCap);
        owed.due_edge = now;
        exchange_owed.push_back(owed);
      end else if (step) begin
        m_state = LNH_LMP_CFG;
        subtype = Upstream ? SubRsp : SubCfg;
        owed.words = make_lmp(own_payload(subtype), subtype);
        owed.due_edge = now;
        exchange_owed.push_back(owed);
      end else if (complete) begin
        m_state = LNH_LMP_DONE;
        completed++;
      end
    end

    // the send register loads at the first free edge after an lmp is owed, the exchange first
    if (!a_link_reset && tx_free) begin
      if (exchange_owed.size() != 0 && exchange_owed[0].due_edge < now) begin
        m_tx_words  = exchange_owed.pop_front().words;
        m_tx_valid  = 1;
        m_tx_is_ctl = 0;
        if (ctl_owed.size() != 0 && ctl_owed[0].due_edge < now) ctl_ahead_blocked++;
      end else if (ctl_owed.size() != 0 && ctl_owed[0].due_edge < now) begin
        m_tx_words  = ctl_owed.pop_front().words;
        m_tx_valid  = 1;
        m_tx_is_ctl = 1;
      end
    end
  endtask

  // registered outputs after the edge
  task automatic compare_registered();
    if (state !== m_state) fail($sformatf("state %s, expected %s", state.name(), m_state.name()));
    if (tx_valid !== m_tx_valid)
      fail($sformatf("tx_valid %0b, expected %0b", tx_valid, m_tx_valid));
    else if (tx_valid && tx.hdr !== m_tx_words)
      fail($sformatf("tx %h, expected %h (subtype %0d)", tx.hdr, m_tx_words, subtype_of(m_tx_words)
           ));
    if (tx_valid && (tx.dl || tx.itp || tx.stamp != '0)) fail("tx carries dl, itp or a stamp");
    if (up_valid !== m_up_full) fail($sformatf("up_valid %0b, expected %0b", up_valid, m_up_full));
    else if (up_valid && up !== captured[0]) fail($sformatf("up %h, expected %h", up, captured[0]));
    if (ctl_ready !== (ctl_owed.size() == 0))
      fail($sformatf("ctl_ready %0b with %0d controller lmps held", ctl_ready, ctl_owed.size()));
    if (lmp_drop) seen_drops++;
  endtask

  // link state sequence: down, polling, then u0 with excursions and now and then a fall to down
  task automatic drive_link();
    previous_state = applied_state;
    if (state_left > 0) begin
      state_left--;
      return;
    end
    case (applied_state)
      LNH_LS_DOWN: begin
        applied_state = LNH_LS_POLLING;
        state_left = $urandom_range(6, 1);
      end
      LNH_LS_POLLING: begin
        applied_state = LNH_LS_U0;
        state_left = $urandom_range(60, 1);
      end
      LNH_LS_U0: begin
        int unsigned pick;
        pick = $urandom_range(99);
        if (pick < 3 || retrain) begin
          retrain = 0;
          applied_state = LNH_LS_DOWN;
          state_left = $urandom_range(20, 2);
        end else if (pick < 15) begin
          applied_state = LNH_LS_RECOVERY;
          state_left = $urandom_range(15, 1);
          if (m_state inside {LNH_LMP_CAP, LNH_LMP_CFG}) recovery_mid_exchange++;
        end else if (pick < 22) begin
          applied_state = lnh_link_state_e'($urandom_range(LNH_LS_U3, LNH_LS_U1));
          state_left = $urandom_range(25, 1);
        end else begin
          state_left = $urandom_range(80, 1);
        end
      end
      LNH_LS_U1, LNH_LS_U2, LNH_LS_U3: begin
        applied_state = LNH_LS_RECOVERY;
        state_left = $urandom_range(6, 1);
      end
      default: begin
        applied_state = $urandom_range(9) == 0 ? LNH_LS_DOWN : LNH_LS_U0;
        state_left = $urandom_range(40, 1);
      end
    endcase
  endtask

  // payload registers change while the link is down, so each lmp has one expected value
  task automatic drive_registers();
    if (applied_state != LNH_LS_DOWN || $urandom_range(3) != 0) return;
    if ($urandom_range(3) == 0) lmp_cfg = '0;
    else lmp_cfg = {random_words(), random_words(), random_words()};
  endtask

  task automatic drive_partner();
    int unsigned pick;
    rx_valid = 1'b0;
    rx = random_words();
    if (applied_state != LNH_LS_U0) return;

    // the partner runs its own side of the exchange after every training
    if (previous_state == LNH_LS_POLLING) partner_send(SubCap, $urandom_range(30, 2));

    // hub lmps reach the partner, and come back acknowledged
    for (int i = 0; i < flight.size(); i++) begin
      if (!flight[i].delivered && flight[i].deliver_at <= now) begin
        flight[i].delivered = 1;
        partner_receive(flight[i].words);
      end
    end

    // stray lmps of every subtype, the configuration ones out of order as well
    pick = $urandom_range(999);
    if (pick < 12) partner_send($urandom_range(15), $urandom_range(5));

    // and more of them while an exchange is under way, before and after the reply is handed over
    if (m_state inside {LNH_LMP_CAP, LNH_LMP_CFG} && pick >= 900) begin
      partner_send($urandom_range(SubRsp, SubCap), 0);
    end

    if (partner_queue.size() != 0 && partner_at[0] <= now && $urandom_range(3) != 0) begin
      rx = partner_queue.pop_front();
      void'(partner_at.pop_front());
      rx_valid = 1'b1;
    end
  endtask

  // a core reset with the link in U0: the unit starts nothing until the link has been retrained
  task automatic core_reset();
    resets_in_u0++;
    rst_n = 1'b0;
    link_went_down();
    m_trained = 0;
    m_up_full = 0;
    captured.delete();
    {rx_valid, rx_traffic, tx_ready, tx_ack, ctl_valid} = '0;
    {a_rx_valid, a_traffic, a_ack, a_tx_handed, a_up_pop, a_ctl_take, a_link_reset} = '0;
    repeat (3) @(negedge clk);
    now += 3;
    rst_n = 1'b1;
    u0_entry = 1'b1;
    a_u0_entry = 1'b1;
    previous_state = LNH_LS_U0;
    retrain = 1;
    state_left = $urandom_range(30, 1);
  endtask

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));
    link_state = LNH_LS_DOWN;
    applied_state = LNH_LS_DOWN;
    previous_state = LNH_LS_DOWN;
    state_left = 4;
    lmp_cfg = '0;
    rx = '0;
    rx_valid = 1'b0;
    rx_traffic = 1'b0;
    tx_ready = 1'b0;
    tx_ack = 1'b0;
    ctl = '0;
    ctl_valid = 1'b0;
    up_ready = 1'b0;
    link_reset = 1'b1;
    u0_entry = 1'b0;
    up_stall = 0;
    m_state = LNH_LMP_IDLE;
    m_trained = 0;
    retrain = 0;
    m_up_full = 0;
    m_tx_valid = 0;
    {a_rx_valid, a_traffic, a_ack, a_tx_handed, a_up_pop, a_ctl_take, a_link_reset, a_u0_entry} = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now++;
      account_edge();
      compare_registered();

      if (applied_state == LNH_LS_U0 && !retrain && $urandom_range(4999) == 0) begin
        core_reset();
        continue;
      end

      // inputs for the next edge
      drive_link();
      drive_registers();
      link_state = applied_state;
      link_reset = !lnh_link_up(applied_state);
      u0_entry   = applied_state == LNH_LS_U0 && previous_state != LNH_LS_U0;
      drive_partner();

      // the scheduler takes lmps in u0 only, and tx_replay keeps at most eight headers
      tx_ready = applied_state == LNH_LS_U0 && flight.size() < 8 && $urandom_range(3) != 0;

      // the partner's other headers, as the router takes them
      rx_traffic = applied_state == LNH_LS_U0 && $urandom_range(99) == 0;
      tx_ack = applied_state == LNH_LS_U0 && flight.size() != 0 && flight[0].delivered &&
          flight[0].ack_at <= now;

      // the controller's queue stalls for long stretches now and then
      if ($urandom_range(499) == 0) up_stall = !up_stall;
      up_ready = !up_stall && $urandom_range(3) != 0;

      // controller lmps now and then, and often in the cycle an exchange starts
      if (!ctl_valid || ctl_ready) begin
        ctl_valid = $urandom_range(149) == 0 || (u0_entry && $urandom_range(1) == 0);
        ctl = random_words();
        ctl[0][8:5] = 4'($urandom_range(7, 1));
      end

      #1;
      // the combinational output follows this cycle's lmp or acknowledgment
      begin
        bit expect_done;
        expect_done = !link_reset && (m_state == LNH_LMP_DONE ||
            (!Upstream && m_state == LNH_LMP_CFG && rx_valid && subtype_of(rx) == SubRsp &&
            m_reply_handed) || (Upstream && m_state == LNH_LMP_CFG && tx_ack && flight[0].reply) ||
            (Upstream && m_state == LNH_LMP_CFG && rx_traffic && m_reply_handed));
        if (config_done !== expect_done)
          fail($sformatf(
               "config_done %0b, expected %0b in %s", config_done, expect_done, m_state.name()));
      end

      a_rx_valid = rx_valid;
      a_traffic = rx_traffic;
      a_rx = rx;
      a_ack = tx_ack;
      a_tx_handed = tx_valid && tx_ready;
      a_up_pop = up_valid && up_ready;
      a_ctl_take = ctl_valid && ctl_ready;
      a_ctl = ctl;
      a_link_reset = link_reset;
      a_u0_entry = u0_entry;
      if (a_up_pop && captured.size() != 0) void'(captured.pop_front());
    end

    @(negedge clk);
    now++;
    account_edge();
    compare_registered();
    if (seen_drops != expected_drops)
      fail($sformatf("%0d lmp drops counted, expected %0d", seen_drops, expected_drops));

    if (completed < 20) fail($sformatf("only %0d configurations completed", completed));
    if (ignored_config == 0) fail("no out-of-order configuration lmp");
    if (early_reply == 0) fail("no configuration lmp while the reply was still owed");
    if (unknown_dropped == 0) fail("no reserved subtype received");
    if (full_dropped == 0) fail("no lmp found the capture entry full");
    if (ctl_sent == 0) fail("no controller lmp sent");
    if (ctl_discarded == 0) fail("no controller lmp discarded by a link down");
    if (down_mid_exchange == 0) fail("no link down during an exchange");
    if (recovery_mid_exchange == 0) fail("no recovery during an exchange");
    if (ctl_ahead_blocked == 0) fail("no exchange lmp went ahead of a waiting controller lmp");
    if (resets_in_u0 == 0) fail("no core reset with the link in U0");
    if (Upstream && completed_by_traffic == 0)
      fail("no exchange completed by a header from the host");
    if (Upstream && rsp_behind_other == 0) fail("no response acknowledged behind another lmp");

    $display(
        "%s: %0d configured, %0d out of order, %0d reserved, %0d full, %0d controller sent, %0d discarded",
        name, completed, ignored_config, unknown_dropped, full_dropped, ctl_sent, ctl_discarded);
    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(10 * (CYCLES + 1000));
    $display("FAIL %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
