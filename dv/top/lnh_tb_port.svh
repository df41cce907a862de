class lnh_tb_port;
  int index;
  lnh_tb_ltssm ltssm;
  lnh_tb_pcs pcs;
  lnh_tb_link link;
  lnh_tb_agent agent;
  lnh_tb_sb sb;
  bit hub_side;
  int sent_outside_u0;
  int unsigned last_header_in_at;
  int unsigned first_header_out_at;
  int unsigned tagged_in_at;
  bit ref_configured;
  int unsigned idle_from;
  bit idle_offered;
  int lrty_wait;
  int modes_applied;

  // the hub's link commands as taken from tx_sym_o, before the PCS model can damage them
  int raw_starts;
  int raw_left;
  bit [7:0] raw_bytes[4];
  int unsigned lpma_taken_at;
  int unsigned tx_valid_at;
  lnh_link_req_e last_request;
  int requests_timed;
  int lpma_timed;
  int tx_damage_seen;

  // the partner starts Recovery this many cycles after the next header's last symbol, once
  int recovery_after_header = -1;
  int recovery_countdown = -1;

  // Recovery, or DOWN with cut_down, reported cut_offset cycles after the cycle in which the last symbol of a
  // header is on rx_sym_i (cut_to_hub, header cut_id) or is taken from tx_sym_o (the next header from the hub).
  // Toward the hub an offset of 0 or less is found ahead in the partner's queue, which needs a PCS word in
  // every cycle and no SKP. From the hub it counts words, so -k is the cycle after the word that leaves more
  // than 4k and at most 4 (k + 1) of the header's 16 bytes unsent. With cut_after_lbad the header is the one
  // resent after the next LBAD (toward the hub) or the first after the next LRTY (from the hub).
  bit cut_armed;
  bit cut_to_hub;
  bit cut_down;
  bit cut_after_lbad;
  int cut_offset;
  int unsigned cut_id;
  int cut_countdown = -1;
  int cut_events;
  bit cut_release;
  bit cut_missed;
  bit cut_filled;
  int unsigned cut_last_at;
  int unsigned cut_at;

  function new(int port_index, bit is_host, lnh_tb_sb board, longint unsigned seed, bit behind_hub);
    index = port_index;
    sb = board;
    hub_side = behind_hub;
    ltssm = new();
    pcs = new(seed);
    link = new(port_index, is_host ? "host" : $sformatf("device %0d", port_index));
    link.sb = board;
    if (board != null) board.cov.links[port_index] = link;
    link.ltssm = ltssm;
    link.lmp.sb = board;
    link.lpm.sb = board;
    link.lpm.ltssm = ltssm;
    ltssm.pm = link.lpm;
    agent = new(port_index, is_host, link, board);
    link.agent = agent;
    apply_mode();
  endfunction

  // at once, as before training; port 0 keeps two lanes while it stays at Gen 2
  function void set_speed(bit gen2);
    ltssm.gen2 = gen2;
    ltssm.x2 = ltssm.x2 && gen2;
    ltssm.mode_pending = 0;
    apply_mode();
  endfunction

  // Gen 1x2 is accepted here, for a test of the unsupported mode
  function bit set_mode(bit gen2, bit x2);
    bit now;
    now = ltssm.set_mode(gen2, x2);
    if (now) apply_mode();
    return now;
  endfunction

  function void apply_mode();
    modes_applied = ltssm.mode_changes;
    link.set_mode(ltssm.gen2, ltssm.x2);
    pcs.set_mode(index, ltssm.gen2, ltssm.x2);
  endfunction

  function bit mode_ok();
    return ltssm.mode_ok();
  endfunction

  function void notify(lnh_link_state_e old, lnh_link_state_e state);
    if (sb != null) sb.cov.link_state(index, old, state);
    if (old == LNH_LS_U0) pcs.flush();
    if (old == LNH_LS_U0 && state != LNH_LS_U0) pcs.rx_dpp.leave_u0();
    if (state == LNH_LS_DOWN || state == LNH_LS_POLLING) pcs.rx_dpp.link_down();
    if (state == LNH_LS_U0 && old != LNH_LS_U0) pcs.rx_dpp.enter_u0();
    if (state == LNH_LS_DOWN && ltssm.mode_changes != modes_applied) apply_mode();
    if (state == LNH_LS_U0 && old == LNH_LS_POLLING && sb != null) sb.cov.mode(index, ltssm.gen2, ltssm.x2);
    link.link_state(old, state);
    if (hub_side) begin
      lnh_ref_port(index, int'(state), int'(ltssm.gen2), int'(ltssm.x2));
      if (link.lmp.enabled) lnh_ref_configured(index, int'(link.lmp.hub_configured));
      ref_configured = link.lmp.hub_configured;
      if (state == LNH_LS_DOWN || state == LNH_LS_POLLING) sb.egress_down(index);
    end
  endfunction

  // An LTSSM may act on a U1, U2 or U3 request in the cycle it is raised. The request must therefore follow four
  // cycles with nothing on tx_sym_o, and when the hub started the handshake its LPMA must already be taken.
  function void request_timing(lnh_link_req_e request);
    requests_timed++;
    if (lnh_tb_now - tx_valid_at <= 4) begin
      sb.error($sformatf("port %0d: %s raised at %0d, %0d cycles after a word on tx_sym_o, where 4 idle cycles must pass",
                         index, request.name(), lnh_tb_now, lnh_tb_now - tx_valid_at));
    end
    if (link.lpm.answered_hub) begin
      lpma_timed++;
      if (lpma_taken_at <= link.lpm.lau_sent_at || lpma_taken_at >= lnh_tb_now) begin
        sb.error($sformatf("port %0d: %s raised at %0d before the hub's LPMA had left on tx_sym_o", index,
                           request.name(), lnh_tb_now));
      end
    end
  endfunction

  function void advance(lnh_link_req_e request);
    lnh_link_state_e old;
    if (hub_side && request != last_request && request inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} &&
        ltssm.state == LNH_LS_U0) begin
      request_timing(request);
    end
    last_request = request;
    if (recovery_countdown == 0) ltssm.partner_recovery = 1;
    if (recovery_countdown >= 0) recovery_countdown--;
    if (cut_release && ltssm.state == LNH_LS_DOWN) begin
      ltssm.hold_down = 0;
      cut_release = 0;
    end
    if (cut_armed && cut_to_hub && cut_after_lbad && !cut_filled && cut_ready()) cut_fill();
    if (cut_armed && cut_to_hub && cut_offset <= 0) cut_look_ahead();
    if (cut_countdown == 0) cut_fire();
    if (cut_countdown >= 0) cut_countdown--;
    link.lpm.cycle(request);
    if (ltssm.step(request, old)) notify(old, ltssm.state);
    link.cycle();
    if (hub_side && link.lmp.enabled && link.lmp.hub_configured != ref_configured) begin
      ref_configured = link.lmp.hub_configured;
      lnh_ref_configured(index, int'(ref_configured));
    end
  endfunction

  // Two idle commands ahead of the header, LUP from a device and LDN from the host, place its last symbol deep
  // enough in the queue for three cycles of look-ahead at eight symbols a word.
  function void cut_fill();
    bit [15:0] word;
    word = lnh_tb_lc_word(index == 0 ? LcLdn : LcLup);
    repeat (4) link.inject.push_back(word);
    cut_filled = 1;
  endfunction

  function bit cut_ready();
    return !cut_after_lbad || link.lbad_received + link.lrty_received > cut_events;
  endfunction

  function void cut_fire();
    cut_armed = 0;
    cut_at = lnh_tb_now;
    if (ltssm.state != LNH_LS_U0) begin
      cut_missed = 1;
      return;
    end
    if (cut_down) begin
      ltssm.hold_down = 1;
      cut_release = 1;
    end else begin
      ltssm.partner_recovery = 1;
    end
  endfunction

  // the symbol at position i of the partner's queue is on rx_sym_i i / lanes cycles from now
  function void cut_look_ahead();
    int seq = -1;
    if (!cut_ready() || ltssm.state != LNH_LS_U0) return;
    foreach (link.unacked[i]) if (link.unacked[i].id() == cut_id) seq = int'(link.unacked[i].seq);
    if (seq < 0) return;
    foreach (link.txq[i]) begin
      if (link.txq[i].mark != 5'(seq + 1)) continue;
      if (i / pcs.lanes > -cut_offset) return;
      cut_last_at = lnh_tb_now + 32'(i / pcs.lanes);
      if (i / pcs.lanes < -cut_offset) begin
        cut_armed = 0;
        cut_missed = 1;
        return;
      end
      cut_fire();
      return;
    end
  endfunction

  // a header's last symbol reached the partner from the hub, or body bytes of it so far
  function void cut_from_hub(int body, bit done, int unsigned id);
    if (!cut_armed || cut_to_hub || !cut_ready() || cut_countdown >= 0) return;
    if (done) begin
      if (cut_id != 0 && id != cut_id) return;
      cut_last_at = lnh_tb_now;
      if (cut_offset > 0) begin
        cut_countdown = cut_offset - 1;
      end else begin
        cut_armed = 0;
        cut_missed = 1;
      end
    end else if (cut_offset <= 0 && 16 - body <= 4 * (1 - cut_offset) && 16 - body > -4 * cut_offset) begin
      cut_countdown = 0;
    end
  endfunction

  function lnh_up_rx_sym_t rx_word();
    lnh_up_rx_sym_t word;
    if (ltssm.state != LNH_LS_U0) return '0;
    word = pcs.rx_word(link.txq);
    while (pcs.marks.size() != 0) begin
      bit [4:0] mark;
      mark = pcs.marks.pop_front();
      if (mark == MarkTagged) begin
        tagged_in_at = lnh_tb_now;
        continue;
      end
      if (mark == MarkLgood) begin
        link.lgood_delivered();
        continue;
      end
      if (mark == MarkLbad) begin
        if (link.lbad_in_at == 0) link.lbad_windows++;
        link.lbad_in_at = lnh_tb_now;
        continue;
      end
      last_header_in_at = lnh_tb_now;
      if (cut_armed && cut_to_hub && cut_offset > 0 && cut_ready() && cut_countdown < 0) begin
        foreach (link.unacked[i]) begin
          if (link.unacked[i].id() == cut_id && int'(link.unacked[i].seq) == int'(mark) - 1) begin
            cut_last_at = lnh_tb_now;
            cut_countdown = cut_offset - 1;
          end
        end
      end
      if (recovery_after_header >= 0) begin
        recovery_countdown = recovery_after_header;
        recovery_after_header = -1;
      end
      link.header_in(int'(mark) - 1, link.receiving());
    end
    return word;
  endfunction

  function lnh_up_link_status_t status();
    lnh_up_link_status_t value;
    value.state = ltssm.state;
    value.speed = ltssm.gen2 ? LNH_GEN2 : LNH_GEN1;
    value.lanes = ltssm.x2 ? LNH_X2 : LNH_X1;
    return value;
  endfunction

  // Once per cycle after the take. The hub must offer a word, LUP or LDN on an idle link, within the idle
  // window of the last word taken. A word that the PCS holds back ends the watch until it is taken, and
  // top_idle_stall times the LUP or LDN that falls due behind such a word. An interval that
  // starts within 1,024 cycles of a write of US_CYCLES or IDLE_US is not timed, because the specification does
  // not say when a written value takes effect.
  function void watch(bit valid, bit ready, bit hub_running);
    int unsigned most;
    if (valid) tx_valid_at = lnh_tb_now;
    if (!ready) link.held_cycles++;
    if (link.lbad_in_at == lnh_tb_now) link.lbad_held_at = link.held_cycles;
    link.header_in_taken();
    if (!hub_running || ltssm.state != LNH_LS_U0 || !mode_ok()) begin
      idle_from = 0;
      idle_offered = 0;
      lrty_wait = 0;
      return;
    end

    if (valid && ready) begin
      idle_from = lnh_tb_now;
      idle_offered = 0;
    end else if (valid) begin
      idle_offered = 1;
    end else if (idle_from > link.up_at && idle_from >= lnh_tb_timers_set_at + 1024 && !idle_offered) begin
      most = 32'((lnh_tb_idle_us + 1) * lnh_tb_us_cycles + 8);
      if (lnh_tb_now - idle_from > most) begin
        sb.error($sformatf("port %0d: nothing offered %0d cycles after the word taken at %0d, IDLE_US %0d at %0d cycles a tick allows %0d",
                           index, lnh_tb_now - idle_from, idle_from, lnh_tb_idle_us, lnh_tb_us_cycles, most));
        idle_from = 0;
      end
    end

    // LRTY after an LBAD, once the packet in progress and at most one further header have left, counted in
    // the cycles in which the PCS would take a word
    if (!link.check_replay || link.lbad_in_at == 0) begin
      lrty_wait = 0;
    end else if (link.packet_open()) begin
      lrty_wait = 0;
    end else if (ready) begin
      lrty_wait++;
      if (lrty_wait == LrtyCycles + 1) begin
        sb.error($sformatf("port %0d: no LRTY in %0d cycles with tx_ready_i set after the LBAD that reached the hub at %0d and the packets ahead of it",
                           index, LrtyCycles, link.lbad_in_at));
      end
    end
  endfunction

  function void raw_symbol(lnh_kind_e kind, bit [7:0] data);
    if (raw_left > 0) begin
      if (kind != LNH_K_DATA) begin
        raw_left = 0;
        return;
      end
      raw_bytes[4-raw_left] = data;
      raw_left--;
      if (raw_left == 0 && ({raw_bytes[1][2:0], raw_bytes[0]} == lnh_tb_lpm::LcLpma ||
                            {raw_bytes[3][2:0], raw_bytes[2]} == lnh_tb_lpm::LcLpma)) begin
        lpma_taken_at = lnh_tb_now;
      end
      return;
    end
    if (kind == LNH_K_SLC) begin
      raw_starts++;
    end else begin
      if (kind == LNH_K_EPF && raw_starts == 3) raw_left = 4;
      raw_starts = 0;
    end
  endfunction

  function void take(lnh_up_sym_word_t word, int count);
    lnh_tb_sym_t sym;
    if (ltssm.state != LNH_LS_U0 || !mode_ok()) begin
      sent_outside_u0++;
      if (sent_outside_u0 == 1) begin
        sb.error($sformatf("hub sent a word to port %0d in link state %s at Gen %0dx%0d", index, ltssm.state.name(),
                           ltssm.gen2 ? 2 : 1, ltssm.x2 ? 2 : 1));
      end
      return;
    end
    if (count < 1 || count > pcs.lanes) begin
      sb.error($sformatf("hub sent port %0d a word with count %0d", index, count));
    end
    for (int lane = 0; lane < count && lane < pcs.lanes; lane++) begin
      if (word.kind[lane] == LNH_K_SKP) begin
        sb.error($sformatf("hub sent SKP to port %0d", index));
        continue;
      end
      raw_symbol(word.kind[lane], word.data[lane]);
      if (first_header_out_at == 0 && (word.kind[lane] == LNH_K_SHP || word.kind[lane] == LNH_K_DPHP)) begin
        first_header_out_at = lnh_tb_now;
      end
      sym = pcs.tx_symbol('{kind: word.kind[lane], data: word.data[lane], mark: 5'd0});
      // a damaged LGOOD_n can leave its header counted against the hub's credits
      if (pcs.corrupted_tx != tx_damage_seen) begin
        tx_damage_seen = pcs.corrupted_tx;
        link.given_loose = 1;
      end
      link.rx_sym(sym);
    end
    if (cut_armed && !cut_to_hub) begin
      if (link.header_done_at == lnh_tb_now) cut_from_hub(16, 1, link.header_done_id);
      else if (link.header_bytes_in() >= 0) cut_from_hub(link.header_bytes_in(), 0, 0);
    end
  endfunction
endclass
