module lnh_lpm
  import lnh_pkg::*;
#(
    parameter bit          UPSTREAM      = 1'b0,
    parameter int unsigned SETTLE_CYCLES = 4,
    parameter int unsigned QUIET_CYCLES  = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            link_reset_i,
    input lnh_link_state_e link_state_i,
    input logic            x2_i,
    input logic            tick_i,
    input lnh_lpm_cfg_t    cfg_i,

    // partner link commands
    input lnh_lc_info_t rx_lc_i,
    input logic         rx_lc_valid_i,

    // port activity
    input logic busy_i,
    input logic inflight_i,
    input logic ds_u1_i,
    input logic ds_u2_i,

    // framer pm channel
    output lnh_lc_info_t pm_lc_o,
    output logic         pm_valid_o,
    input  logic         pm_ready_i,
    input  lnh_lc_info_t pm_sent_lc_i,
    input  logic         pm_sent_i,

    output logic          gate_o,
    output lnh_link_req_e req_o,
    output logic          recovery_o,
    output logic          lpm_entry_o,
    output logic          lpm_reject_o
);

  localparam int unsigned IdleWidth = 17;
  localparam int unsigned CountWidth = $clog2(QUIET_CYCLES + SETTLE_CYCLES + 1);
  localparam int unsigned PmTimerWidth = $clog2(LNH_PM_ENTRY_X2_US + 1);

  typedef enum logic [3:0] {
    StIdle,
    StInitSettle,
    StInitSend,
    StInitWait,
    StInitLpma,
    StRespSettle,
    StRespSend,
    StEntryWait,
    StRequest
  } lnh_lpm_state_e;

  typedef enum logic [1:0] {
    TargetU1,
    TargetU2,
    TargetU3
  } lnh_lpm_target_e;

  logic in_u0;
  logic in_u1;
  logic in_u2;
  logic in_u3;

  assign in_u0 = !link_reset_i && link_state_i == LNH_LS_U0;
  assign in_u1 = !link_reset_i && link_state_i == LNH_LS_U1;
  assign in_u2 = !link_reset_i && link_state_i == LNH_LS_U2;
  assign in_u3 = !link_reset_i && link_state_i == LNH_LS_U3;

  // received commands

  lnh_lc_kind_e rx_kind;
  logic rx_lgo;
  logic rx_lau;
  logic rx_lxu;
  logic rx_lpma;
  lnh_lpm_target_e rx_target;

  assign rx_kind = lnh_lc_kind(rx_lc_i);
  assign rx_lgo = rx_lc_valid_i && in_u0 &&
      rx_kind inside {LNH_LC_K_LGO_U1, LNH_LC_K_LGO_U2, LNH_LC_K_LGO_U3};
  assign rx_lau = rx_lc_valid_i && in_u0 && rx_kind == LNH_LC_K_LAU;
  assign rx_lxu = rx_lc_valid_i && in_u0 && rx_kind == LNH_LC_K_LXU;
  assign rx_lpma = rx_lc_valid_i && in_u0 && rx_kind == LNH_LC_K_LPMA;

  always_comb begin
    unique case (rx_kind)
      LNH_LC_K_LGO_U2: rx_target = TargetU2;
      LNH_LC_K_LGO_U3: rx_target = TargetU3;
      default:         rx_target = TargetU1;
    endcase
  end

  // settings

  logic u1_enabled;
  logic u2_enabled;
  logic u1_timed;
  logic u2_timed;
  logic u1_initiates;
  logic u2_initiates;

  assign u1_enabled = cfg_i.u1_timeout != 8'h00;
  assign u2_enabled = cfg_i.u2_timeout != 8'h00;
  assign u1_timed   = u1_enabled && cfg_i.u1_timeout != 8'hff;
  assign u2_timed   = u2_enabled && cfg_i.u2_timeout != 8'hff;

  // the upstream port starts U1 and U2 on the hub's own enables after U1_TIMEOUT, and keeps U2_TIMEOUT for
  // the host's U2 inactivity timeout
  if (UPSTREAM) begin : g_upstream_start
    assign u1_initiates = cfg_i.u1_enable && u1_timed;
    assign u2_initiates = cfg_i.u2_enable && u2_enabled && u1_timed;
  end else begin : g_downstream_start
    logic unused_enables;
    assign unused_enables = cfg_i.u1_enable ^ cfg_i.u2_enable;
    assign u1_initiates   = u1_timed;
    assign u2_initiates   = u2_timed;
  end

  // inactivity count, one tick per microsecond in U0 and U1

  logic [IdleWidth-1:0] idle_count_q;
  logic                 u1_due_q;
  logic                 u2_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
      u1_due_q <= 1'b0;
      u2_due_q <= 1'b0;
    end else begin
      if (busy_i || !(in_u0 || in_u1)) idle_count_q <= '0;
      else if (tick_i && idle_count_q != '1) idle_count_q <= idle_count_q + 1'b1;

      u1_due_q <= !busy_i && idle_count_q > IdleWidth'(cfg_i.u1_timeout);
      u2_due_q <= !busy_i && idle_count_q > IdleWidth'({cfg_i.u2_timeout, 8'h00});
    end
  end

  // held requests from the controller

  // U3_REQ stays held through a lost LGO_U3 or a Recovery and is started again in U0, so that the
  // controller's suspend is not dropped by one bit error. LXU or a second PM_LC_TIMER expiry in a row ends
  // it, so that a partner that never answers does not hold the port's headers for good.
  logic u3_pending_q;
  logic u3_expired_q;
  logic resume_q;
  logic u3_refused;
  logic u3_expiry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u3_pending_q <= 1'b0;
      u3_expired_q <= 1'b0;
      resume_q <= 1'b0;
    end else begin
      if (UPSTREAM || link_reset_i || in_u3 || u3_refused || (u3_expiry && u3_expired_q)) begin
        u3_pending_q <= 1'b0;
      end else if (cfg_i.u3_req) begin
        u3_pending_q <= 1'b1;
      end

      if (!u3_pending_q || cfg_i.u3_req) u3_expired_q <= 1'b0;
      else if (u3_expiry) u3_expired_q <= 1'b1;

      if (link_reset_i || in_u0) resume_q <= 1'b0;
      else if (cfg_i.resume_req && in_u3) resume_q <= 1'b1;
    end
  end

  // handshake state

  lnh_lpm_state_e                   state_q;
  lnh_lpm_state_e                   state_d;
  lnh_lpm_target_e                  target_q;
  lnh_lpm_target_e                  target_d;
  logic                             answer_lau_q;
  logic                             answer_lau_d;
  logic            [CountWidth-1:0] settle_q;
  logic                             held_q;
  lnh_lpm_target_e                  held_target_q;
  logic                             lxu_owed_q;
  logic            [           1:0] refused_q;
  logic                             expired_q;
  logic                             gate_q;

  logic                             pm_lc_expired;
  logic                             pm_entry_expired;
  logic                             fsm_taken;
  logic                             lxu_taken;
  logic                             settle_done;
  logic                             lc_expiry;
  logic                             expired_d;
  logic                             lau_ok;
  logic                             start_u1;
  logic                             start_u2;
  logic                             start_u3;
  logic                             start_target;

  assign settle_done = (target_q == TargetU3 && state_q == StInitSettle) ?
      settle_q >= CountWidth'(QUIET_CYCLES) : settle_q >= CountWidth'(SETTLE_CYCLES);

  always_comb begin
    unique case (target_q)
      TargetU1: lau_ok = cfg_i.force_accept || (u1_enabled && !busy_i);
      TargetU2: lau_ok = cfg_i.force_accept || (u2_enabled && !busy_i);
      default:  lau_ok = UPSTREAM;
    endcase
  end

  assign start_u3 = u3_pending_q && !expired_q;
  assign start_u2 = u2_initiates && (UPSTREAM ? u1_due_q : u2_due_q) && !refused_q[1] && !expired_q &&
      (!UPSTREAM || ds_u2_i);
  assign start_u1 = u1_initiates && u1_due_q && !refused_q[0] && !expired_q && (!UPSTREAM || ds_u1_i);

  // the start condition is checked again at the decision, so a downstream port that left U1 or a timeout
  // written to 00h during the settle time stops the request
  always_comb begin
    unique case (target_q)
      TargetU1: start_target = start_u1 && !busy_i;
      TargetU2: start_target = start_u2 && !busy_i;
      default:  start_target = start_u3;
    endcase
  end

  always_comb begin
    state_d = state_q;
    target_d = target_q;
    answer_lau_d = answer_lau_q;

    unique case (state_q)
      StIdle: begin
        if (rx_lgo) begin
          state_d  = StRespSettle;
          target_d = rx_target;
        end else if (in_u0 && (start_u3 || (!busy_i && (start_u2 || start_u1)))) begin
          state_d  = StInitSettle;
          target_d = start_u3 ? TargetU3 : start_u2 ? TargetU2 : TargetU1;
        end
      end
      StInitSettle: begin
        if (rx_lgo) begin
          state_d  = StRespSettle;
          target_d = rx_target;
        end else if (settle_done) begin
          state_d = start_target ? StInitSend : StIdle;
        end
      end
      StInitSend: if (fsm_taken) state_d = StInitWait;
      StInitWait: begin
        if (rx_lau) begin
          state_d = StInitLpma;
        end else if (rx_lxu && held_q) begin
          state_d  = StRespSettle;
          target_d = held_target_q;
        end else if (rx_lxu) begin
          state_d = StIdle;
        end else if (pm_lc_expired) begin
          state_d = StIdle;
        end
      end
      StInitLpma: if (fsm_taken) state_d = StRequest;
      StRespSettle: begin
        if (settle_done) begin
          state_d = StRespSend;
          answer_lau_d = lau_ok;
        end
      end
      StRespSend: if (fsm_taken) state_d = answer_lau_q ? StEntryWait : StIdle;
      StEntryWait: if (rx_lpma || pm_entry_expired) state_d = StRequest;
      default: ;
    endcase

    if (!in_u0) state_d = StIdle;
  end

  // crossing requests: the downstream port refuses, the upstream port holds the request

  logic own_lgo_out;
  logic own_lgo_next;
  assign own_lgo_out  = state_q inside {StInitSend, StInitWait};
  assign own_lgo_next = state_d inside {StInitSend, StInitWait};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      target_q <= TargetU1;
      answer_lau_q <= 1'b0;
      settle_q <= '0;
      held_q <= 1'b0;
      held_target_q <= TargetU1;
      lxu_owed_q <= 1'b0;
      refused_q <= '0;
      expired_q <= 1'b0;
      gate_q <= 1'b0;
    end else begin
      state_q <= state_d;
      target_q <= target_d;
      answer_lau_q <= answer_lau_d;
      gate_q <= state_d != StIdle || expired_d;

      if (state_d != state_q || (state_q == StInitSettle && target_q == TargetU3 && inflight_i)) begin
        settle_q <= '0;
      end else if (!settle_done) begin
        settle_q <= settle_q + 1'b1;
      end

      if (!own_lgo_next) held_q <= 1'b0;
      else if (UPSTREAM && own_lgo_out && rx_lgo) held_q <= 1'b1;
      if (UPSTREAM && own_lgo_out && rx_lgo) held_target_q <= rx_target;

      if (!in_u0 || lxu_taken) lxu_owed_q <= 1'b0;
      else if (!UPSTREAM && own_lgo_out && rx_lgo) lxu_owed_q <= 1'b1;

      expired_q <= expired_d;

      if (busy_i || !in_u0) begin
        refused_q <= '0;
      end else if (state_q == StInitWait && state_d == StIdle && !rx_lxu) begin
        refused_q <= '1;
      end else if (state_q == StInitWait && rx_lxu && !rx_lau) begin
        if (target_q == TargetU1) refused_q[0] <= 1'b1;
        if (target_q == TargetU2) refused_q[1] <= 1'b1;
      end
    end
  end

  assign gate_o = gate_q;

  // pm channel: an offer stays until the framer takes it

  logic         fsm_offer;
  lnh_lc_info_t fsm_lc;
  logic         lxu_active_q;
  logic         pick_lxu;

  always_comb begin
    fsm_offer = 1'b1;
    fsm_lc = LNH_LC_LXU;
    unique case (state_q)
      StInitSend: begin
        unique case (target_q)
          TargetU2: fsm_lc = LNH_LC_LGO_U2;
          TargetU3: fsm_lc = LNH_LC_LGO_U3;
          default:  fsm_lc = LNH_LC_LGO_U1;
        endcase
      end
      StInitLpma: fsm_lc = LNH_LC_LPMA;
      StRespSend: fsm_lc = answer_lau_q ? LNH_LC_LAU : LNH_LC_LXU;
      default: fsm_offer = 1'b0;
    endcase
  end

  // after PM_LC_TIMER expiry the gate stays set and nothing more is started until the link has left U0,
  // because a partner whose LAU was lost still enters the state on its PM_ENTRY_TIMER
  assign lc_expiry = state_q == StInitWait && pm_lc_expired && !rx_lau && !rx_lxu;
  assign expired_d = in_u0 && (expired_q || lc_expiry);

  assign pick_lxu = lxu_owed_q && (lxu_active_q || !fsm_offer);
  assign pm_valid_o = pick_lxu || fsm_offer;
  assign pm_lc_o = pick_lxu ? LNH_LC_LXU : fsm_lc;
  // the framer's ready is registered from the previous cycle's U0 and the framer drops a command held as
  // the link leaves U0, so a take counts only in U0
  assign lxu_taken = pick_lxu && pm_ready_i && in_u0;
  assign fsm_taken = !pick_lxu && fsm_offer && pm_ready_i && in_u0;
  assign u3_refused = state_q == StInitWait && target_q == TargetU3 && rx_lxu && !rx_lau;
  assign u3_expiry = lc_expiry && target_q == TargetU3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lxu_active_q <= 1'b0;
    else lxu_active_q <= pick_lxu && !pm_ready_i && in_u0;
  end

  // pm timers, started when the command's last symbol has left

  logic [PmTimerWidth-1:0] pm_lc_limit;
  logic [PmTimerWidth-1:0] pm_entry_limit;

  assign pm_lc_limit = x2_i ? PmTimerWidth'(LNH_PM_LC_X2_US) : PmTimerWidth'(LNH_PM_LC_US);
  assign pm_entry_limit = x2_i ? PmTimerWidth'(LNH_PM_ENTRY_X2_US) : PmTimerWidth'(LNH_PM_ENTRY_US);

  logic         pm_lc_running;
  logic         pm_entry_running;
  lnh_lc_kind_e sent_kind;
  logic         lgo_left;
  logic         lau_left;

  assign sent_kind = lnh_lc_kind(pm_sent_lc_i);
  assign lgo_left = pm_sent_i && sent_kind inside {LNH_LC_K_LGO_U1, LNH_LC_K_LGO_U2, LNH_LC_K_LGO_U3};
  assign lau_left = pm_sent_i && sent_kind == LNH_LC_K_LAU;

  lnh_tick_timer #(
      .WIDTH(PmTimerWidth)
  ) u_pm_lc_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (lgo_left && state_q == StInitWait && !pm_lc_running),
      .stop_i   (state_q == StInitWait && state_d != StInitWait),
      .limit_i  (pm_lc_limit),
      .running_o(pm_lc_running),
      .expired_o(pm_lc_expired)
  );

  lnh_tick_timer #(
      .WIDTH(PmTimerWidth)
  ) u_pm_entry_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .start_i  (lau_left && state_q == StEntryWait && !pm_entry_running),
      .stop_i   (state_q == StEntryWait && state_d != StEntryWait),
      .limit_i  (pm_entry_limit),
      .running_o(pm_entry_running),
      .expired_o(pm_entry_expired)
  );

  // link requests: a wake goes ahead of U2 from U1

  lnh_link_req_e req_d;
  lnh_link_req_e req_q;
  logic          wake;
  logic          u1_to_u2;

  assign wake = ((in_u1 || in_u2) && (busy_i || u3_pending_q)) || (resume_q && !in_u0);
  assign u1_to_u2 = in_u1 && u2_timed && u2_due_q;

  always_comb begin
    req_d = LNH_REQ_NONE;
    if (wake) begin
      req_d = LNH_REQ_U0;
    end else if (u1_to_u2) begin
      req_d = LNH_REQ_U2;
    end else if (state_q == StRequest && in_u0) begin
      unique case (target_q)
        TargetU2: req_d = LNH_REQ_U2;
        TargetU3: req_d = LNH_REQ_U3;
        default:  req_d = LNH_REQ_U1;
      endcase
    end
  end

  // a wake is held through Recovery until U0
  logic wake_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= LNH_REQ_NONE;
      wake_hold_q <= 1'b0;
    end else begin
      if (link_reset_i || in_u0) wake_hold_q <= 1'b0;
      else if (wake) wake_hold_q <= 1'b1;

      req_q <= (wake_hold_q && !in_u0 && !link_reset_i) ? LNH_REQ_U0 : req_d;
    end
  end

  assign req_o = req_q;

  // events

  logic lxu_heard;
  logic reject_extra_q;

  assign lxu_heard = state_q == StInitWait && rx_lxu && !rx_lau;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_o <= 1'b0;
      lpm_entry_o <= 1'b0;
      lpm_reject_o <= 1'b0;
      reject_extra_q <= 1'b0;
    end else begin
      recovery_o <= state_q == StInitWait && pm_lc_expired && !rx_lau && !rx_lxu && in_u0;
      lpm_entry_o <= (state_q == StInitWait && rx_lau) ||
          (fsm_taken && state_q == StRespSend && answer_lau_q);
      lpm_reject_o <= lxu_taken || lxu_heard || reject_extra_q ||
          (fsm_taken && state_q == StRespSend && !answer_lau_q);
      reject_extra_q <= lxu_taken && lxu_heard;
    end
  end

