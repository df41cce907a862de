typedef class lnh_tb_agent;

class lnh_tb_link;
  int port;
  string name;
  bit gen2 = 1;
  bit x2;
  bit up;
  lnh_tb_sb sb;
  lnh_tb_agent agent;
  lnh_tb_ltssm ltssm;
  lnh_tb_lmp lmp;
  lnh_tb_lpm lpm;

  // transmit state
  lnh_tb_sym_t txq[$];
  lnh_tb_packet outq_t1[$];
  lnh_tb_packet outq_t2[$];
  lnh_tb_packet unacked[$];
  bit replay_active;
  int replay_index;
  bit [3:0] tx_seq;
  int remote[2];
  int remote_letter[2];
  bit awaiting_entry;
  bit [10:0] ackq[$];
  int lrty_pending;
  int lcrd_pending[2];
  int lcrd_letter[2];
  bit [15:0] inject[$];
  int pending_timer;
  bit pending_stopped;
  int pending_limit = 12 * CyclesPerUs;
  bit hold_credits;
  bit [10:0] pmq[$];
  bit pm_gate;
  int mark_byte;
  bit pause_next_dpp;
  bit paused;
  bit back_to_back;
  int credit_max = LNH_MAX_CREDITS;
  int seq_window = 15;

  // credits the hub has given since the entry to U0, less those spent on them, against its buffers
  int given[2];
  int forged_spent;
  bit given_loose;
  int given_peak[2];
  int given_checks;
  int advertisements;

  // in the loopback of the models the other end is a model, whose own receive buffers bound the credits
  lnh_tb_link loop_peer;

  // the last header from the hub whose 16 bytes are in
  int unsigned header_done_at;
  int unsigned header_done_id;

  // receive state
  int capacity[2] = '{4, 4};
  int free_buffers[2] = '{4, 4};
  int unsigned release_at[$];
  int release_pool[$];
  int process_cycles = 20;
  bit [3:0] rx_expect;
  bit ignoring;
  int fail_count;
  int rx_state;
  lnh_tb_sym_t rx_window[$];
  lnh_tb_sym_t rx_body[$];
  bit rx_dph_start;
  byte unsigned held_bytes[16];
  bit held_kerr;
  bit dpp_pending;
  lnh_tb_packet dpp_owner;
  int unsigned rx_last_at;
  int unsigned up_at;
  int unsigned window_at[$];
  int unsigned window_prev[$];
  int unsigned window_held[$];
  int unsigned set_at;
  int unsigned set_prev;
  int unsigned set_held;

  // cycles in which the hub's PCS took no word, counted by the port
  int unsigned held_cycles;

  // fault hooks, each used once
  int rx_corrupt_headers;
  int rx_corrupt_resends;
  int rx_drop_lgood = -1;
  int tx_drop_lgood = -1;
  int tx_drop_lrty;
  int tx_damage_copies;
  int tx_corrupt_resend = -1;
  int tx_seq_ahead;
  int hold_lgood;
  bit hold_acks;
  bit [10:0] held_acks[$];

  // the hub's sequence window as seen from here, LGOODs counted as they reach the hub
  bit entry_lgood_unmarked;
  int window_headers;
  int window_lgoods;
  int window_peak;
  int window_full;

  // statistics
  int headers_sent;
  int headers_received;
  int resends;
  int replays;
  int lbad_sent;
  int lbad_received;
  int lbad_during_replay;
  int lrty_sent;
  int lrty_received;
  int hdr_errors;
  int seq_errors;
  int lcmd_drops;
  int lgood_errors;
  int lcrd_errors;
  int recovery_requests;
  int timer_expiries;
  int credit_overruns;
  int max_remote[2];
  int unsigned last_lgood_at;
  int unsigned header_in_at[16];
  bit header_in_busy[16];
  int ack_worst;
  int ack_worst_idle;
  int ack_samples;
  bit measure_acks;
  int lbad_worst;
  int lbad_samples;
  bit measure_lbad;
  int idle_commands;
  int unsigned idle_gaps[$];
  bit record_idle;
  int rx_classes[$];
  int unsigned rx_ids[$];
  int unsigned rx_times[$];
  bit record_classes;
  int header_in_now[$];
  bit header_in_open[16];
  int ack_limit;
  int ack_open_worst;
  int ack_open_samples;
  int lbad_open_worst;
  int lbad_open_samples;

  // one received header and its DPP, for a test that follows a single packet
  int unsigned watch_id;
  int watch_headers;
  int watch_dpp_status;

  // the resend after an LBAD of this partner
  bit check_replay;
  bit replay_recording;
  bit [3:0] replay_seq[$];
  int unsigned replay_ids[$];
  bit replay_dpp[$];
  int unsigned replay_dpp_id;
  bit replay_dpp_open;
  int replays_checked;
  int unsigned lbad_in_at;
  int unsigned lbad_held_at;
  int lbad_starts;
  int lbad_start_worst;
  int lrty_samples;
  int lbad_windows;

  localparam int RxIdle = 0;
  localparam int RxHeader = 1;
  localparam int RxReplica = 2;
  localparam int RxCommand = 3;
  localparam int RxData = 4;

  function new(int port_index, string link_name);
    port = port_index;
    name = link_name;
    lmp = new(port_index, link_name);
    lpm = new(port_index, link_name);
    lpm.link = this;
  endfunction

  function int modulus();
    return gen2 ? 16 : 8;
  endfunction

  function void set_mode(bit gen2_mode, bit x2_mode);
    gen2 = gen2_mode;
    x2 = x2_mode;
    capacity = '{lnh_ref_credit_max(int'(x2)), lnh_ref_credit_max(int'(x2))};
    if (!up) free_buffers = capacity;
  endfunction

  function bit mode_ok();
    return lnh_ref_mode_ok(int'(gen2), int'(x2)) != 0;
  endfunction

  // both copies of an LCRD with any letter, outside the own letter order
  function void send_lcrd(int cls, int letter);
    bit [15:0] word;
    word = lnh_tb_lc_word(LcLcrd | {7'd0, 1'(cls), 3'(letter)});
    inject.push_back(word);
    inject.push_back(word);
  endfunction

  function bit [3:0] seq_next(bit [3:0] seq);
    return 4'((int'(seq) + 1) % modulus());
  endfunction

  function int pool_of(lnh_tb_packet packet);
    return gen2 ? packet.cls : 0;
  endfunction

  // a credit the hub did not give was placed in remote by a test
  function void spend(lnh_tb_packet packet, int pool);
    remote[pool]--;
    packet.charged = 1;
    packet.backed = given[pool] > 0;
    if (given[pool] > 0) given[pool]--;
    else forged_spent++;
  endfunction

  function int charged_in(int pool);
    int total = 0;
    foreach (unacked[i]) if (unacked[i].backed && pool_of(unacked[i]) == pool) total++;
    return total;
  endfunction

  // Every credit the partner holds stands for a free buffer of that class. The headers sent on them are not
  // added, because a buffer can be freed and its LCRD_x sent before the LGOOD_n of its header arrives, so their
  // sum is only reported.
  function void check_given(int pool);
    int buffers;
    int charged;
    buffers = loop_peer != null ? loop_peer.capacity[pool] : lnh_ref_hub_credits(port, int'(gen2), pool);
    charged = given_loose ? 0 : charged_in(pool);
    given_checks++;
    if (given[pool] + charged > given_peak[pool]) given_peak[pool] = given[pool] + charged;
    if (sb == null) return;
    if (given[pool] < 0) sb.error($sformatf("%s: the hub's credits of class %0d fell to %0d", name, pool + 1, given[pool]));
    if (given[pool] > buffers) begin
      sb.error($sformatf("%s: the hub gave LCRD_x for %0d buffers of class %0d at Gen %0dx%0d, where the hub has %0d",
                         name, given[pool], pool + 1, gen2 ? 2 : 1, x2 ? 2 : 1, buffers));
    end
  endfunction

  // The hub's advertisement names the last header it received correctly. That is the one before the oldest
  // unacknowledged header, or an unacknowledged header that reached the hub whole.
  function void check_advertisement(bit [3:0] seq, int found);
    bit [3:0] previous;
    advertisements++;
    previous = 4'(((unacked.size() != 0 ? int'(unacked[0].seq) : int'(tx_seq)) + modulus() - 1) % modulus());
    if (seq == previous || (found >= 0 && unacked[found].in_at.size() != 0)) return;
    if (sb != null) begin
      sb.error($sformatf("%s: the hub's advertisement LGOOD_%0d names %s, where the last header acknowledged is %0d",
                         name, seq, found < 0 ? "no header of the window" : "a header that never reached it whole",
                         previous));
    end
  endfunction

  function void request_recovery();
    recovery_requests++;
    if (ltssm != null) ltssm.partner_recovery = 1;
  endfunction

  // symbol output

  function void push_sym(lnh_kind_e kind, bit [7:0] data, bit [4:0] mark = 0);
    txq.push_back('{kind: kind, data: data, mark: mark});
  endfunction

  function void push_set(lnh_kind_e kind);
    repeat (3) push_sym(kind, 8'h00);
    push_sym(LNH_K_EPF, 8'h00);
  endfunction

  function void push_command(bit [15:0] first, bit [15:0] second, bit [4:0] mark = 5'd0);
    if (sb != null) sb.cov.copies(port, first, second);
    push_set(LNH_K_SLC);
    push_sym(LNH_K_DATA, first[7:0]);
    push_sym(LNH_K_DATA, first[15:8]);
    push_sym(LNH_K_DATA, second[7:0]);
    push_sym(LNH_K_DATA, second[15:8], mark);
  endfunction

  function void push_packet(lnh_tb_packet packet, bit first);
    bit [31:0] words[4];
    byte unsigned bytes[16];
    lnh_kind_e kinds[16];
    bit [15:0] lcw;
    bit [10:0] info;
    bit [15:0] replica;
    int fault;
    int unsigned crc;
    bit [31:0] field;

    fault = first ? packet.fault : FaultNone;
    // the resend after tx_corrupt_resend others fails its CRC-16
    if (!first && tx_corrupt_resend >= 0) begin
      if (tx_corrupt_resend == 0) fault = FaultHeaderCrc;
      tx_corrupt_resend--;
    end
    info = packet.lcw_info();
    // the next new header carries the sequence number after its own, with a good CRC-5
    if (first && tx_seq_ahead > 0) begin
      tx_seq_ahead--;
      info[3:0] = seq_next(packet.seq);
    end
    lcw = lnh_tb_lc_word(info);
    words[0] = packet.dw0;
    words[1] = packet.dw1;
    words[2] = packet.dw2;
    words[3] = {lcw, 16'(lnh_ref_crc16(packet.dw0, packet.dw1, packet.dw2))};
    for (int i = 0; i < 16; i++) begin
      bytes[i] = words[i/4][8*(i%4)+:8];
      kinds[i] = LNH_K_DATA;
    end

    case (fault)
      FaultHeaderCrc: bytes[9] ^= 8'h04;
      FaultLength: begin
        bytes[6] ^= 8'h01;
        if (gen2 && packet.has_dpp() && sb != null) sb.cov.length_hit(port);
      end
      FaultLcwCrc: bytes[14] ^= 8'h01;
      FaultTypeBit: bytes[0] ^= 8'h04;
      FaultDeferBit: bytes[15] ^= 8'h04;
      FaultHeaderKind: kinds[5] = LNH_K_EDB;
      default: ;
    endcase

    push_set((gen2 && packet.has_dpp()) ? LNH_K_DPHP : LNH_K_SHP);
    if (fault == FaultStartSet) begin
      txq[txq.size()-4].kind = LNH_K_DATA;
      txq[txq.size()-3].kind = LNH_K_DATA;
    end
    for (int i = 0; i < 16; i++) push_sym(kinds[i], bytes[i], i == 15 ? 5'(packet.seq) + 5'd1 : 5'd0);
    if (!packet.has_dpp()) return;

    if (gen2) begin
      replica = {5'(lnh_ref_crc5(32'(packet.data.size()))), 11'(packet.data.size())};
      repeat (2) begin
        push_sym(LNH_K_DATA, replica[7:0]);
        push_sym(LNH_K_DATA, replica[15:8]);
      end
    end

    // the DPP is held back and the partner sends nothing more until the link leaves U0
    if (first && pause_next_dpp) begin
      pause_next_dpp = 0;
      paused = 1;
      return;
    end

    push_set(LNH_K_SDP);
    crc = lnh_ref_crc32_start();
    foreach (packet.data[i]) begin
      crc = lnh_ref_crc32_byte(crc, packet.data[i]);
      push_sym(LNH_K_DATA, (fault == FaultDppData && i == 0) ? ~packet.data[i] : packet.data[i],
               (first && i + 1 == mark_byte) ? MarkTagged : 5'd0);
    end
    field = lnh_ref_crc32_field(crc);
    if (fault == FaultDppData && packet.data.size() == 0) field ^= 32'h1;
    for (int i = 0; i < 4; i++) begin
      push_sym(LNH_K_DATA, field[8*i+:8], (first && packet.data.size() + i + 1 == mark_byte) ? MarkTagged : 5'd0);
    end
    push_set(fault == FaultDppAbort ? LNH_K_EDB : LNH_K_END);
  endfunction

  // a flipped crc bit makes a copy fail its check
  function void emit_command(bit [15:0] word);
    if (word[10:4] == 0 && tx_drop_lgood == int'(word[3:0])) begin
      if (sb != null) sb.cov.lgood_lost(port, 1, int'(word[3:0]));
      tx_drop_lgood = -1;
      entry_lgood_unmarked = 0;
      push_command(word ^ 16'h0800, word ^ 16'h1000);
    end else if (word[10:0] == LcLrty && tx_drop_lrty > 0) begin
      tx_drop_lrty--;
      push_command(word ^ 16'h0800, word ^ 16'h1000);
    end else if (tx_damage_copies > 0) begin
      tx_damage_copies--;
      push_command(word ^ 16'h0800, word, command_mark(word));
    end else begin
      push_command(word, word, word[10:0] == LcLbad ? MarkLbad : command_mark(word));
    end
  endfunction

  // LGOODs that reach the hub are marked, all but the one of the entry to U0
  function bit [4:0] command_mark(bit [15:0] word);
    if (!lnh_tb_lc_ok(word) || word[10:4] != 0) return 5'd0;
    if (entry_lgood_unmarked) begin
      entry_lgood_unmarked = 0;
      return 5'd0;
    end
    return MarkLgood;
  endfunction

  // one transmit decision at a packet boundary
  function bit send_next();
    lnh_tb_packet packet;
    bit [15:0] word;
    bit [15:0] second;
    int pool;

    if (inject.size() >= 2) begin
      word = inject.pop_front();
      second = inject.pop_front();
      if (word[10:0] == LcLbad) push_command(word, second, MarkLbad);
      else push_command(word, second, command_mark(lnh_tb_lc_ok(word) ? word : second));
      return 1;
    end
    if (back_to_back && !awaiting_entry && !replay_active && send_header()) return 1;
    if (ackq.size() != 0) begin
      emit_command(lnh_tb_lc_word(ackq.pop_front()));
      return 1;
    end
    if (lrty_pending != 0) begin
      lrty_pending--;
      lrty_sent++;
      emit_command(lnh_tb_lc_word(LcLrty));
      return 1;
    end
    for (int c = 0; c < 2 && !hold_credits; c++) begin
      if (lcrd_pending[c] != 0) begin
        lcrd_pending[c]--;
        if (lcrd_pending[c] == 0 && free_buffers[c] == capacity[c] && sb != null) sb.cov.credits(port, 1, c, 1);
        if (sb != null) sb.cov.letter(port, 1, c, lcrd_letter[c]);
        emit_command(lnh_tb_lc_word(LcLcrd | {7'd0, 1'(c), 3'(lcrd_letter[c])}));
        lcrd_letter[c] = (lcrd_letter[c] + 1) % credit_max;
        return 1;
      end
    end
    if (pmq.size() != 0) begin
      word = lnh_tb_lc_word(pmq.pop_front());
      if (lpm.take_loss(word[10:0])) push_command(word ^ 16'h0800, word ^ 16'h1000);
      else emit_command(word);
      return 1;
    end
    if (awaiting_entry) return 0;

    if (replay_active) begin
      if (replay_index < unacked.size()) begin
        packet = unacked[replay_index];
        pool = pool_of(packet);
        if (!packet.charged) begin
          if (remote[pool] == 0) return 0;
          spend(packet, pool);
          if (remote[pool] == 0 && sb != null) sb.cov.credits(port, 0, pool, 0);
        end
        packet.dl = 1;
        push_packet(packet, 0);
        replay_index++;
        resends++;
        if (pending_stopped) begin
          pending_stopped = 0;
          pending_timer = 0;
        end
        return 1;
      end
      replay_active = 0;
    end

    if (unacked.size() >= seq_window || pm_gate) return 0;
    packet = lmp.next_ready();
    if (packet != null && remote[0] != 0) begin
      spend(packet, 0);
      lmp.taken(packet);
      packet.seq = tx_seq;
      packet.dl = 0;
      tx_seq = seq_next(tx_seq);
      if (unacked.size() == 0) pending_timer = 0;
      unacked.push_back(packet);
      packet.sent_at = lnh_tb_now;
      push_packet(packet, 1);
      return 1;
    end
    return send_header();
  endfunction

  // a new header from the traffic queues, within the window and the credits
  function bit send_header();
    lnh_tb_packet packet;
    int pool;
    if (unacked.size() >= seq_window || pm_gate) return 0;
    if (!lmp.may_send_traffic()) return 0;
    for (int c = 0; c < 2; c++) begin
      if (c == 0 && outq_t1.size() == 0) continue;
      if (c == 1 && outq_t2.size() == 0) continue;
      packet = (c == 0) ? outq_t1[0] : outq_t2[0];
      pool = pool_of(packet);
      if (remote[pool] == 0) continue;
      if (c == 0) void'(outq_t1.pop_front());
      else void'(outq_t2.pop_front());
      spend(packet, pool);
      if (remote[pool] == 0 && sb != null) sb.cov.credits(port, 0, pool, 0);
      packet.seq = tx_seq;
      packet.dl = 0;
      tx_seq = seq_next(tx_seq);
      if (unacked.size() == 0) pending_timer = 0;
      unacked.push_back(packet);
      packet.sent_at = lnh_tb_now;
      headers_sent++;
      if (sb != null) sb.sent(port, packet);
      push_packet(packet, 1);
      return 1;
    end
    return 0;
  endfunction

  // the last byte of header seq went to the hub in this cycle
  function void header_in(int seq, bit busy);
    if (sb != null) sb.cov.header_done(port, 1);
    header_in_at[seq] = lnh_tb_now;
    header_in_busy[seq] = busy;
    if (header_in_now.size() < 16) header_in_now.push_back(seq);
    foreach (unacked[i]) if (int'(unacked[i].seq) == seq) unacked[i].in_at.push_back(lnh_tb_now);
  endfunction

  function int header_bytes_in();
    return rx_state == RxHeader ? rx_body.size() : -1;
  endfunction

  function int dpp_bytes_in();
    return rx_state == RxData ? rx_body.size() : 0;
  endfunction

  function bit receiving();
    return rx_state != RxIdle || dpp_pending;
  endfunction

  // The hub's transmit side is inside a header or a DP, from the first symbol of its start set to the last
  // symbol of its DPP. Link commands do not count.
  function bit packet_open();
    if (rx_state inside {RxHeader, RxReplica, RxData} || dpp_pending) return 1;
    foreach (rx_window[i]) if (rx_window[i].kind inside {LNH_K_SHP, LNH_K_DPHP, LNH_K_SDP}) return 1;
    return 0;
  endfunction

  // called once the words of this cycle are taken, so that a start set taken in the cycle of a header's last
  // symbol counts as a packet in progress
  function void header_in_taken();
    foreach (header_in_now[i]) header_in_open[header_in_now[i]] = packet_open();
    header_in_now.delete();
  endfunction

  function void release_acks();
    hold_acks = 0;
    foreach (held_acks[i]) ackq.push_back(held_acks[i]);
    held_acks.delete();
  endfunction

  function void queue(lnh_tb_packet packet);
    if (packet.cls == 0) outq_t1.push_back(packet);
    else outq_t2.push_back(packet);
  endfunction

  function int backlog();
    return outq_t1.size() + outq_t2.size() + unacked.size();
  endfunction

  function void cycle();
    while (release_at.size() != 0 && release_at[0] <= lnh_tb_now) begin
      int pool;
      void'(release_at.pop_front());
      pool = release_pool.pop_front();
      free_buffers[pool]++;
      if (up) lcrd_pending[pool]++;
    end
    if (!up) return;

    if ((unacked.size() != 0 || awaiting_entry) && !pending_stopped) begin
      pending_timer++;
      if (pending_timer > pending_limit) begin
        timer_expiries++;
        pending_timer = 0;
        request_recovery();
      end
    end

    if (paused) return;
    for (int guard = 0; guard < 8 && txq.size() < 24; guard++) begin
      if (!send_next()) break;
    end
  endfunction

  // link state

  function void reset_layer();
    foreach (unacked[i]) if (sb != null) sb.ingress_lost(port, unacked[i]);
    if (agent != null) agent.link_lost(unacked);
    unacked.delete();
    txq.delete();
    ackq.delete();
    inject.delete();
    pmq.delete();
    release_at.delete();
    release_pool.delete();
    tx_seq = 0;
    rx_expect = 0;
    remote = '{0, 0};
    remote_letter = '{0, 0};
    given = '{0, 0};
    given_loose = 0;
    lcrd_pending = '{0, 0};
    lcrd_letter = '{0, 0};
    free_buffers = capacity;
    lrty_pending = 0;
    ignoring = 0;
    fail_count = 0;
    replay_active = 0;
    awaiting_entry = 0;
    pending_stopped = 0;
  endfunction

  function void rx_reset();
    rx_state = RxIdle;
    rx_window.delete();
    rx_body.delete();
    if (dpp_owner != null) finish_dpp(DppLost);
    dpp_pending = 0;
  endfunction

  function void link_state(lnh_link_state_e old, lnh_link_state_e state);
    if (lnh_tb_debug) $display("%0d %s link %s -> %s", lnh_tb_now, name, old.name(), state.name());
    if (old == LNH_LS_U0 && state != LNH_LS_U0) begin
      up = 0;
      txq.delete();
      pmq.delete();
      paused = 0;
      replay_recording = 0;
      replay_seq.delete();
      replay_ids.delete();
      replay_dpp.delete();
      replay_dpp_open = 0;
      lbad_in_at = 0;
      rx_reset();
    end
    if (state == LNH_LS_DOWN || state == LNH_LS_POLLING) begin
      reset_layer();
      lmp.link_down();
    end
    lpm.link_state(old, state);
    if (state == LNH_LS_U0 && old != LNH_LS_U0) enter_u0();
    if (state == LNH_LS_U0 && old == LNH_LS_POLLING && mode_ok()) lmp.trained();
  endfunction

  function void enter_u0();
    if (!mode_ok()) return;
    up = 1;
    credit_max = lnh_ref_credit_max(int'(x2));
    seq_window = lnh_ref_seq_window(int'(gen2));
    window_headers = 0;
    window_lgoods = 0;
    entry_lgood_unmarked = 1;
    up_at = lnh_tb_now;
    rx_last_at = lnh_tb_now;
    rx_reset();
    ignoring = 0;
    fail_count = 0;
    replay_active = 0;
    pending_stopped = 0;
    pending_timer = 0;
    lrty_pending = 0;
    ackq.delete();
    held_acks.delete();
    hold_acks = 0;
    ackq.push_back(LcLgood | 11'((int'(rx_expect) + modulus() - 1) % modulus()));
    lcrd_pending[0] = free_buffers[0];
    lcrd_pending[1] = gen2 ? free_buffers[1] : 0;
    lcrd_letter = '{0, 0};
    remote = '{0, 0};
    remote_letter = '{0, 0};
    given = '{0, 0};
    given_loose = 0;
    foreach (unacked[i]) begin
      unacked[i].charged = 0;
      unacked[i].backed = 0;
    end
    awaiting_entry = 1;
  endfunction

  // receive

  function void rx_word(lnh_up_sym_word_t word, int count);
    for (int lane = 0; lane < count; lane++) begin
      if (word.kind[lane] != LNH_K_SKP) rx_sym('{kind: word.kind[lane], data: word.data[lane], mark: 5'd0});
    end
  endfunction

  function void rx_sym(lnh_tb_sym_t sym);
    int size;
    int set;
    int unsigned previous;
    if (!up) return;
    previous = rx_last_at;
    rx_last_at = lnh_tb_now;
    case (rx_state)
      RxIdle: begin
        rx_window.push_back(sym);
        window_at.push_back(lnh_tb_now);
        window_prev.push_back(previous);
        window_held.push_back(held_cycles);
        if (rx_window.size() > 4) begin
          void'(rx_window.pop_front());
          void'(window_at.pop_front());
          void'(window_prev.pop_front());
          void'(window_held.pop_front());
        end
        if (rx_window.size() == 4) begin
          set = lnh_tb_match_set(rx_window[0], rx_window[1], rx_window[2], rx_window[3]);
          if (set >= 0) begin
            set_at = window_at[0];
            set_prev = window_prev[0];
            set_held = window_held[0];
            rx_window.delete();
            window_at.delete();
            window_prev.delete();
            window_held.delete();
            start_set(set);
          end
        end
      end
      RxData: begin
        rx_body.push_back(sym);
        size = rx_body.size();
        if (size >= 4) begin
          set = lnh_tb_match_set(rx_body[size-4], rx_body[size-3], rx_body[size-2], rx_body[size-1]);
          if (set == int'(LNH_K_END) || set == int'(LNH_K_EDB)) data_done(set == int'(LNH_K_EDB));
          else if (size > LNH_MAX_DPP + 12) data_done(1);
        end
      end
      default: begin
        rx_body.push_back(sym);
        if (rx_state == RxHeader && rx_body.size() == 16) header_done();
        else if (rx_state == RxReplica && rx_body.size() == 4) replica_done();
        else if (rx_state == RxCommand && rx_body.size() == 4) command_done();
      end
    endcase
  endfunction

  function void start_set(int set);
    int unsigned elapsed;
    // A header may start after an LBAD only if the hub began it within 5 cycles, which puts its first symbol on
    // tx_sym_o within 8 cycles of the LBAD, not counting cycles in which tx_ready_i held a word back.
    if (check_replay && lbad_in_at != 0 && set inside {int'(LNH_K_SHP), int'(LNH_K_DPHP)} && set_at > lbad_in_at) begin
      elapsed = (set_at - lbad_in_at) - (set_held - lbad_held_at);
      lbad_starts++;
      if (int'(elapsed) > lbad_start_worst) lbad_start_worst = int'(elapsed);
      if (elapsed > LbadStartCycles && sb != null) begin
        sb.error($sformatf("%s: a header started at %0d, %0d cycles with tx_ready_i set after the LBAD that reached the hub at %0d, before LRTY (at most %0d)",
                           name, set_at, elapsed, lbad_in_at, LbadStartCycles));
      end
    end
    if (dpp_pending && set != int'(LNH_K_SDP)) begin
      if (dpp_owner != null) finish_dpp(DppLost);
      dpp_pending = 0;
    end
    rx_body.delete();
    case (set)
      int'(LNH_K_SHP): begin
        rx_state = RxHeader;
        rx_dph_start = 0;
      end
      int'(LNH_K_DPHP): begin
        rx_state = RxHeader;
        rx_dph_start = gen2;
      end
      int'(LNH_K_SDP): rx_state = RxData;
      int'(LNH_K_SLC): rx_state = RxCommand;
      default: rx_state = RxIdle;
    endcase
  endfunction

  function void header_done();
    held_kerr = 0;
    foreach (held_bytes[i]) begin
      held_bytes[i] = rx_body[i].data;
      if (rx_body[i].kind != LNH_K_DATA) held_kerr = 1;
    end
    rx_body.delete();
    header_done_at = lnh_tb_now;
    header_done_id = {held_bytes[11], held_bytes[10], held_bytes[9], held_bytes[8]};
    if (rx_dph_start) begin
      rx_state = RxReplica;
    end else begin
      rx_state = RxIdle;
      take_header(0, 0);
    end
  endfunction

  function void replica_done();
    bit [15:0] first;
    bit [15:0] second;
    bit kerr;
    first = {rx_body[1].data, rx_body[0].data};
    second = {rx_body[3].data, rx_body[2].data};
    kerr = 0;
    foreach (rx_body[i]) if (rx_body[i].kind != LNH_K_DATA) kerr = 1;
    rx_body.delete();
    rx_state = RxIdle;
    take_header(1, !kerr && first == second && lnh_tb_lc_ok(first));
  endfunction

  function void take_header(bit has_replica, bit replica_ok);
    bit [31:0] words[4];
    bit crc16_ok;
    bit crc5_ok;
    bit [15:0] lcw;
    lnh_tb_packet packet;
    int pool;

    if (lnh_tb_debug) $display("%0d %s got header, ignoring %0d, expect %0d", lnh_tb_now, name, ignoring, rx_expect);
    foreach (words[i]) words[i] = {held_bytes[4*i+3], held_bytes[4*i+2], held_bytes[4*i+1], held_bytes[4*i]};
    lcw = words[3][31:16];
    if (sb != null) sb.cov.header_done(port, 0);
    if (sb != null) sb.itp.seen(port, words, set_at);
    if (rx_corrupt_headers > 0 || (rx_corrupt_resends > 0 && lcw[9])) begin
      if (rx_corrupt_headers > 0) rx_corrupt_headers--;
      else rx_corrupt_resends--;
      words[1] ^= 32'h0000_4000;
    end

    if (ignoring) begin
      dpp_pending = has_replica || (words[0][4:0] == TypeDph && !lcw[10]);
      dpp_owner = null;
      // a header the hub sends again before LRTY is not a further entry of the resend
      if (replay_recording && lcw[3:0] == seq_next(replay_seq[$])) begin
        replay_seq.push_back(lcw[3:0]);
        replay_ids.push_back(words[2]);
        replay_dpp.push_back(dpp_pending);
      end
      return;
    end

    crc16_ok = words[3][15:0] == 16'(lnh_ref_crc16(words[0], words[1], words[2]));
    crc5_ok = lnh_tb_lc_ok(lcw);
    if (!crc16_ok || !crc5_ok || held_kerr || lcw[3:0] != rx_expect) begin
      if (!crc16_ok || !crc5_ok || held_kerr) hdr_errors++;
      else seq_errors++;
      fail_count++;
      ignoring = 1;
      dpp_pending = has_replica || (words[0][4:0] == TypeDph && !lcw[10]);
      dpp_owner = null;
      if (has_replica && !replica_ok && !(crc16_ok && crc5_ok)) request_recovery();
      else if (fail_count >= 3) request_recovery();
      else begin
        if (crc5_ok && lcw[9] && sb != null) sb.cov.lbad_in_replay(1);
        lbad_sent++;
        ackq.push_back(LcLbad);
        if (check_replay) begin
          replay_recording = 1;
          replay_seq = '{rx_expect};
          replay_ids = '{(crc16_ok && crc5_ok && !held_kerr) ? 32'd0 : words[2]};
          replay_dpp = '{dpp_pending};
        end
      end
      return;
    end

    // every header the hub sent from the damaged one to LRTY comes again in order, with DL set
    if (check_replay && !replay_recording && replay_seq.size() != 0) begin
      if (lcw[3:0] != replay_seq[0] || (replay_ids[0] != 0 && words[2] != replay_ids[0]) || !lcw[9]) begin
        if (sb != null) begin
          sb.error($sformatf("%s: resend after LRTY brought %08h with sequence %0d and DL %0d, expected %08h with sequence %0d and DL",
                             name, words[2], lcw[3:0], lcw[9], replay_ids[0], replay_seq[0]));
        end
        replay_seq.delete();
        replay_ids.delete();
        replay_dpp.delete();
      end else begin
        replays_checked++;
        if (replay_dpp[0]) begin
          replay_dpp_id = words[2];
          replay_dpp_open = 1;
        end
        void'(replay_seq.pop_front());
        void'(replay_ids.pop_front());
        void'(replay_dpp.pop_front());
      end
    end

    packet = new();
    packet.dw0 = words[0];
    packet.dw1 = words[1];
    packet.dw2 = words[2];
    packet.seq = lcw[3:0];
    packet.depth = lcw[8:6];
    packet.dl = lcw[9];
    packet.df = lcw[10];
    packet.start_at = set_at;
    packet.cls = lnh_ref_class(words[0], words[1]);
    pool = pool_of(packet);

    if (free_buffers[pool] == 0) begin
      credit_overruns++;
      if (sb != null) sb.error($sformatf("%s received header %08h without a credit", name, packet.id()));
      ignoring = 1;
      request_recovery();
      return;
    end
    free_buffers[pool]--;
    if (free_buffers[pool] == 0 && sb != null) sb.cov.credits(port, 1, pool, 0);
    release_at.push_back(lnh_tb_now + 32'(process_cycles));
    release_pool.push_back(pool);
    if (hold_lgood > 0) hold_lgood--;
    else if (hold_acks) held_acks.push_back(LcLgood | 11'(lcw[3:0]));
    else ackq.push_back(LcLgood | 11'(lcw[3:0]));
    rx_expect = seq_next(rx_expect);
    fail_count = 0;
    headers_received++;
    window_headers++;
    window_check();
    if (record_classes) begin
      rx_classes.push_back(packet.cls);
      rx_ids.push_back(packet.id());
      rx_times.push_back(packet.start_at);
    end

    lpm.header_seen(packet);
    if (lnh_tb_lmp::is_lmp(packet)) begin
      lmp.receive(packet);
      return;
    end
    lmp.traffic_seen(packet);
    if (watch_id != 0 && packet.id() == watch_id) watch_headers++;
    if (sb != null) sb.delivered(port, packet);
    if (packet.has_dpp()) begin
      dpp_pending = 1;
      dpp_owner = packet;
    end else if (agent != null) begin
      agent.receive(packet);
    end
  endfunction

  // The hub may start header k only while fewer than the window are unacknowledged, and every LGOOD it had
  // taken by then has reached it, so the headers taken here less the LGOODs delivered never exceed the window.
  function void window_check();
    int open;
    open = window_headers - window_lgoods;
    if (open > window_peak) window_peak = open;
    if (open == seq_window) begin
      window_full++;
      if (sb != null) sb.cov.window_full(port, gen2);
    end
    if (open > seq_window && sb != null) begin
      sb.error($sformatf("%s: %0d headers taken against %0d LGOODs delivered since U0, over the window of %0d",
                         name, window_headers, window_lgoods, seq_window));
    end
  endfunction

  function void lgood_delivered();
    if (up) window_lgoods++;
  endfunction

  function void data_done(bit aborted);
    int size;
    int status;
    int unsigned crc;
    bit [31:0] field;
    size = rx_body.size() - 4;
    rx_state = RxIdle;
    if (dpp_owner == null) begin
      rx_body.delete();
      dpp_pending = 0;
      return;
    end
    status = aborted ? DppAbort : DppGood;
    if (size < 4) begin
      if (!aborted) status = DppCrc;
      dpp_owner.data = new[0];
    end else begin
      dpp_owner.data = new[size - 4];
      crc = lnh_ref_crc32_start();
      for (int i = 0; i < size; i++) if (rx_body[i].kind != LNH_K_DATA && status == DppGood) status = DppCrc;
      for (int i = 0; i < size - 4; i++) begin
        dpp_owner.data[i] = rx_body[i].data;
        crc = lnh_ref_crc32_byte(crc, rx_body[i].data);
      end
      field = lnh_ref_crc32_field(crc);
      for (int i = 0; i < 4; i++) if (rx_body[size-4+i].data != field[8*i+:8] && status == DppGood) status = DppCrc;
    end
    rx_body.delete();
    finish_dpp(status);
  endfunction

  function void finish_dpp(int status);
    lnh_tb_packet packet;
    packet = dpp_owner;
    dpp_owner = null;
    dpp_pending = 0;
    packet.dpp_status = status;
    if (watch_id != 0 && packet.id() == watch_id) watch_dpp_status = status;
    // a resent DPP must end with its end set, or with DPPABORT when it arrived bad at the hub
    if (replay_dpp_open && packet.id() == replay_dpp_id) begin
      replay_dpp_open = 0;
      if (!(status inside {DppGood, DppAbort}) && sb != null) begin
        sb.error($sformatf("%s: the DPP of the resent DPH %08h ended with outcome %0d", name, packet.id(), status));
      end
    end
    if (status == DppLost) packet.data = new[0];
    if (sb != null) sb.dpp(port, packet);
    if (agent != null) agent.receive(packet);
  endfunction

  function void command_done();
    bit [15:0] first;
    bit [15:0] second;
    bit first_ok;
    bit second_ok;
    first = {rx_body[1].data, rx_body[0].data};
    second = {rx_body[3].data, rx_body[2].data};
    first_ok = lnh_tb_lc_ok(first) && rx_body[0].kind == LNH_K_DATA && rx_body[1].kind == LNH_K_DATA;
    second_ok = lnh_tb_lc_ok(second) && rx_body[2].kind == LNH_K_DATA && rx_body[3].kind == LNH_K_DATA;
    rx_body.delete();
    rx_state = RxIdle;
    if (first_ok && second_ok && first != second) begin
      lcmd_drops++;
      given_loose = 1;
    end else if (first_ok) begin
      take_command(first[10:0]);
    end else if (second_ok) begin
      take_command(second[10:0]);
    end else begin
      lcmd_drops++;
      given_loose = 1;
    end
  endfunction

  // LUP comes from the upstream port and LDN from a downstream port, each after the idle interval
  function void idle_command(bit is_lup);
    int unsigned gap;
    int unsigned least;
    idle_commands++;
    if (is_lup != (port == 0)) begin
      if (sb != null) sb.error($sformatf("%s received %s", name, is_lup ? "LUP" : "LDN"));
      return;
    end
    if (set_prev <= up_at || set_prev < lnh_tb_timers_set_at) return;
    gap = set_at - set_prev;
    least = 32'(lnh_tb_idle_us * lnh_tb_us_cycles);
    if (gap < least && sb != null) begin
      sb.error($sformatf("%s received %s after %0d idle cycles, IDLE_US of %0d at %0d cycles a tick gives %0d", name,
                         is_lup ? "LUP" : "LDN", gap, lnh_tb_idle_us, lnh_tb_us_cycles, least));
    end
    if (record_idle) idle_gaps.push_back(gap);
  endfunction

  function void take_command(bit [10:0] info);
    int pool;
    int found;
    if (lnh_tb_debug) $display("%0d %s got command %03h", lnh_tb_now, name, info);
    if (info[10:9] == 2'b01 && lpm.take_rx_loss(info)) return;
    if (sb != null) sb.cov.command(port, 0, info);
    if (info[10:4] == 7'd0) begin
      if (rx_drop_lgood == int'(info[3:0])) begin
        if (sb != null) sb.cov.lgood_lost(port, 0, int'(info[3:0]));
        rx_drop_lgood = -1;
        foreach (unacked[i]) if (unacked[i].seq == info[3:0]) unacked[i].backed = 0;
        return;
      end
      last_lgood_at = lnh_tb_now;
      if (awaiting_entry) begin
        found = -1;
        foreach (unacked[i]) if (found < 0 && unacked[i].seq == info[3:0]) found = i;
        check_advertisement(info[3:0], found);
        for (int i = 0; i <= found; i++) lmp.acknowledged(unacked.pop_front());
        awaiting_entry = 0;
        pending_timer = 0;
        if (unacked.size() != 0) begin
          replay_active = 1;
          replay_index = 0;
        end
      end else if (unacked.size() != 0 && unacked[0].seq == info[3:0]) begin
        if (measure_acks && header_in_at[info[3:0]] != 0) begin
          int latency;
          latency = int'(lnh_tb_now - header_in_at[info[3:0]]);
          ack_samples++;
          if (latency > ack_worst) ack_worst = latency;
          if (!header_in_busy[info[3:0]] && latency > ack_worst_idle) ack_worst_idle = latency;
          if (!header_in_open[info[3:0]]) begin
            ack_open_samples++;
            if (latency > ack_open_worst) ack_open_worst = latency;
            if (ack_limit != 0 && latency > ack_limit && sb != null) begin
              sb.error($sformatf("%s: LGOOD_%0d complete %0d cycles after the header's last symbol at %0d, with no packet in progress on the link, limit %0d",
                                 name, info[3:0], latency, header_in_at[info[3:0]], ack_limit));
            end
          end
        end
        header_in_at[info[3:0]] = 0;
        lmp.acknowledged(unacked.pop_front());
        if (replay_active && replay_index > 0) replay_index--;
        pending_timer = 0;
      end else begin
        lgood_errors++;
        given_loose = 1;
        request_recovery();
      end
    end else if (info[10:7] == 4'b0001 && info[6:4] == 3'd0) begin
      pool = gen2 ? int'(info[3]) : 0;
      if (!gen2 && info[3]) begin
        lcrd_errors++;
        if (sb != null) sb.error($sformatf("%s: the hub sent a Type 2 LCRD_x on a Gen 1 link", name));
        request_recovery();
      end else if (int'(info[2:0]) != remote_letter[pool] || remote[pool] >= credit_max) begin
        lcrd_errors++;
        request_recovery();
      end else begin
        if (sb != null) sb.cov.letter(port, 0, pool, int'(info[2:0]));
        remote[pool]++;
        given[pool]++;
        check_given(pool);
        if (remote[pool] == lnh_ref_hub_credits(port, int'(gen2), pool) && sb != null) sb.cov.credits(port, 0, pool, 1);
        if (remote[pool] > max_remote[pool]) max_remote[pool] = remote[pool];
        remote_letter[pool] = (remote_letter[pool] + 1) % credit_max;
      end
    end else if (info == LcLrty) begin
      lrty_received++;
      ignoring = 0;
      replay_recording = 0;
      if (lbad_in_at != 0) lrty_samples++;
      lbad_in_at = 0;
    end else if (info[10:9] == 2'b01) begin
      lpm.command(info);
    end else if (info == LcLup || info == LcLdn) begin
      idle_command(info == LcLup);
    end else if (info == LcLbad) begin
      lbad_received++;
      if (unacked.size() != 0 && unacked[0].dl) begin
        lbad_during_replay++;
        if (sb != null) sb.cov.lbad_in_replay(0);
      end
      if (measure_lbad && unacked.size() != 0 && header_in_at[unacked[0].seq] != 0) begin
        int latency;
        latency = int'(lnh_tb_now - header_in_at[unacked[0].seq]);
        lbad_samples++;
        if (latency > lbad_worst) lbad_worst = latency;
        if (!header_in_open[unacked[0].seq]) begin
          lbad_open_samples++;
          if (latency > lbad_open_worst) lbad_open_worst = latency;
          if (ack_limit != 0 && latency > ack_limit && sb != null) begin
            sb.error($sformatf("%s: LBAD complete %0d cycles after the last symbol of header %0d at %0d, with no packet in progress on the link, limit %0d",
                               name, latency, unacked[0].seq, header_in_at[unacked[0].seq], ack_limit));
          end
        end
        header_in_at[unacked[0].seq] = 0;
      end
      lrty_pending++;
      if (unacked.size() != 0) begin
        replays++;
        replay_active = 1;
        replay_index = 0;
        pending_stopped = 1;
      end
    end
  endfunction
endclass
