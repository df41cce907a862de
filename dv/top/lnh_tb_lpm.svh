typedef class lnh_tb_link;

class lnh_tb_lpm;
  localparam bit [10:0] LcLgoU1 = 11'b01_00_0000001;
  localparam bit [10:0] LcLgoU2 = 11'b01_00_0000010;
  localparam bit [10:0] LcLgoU3 = 11'b01_00_0000011;
  localparam bit [10:0] LcLau = 11'b01_01_0000000;
  localparam bit [10:0] LcLpma = 11'b01_11_0000000;

  localparam int Idle = 0;
  localparam int Requested = 1;
  localparam int Answered = 2;
  localparam int Entering = 3;

  int port;
  string name;
  bit facing_hub_ds;
  lnh_tb_sb sb;
  lnh_tb_ltssm ltssm;
  lnh_tb_link link;

  // answers of the partner
  bit accept_u1 = 1;
  bit accept_u2 = 1;
  bit answer = 1;
  bit send_lpma = 1;
  bit refuse_while_waiting;

  // a resend may follow the hub's LAU or LGO_Ux, because its header was taken before the entry gate
  bit resend_passes_gate;

  // wire faults and crossings made on purpose
  int lose_count;
  bit [10:0] lose_info;
  int lost;
  int rx_lose_count;
  bit [10:0] rx_lose_info;
  int rx_lost;
  lnh_link_state_e cross_with = LNH_LS_U0;

  // handshake state
  int phase;
  lnh_link_state_e target;
  int unsigned phase_at;
  bit crossed;
  bit held_lgo;
  bit [10:0] held_info;
  bit hub_gate;
  bit hub_gate_lau;
  bit [10:0] hub_gate_cause;
  bit request_flagged;
  bit follow_flagged;
  bit answered_hub;

  // times of the last events, in cycles
  int unsigned lgo_sent_at;
  int unsigned hub_lgo_at;
  int unsigned lau_sent_at;
  int unsigned lau_received_at;
  int unsigned hub_request_at;
  int unsigned entered_at;
  lnh_link_req_e last_req;

  // counts
  int lgo_sent;
  int lgo_received[4];
  int lau_sent;
  int lau_received;
  int lxu_sent;
  int lxu_received;
  int lpma_sent;
  int lpma_received;
  int answers_withheld;
  int entries;
  int u1_entries;
  int u2_entries;
  int u1_to_u2;
  int refusals;
  int lc_expiries;
  int entry_expiries;
  int gate_violations;
  int crossings;
  int errors;

  function new(int port_index, string link_name);
    port = port_index;
    name = link_name;
    facing_hub_ds = port_index != 0;
  endfunction

  function void error(string text);
    errors++;
    if (sb != null) sb.error($sformatf("%s power: %s", name, text));
  endfunction

  // the partner's timers run on its own clock, whatever US_CYCLES the hub is given
  function int us_cycles(int microseconds);
    return microseconds * CyclesPerUs;
  endfunction

  static function lnh_link_state_e state_of(bit [10:0] info);
    case (info)
      LcLgoU1: return LNH_LS_U1;
      LcLgoU2: return LNH_LS_U2;
      default: return LNH_LS_U3;
    endcase
  endfunction

  static function lnh_link_req_e req_of(lnh_link_state_e state);
    case (state)
      LNH_LS_U1: return LNH_REQ_U1;
      LNH_LS_U2: return LNH_REQ_U2;
      LNH_LS_U3: return LNH_REQ_U3;
      default: return LNH_REQ_NONE;
    endcase
  endfunction

  function void send(bit [10:0] info);
    link.pmq.push_back(info);
  endfunction

  // both copies of the next matching command are damaged on the wire
  function void lose(bit [10:0] info, int count_of = 1);
    lose_info = info;
    lose_count = count_of;
  endfunction

  // the next matching command from the hub never arrives
  function void lose_from_hub(bit [10:0] info);
    rx_lose_info = info;
    rx_lose_count = 1;
  endfunction

  function bit take_rx_loss(bit [10:0] info);
    if (rx_lose_count == 0 || info != rx_lose_info) return 0;
    rx_lose_count--;
    rx_lost++;
    return 1;
  endfunction

  function bit take_loss(bit [10:0] info);
    if (lose_count == 0 || info != lose_info) return 0;
    lose_count--;
    lost++;
    return 1;
  endfunction

  function void clear();
    phase = Idle;
    crossed = 0;
    held_lgo = 0;
    hub_gate = 0;
    hub_gate_lau = 0;
    request_flagged = 0;
    follow_flagged = 0;
    answered_hub = 0;
    link.pm_gate = 0;
  endfunction

  // initiator

  function bit request(lnh_link_state_e state);
    if (phase != Idle || ltssm.state != LNH_LS_U0 || !link.up) return 0;
    send(state == LNH_LS_U1 ? LcLgoU1 : state == LNH_LS_U2 ? LcLgoU2 : LcLgoU3);
    lgo_sent++;
    lgo_sent_at = lnh_tb_now;
    phase = Requested;
    target = state;
    phase_at = lnh_tb_now;
    crossed = 0;
    answered_hub = 0;
    link.pm_gate = 1;
    return 1;
  endfunction

  // responder

  function bit would_accept(lnh_link_state_e state);
    if (state == LNH_LS_U3) return 1;
    if (state == LNH_LS_U1 && !accept_u1) return 0;
    if (state == LNH_LS_U2 && !accept_u2) return 0;

    // a partner that waits for the reply to one of its transfers, or for the retry it asked for with ERDY,
    // keeps its link in U0
    if (refuse_while_waiting && link.agent != null &&
        (link.agent.outstanding.size() != 0 ||
         (link.agent.erdy_sent != 0 && lnh_tb_now - link.agent.erdy_at < 32'(us_cycles(20))))) begin
      return 0;
    end
    return link.backlog() == 0 && link.lmp.queue.size() == 0;
  endfunction

  function void answer_lgo(bit [10:0] info);
    lnh_link_state_e state;
    if (!answer) begin
      answers_withheld++;
      if (sb != null) sb.cov.handshake(port, 1, state_of(info), lnh_tb_cov::PmLcTimer);
      return;
    end
    state = state_of(info);
    if (would_accept(state)) begin
      if (sb != null) begin
        sb.cov.handshake(port, 1, state, (lose_count != 0 && lose_info == LcLau) ? lnh_tb_cov::PmLcTimer :
                         lnh_tb_cov::PmAccept);
      end
      send(LcLau);
      lau_sent++;
      lau_sent_at = lnh_tb_now;
      answered_hub = 1;
      phase = Answered;
      target = state;
      phase_at = lnh_tb_now;
      link.pm_gate = 1;
    end else begin
      send(LcLxu);
      lxu_sent++;
      hub_gate = 0;
      if (sb != null) sb.cov.handshake(port, 1, state, lnh_tb_cov::PmReject);
    end
  endfunction

  function void command(bit [10:0] info);
    if (lnh_tb_debug) $display("%0d %s got power command %03h", lnh_tb_now, name, info);
    case (info)
      LcLgoU1, LcLgoU2, LcLgoU3: begin
        lgo_received[int'(info[1:0])]++;
        hub_lgo_at = lnh_tb_now;
        hub_gate = 1;
        hub_gate_lau = 0;
        hub_gate_cause = info;
        if (info == LcLgoU3 && port == 0) error("LGO_U3 from the upstream port");

        // a request of our own sent as if it had passed the hub's on the wire
        if (phase == Idle && cross_with != LNH_LS_U0) begin
          void'(request(cross_with));
          cross_with = LNH_LS_U0;
        end
        if (phase == Requested) begin
          crossed = 1;
          crossings++;
          if (sb != null) begin
            sb.cov.handshake(port, 1, state_of(info), lnh_tb_cov::PmCrossing);
            sb.cov.handshake(port, 0, target, lnh_tb_cov::PmCrossing);
          end
          if (facing_hub_ds) begin
            held_lgo = 1;
            held_info = info;
          end else begin
            send(LcLxu);
            lxu_sent++;
            hub_gate = 0;
          end
        end else if (phase != Idle) begin
          error($sformatf("LGO %03h arrived during a handshake in phase %0d", info, phase));
        end else begin
          answer_lgo(info);
        end
      end
      LcLau: begin
        lau_received++;
        lau_received_at = lnh_tb_now;
        if (phase != Requested) begin
          error("LAU without an LGO_Ux outstanding");
        end else begin
          if (crossed && facing_hub_ds) error("a downstream port accepted an LGO_Ux while its own request crossed it");
          hub_gate = 1;
          hub_gate_lau = 1;
          hub_gate_cause = LcLau;
          if (sb != null) sb.cov.handshake(port, 0, target, send_lpma ? lnh_tb_cov::PmAccept : lnh_tb_cov::PmEntryTimer);
          if (send_lpma) begin
            send(LcLpma);
            lpma_sent++;
          end
          phase = Entering;
          phase_at = lnh_tb_now;
          held_lgo = 0;
        end
      end
      LcLxu: begin
        lxu_received++;
        if (phase != Requested) begin
          error("LXU without an LGO_Ux outstanding");
        end else begin
          refusals++;
          if (sb != null) sb.cov.handshake(port, 0, target, lnh_tb_cov::PmReject);
          phase = Idle;
          link.pm_gate = 0;
          if (!held_lgo) hub_gate = 0;
          if (held_lgo) begin
            held_lgo = 0;
            answer_lgo(held_info);
          end
        end
      end
      LcLpma: begin
        lpma_received++;
        if (phase == Answered) begin
          phase = Entering;
          phase_at = lnh_tb_now;
        end else if (phase != Entering) begin
          error("LPMA without an LAU sent");
        end
      end
      default: ;
    endcase
  endfunction

  // a header from the hub
  function void header_seen(lnh_tb_packet packet);
    if (!hub_gate || (resend_passes_gate && packet.dl)) return;
    gate_violations++;
    error($sformatf("header %08h arrived after the hub sent %s and before the link left U0 or the request was refused",
                    packet.id(), hub_gate_lau ? "LAU" : "LGO_Ux"));
  endfunction

  // the link enters a low-power state only with both ends agreed
  function bit allow(lnh_link_req_e req);
    return phase == Entering && req == req_of(target);
  endfunction

  function int pm_lc_us();
    return lnh_ref_pm_lc_us(int'(link != null && link.x2));
  endfunction

  function int pm_entry_us();
    return lnh_ref_pm_entry_us(int'(link != null && link.x2));
  endfunction

  function void cycle(lnh_link_req_e req);
    if (req != last_req && req inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3}) hub_request_at = lnh_tb_now;
    last_req = req;
    if (ltssm.state != LNH_LS_U0) return;

    // pm timers of the partner
    if (phase == Requested && lnh_tb_now - phase_at > 32'(us_cycles(pm_lc_us() + 1))) begin
      lc_expiries++;
      if (sb != null) sb.cov.handshake(port, 0, target, lnh_tb_cov::PmLcTimer);
      clear();
      ltssm.partner_recovery = 1;
      return;
    end
    if (phase == Answered && lnh_tb_now - phase_at > 32'(us_cycles(pm_entry_us() + 1))) begin
      entry_expiries++;
      if (sb != null) sb.cov.handshake(port, 1, target, lnh_tb_cov::PmEntryTimer);
      phase = Entering;
      phase_at = lnh_tb_now;
    end

    if (req inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} && !request_flagged) begin
      if (!(phase inside {Answered, Entering}) || req != req_of(target)) begin
        request_flagged = 1;
        error($sformatf("hub requested %s without an accepted LGO_Ux for it", req.name()));
      end
    end
    if (phase == Entering && !follow_flagged && req != req_of(target) &&
        lnh_tb_now - phase_at > 32'(us_cycles(pm_entry_us() + 2))) begin
      follow_flagged = 1;
      error($sformatf("hub did not request %s within PM_ENTRY_TIMER of the handshake", target.name()));
    end
  endfunction

  function void link_state(lnh_link_state_e old, lnh_link_state_e state);
    if (old == LNH_LS_U0 && state inside {LNH_LS_U1, LNH_LS_U2, LNH_LS_U3}) begin
      entries++;
      entered_at = lnh_tb_now;
    end
    if (old == LNH_LS_U0 && state == LNH_LS_U1) u1_entries++;
    if (old inside {LNH_LS_U0, LNH_LS_U1} && state == LNH_LS_U2) u2_entries++;
    if (old == LNH_LS_U1 && state == LNH_LS_U2) u1_to_u2++;
    if (state != LNH_LS_U0) clear();
  endfunction
endclass