`ifndef LNH_NO_SVA
  logic         lgo_or_lau;
  lnh_lc_info_t last_lc_q;
  logic         last_u0_q;
  logic         lc_running_q;
  logic         entry_running_q;
  logic         lgo_left_q;
  logic         lau_left_q;

  assign lgo_or_lau = pm_lc_o inside {LNH_LC_LGO_U1, LNH_LC_LGO_U2, LNH_LC_LGO_U3, LNH_LC_LAU};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_lc_q <= '0;
      last_u0_q <= 1'b0;
      lc_running_q <= 1'b0;
      entry_running_q <= 1'b0;
      lgo_left_q <= 1'b0;
      lau_left_q <= 1'b0;
    end else begin
      last_lc_q <= pm_lc_o;
      last_u0_q <= in_u0;
      lc_running_q <= pm_lc_running;
      entry_running_q <= pm_entry_running;
      lgo_left_q <= lgo_left;
      lau_left_q <= lau_left;
    end
  end

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_o));
  a_gate_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(gate_o));
  a_gate_before_entry_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_valid_o && lgo_or_lau |-> gate_o);
  a_lgo_u3_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_valid_o && pm_ready_i && pm_lc_o == LNH_LC_LGO_U3 |-> !inflight_i);
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_valid_o && !pm_ready_i && in_u0 |=> !in_u0 || (pm_valid_o && pm_lc_o == last_lc_q));
  a_lc_timer_only_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_lc_running |-> state_q == StInitWait);
  a_entry_timer_only_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_entry_running |-> state_q == StEntryWait);
  a_lc_timer_from_wire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_lc_running && !lc_running_q |-> lgo_left_q);
  a_entry_timer_from_wire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_entry_running && !entry_running_q |-> lau_left_q);
  a_mode_stable_in_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_u0 && last_u0_q |-> $stable(x2_i));

  // the state that the last LAU agreed in this U0 period, from the commands taken and received
  function automatic lnh_link_req_e lgo_state(lnh_lc_kind_e kind);
    unique case (kind)
      LNH_LC_K_LGO_U1: return LNH_REQ_U1;
      LNH_LC_K_LGO_U2: return LNH_REQ_U2;
      LNH_LC_K_LGO_U3: return LNH_REQ_U3;
      default:         return LNH_REQ_NONE;
    endcase
  endfunction

  lnh_link_req_e sent_lgo_q;
  lnh_link_req_e heard_lgo_q;
  lnh_link_req_e agreed_q;
  lnh_lc_kind_e  taken_kind;
  logic          pm_take;

  assign pm_take = pm_valid_o && pm_ready_i && in_u0;
  assign taken_kind = lnh_lc_kind(pm_lc_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_lgo_q  <= LNH_REQ_NONE;
      heard_lgo_q <= LNH_REQ_NONE;
      agreed_q    <= LNH_REQ_NONE;
    end else if (!in_u0) begin
      sent_lgo_q  <= LNH_REQ_NONE;
      heard_lgo_q <= LNH_REQ_NONE;
      agreed_q    <= LNH_REQ_NONE;
    end else begin
      if (rx_lau) begin
        agreed_q   <= sent_lgo_q;
        sent_lgo_q <= LNH_REQ_NONE;
      end
      if (rx_lxu) sent_lgo_q <= LNH_REQ_NONE;
      if (pm_take && taken_kind == LNH_LC_K_LAU) begin
        agreed_q    <= heard_lgo_q;
        heard_lgo_q <= LNH_REQ_NONE;
      end
      if (pm_take && taken_kind == LNH_LC_K_LXU) heard_lgo_q <= LNH_REQ_NONE;
      if (pm_take && lgo_state(taken_kind) != LNH_REQ_NONE) sent_lgo_q <= lgo_state(taken_kind);
      if (rx_lgo) heard_lgo_q <= lgo_state(rx_kind);
    end
  end

  // U1, U2 and U3 are requested from U0 only for the state that an LAU agreed since the link entered U0
  a_request_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_u0_q && req_o inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} |-> req_o == agreed_q)
  else $error("request %s in U0, agreed %s", req_o.name(), agreed_q.name());

  if (UPSTREAM) begin : g_upstream_sva
    a_no_lgo_u3 :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(pm_valid_o && pm_lc_o == LNH_LC_LGO_U3));
    a_no_lxu_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !lxu_owed_q);
  end else begin : g_downstream_sva
    a_no_held_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !held_q);
  end
`endif

endmodule
