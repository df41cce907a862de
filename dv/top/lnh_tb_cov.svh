typedef class lnh_tb_link;

// functional coverage, sampled by the partner models and the scoreboard
class lnh_tb_cov;
  lnh_tb_link links[MaxPorts];

  localparam int KindTp = 1;
  localparam int KindDph = 2;

  // route of a forwarded header
  localparam int RouteHubAddress = 8;
  localparam int RouteDeferral = 9;

  // link command classes
  localparam int LcGood = 0;
  localparam int LcCredit = 1;
  localparam int LcRetry = 2;
  localparam int LcBad = 3;
  localparam int LcGoU1 = 4;
  localparam int LcGoU2 = 5;
  localparam int LcGoU3 = 6;
  localparam int LcAccept = 7;
  localparam int LcReject = 8;
  localparam int LcPma = 9;
  localparam int LcUp = 10;
  localparam int LcDown = 11;
  localparam int LcOther = 12;

  // copies of a link command as the partner sends them
  localparam int CopiesAgree = 0;
  localparam int CopiesOneGood = 1;
  localparam int CopiesDisagree = 2;
  localparam int CopiesNeither = 3;

  // deferral causes
  localparam int CauseU1 = 1;
  localparam int CauseU2 = 2;
  localparam int CauseU3 = 3;
  localparam int CauseDown = 4;
  localparam int CauseUnconfigured = 5;

  // power management handshake outcomes
  localparam int PmAccept = 0;
  localparam int PmReject = 1;
  localparam int PmLcTimer = 2;
  localparam int PmEntryTimer = 3;
  localparam int PmCrossing = 4;

  // credit classes of a link
  localparam int ClassType1 = 0;
  localparam int ClassType2 = 1;
  localparam int ClassGen1 = 2;

  // modes of port 0
  localparam int ModeGen1x1 = 0;
  localparam int ModeGen2x1 = 1;
  localparam int ModeGen2x2 = 2;
  localparam int ModeGen1x2 = 3;

  // letters past D, and A after G
  localparam int LetterE = 4;
  localparam int LetterF = 5;
  localparam int LetterG = 6;
  localparam int LetterWrap = 7;

  // bank schedule paths of port 0
  localparam int BankOwned = 0;
  localparam int BankRoundRobin = 1;
  localparam int BankLeft = 2;

  int last_letter[2][2] = '{'{-1, -1}, '{-1, -1}};
  int unsigned last_header_at[2];

  localparam int ItpSaturated = 0;
  localparam int ItpReplaced = 1;
  localparam int ItpUnconfigured = 2;

  covergroup cg_forward with function sample (int kind, int pair, int route);
    cp_kind: coverpoint kind {bins tp = {KindTp}; bins dph = {KindDph};}
    cp_pair: coverpoint pair {bins g1_g1 = {0}; bins g1_g2 = {1}; bins g2_g1 = {2}; bins g2_g2 = {3};}
    cp_route: coverpoint route {
      bins upstream = {0};
      bins port1 = {1};
      bins port2 = {2};
      bins port3 = {3};
      bins port4 = {4};
      bins port5 = {5};
      bins port6 = {6};
      bins port7 = {7};
    }
    x_path: cross cp_kind, cp_pair, cp_route;
  endgroup

  covergroup cg_itp_path with function sample (int pair, int port);
    cp_pair: coverpoint pair {bins g1_g1 = {0}; bins g1_g2 = {1}; bins g2_g1 = {2}; bins g2_g2 = {3};}
    cp_port: coverpoint port {
      bins port1 = {1};
      bins port2 = {2};
      bins port3 = {3};
      bins port4 = {4};
      bins port5 = {5};
      bins port6 = {6};
      bins port7 = {7};
    }
    x_path: cross cp_pair, cp_port;
  endgroup

  covergroup cg_local with function sample (int kind, bit gen2, int route);
    cp_kind: coverpoint kind {bins tp = {KindTp}; bins dph = {KindDph};}
    cp_speed: coverpoint gen2 {bins gen1 = {0}; bins gen2 = {1};}
    cp_route: coverpoint route {bins hub_address = {RouteHubAddress}; bins deferral = {RouteDeferral};}
    x_path: cross cp_kind, cp_speed, cp_route;
  endgroup

  covergroup cg_command with function sample (bit received, bit downstream, int kind);
    cp_direction: coverpoint received {bins hub_sent = {0}; bins hub_received = {1};}
    cp_side: coverpoint downstream {bins upstream = {0}; bins downstream = {1};}
    cp_kind: coverpoint kind {
      bins lgood = {LcGood};
      bins lcrd = {LcCredit};
      bins lrty = {LcRetry};
      bins lbad = {LcBad};
      bins lgo_u1 = {LcGoU1};
      bins lgo_u2 = {LcGoU2};
      bins lgo_u3 = {LcGoU3};
      bins lau = {LcAccept};
      bins lxu = {LcReject};
      bins lpma = {LcPma};
      bins lup = {LcUp};
      bins ldn = {LcDown};
    }
    x_command: cross cp_direction, cp_side, cp_kind;
  endgroup

  covergroup cg_copies with function sample (int copies);
    cp_copies: coverpoint copies {
      bins agree = {CopiesAgree};
      bins one_good = {CopiesOneGood};
      bins disagree = {CopiesDisagree};
      bins neither = {CopiesNeither};
    }
  endgroup

  // an LBAD whose receiver is already replaying
  covergroup cg_lbad_replay with function sample (bit hub_replaying);
    cp_replayer: coverpoint hub_replaying {bins partner = {0}; bins hub = {1};}
  endgroup

  // a lost LGOOD_15 at Gen 2, the Gen 1 wrap is sampled by the testbench of lnh_tx_replay
  covergroup cg_lgood_wrap with function sample (bit to_hub);
    cp_wrap_15_0: coverpoint to_hub {bins from_hub = {0}; bins to_hub = {1};}
  endgroup

  covergroup cg_length_hit with function sample (bit gen2);
    cp_replica_intact: coverpoint gen2 {bins gen2 = {1};}
  endgroup

  covergroup cg_u2_forward with function sample (bit hub_initiated);
    cp_initiator: coverpoint hub_initiated {bins device = {0}; bins hub = {1};}
  endgroup

  covergroup cg_credits with function sample (bit hub_holds, int credit_class, bit at_max);
    cp_holder: coverpoint hub_holds {bins partner = {0}; bins hub = {1};}
    cp_class: coverpoint credit_class {bins type1 = {ClassType1}; bins type2 = {ClassType2}; bins gen1 = {ClassGen1};}
    cp_level: coverpoint at_max {bins zero = {0}; bins max = {1};}
    x_credits: cross cp_holder, cp_class, cp_level;
  endgroup

  covergroup cg_up_mode with function sample (int mode);
    cp_mode: coverpoint mode {
      bins gen1x1 = {ModeGen1x1};
      bins gen2x1 = {ModeGen2x1};
      bins gen2x2 = {ModeGen2x2};
      bins gen1x2 = {ModeGen1x2};
    }
  endgroup

  covergroup cg_up_letter with function sample (bit to_hub, int credit_class, int letter);
    cp_holder: coverpoint to_hub {bins from_hub = {0}; bins to_hub = {1};}
    cp_class: coverpoint credit_class {bins type1 = {ClassType1}; bins type2 = {ClassType2};}
    cp_letter: coverpoint letter {
      bins e = {LetterE};
      bins f = {LetterF};
      bins g = {LetterG};
      bins g_to_a = {LetterWrap};
    }
    x_letter: cross cp_holder, cp_class, cp_letter;
  endgroup

  covergroup cg_up_window with function sample (int mode);
    cp_mode: coverpoint mode {bins gen2x1 = {ModeGen2x1}; bins gen2x2 = {ModeGen2x2};}
  endgroup

  covergroup cg_up_header_gap with function sample (bit to_hub, int gap);
    cp_holder: coverpoint to_hub {bins from_hub = {0}; bins to_hub = {1};}
    cp_gap: coverpoint gap {bins two = {2}; bins three = {3};}
    x_gap: cross cp_holder, cp_gap;
  endgroup

  covergroup cg_up_bank with function sample (bit reader, int path);
    cp_requester: coverpoint reader {bins writer = {0}; bins reader = {1};}
    cp_path: coverpoint path {
      bins owned = {BankOwned};
      bins round_robin = {BankRoundRobin};
      bins left = {BankLeft};
    }
    x_bank: cross cp_requester, cp_path;
  endgroup

  covergroup cg_up_dp_gap with function sample (int mode);
    cp_back_to_back: coverpoint mode {bins gen2x2 = {ModeGen2x2};}
  endgroup

  covergroup cg_deferral with function sample (int kind, int cause);
    cp_kind: coverpoint kind {bins tp = {KindTp}; bins dph = {KindDph};}
    cp_cause: coverpoint cause {
      bins u1 = {CauseU1};
      bins u2 = {CauseU2};
      bins u3 = {CauseU3};
      bins down = {CauseDown};
      bins unconfigured = {CauseUnconfigured};
    }
    x_deferral: cross cp_kind, cp_cause;
  endgroup

  covergroup cg_handshake with function sample (bit hub_initiated, bit downstream, int target, int outcome);
    cp_initiator: coverpoint hub_initiated {bins partner = {0}; bins hub = {1};}
    cp_side: coverpoint downstream {bins upstream = {0}; bins downstream = {1};}
    cp_target: coverpoint target {bins u1 = {1}; bins u2 = {2}; bins u3 = {3};}
    cp_outcome: coverpoint outcome {
      bins accept = {PmAccept};
      bins reject = {PmReject};
      bins pm_lc_timer = {PmLcTimer};
      bins pm_entry_timer = {PmEntryTimer};
      bins crossing = {PmCrossing};
    }
    x_handshake: cross cp_initiator, cp_side, cp_target, cp_outcome;
  endgroup

  covergroup cg_itp with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins correction_saturated = {ItpSaturated};
      bins copy_replaced = {ItpReplaced};
      bins unconfigured_port = {ItpUnconfigured};
    }
  endgroup

  covergroup cg_ecc with function sample (bit header_store, int bits);
    cp_location: coverpoint header_store {bins pool = {0}; bins header_store = {1};}
    cp_bits: coverpoint bits {bins single = {1}; bins double = {2};}
    x_ecc: cross cp_location, cp_bits;
  endgroup

  covergroup cg_irq with function sample (int cause);
    cp_cause: coverpoint cause {
      bins ecc_uncorr = {0};
      bins recovery = {1};
      bins mbx_rx = {2};
      bins mbx_tx_done = {3};
      bins lmp_rx = {4};
      bins link_change = {5};
      bins lmp_tx_done = {6};
    }
  endgroup

  function new();
    cg_forward = new();
    cg_itp_path = new();
    cg_local = new();
    cg_command = new();
    cg_copies = new();
    cg_lbad_replay = new();
    cg_lgood_wrap = new();
    cg_length_hit = new();
    cg_u2_forward = new();
    cg_credits = new();
    cg_deferral = new();
    cg_handshake = new();
    cg_itp = new();
    cg_ecc = new();
    cg_irq = new();
    cg_up_mode = new();
    cg_up_letter = new();
    cg_up_window = new();
    cg_up_header_gap = new();
    cg_up_bank = new();
    cg_up_dp_gap = new();
  endfunction

  static function int mode_of(bit gen2, bit x2);
    return x2 ? (gen2 ? ModeGen2x2 : ModeGen1x2) : (gen2 ? ModeGen2x1 : ModeGen1x1);
  endfunction

  function bit x2_of(int port);
    return links[port] != null && links[port].x2 && links[port].gen2;
  endfunction

  function bit gen2_of(int port);
    return links[port] != null && links[port].gen2;
  endfunction

  static function int kind_of(bit [31:0] dw0);
    case (dw0[4:0])
      TypeTp: return KindTp;
      TypeDph: return KindDph;
      default: return 0;
    endcase
  endfunction

  static function int command_kind(bit [10:0] info);
    case (info[10:7])
      4'b0000: return LcGood;
      4'b0001: return LcCredit;
      4'b0010: return LcRetry;
      4'b0011: return LcBad;
      4'b0100: return info[1:0] == 2'd1 ? LcGoU1 : info[1:0] == 2'd2 ? LcGoU2 : LcGoU3;
      4'b0101: return LcAccept;
      4'b0110: return LcReject;
      4'b0111: return LcPma;
      4'b1000: return LcUp;
      4'b1011: return LcDown;
      default: return LcOther;
    endcase
  endfunction

  // headers

  function void delivered(int ingress, int egress, lnh_tb_packet packet);
    if (egress == 0 && packet.df) cg_local.sample(kind_of(packet.dw0), gen2_of(0), RouteDeferral);
    else cg_forward.sample(kind_of(packet.dw0), 2 * int'(gen2_of(ingress)) + int'(gen2_of(egress)), egress);
  endfunction

  function void itp_copy(int egress);
    cg_itp_path.sample(2 * int'(gen2_of(0)) + int'(gen2_of(egress)), egress);
  endfunction

  function void to_controller(lnh_tb_packet packet);
    cg_local.sample(kind_of(packet.dw0), gen2_of(0), RouteHubAddress);
  endfunction

  // the cause is the state of the port that the Route String names at the hub's depth
  function void deferred(lnh_tb_packet packet, int lcw_bits);
    int depth;
    int target;
    lnh_tb_link link;
    depth = (lcw_bits >> 6) & 7;
    target = int'((packet.dw0 >> (5 + 4 * depth)) & 32'hf);
    if (target < 1 || target >= MaxPorts || links[target] == null) return;
    link = links[target];
    case (link.ltssm.state)
      LNH_LS_U1: cg_deferral.sample(kind_of(packet.dw0), CauseU1);
      LNH_LS_U2: cg_deferral.sample(kind_of(packet.dw0), CauseU2);
      LNH_LS_U3: cg_deferral.sample(kind_of(packet.dw0), CauseU3);
      LNH_LS_U0, LNH_LS_RECOVERY: cg_deferral.sample(kind_of(packet.dw0), CauseUnconfigured);
      default: cg_deferral.sample(kind_of(packet.dw0), CauseDown);
    endcase
  endfunction

  // link layer, from the partner of port

  function void command(int port, bit to_hub, bit [10:0] info);
    cg_command.sample(to_hub, port != 0, command_kind(info));
  endfunction

  // a command toward the hub counts once a copy of it is accepted as sent
  function void copies(int port, bit [15:0] first, bit [15:0] second);
    bit first_ok;
    bit second_ok;
    first_ok = lnh_tb_lc_ok(first);
    second_ok = lnh_tb_lc_ok(second);
    if (first_ok && second_ok) cg_copies.sample(first == second ? CopiesAgree : CopiesDisagree);
    else if (first_ok || second_ok) cg_copies.sample(CopiesOneGood);
    else cg_copies.sample(CopiesNeither);
    if (first_ok && (!second_ok || first == second)) command(port, 1, first[10:0]);
    else if (second_ok && !first_ok) command(port, 1, second[10:0]);
  endfunction

  // port 0 only, at each training
  function void mode(int port, bit gen2, bit x2);
    if (port == 0) cg_up_mode.sample(mode_of(gen2, x2));
  endfunction

  function void letter(int port, bit to_hub, int pool, int value);
    int previous;
    if (!x2_of(port)) return;
    previous = last_letter[to_hub][pool];
    last_letter[to_hub][pool] = value;
    if (value >= LetterE && value <= LetterG) cg_up_letter.sample(to_hub, pool, value);
    else if (value == 0 && previous == LetterG) cg_up_letter.sample(to_hub, pool, LetterWrap);
  endfunction

  function void window_full(int port, bit gen2);
    if (port == 0 && gen2) cg_up_window.sample(mode_of(1, x2_of(0)));
  endfunction

  // completions of successive headers on port 0 at x2, toward the hub or away from it
  function void header_done(int port, bit to_hub);
    int unsigned gap;
    if (port != 0 || !x2_of(0)) return;
    gap = lnh_tb_now - last_header_at[to_hub];
    last_header_at[to_hub] = lnh_tb_now;
    if (gap == 2 || gap == 3) cg_up_header_gap.sample(to_hub, int'(gap));
  endfunction

  // port 0's writer or reader at the arbiter of a bank, sampled by lnh_tb_top
  function void bank_path(bit reader, int path);
    cg_up_bank.sample(reader, path);
  endfunction

  // a DPH start set on port 0 right after the DPPEND of the DP before it
  function void dp_back_to_back(int port);
    if (port == 0 && links[0] != null) cg_up_dp_gap.sample(mode_of(links[0].gen2, links[0].x2));
  endfunction

  function void lbad_in_replay(bit hub_replaying);
    cg_lbad_replay.sample(hub_replaying);
  endfunction

  function void lgood_lost(int port, bit to_hub, int seq);
    if (gen2_of(port) && seq == 15) cg_lgood_wrap.sample(to_hub);
  endfunction

  function void length_hit(int port);
    cg_length_hit.sample(gen2_of(port));
  endfunction

  function void credits(int port, bit hub_holds, int pool, bit at_max);
    cg_credits.sample(hub_holds, gen2_of(port) ? pool : ClassGen1, at_max);
  endfunction

  // link states, before the partner model sees the change
  function void link_state(int port, lnh_link_state_e old, lnh_link_state_e state);
    lnh_tb_link link;
    link = links[port];
    if (port == 0 || link == null) return;
    if (state == LNH_LS_U2 && old == LNH_LS_U0 && lnh_ref_pending(port) != 0) begin
      cg_u2_forward.sample(link.lpm.lau_sent_at > link.lpm.lau_received_at);
    end
  endfunction

  function void handshake(int port, bit hub_initiated, lnh_link_state_e target, int outcome);
    int state;
    case (target)
      LNH_LS_U1: state = 1;
      LNH_LS_U2: state = 2;
      default: state = 3;
    endcase
    cg_handshake.sample(hub_initiated, port != 0, state, outcome);
  endfunction

  // itp, ecc and interrupts

  function void itp_event(int event_kind);
    cg_itp.sample(event_kind);
  endfunction

  function void itp_sent();
    for (int p = 1; p < MaxPorts; p++) begin
      if (links[p] != null && links[p].ltssm.state == LNH_LS_U0 && !links[p].lmp.hub_configured) begin
        cg_itp.sample(ItpUnconfigured);
      end
    end
  endfunction

  function void ecc(bit header_store, int bits);
    cg_ecc.sample(header_store, bits);
  endfunction

  function void irq_status(bit [31:0] value);
    for (int cause = 0; cause < 7; cause++) if (value[cause]) cg_irq.sample(cause);
  endfunction
endclass
