package lnh_tb_pkg;

  import lnh_pkg::*;

  // reference model and crcs
  import "DPI-C" function int unsigned lnh_ref_crc16(
    input int unsigned dw0,
    input int unsigned dw1,
    input int unsigned dw2
  );
  import "DPI-C" function int unsigned lnh_ref_crc5(input int unsigned bits);
  import "DPI-C" function int unsigned lnh_ref_crc32_start();
  import "DPI-C" function int unsigned lnh_ref_crc32_byte(
    input int unsigned reg_value,
    input byte unsigned data
  );
  import "DPI-C" function int unsigned lnh_ref_crc32_field(input int unsigned reg_value);
  import "DPI-C" function int lnh_ref_selftest();
  import "DPI-C" function void lnh_ref_reset(input int num_ds);
  import "DPI-C" function void lnh_ref_config(
    input int depth,
    input int depth_valid,
    input int hub_addr,
    input int tt_periodic
  );
  import "DPI-C" function void lnh_ref_port(
    input int port,
    input int state,
    input int gen2,
    input int x2
  );
  import "DPI-C" function void lnh_ref_up_type2(input int buffers);
  import "DPI-C" function int lnh_ref_mode_ok(
    input int gen2,
    input int x2
  );
  import "DPI-C" function int lnh_ref_credit_max(input int x2);
  import "DPI-C" function int lnh_ref_seq_window(input int gen2);
  import "DPI-C" function int lnh_ref_pm_lc_us(input int x2);
  import "DPI-C" function int lnh_ref_pm_entry_us(input int x2);
  import "DPI-C" function int lnh_ref_lanes(input int port);
  import "DPI-C" function int lnh_ref_rate(
    input int port,
    input int gen2,
    input int x2
  );
  import "DPI-C" function int lnh_ref_hub_credits(
    input int port,
    input int gen2,
    input int cls
  );
  import "DPI-C" function void lnh_ref_configured(
    input int port,
    input int configured
  );
  import "DPI-C" function void lnh_ref_power_mix(input int on);
  import "DPI-C" function int lnh_ref_class(
    input int unsigned dw0,
    input int unsigned dw1
  );
  import "DPI-C" function int lnh_ref_route(
    input int ingress,
    input int unsigned dw0,
    input int unsigned dw1,
    output int egress,
    output int copy,
    output int lcw_bits
  );
  import "DPI-C" function void lnh_ref_expect(
    input int ingress,
    input int egress,
    input int cls,
    input int unsigned id
  );
  import "DPI-C" function int lnh_ref_deliver(
    input int egress,
    input int cls,
    input int unsigned id,
    output int ingress
  );
  import "DPI-C" function void lnh_ref_flush(input int egress);
  import "DPI-C" function void lnh_ref_forget(input int unsigned id);
  import "DPI-C" function int lnh_ref_pending(input int egress);
  import "DPI-C" function int unsigned lnh_ref_oldest(input int egress);
  import "DPI-C" function int lnh_ref_count(input int what);
  import "DPI-C" function void lnh_ref_may_lose(input int unsigned id);
  import "DPI-C" function int lnh_ref_state(
    input int unsigned id,
    output int egress
  );
  import "DPI-C" function void lnh_ref_expect_itp(
    input int egress,
    input int unsigned id
  );
  import "DPI-C" function void lnh_ref_itp_supersede(input int egress);
  import "DPI-C" function void lnh_ref_itp_unit(input int unsigned unit);
  import "DPI-C" function int lnh_ref_itp_targets(input int ingress);
  import "DPI-C" function int lnh_ref_itp_window(
    input int unsigned corr_in,
    input int unsigned cycles,
    output int low,
    output int high
  );

  localparam int CyclesPerUs = 450;
  localparam int ControllerPort = 8;
  localparam int MaxPorts = 8;

  // route decisions and delivery results of the reference model
  localparam int RouteForward = 0;
  localparam int RouteController = 1;
  localparam int RouteMisroute = 2;
  localparam int RouteDefer = 3;
  localparam int RouteLmpDrop = 4;
  localparam int RouteItpDrop = 5;
  localparam int RouteItp = 6;
  localparam int DeliverOk = 0;
  localparam int DeliverUnknown = 1;
  localparam int DeliverDuplicate = 2;
  localparam int DeliverReorder = 3;
  localparam int DeliverLate = 4;

  // header types
  localparam bit [4:0] TypeLmp = 5'b00000;
  localparam bit [4:0] TypeTp = 5'b00100;
  localparam bit [4:0] TypeDph = 5'b01000;
  localparam bit [4:0] TypeItp = 5'b01100;

  // link command codes, bits 10:0
  localparam bit [10:0] LcLgood = 11'b00_00_0000000;
  localparam bit [10:0] LcLcrd = 11'b00_01_0000000;
  localparam bit [10:0] LcLrty = 11'b00_10_0000000;
  localparam bit [10:0] LcLbad = 11'b00_11_0000000;
  localparam bit [10:0] LcLxu = 11'b01_10_0000000;
  localparam bit [10:0] LcLup = 11'b10_00_0000000;
  localparam bit [10:0] LcLdn = 11'b10_11_0000000;

  // testbench protocol, TP subtype in dw1 3:0
  localparam int SubData = 0;
  localparam int SubAck = 1;
  localparam int SubRetry = 2;
  localparam int SubRequest = 3;
  localparam int SubResponse = 4;
  localparam int SubErdy = 5;

  // DPP outcome at a receiver
  localparam int DppNone = 0;
  localparam int DppGood = 1;
  localparam int DppCrc = 2;
  localparam int DppAbort = 3;
  localparam int DppLost = 4;

  // faults a sender puts on the first transmission of a packet
  localparam int FaultNone = 0;
  localparam int FaultHeaderCrc = 1;
  localparam int FaultLcwCrc = 2;
  localparam int FaultHeaderKind = 3;
  localparam int FaultDppData = 4;
  localparam int FaultDppAbort = 5;
  localparam int FaultLength = 6;
  localparam int FaultStartSet = 7;
  localparam int FaultTypeBit = 8;
  localparam int FaultDeferBit = 9;

  // mark is the header sequence number plus one on the last byte of a header
  typedef struct packed {
    lnh_kind_e  kind;
    logic [7:0] data;
    logic [4:0] mark;
  } lnh_tb_sym_t;

  int unsigned lnh_tb_now;
  bit lnh_tb_debug;

  // timer registers as last written, for the idle checks of the partners
  int lnh_tb_us_cycles = 450;
  int lnh_tb_idle_us = 10;
  int unsigned lnh_tb_timers_set_at;

  // marks of a tagged DPP byte and of the last symbols of an LBAD and an LGOOD, above every sequence mark
  localparam bit [4:0] MarkTagged = 5'd31;
  localparam bit [4:0] MarkLbad = 5'd30;
  localparam bit [4:0] MarkLgood = 5'd29;

  // The specification gives no time for LRTY once the packets allowed ahead of it have left, so the testbench
  // allows the acknowledgment target.
  localparam int LrtyCycles = 120;

  // latest first symbol of a header start set on tx_sym_o after an LBAD, in cycles with tx_ready_i set
  localparam int LbadStartCycles = 8;

  function automatic byte unsigned lnh_tb_payload(int unsigned id, int index);
    int unsigned mix;
    mix = id * 32'h9e3779b1 + 32'(index) * 32'h0001_0193;
    return byte'(mix[31:24] ^ mix[15:8] ^ 8'(index));
  endfunction

  function automatic bit [15:0] lnh_tb_lc_word(bit [10:0] info);
    return {5'(lnh_ref_crc5(32'(info))), info};
  endfunction

  function automatic bit lnh_tb_lc_ok(bit [15:0] word);
    return word[15:11] == 5'(lnh_ref_crc5(32'(word[10:0])));
  endfunction

  class lnh_tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0];
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % 32'(limit));
    endfunction

    function bit chance_ppm(int ppm);
      if (ppm <= 0) return 0;
      return (next() % 1000000) < 32'(ppm);
    endfunction
  endclass

  class lnh_tb_packet;
    bit [31:0] dw0;
    bit [31:0] dw1;
    bit [31:0] dw2;
    bit [3:0] seq;
    bit dl;
    bit df;
    bit [2:0] depth;
    byte unsigned data[];
    int cls;
    int fault;
    int dpp_status;
    int unsigned sent_at;
    int unsigned in_at[$];
    int unsigned start_at;
    // a credit of the present entry to U0 was spent on it, and the hub gave that credit
    bit charged;
    bit backed;

    function bit [4:0] kind();
      return dw0[4:0];
    endfunction

    function bit is_dph();
      return dw0[4:0] == TypeDph;
    endfunction

    function bit has_dpp();
      return is_dph() && !df;
    endfunction

    function int unsigned id();
      return dw2;
    endfunction

    function int sub();
      return int'(dw1[3:0]);
    endfunction

    function bit [10:0] lcw_info();
      return {df, dl, depth, 2'b00, seq};
    endfunction

    function lnh_tb_packet copy();
      lnh_tb_packet other = new();
      other.dw0 = dw0;
      other.dw1 = dw1;
      other.dw2 = dw2;
      other.seq = seq;
      other.dl = dl;
      other.df = df;
      other.depth = depth;
      other.data = data;
      other.cls = cls;
      return other;
    endfunction
  endclass

  typedef class lnh_tb_sb;

  // Headers that a receiver must refuse, found on the stream before the PCS model damages it. One hit leaves every
  // framing set recognized, so the first header after entry to U0 whose 16 bytes take the only hit must draw LBAD.
  // A U0 period is passed over once two hits come within HitSpacing symbols, because they can break a set or a
  // replica, and an LBAD is owed only if the link then stays in U0 for LbadAge cycles.
  class lnh_tb_hit_track;
    localparam int HitSpacing = 24;
    localparam int LbadAge = 20 * CyclesPerUs;

    int set_run;
    lnh_kind_e set_kind;
    int set_hits;
    int body_left;
    int body_hits;
    int replica_left;
    int other_hits;
    int since_hit = HitSpacing;
    bit doubt;
    bit refused;
    bit owed_open;
    int unsigned owed_at;
    int owed_closed;
    int refusals;
    int headers_hit;

    function void symbol(lnh_tb_sym_t clean, bit hit);
      if (hit) begin
        if (since_hit < HitSpacing) doubt = 1;
        since_hit = 0;
      end else if (since_hit < HitSpacing) begin
        since_hit++;
      end

      // header bytes, then the replica of a gen 2 DPH
      if (body_left > 0) begin
        body_hits += int'(hit);
        body_left--;
        if (body_left == 0 && replica_left == 0) header_end();
        return;
      end
      if (replica_left > 0) begin
        other_hits += int'(hit);
        replica_left--;
        if (replica_left == 0) header_end();
        return;
      end

      // start set
      if (clean.kind == LNH_K_EPF && set_run == 3) begin
        body_left = 16;
        body_hits = 0;
        replica_left = set_kind == LNH_K_DPHP ? 4 : 0;
        other_hits = set_hits + int'(hit);
        set_run = 0;
        return;
      end
      if (clean.kind inside {LNH_K_SHP, LNH_K_DPHP}) begin
        if (clean.kind != set_kind || set_run == 3) set_run = 0;
        if (set_run == 0) set_hits = 0;
        set_kind = clean.kind;
        set_run++;
        set_hits += int'(hit);
      end else begin
        set_run = 0;
      end
    endfunction

    // a hit in the start set alone, or in the replica of a good DPH, leaves the header good
    function void header_end();
      if (body_hits == 0 && other_hits == 0) return;
      headers_hit++;
      if (body_hits == 0 || refused) return;
      refused = 1;
      if (body_hits == 1 && other_hits == 0 && !doubt) begin
        refusals++;
        owed_open = 1;
        owed_at = lnh_tb_now;
      end
    endfunction

    function bit aged();
      return owed_open && lnh_tb_now - owed_at >= LbadAge;
    endfunction

    // the link left U0
    function void flush();
      if (aged()) owed_closed++;
      owed_open = 0;
      doubt = 0;
      refused = 0;
      set_run = 0;
      body_left = 0;
      replica_left = 0;
      since_hit = HitSpacing;
    endfunction

    function int owed();
      return owed_closed + int'(aged());
    endfunction

    function void clear();
      flush();
      owed_closed = 0;
      refusals = 0;
      headers_hit = 0;
    endfunction
  endclass

  class lnh_tb_pcs;
    lnh_tb_rng rng;
    int lanes = LNH_LANES;
    int rx_num = 1210;
    int tx_num = 1210;
    int den = 1800;
    int rx_acc;
    int tx_acc;
    int skp_ppm = 5000;
    int corrupt_rx_ppm;
    int corrupt_tx_ppm;
    int backpressure_pct;
    int corrupted_rx;
    int corrupted_tx;
    logic [4:0] marks[$];
    int carried_rx;
    int carried_tx;
    lnh_tb_hit_track rx_hits = new();
    lnh_tb_hit_track tx_hits = new();

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    // words of lanes symbols in den cycles, from the reference model
    virtual function void set_mode(int port, bit gen2, bit x2);
      lanes = lnh_ref_lanes(port);
      rx_num = lnh_ref_rate(port, int'(gen2), int'(x2));
      tx_num = rx_num;
    endfunction

    function void set_speed(bit gen2);
      set_mode(1, gen2, 0);
    endfunction

    // a word toward the hub in every cycle while the partner has symbols, tx_ready_i stays at the link rate
    function void word_per_cycle();
      rx_num = den;
    endfunction

    function lnh_tb_sym_t corrupt(lnh_tb_sym_t sym, int ppm, ref int counter);
      int kind;
      if (!rng.chance_ppm(ppm)) return sym;
      counter++;
      if (sym.kind == LNH_K_DATA && rng.below(4) != 0) begin
        sym.data ^= 8'(1 << rng.below(8));
      end else begin
        kind = rng.below(8);
        if (kind == int'(sym.kind)) kind = (kind + 1) % 8;
        sym.kind = lnh_kind_e'(kind);
        if (sym.kind == LNH_K_DATA) sym.data = 8'(rng.next());
      end
      return sym;
    endfunction

    virtual function void flush();
      marks.delete();
      rx_acc = 0;
      tx_acc = 0;
      rx_hits.flush();
      tx_hits.flush();
    endfunction

    function lnh_tb_sym_t rx_symbol(ref lnh_tb_sym_t source[$]);
      lnh_tb_sym_t clean;
      lnh_tb_sym_t sym;
      clean = source.pop_front();
      sym = corrupt(clean, corrupt_rx_ppm, corrupted_rx);
      rx_hits.symbol(clean, sym != clean);
      carried_rx++;
      if (sym.mark != 0) marks.push_back(sym.mark);
      return sym;
    endfunction

    // one received word toward the far side, drawn from the sender's symbol queue
    virtual function lnh_up_rx_sym_t rx_word(ref lnh_tb_sym_t source[$]);
      lnh_up_rx_sym_t word;
      word = '0;
      rx_acc += rx_num;
      if (rx_acc < den) return word;
      rx_acc -= den;
      if (source.size() == 0 && !rng.chance_ppm(skp_ppm * 4)) return word;
      word.valid = 1'b1;
      for (int lane = 0; lane < lanes; lane++) begin
        lnh_tb_sym_t sym;
        if (source.size() == 0 || rng.chance_ppm(skp_ppm)) begin
          sym = '{kind: LNH_K_SKP, data: 8'h00, mark: 5'd0};
        end else begin
          sym = rx_symbol(source);
        end
        word.word.data[lane] = sym.data;
        word.word.kind[lane] = sym.kind;
      end
      return word;
    endfunction

    virtual function bit tx_ready();
      tx_acc += tx_num;
      if (tx_acc < den) return 0;
      tx_acc -= den;
      if (backpressure_pct > 0 && rng.below(100) < backpressure_pct) return 0;
      return 1;
    endfunction

    function lnh_tb_sym_t tx_symbol(lnh_tb_sym_t sym);
      lnh_tb_sym_t damaged;
      carried_tx++;
      damaged = corrupt(sym, corrupt_tx_ppm, corrupted_tx);
      tx_hits.symbol(sym, damaged != sym);
      return damaged;
    endfunction
  endclass

  `include "lnh_tb_pcs_limit.svh"

  typedef class lnh_tb_lpm;

  class lnh_tb_ltssm;
    lnh_link_state_e state = LNH_LS_DOWN;
    lnh_tb_lpm pm;
    bit gen2 = 1;
    bit x2;
    bit mode_pending;
    bit gen2_next;
    bit x2_next;
    int mode_changes;
    int timer;
    bit train_enable = 1;
    bit hold_down;
    bit partner_recovery;
    bit wake;
    lnh_link_state_e pm_target = LNH_LS_U0;
    int down_cycles = 45;
    int polling_cycles = 900;
    int recovery_cycles = 1350;
    int pm_cycles = 20;
    int request_delay;
    int request_age;
    // RETRAIN is acted on once it has been held for more than retrain_delay cycles
    int retrain_delay;
    int retrain_age;
    lnh_link_req_e aged_request = LNH_REQ_NONE;
    int recoveries;
    int hub_recoveries;
    int unsigned recovery_at;
    int retrains;
    int downs;

    function void go(lnh_link_state_e next);
      if (next == LNH_LS_RECOVERY) begin
        recoveries++;
        recovery_at = lnh_tb_now;
      end
      if (next == LNH_LS_DOWN) begin
        downs++;
        if (mode_pending) begin
          gen2 = gen2_next;
          x2 = x2_next;
          mode_pending = 0;
          mode_changes++;
        end
      end
      state = next;
      timer = 0;
      if (next != LNH_LS_U0) partner_recovery = 0;
      if (next == LNH_LS_U0) wake = 0;
    endfunction

    // speed and lanes change while the link is down or polling, else at its next entry to DOWN
    function bit set_mode(bit gen2_mode, bit x2_mode);
      if (state inside {LNH_LS_DOWN, LNH_LS_POLLING}) begin
        if (gen2 != gen2_mode || x2 != x2_mode) mode_changes++;
        gen2 = gen2_mode;
        x2 = x2_mode;
        mode_pending = 0;
        return 1;
      end
      gen2_next = gen2_mode;
      x2_next = x2_mode;
      mode_pending = 1;
      return 0;
    endfunction

    function bit mode_ok();
      return lnh_ref_mode_ok(int'(gen2), int'(x2)) != 0;
    endfunction

    function bit step(lnh_link_req_e req, output lnh_link_state_e old);
      old = state;
      timer++;

      // a U1, U2 or U3 request is acted on once it has been held for request_delay cycles
      if (req == aged_request) request_age++;
      else request_age = 0;
      aged_request = req;

      if (req == LNH_REQ_RETRAIN) retrain_age++;
      else retrain_age = 0;

      if (req == LNH_REQ_RETRAIN && state != LNH_LS_DOWN && retrain_age > retrain_delay) begin
        retrains++;
        go(LNH_LS_DOWN);
        return 1;
      end
      if (hold_down && state != LNH_LS_DOWN) begin
        go(LNH_LS_DOWN);
        return 1;
      end
      case (state)
        LNH_LS_DOWN: begin
          if (train_enable && !hold_down && req != LNH_REQ_RETRAIN && timer >= down_cycles) go(LNH_LS_POLLING);
        end
        LNH_LS_POLLING: begin
          if (timer >= polling_cycles) go(LNH_LS_U0);
        end
        LNH_LS_U0: begin
          if (req == LNH_REQ_RECOVERY || partner_recovery) begin
            if (req == LNH_REQ_RECOVERY) hub_recoveries++;
            go(LNH_LS_RECOVERY);
          end
          else if (req inside {LNH_REQ_U1, LNH_REQ_U2, LNH_REQ_U3} && request_age >= request_delay &&
                   (pm == null || pm.allow(req))) begin
            go(req == LNH_REQ_U1 ? LNH_LS_U1 : req == LNH_REQ_U2 ? LNH_LS_U2 : LNH_LS_U3);
          end
          else if (pm_target != LNH_LS_U0 && timer >= pm_cycles) go(pm_target);
        end
        LNH_LS_RECOVERY: begin
          if (timer >= recovery_cycles) go(LNH_LS_U0);
        end
        default: begin
          if (state == LNH_LS_U1 && req == LNH_REQ_U2) go(LNH_LS_U2);
          else if ((req == LNH_REQ_U0 || wake) && timer >= pm_cycles) begin
            pm_target = LNH_LS_U0;
            go(LNH_LS_RECOVERY);
          end
        end
      endcase
      return state != old;
    endfunction
  endclass

  `include "lnh_tb_lmp.svh"
  `include "lnh_tb_lpm.svh"
  `include "lnh_tb_link.svh"
  `include "lnh_tb_agent.svh"
  `include "lnh_tb_itp.svh"
  `include "lnh_tb_cov.svh"
  `include "lnh_tb_sb.svh"
  `include "lnh_tb_port.svh"

endpackage
