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
  bit lnh_tb_dpp_trace;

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

  // the framing set that four symbols make, recognized with three of them, or -1
  function automatic int lnh_tb_match_set(lnh_tb_sym_t s0, lnh_tb_sym_t s1, lnh_tb_sym_t s2, lnh_tb_sym_t s3);
    lnh_kind_e sets[6] = '{LNH_K_SHP, LNH_K_DPHP, LNH_K_SDP, LNH_K_END, LNH_K_EDB, LNH_K_SLC};
    foreach (sets[i]) begin
      int hits;
      hits = int'(s0.kind == sets[i]) + int'(s1.kind == sets[i]) + int'(s2.kind == sets[i]) +
          int'(s3.kind == LNH_K_EPF);
      if (hits >= 3) return int'(sets[i]);
    end
    return -1;
  endfunction

  // DPP_BAD of the hub's ingress, predicted by a receiver of the interface specification that reads the stream
  // as the hub gets it, after the PCS model's damage. A DPP counts when it follows an accepted DPH and its CRC-32
  // fails, it ends with DPPABORT, its framing is lost or it runs over 1,024 bytes. The DPP of a refused header,
  // or of any header while the receiver ignores until LRTY, counts nothing. Flipped data bits keep the count
  // exact. Where the specification leaves the count open, the DPP goes into the margin instead: a control symbol
  // inside the DPP, a damaged replica of an accepted DPH, and a DPH accepted but with no DPP begun when the link
  // left U0. A hit that changes a symbol's kind can move a framing set, so from it until the link goes down
  // every DPP that starts goes into the margin.
  class lnh_tb_dpp_track;
    localparam int Idle = 0;
    localparam int Header = 1;
    localparam int Replica = 2;
    localparam int Command = 3;
    localparam int Data = 4;
    // a header accepted this close to a cut may not have been taken by the hub
    localparam int CutMargin = 100;

    int port;
    bit gen2 = 1;
    int state;
    lnh_tb_sym_t window[$];
    lnh_tb_sym_t body[$];
    byte unsigned header_bytes[16];
    bit dph_start;
    bit [3:0] expect_seq;
    bit ignoring;
    bit owed;
    bit owed_unsure;
    bit counted;
    bit counted_unsure;
    int unsigned accepted_at;
    bit doubt;
    int clean_sdp;
    bit cut_sure;
    bit cut_unsure;

    // DPP_BAD lies from sure to sure + unsure
    int sure;
    int unsure;
    int dpps;
    int ignored_dpps;
    int ignored_bad;
    int refused;
    int flips;
    int kind_hits;

    function void clear();
      sure = 0;
      unsure = 0;
      dpps = 0;
      ignored_dpps = 0;
      ignored_bad = 0;
      refused = 0;
      flips = 0;
      kind_hits = 0;
    endfunction

    function int modulus();
      return gen2 ? 16 : 8;
    endfunction

    function void note(string what);
      if (lnh_tb_dpp_trace) $display("%0d DPP_BAD model, port %0d: %s", lnh_tb_now, port, what);
    endfunction

    function void count(bit certain);
      if (doubt) note("count in doubt");
      else if (certain) note("count one");
      else note("count at most one");
      if (doubt) return;
      if (certain) sure++;
      else unsure++;
    endfunction

    function void symbol(lnh_tb_sym_t clean, lnh_tb_sym_t sym);
      if (sym.kind != clean.kind) begin
        kind_hits++;
        doubt = 1;
      end else if (sym.data != clean.data) begin
        flips++;
      end

      // in doubt the margin takes every DPP of the stream as sent
      if (clean.kind == LNH_K_SDP) begin
        clean_sdp++;
      end else begin
        if (clean.kind == LNH_K_EPF && clean_sdp == 3 && doubt) unsure++;
        clean_sdp = 0;
      end

      case (state)
        Idle: begin
          window.push_back(sym);
          if (window.size() > 4) void'(window.pop_front());
          if (window.size() == 4) begin
            int set;
            set = lnh_tb_match_set(window[0], window[1], window[2], window[3]);
            if (set >= 0) begin
              window.delete();
              start_set(set);
            end
          end
        end
        Data: begin
          int size;
          int set;
          body.push_back(sym);
          size = body.size();
          if (size >= 4) begin
            set = lnh_tb_match_set(body[size-4], body[size-3], body[size-2], body[size-1]);
            if (set == int'(LNH_K_END) || set == int'(LNH_K_EDB)) data_end(set == int'(LNH_K_EDB));
            else if (size > LNH_MAX_DPP + 8) overrun();
          end
        end
        default: begin
          body.push_back(sym);
          if (state == Header && body.size() == 16) header_end();
          else if (state == Replica && body.size() == 4) replica_end();
          else if (state == Command && body.size() == 4) command_end();
        end
      endcase
    endfunction

    function void start_set(int set);
      // an accepted DPH whose DPP does not follow has lost its framing
      if (owed && set != int'(LNH_K_SDP)) begin
        owed = 0;
        count(1);
      end
      body.delete();
      case (set)
        int'(LNH_K_SHP): begin
          state = Header;
          dph_start = 0;
        end
        int'(LNH_K_DPHP): begin
          state = Header;
          dph_start = gen2;
        end
        int'(LNH_K_SDP): begin
          state = Data;
          counted = owed;
          counted_unsure = owed_unsure;
          if (owed) dpps++;
          else ignored_dpps++;
          note(owed ? "DPP taken" : ignoring ? "DPP ignored" : "DPP with nothing owed");
          owed = 0;
        end
        int'(LNH_K_SLC): state = Command;
        default: state = Idle;
      endcase
    endfunction

    function void header_end();
      bit [31:0] words[4];
      bit [15:0] lcw;
      bit header_kerr;
      header_kerr = 0;
      foreach (header_bytes[i]) begin
        header_bytes[i] = body[i].data;
        if (body[i].kind != LNH_K_DATA) header_kerr = 1;
      end
      body.delete();
      state = dph_start ? Replica : Idle;
      foreach (words[i]) begin
        words[i] = {header_bytes[4*i+3], header_bytes[4*i+2], header_bytes[4*i+1], header_bytes[4*i]};
      end
      lcw = words[3][31:16];
      if (ignoring) return;
      if (header_kerr || words[3][15:0] != 16'(lnh_ref_crc16(words[0], words[1], words[2])) || !lnh_tb_lc_ok(lcw) ||
          lcw[3:0] != expect_seq) begin
        refused++;
        ignoring = 1;
        note($sformatf("header %08h refused, sequence %0d against %0d, type %02h", words[2], lcw[3:0], expect_seq,
                       words[0][4:0]));
        return;
      end
      expect_seq = 4'((int'(expect_seq) + 1) % modulus());
      accepted_at = lnh_tb_now;
      owed = words[0][4:0] == TypeDph && !lcw[10];
      owed_unsure = 0;
    endfunction

    // the replica of an accepted DPH forwards its length, and the specification does not say what a bad one does
    function void replica_end();
      bit [15:0] first;
      bit [15:0] second;
      bit kerr;
      first = {body[1].data, body[0].data};
      second = {body[3].data, body[2].data};
      kerr = 0;
      foreach (body[i]) if (body[i].kind != LNH_K_DATA) kerr = 1;
      body.delete();
      state = Idle;
      if (owed && (kerr || first != second || !lnh_tb_lc_ok(first))) owed_unsure = 1;
    endfunction

    function void command_end();
      bit [15:0] first;
      bit [15:0] second;
      bit first_ok;
      bit second_ok;
      bit [10:0] info;
      first = {body[1].data, body[0].data};
      second = {body[3].data, body[2].data};
      first_ok = lnh_tb_lc_ok(first) && body[0].kind == LNH_K_DATA && body[1].kind == LNH_K_DATA;
      second_ok = lnh_tb_lc_ok(second) && body[2].kind == LNH_K_DATA && body[3].kind == LNH_K_DATA;
      body.delete();
      state = Idle;
      if (first_ok && second_ok && first != second) return;
      if (!first_ok && !second_ok) return;
      info = first_ok ? first[10:0] : second[10:0];
      if (info == LcLrty && ignoring) note("LRTY");
      if (info == LcLrty) ignoring = 0;
    endfunction

    function void data_end(bit aborted);
      int size;
      int unsigned crc;
      bit [31:0] field;
      bit kerr;
      bit bad;
      size = body.size() - 4;
      state = Idle;
      kerr = 0;
      for (int i = 0; i < size; i++) if (body[i].kind != LNH_K_DATA) kerr = 1;
      bad = aborted || size < 4 || size - 4 > LNH_MAX_DPP;
      if (!bad) begin
        crc = lnh_ref_crc32_start();
        for (int i = 0; i < size - 4; i++) crc = lnh_ref_crc32_byte(crc, body[i].data);
        field = lnh_ref_crc32_field(crc);
        for (int i = 0; i < 4; i++) if (body[size-4+i].data != field[8*i+:8]) bad = 1;
      end
      body.delete();
      if (!counted) begin
        if (bad) begin
          ignored_bad++;
          note($sformatf("ignored DPP of %0d bytes ends bad", size - 4));
        end else begin
          note($sformatf("ignored DPP of %0d bytes ends good", size - 4));
        end
        return;
      end
      counted = 0;
      if (bad) count(1);
      else if (kerr || counted_unsure) count(0);
    endfunction

    // a DPP without its end set, after which the hub's framing is not specified
    function void overrun();
      body.delete();
      state = Idle;
      if (counted) count(1);
      counted = 0;
      doubt = 1;
    endfunction

    // a cut packet is discarded, and the DPP of an accepted DPH is closed bad at the next entry to U0
    function void leave_u0();
      if (state == Data && counted) begin
        if (doubt) unsure++;
        else cut_sure = 1;
      end else if (owed) begin
        cut_unsure = 1;
      end
      if (lnh_tb_now - accepted_at < CutMargin) doubt = 1;
      state = Idle;
      window.delete();
      body.delete();
      owed = 0;
      counted = 0;
      clean_sdp = 0;
    endfunction

    function void enter_u0();
      if (cut_sure) sure++;
      if (cut_unsure) unsure++;
      cut_sure = 0;
      cut_unsure = 0;
      ignoring = 0;
    endfunction

    function void link_down();
      cut_sure = 0;
      cut_unsure = 0;
      ignoring = 0;
      expect_seq = 0;
      doubt = 0;
      state = Idle;
      window.delete();
      body.delete();
      owed = 0;
      counted = 0;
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
    // a hit flips one bit of a data symbol and leaves every other symbol whole
    bit flips_only;
    int backpressure_pct;
    int corrupted_rx;
    int corrupted_tx;
    logic [4:0] marks[$];
    int carried_rx;
    int carried_tx;
    lnh_tb_hit_track rx_hits = new();
    lnh_tb_hit_track tx_hits = new();
    lnh_tb_dpp_track rx_dpp = new();

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    // words of lanes symbols in den cycles, from the reference model
    virtual function void set_mode(int port, bit gen2, bit x2);
      lanes = lnh_ref_lanes(port);
      rx_num = lnh_ref_rate(port, int'(gen2), int'(x2));
      tx_num = rx_num;
      rx_dpp.gen2 = gen2;
      rx_dpp.port = port;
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
      if (flips_only && sym.kind != LNH_K_DATA) return sym;
      counter++;
      if (flips_only) begin
        sym.data ^= 8'(1 << rng.below(8));
        return sym;
      end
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
      rx_dpp.symbol(clean, sym);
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
