module lnh_rx_ack_tb
  import lnh_pkg::*;
#(
    // 0 small build, 1 large build
    parameter int unsigned BUILD = 0,
    parameter int unsigned PORT  = 2
);

  localparam lnh_cfg_t CFG = BUILD == 1 ? LNH_CFG_LARGE : LNH_CFG_SMALL;
  localparam int unsigned SLOTS = lnh_port_slots(CFG, PORT);
  localparam int unsigned SLOT_BASE = lnh_slot_base(CFG, PORT);
  localparam int unsigned ACK_DEPTH = SLOTS + 1;
  localparam int unsigned WATCHDOG = 300000;
  localparam int unsigned ACK_LIMIT_GEN2 = 675;
  localparam int unsigned ACK_LIMIT_GEN1 = 1350;

  localparam logic [4:0] TYPE_LMP = 5'b00000;
  localparam logic [4:0] TYPE_TP = 5'b00100;
  localparam logic [4:0] TYPE_DPH = 5'b01000;
  localparam logic [4:0] TYPE_ITP = 5'b01100;

  localparam int STIM_HDR = 0;
  localparam int STIM_LC = 1;
  localparam int STIM_IDLE = 2;

  localparam int LS_DOWN = 0;
  localparam int LS_U0 = 1;
  localparam int LS_REC = 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic link_reset_i = 1'b1;
  logic u0_entry_i = 1'b0;
  lnh_speed_e speed_i = LNH_GEN2;
  logic x2_i = 1'b0;
  lnh_rx_hdr_t hdr_i = '0;
  logic hdr_valid_i = 1'b0;
  lnh_lc_info_t lc_i = '0;
  logic lc_valid_i = 1'b0;
  logic [SLOTS-1:0] slot_free_i = '0;
  logic [7:0] periodic_tt_i = '0;
  logic pkt_ready_i = 1'b0;
  logic ack_ready_i = 1'b0;
  logic crd_ready_i = 1'b0;

  lnh_bind_t bind_o;
  logic bind_valid_o;
  lnh_rx_pkt_t pkt_o;
  logic pkt_valid_o;
  lnh_lc_info_t ack_lc_o;
  logic ack_valid_o;
  lnh_lc_info_t crd_lc_o;
  logic crd_valid_o;
  lnh_lc_info_t rx_lc_o;
  logic rx_lc_valid_o;
  logic recovery_o;
  logic hdr_err_o;
  logic seq_err_o;
  logic lbad_sent_o;
  logic no_credit_o;
  logic check_busy_o;

  always #1 clk_i = ~clk_i;

  lnh_rx_ack #(
      .CFG (CFG),
      .PORT(PORT)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset_i),
      .u0_entry_i   (u0_entry_i),
      .speed_i      (speed_i),
      .x2_i         (x2_i),
      .hdr_i        (hdr_i),
      .hdr_valid_i  (hdr_valid_i),
      .lc_i         (lc_i),
      .lc_valid_i   (lc_valid_i),
      .slot_free_i  (slot_free_i),
      .periodic_tt_i(periodic_tt_i),
      .bind_o       (bind_o),
      .bind_valid_o (bind_valid_o),
      .pkt_o        (pkt_o),
      .pkt_valid_o  (pkt_valid_o),
      .pkt_ready_i  (pkt_ready_i),
      .ack_lc_o     (ack_lc_o),
      .ack_valid_o  (ack_valid_o),
      .ack_ready_i  (ack_ready_i),
      .crd_lc_o     (crd_lc_o),
      .crd_valid_o  (crd_valid_o),
      .crd_ready_i  (crd_ready_i),
      .rx_lc_o      (rx_lc_o),
      .rx_lc_valid_o(rx_lc_valid_o),
      .recovery_o   (recovery_o),
      .hdr_err_o    (hdr_err_o),
      .seq_err_o    (seq_err_o),
      .lbad_sent_o  (lbad_sent_o),
      .no_credit_o  (no_credit_o),
      .check_busy_o (check_busy_o)
  );

  // test control

  string test_name = "rx_ack";
  bit random_mode = 1'b0;
  bit x2_run = 1'b0;
  int unsigned seed = 1;
  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  bit verbose = 1'b0;

  function automatic void note(string msg);
    if (verbose) $display("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("error at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    return (range == 0) ? 0 : ($urandom % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // link command and crc encodings

  function automatic lnh_lc_info_t lc_lgood(int n);
    return {2'b00, 2'b00, 3'b000, 4'(n)};
  endfunction

  function automatic lnh_lc_info_t lc_lcrd(bit type2, int letter);
    return {2'b00, 2'b01, 3'b000, type2, 3'(letter)};
  endfunction

  localparam lnh_lc_info_t LC_LRTY = 11'b00_10_0000000;
  localparam lnh_lc_info_t LC_LBAD = 11'b00_11_0000000;

  // known commands other than lrty, then a few unassigned codes
  function automatic lnh_lc_info_t lc_other(int pick);
    case (pick % 12)
      0: return lc_lgood(rnd(16));
      1: return lc_lcrd(rnd(2), rnd(8));
      2: return LC_LBAD;
      3: return 11'b01_00_0000001;
      4: return 11'b01_00_0000010;
      5: return 11'b01_00_0000011;
      6: return 11'b01_01_0000000;
      7: return 11'b01_10_0000000;
      8: return 11'b01_11_0000000;
      9: return 11'b10_00_0000000;
      10: return 11'b10_11_0000000;
      default: return 11'b11_00_0000000 | 11'(rnd(128));
    endcase
  endfunction

  function automatic bit lc_known(lnh_lc_info_t lc);
    if (lc[10:4] == 7'b00_00_000) return 1'b1;
    if (lc[10:7] == 4'b00_01 && lc[6:4] == 3'b000) return 1'b1;
    return lc inside {LC_LRTY, LC_LBAD, 11'b01_00_0000001, 11'b01_00_0000010, 11'b01_00_0000011,
                      11'b01_01_0000000, 11'b01_10_0000000, 11'b01_11_0000000, 11'b10_00_0000000,
                      11'b10_11_0000000};
  endfunction

  function automatic logic [4:0] crc5_field(logic [10:0] bits);
    logic [4:0] remainder = 5'b11111;
    logic [4:0] field;
    for (int i = 0; i < 11; i++) begin
      logic feedback = remainder[4] ^ bits[i];
      remainder = {remainder[3:0], 1'b0} ^ (feedback ? 5'b00101 : 5'b00000);
    end
    for (int i = 0; i < 5; i++) field[i] = ~remainder[4-i];
    return field;
  endfunction

  function automatic logic [15:0] crc16_field(logic [95:0] bits);
    logic [15:0] remainder = 16'hffff;
    logic [15:0] field;
    for (int i = 0; i < 96; i++) begin
      logic feedback = remainder[15] ^ bits[i];
      remainder = {remainder[14:0], 1'b0} ^ (feedback ? 16'h100b : 16'h0000);
    end
    for (int i = 0; i < 16; i++) field[i] = ~remainder[15-i];
    return field;
  endfunction

  // header records as the deframer delivers them

  typedef struct {
    logic [4:0] kind;
    int seq;
    int tt;
    bit dl;
    bit df;
    int depth;
    int len;
    bit dph_start;
    bit replica_ok;
  } hdr_spec_t;

  function automatic lnh_rx_hdr_t make_record(hdr_spec_t spec);
    lnh_rx_hdr_t record;
    logic [10:0] lcw;
    record = '0;
    record.hdr[0] = {$urandom} & 32'hffff_ffe0 | 32'(spec.kind);
    record.hdr[1] = $urandom;
    record.hdr[1][14:12] = 3'(spec.tt);
    record.hdr[2] = $urandom;
    lcw = '0;
    lcw[3:0] = 4'(spec.seq);
    lcw[8:6] = 3'(spec.depth);
    lcw[9] = spec.dl;
    lcw[10] = spec.df;
    record.hdr[3] = {
      crc5_field(lcw), lcw, crc16_field({record.hdr[2], record.hdr[1], record.hdr[0]})
    };
    record.dph = spec.dph_start || (spec.kind == TYPE_DPH && !spec.df);
    record.crc16_ok = 1'b1;
    record.crc5_ok = 1'b1;
    record.dph_start = spec.dph_start;
    record.replica_ok = spec.replica_ok;
    record.replica_len = spec.replica_ok ? 11'(spec.len) : 11'(rnd(2048));
    return record;
  endfunction

  function automatic int record_seq(lnh_rx_hdr_t record);
    return int'(record.hdr[3][19:16]);
  endfunction

  // reference model of the unit

  typedef struct {
    bit accept;
    bit has_dpp;
    logic [1:0] tag;
    int credit_class;
    int lowest;
  } exp_bind_t;

  typedef struct {
    lnh_lc_info_t lc;
    longint born;
    longint blocked;
  } exp_ack_t;

  bit m_gen2;
  bit m_x2;
  int m_letters;
  int m_mod;
  bit m_up;
  bit m_active;
  int m_expected;
  bit m_ignore;
  int m_fail;
  bit m_held[SLOTS];
  int m_taken[2];
  bit m_wrapped[2];
  int m_adv[2];
  int m_pend[2];
  int m_letter[2];
  logic [7:0] m_tt;

  exp_bind_t q_bind[$];
  lnh_hentry_t q_pkt[$];
  exp_ack_t q_ack[$];
  lnh_lc_info_t q_rxlc[$];
  int q_slot[$];

  int e_hdr_err, e_seq_err, e_lbad, e_no_credit, e_recovery;
  int o_hdr_err, o_seq_err, o_lbad, o_no_credit, o_recovery;
  int acked_lbad;
  int o_accepts_total;
  int o_dph_type1;
  int lowest_checked;
  longint blocked_cycles;

  lnh_lc_info_t o_acks[$];
  lnh_lc_info_t o_crds[$];


  // on gen 1 the first three slots form the one class, and the large build's further slots stay unused
  function automatic bit slot_in_mode(int k);
    return m_gen2 || k < 3;
  endfunction

  function automatic int credit_slots(int credit_class);
    if (!m_gen2) return credit_class == 0 ? 3 : 0;
    return credit_class == 0 ? 1 : SLOTS - 1;
  endfunction

  function automatic int slot_credit_class(int k);
    return (m_gen2 && k != 0) ? 1 : 0;
  endfunction

  function automatic int held_count(int credit_class);
    int count = 0;
    for (int k = 0; k < SLOTS; k++)
    if (m_held[k] && slot_in_mode(k) && slot_credit_class(k) == credit_class) count++;
    return count;
  endfunction

  function automatic int free_in_mode();
    int count = 0;
    for (int k = 0; k < SLOTS; k++) if (!m_held[k] && slot_in_mode(k)) count++;
    return count;
  endfunction

  function automatic int owed(int credit_class);
    if (!m_up || !m_active) return 0;
    return credit_slots(
        credit_class
    ) - held_count(
        credit_class
    ) - m_adv[credit_class] - m_pend[credit_class];
  endfunction

  function automatic lnh_class_e entry_class(lnh_rx_hdr_t record);
    if (record.hdr[0][4:0] != TYPE_DPH) return LNH_CLS_T1;
    return m_tt[record.hdr[1][14:12]] ? LNH_CLS_T1 : LNH_CLS_T2;
  endfunction

  function automatic void model_clear_link();
    m_up = 1'b0;
    m_active = 1'b0;
    m_expected = 0;
    m_ignore = 1'b0;
    m_fail = 0;
    m_adv = '{0, 0};
    m_letter = '{0, 0};
    q_ack.delete();
  endfunction

  function automatic void model_reset();
    model_clear_link();
    m_held = '{default: 0};
    m_pend = '{0, 0};
    q_bind.delete();
    q_pkt.delete();
    q_rxlc.delete();
    q_slot.delete();
  endfunction

  // the lowest advertised slot, known only when no slot of the class is owed or waiting for its bind
  function automatic int lowest_slot(int credit_class);
    if (owed(credit_class) != 0 || m_pend[credit_class] != 0) return -1;
    for (int k = 0; k < SLOTS; k++)
    if (!m_held[k] && slot_in_mode(k) && slot_credit_class(k) == credit_class) return k;
    return -1;
  endfunction

  function automatic void model_recovery();
    e_recovery++;
    m_ignore = 1'b1;
  endfunction

  function automatic void model_u0_entry();
    note("u0 entry");
    if (m_pend[0] != 0 || m_pend[1] != 0)
      fail("testbench: u0 entry with a header decision pending");
    m_up = 1'b1;
    m_active = 1'b1;
    m_gen2 = (speed_i == LNH_GEN2);
    m_x2 = x2_i;
    m_letters = m_x2 ? 7 : 4;
    m_mod = m_gen2 ? 16 : 8;
    m_tt = periodic_tt_i;
    m_ignore = 1'b0;
    m_fail = 0;
    m_adv = '{0, 0};
    m_letter = '{0, 0};
    m_taken = '{0, 0};
    m_wrapped = '{0, 0};
    q_ack.delete();
    q_ack.push_back('{lc_lgood((m_expected + m_mod - 1) % m_mod), cycle, blocked_cycles});
  endfunction

  function automatic void model_header(lnh_rx_hdr_t record);
    bit good = record.crc16_ok && record.crc5_ok && !record.k_err;
    bit accept = 1'b0;
    int credit_class = 0;
    lnh_hentry_t entry;
    if (!m_up || !m_active || m_ignore) begin
      accept = 1'b0;
    end else if (!good && m_gen2 && record.dph_start && !record.replica_ok) begin
      e_hdr_err++;
      model_recovery();
    end else if (!good || record_seq(record) != m_expected) begin
      if (!good) e_hdr_err++;
      else e_seq_err++;
      if (m_fail == 2) begin
        model_recovery();
      end else begin
        m_fail++;
        m_ignore = 1'b1;
        e_lbad++;
        q_ack.push_back('{LC_LBAD, cycle, blocked_cycles});
      end
    end else begin
      credit_class = m_gen2 ? int'(entry_class(record)) : 0;
      if (m_adv[credit_class] == 0) begin
        e_no_credit++;
        model_recovery();
      end else if (q_ack.size() >= ACK_DEPTH) begin
        model_recovery();
      end else begin
        accept = 1'b1;
      end
    end

    note($sformatf(
         "hdr tag %0d seq %0d exp %0d good %0b dph %0b up %0b act %0b ign %0b fail %0d adv %0d %0d ack %0d -> %0b",
         record.tag,
         record_seq(
             record
         ),
         m_expected,
         good,
         record.dph,
         m_up,
         m_active,
         m_ignore,
         m_fail,
         m_adv[0],
         m_adv[1],
         q_ack.size(),
         accept
         ));
    if (record.dph || accept)
      q_bind.push_back('{accept, record.dph, record.tag, credit_class, lowest_slot(credit_class)});
    if (!accept) return;

    m_adv[credit_class]--;
    m_pend[credit_class]++;
    m_expected = (m_expected + 1) % m_mod;
    m_fail = 0;
    q_ack.push_back('{lc_lgood(record_seq(record)), cycle, blocked_cycles});
    entry = '0;
    entry.hdr = {record.hdr[2], record.hdr[1], record.hdr[0]};
    entry.dl = record.hdr[3][25];
    entry.df = record.hdr[3][26];
    entry.depth = record.hdr[3][24:22];
    entry.has_dpp = record.dph;
    entry.len_ok = record.replica_ok;
    entry.len = record.replica_ok ? record.replica_len : '0;
    entry.cls = entry_class(record);
    entry.src = LNH_EP_W'(PORT);
    q_pkt.push_back(entry);
  endfunction

  function automatic void model_lc(lnh_lc_info_t lc);
    note($sformatf("lc %h", lc));
    if (!m_up) return;
    if (lc == LC_LRTY) m_ignore = 1'b0;
    else if (lc_known(lc)) q_rxlc.push_back(lc);
  endfunction

  // output checks

  lnh_lc_info_t ack_last, crd_last;
  lnh_rx_pkt_t pkt_last;
  bit ack_held, crd_held, pkt_held;
  logic [1:0] hdr_recent = 2'b00;
  bit link_reset_last;
  bit rst_last = 1'b1;

  function automatic void check_bind();
    exp_bind_t expect_bind;
    int k;
    if (q_bind.size() == 0) begin
      fail($sformatf("unexpected bind slot %0d accept %0b", bind_o.slot, bind_o.accept));
      return;
    end
    expect_bind = q_bind.pop_front();
    if (bind_o.accept != expect_bind.accept || bind_o.has_dpp != expect_bind.has_dpp || bind_o.tag != expect_bind.tag) begin
      fail($sformatf(
           "bind accept %0b has_dpp %0b tag %0d, expected %0b %0b %0d",
           bind_o.accept,
           bind_o.has_dpp,
           bind_o.tag,
           expect_bind.accept,
           expect_bind.has_dpp,
           expect_bind.tag
           ));
      return;
    end
    if (!expect_bind.accept) begin
      if (bind_o.slot != LNH_SLOT_W'(SLOT_BASE))
        fail($sformatf("reject bind carries slot %0d", bind_o.slot));
      return;
    end
    k = int'(bind_o.slot) - SLOT_BASE;
    if (k < 0 || k >= SLOTS || !slot_in_mode(k)) begin
      fail($sformatf("bind slot %0d outside the port", bind_o.slot));
      return;
    end
    if (slot_credit_class(k) != expect_bind.credit_class)
      fail($sformatf("bind slot %0d of the wrong class", bind_o.slot));
    if (m_held[k]) fail($sformatf("bind slot %0d is already held", bind_o.slot));
    if (expect_bind.lowest >= 0 && k != expect_bind.lowest)
      fail($sformatf(
           "bind slot %0d, the lowest advertised slot is %0d",
           bind_o.slot,
           SLOT_BASE + expect_bind.lowest
           ));
    if (expect_bind.lowest >= 0) lowest_checked++;
    note($sformatf("bind slot %0d", k));
    m_held[k] = 1'b1;
    m_pend[expect_bind.credit_class]--;
    q_slot.push_back(k);
  endfunction

  function automatic void check_pkt();
    lnh_hentry_t expect_entry;
    int k;
    if (q_pkt.size() == 0 || q_slot.size() == 0) begin
      fail("unexpected header on pkt_o");
      return;
    end
    expect_entry = q_pkt.pop_front();
    k = q_slot.pop_front();
    if (pkt_o.entry != expect_entry)
      fail($sformatf("pkt entry %h, expected %h", pkt_o.entry, expect_entry));
    o_accepts_total++;
    if (pkt_o.entry.has_dpp && pkt_o.entry.cls == LNH_CLS_T1) o_dph_type1++;
    if (int'(pkt_o.slot) != SLOT_BASE + k)
      fail($sformatf("pkt slot %0d, bind gave %0d", pkt_o.slot, SLOT_BASE + k));
    buf_schedule(k);
  endfunction

  function automatic void check_ack();
    exp_ack_t expect_ack;
    longint   latency;
    o_acks.push_back(ack_lc_o);
    note($sformatf("ack taken %h", ack_lc_o));
    if (ack_lc_o == LC_LBAD) acked_lbad++;
    if (q_ack.size() == 0) begin
      fail($sformatf("unexpected acknowledgment %h", ack_lc_o));
      return;
    end
    expect_ack = q_ack.pop_front();
    if (ack_lc_o != expect_ack.lc)
      fail($sformatf("acknowledgment %h, expected %h", ack_lc_o, expect_ack.lc));
    latency = (cycle - expect_ack.born) - (blocked_cycles - expect_ack.blocked);
    if (latency > (m_gen2 ? ACK_LIMIT_GEN2 : ACK_LIMIT_GEN1))
      fail($sformatf("acknowledgment after %0d cycles of a free framer", latency));
  endfunction

  function automatic void check_crd();
    int credit_class;
    o_crds.push_back(crd_lc_o);
    note($sformatf("crd taken %h", crd_lc_o));
    if (crd_lc_o[10:7] != 4'b0001 || crd_lc_o[6:4] != 0) begin
      fail($sformatf("crd_lc_o %h is not an LCRD", crd_lc_o));
      return;
    end
    if (!m_gen2 && crd_lc_o[3]) fail("Gen 1 LCRD with the Type 2 encoding");
    credit_class = m_gen2 ? int'(crd_lc_o[3]) : 0;
    if (int'(crd_lc_o[2:0]) != m_letter[credit_class])
      fail($sformatf(
           "LCRD letter %0d in class %0d, expected %0d",
           crd_lc_o[2:0],
           credit_class,
           m_letter[credit_class]
           ));
    if (owed(credit_class) <= 0)
      fail($sformatf("LCRD in class %0d with no free slot owed", credit_class));
    if (m_letter[credit_class] == 0 && m_taken[credit_class] >= m_letters)
      m_wrapped[credit_class] = 1'b1;
    m_taken[credit_class]++;
    m_letter[credit_class] = (m_letter[credit_class] + 1) % m_letters;
    m_adv[credit_class]++;
  endfunction

  function automatic void check_rx_lc();
    lnh_lc_info_t expect_lc;
    if (q_rxlc.size() == 0) begin
      fail($sformatf("unexpected rx_lc_o %h", rx_lc_o));
      return;
    end
    expect_lc = q_rxlc.pop_front();
    if (rx_lc_o != expect_lc) fail($sformatf("rx_lc_o %h, expected %h", rx_lc_o, expect_lc));
  endfunction

  function automatic void check_counters(string where);
    if (o_hdr_err != e_hdr_err || o_seq_err != e_seq_err || o_no_credit != e_no_credit || o_recovery != e_recovery)
      fail($sformatf(
           "%s: events hdr_err %0d seq_err %0d no_credit %0d recovery %0d, expected %0d %0d %0d %0d",
           where,
           o_hdr_err,
           o_seq_err,
           o_no_credit,
           o_recovery,
           e_hdr_err,
           e_seq_err,
           e_no_credit,
           e_recovery
           ));
    if (o_lbad < acked_lbad || o_lbad > e_lbad)
      fail($sformatf("%s: lbad_sent %0d, expected %0d to %0d", where, o_lbad, acked_lbad, e_lbad));
  endfunction

  // pool model: frees a slot some cycles after its header has left

  typedef struct {
    int slot;
    longint due;
  } free_t;

  free_t buf_frees[$];
  bit buf_hold = 1'b0;
  int buf_delay_max = 40;

  function automatic void buf_schedule(int k);
    buf_frees.push_back('{k, cycle + 1 + rnd(buf_delay_max)});
  endfunction

  // link partner

  typedef struct {
    lnh_rx_hdr_t record;
    int credit_class;
  } sent_t;

  sent_t p_unacked[$];
  sent_t p_resend[$];
  int p_seq;
  int p_credit[2];
  bit p_lrty;
  bit p_await_entry;
  bit p_resend_credit;
  bit p_auto = 1'b0;
  bit p_stop = 1'b0;
  int p_send_pct = 60;
  int p_error_pct = 4;

  function automatic void partner_reset();
    p_unacked.delete();
    p_resend.delete();
    p_seq = 0;
    p_credit = '{0, 0};
    p_lrty = 1'b0;
    p_await_entry = 1'b1;
  endfunction

  function automatic void partner_entry();
    p_credit = '{0, 0};
    p_lrty   = 1'b0;
    p_resend.delete();
    p_await_entry = 1'b1;
  endfunction

  function automatic void partner_ack(lnh_lc_info_t lc);
    int found = -1;
    if (lc == LC_LBAD) begin
      p_lrty = 1'b1;
      p_resend = p_unacked;
      p_resend_credit = 1'b0;
      return;
    end
    if (p_await_entry) begin
      foreach (p_unacked[i]) if (record_seq(p_unacked[i].record) == int'(lc[3:0])) found = i;
      for (int i = 0; i <= found; i++) void'(p_unacked.pop_front());
      p_resend = p_unacked;
      p_resend_credit = 1'b1;
      p_await_entry = 1'b0;
      return;
    end
    if (p_unacked.size() != 0 && record_seq(p_unacked[0].record) == int'(lc[3:0]))
      void'(p_unacked.pop_front());
  endfunction

  // stimulus queue for directed cases

  typedef struct {
    int kind;
    lnh_rx_hdr_t record;
    lnh_lc_info_t lc;
  } stim_t;

  stim_t stim_q[$];
  logic [1:0] tag_next = '0;
  longint last_inject = 0;

  // framer, router and ltssm models

  int ls = LS_DOWN;
  int framer_busy = 0;
  int framer_busy_pct = 3;
  bit framer_hold = 1'b0;
  bit crd_hold = 1'b0;
  int pkt_ready_pct = 70;
  bit req_up = 1'b0;
  bit req_down = 1'b0;
  bit req_down_dph = 1'b0;
  bit req_entry = 1'b0;
  bit req_reset = 1'b0;
  int reset_cycles = 0;
  lnh_speed_e req_speed = LNH_GEN2;
  bit req_x2 = 1'b0;
  logic [7:0] req_tt = '0;

  function automatic sent_t partner_new();
    sent_t item;
    hdr_spec_t spec;
    int pick = rnd(10);
    spec = '{
        kind: TYPE_TP,
        seq: p_seq,
        tt: rnd(8),
        dl: chance(10),
        df: chance(10),
        depth: rnd(5),
        len: rnd(1025),
        dph_start: 0,
        replica_ok: 0
    };
    if (pick < 5) begin
      spec.kind = TYPE_DPH;
      spec.df = 1'b0;
      spec.dph_start = m_gen2;
      spec.replica_ok = m_gen2;
    end else if (pick == 5) spec.kind = TYPE_LMP;
    else if (pick == 6) spec.kind = TYPE_ITP;
    else if (pick == 7) spec.kind = 5'b10100;
    item.record = make_record(spec);
    item.credit_class = m_gen2 ? int'(entry_class(item.record)) : 0;
    return item;
  endfunction

  function automatic lnh_rx_hdr_t corrupt(lnh_rx_hdr_t record);
    case (rnd(
        4
    ))
      0: record.crc16_ok = 1'b0;
      1: record.crc5_ok = 1'b0;
      2: record.k_err = 1'b1;
      default: begin
        record.crc16_ok = 1'b0;
        if (record.dph_start) record.replica_ok = chance(70);
      end
    endcase
    return record;
  endfunction

  // at x2 headers end two and three cycles apart in turn when sent back to back
  bit p_pace = 1'b0;
  int p_gap = 2;
  longint p_last_hdr = 0;
  int p_close_pairs = 0;
  bit p_rogue = 1'b1;

  function automatic bit partner_next(output stim_t item);
    item = '{default: '0};
    if (p_pace && !p_lrty && cycle - p_last_hdr < p_gap) return 1'b0;
    if (!partner_pick(item)) return 1'b0;
    if (item.kind == STIM_HDR) begin
      if (cycle - p_last_hdr == 2) p_close_pairs++;
      p_last_hdr = cycle;
      p_gap = 5 - p_gap;
    end
    return 1'b1;
  endfunction

  // pick the partner's next item, one per cycle at most
  function automatic bit partner_pick(output stim_t item);
    sent_t sent;
    item = '{default: '0};
    if (p_lrty) begin
      item.kind = STIM_LC;
      item.lc = LC_LRTY;
      p_lrty = 1'b0;
      return 1'b1;
    end
    if (!chance(p_send_pct)) return 1'b0;
    if (chance(3)) begin
      item.kind = STIM_LC;
      item.lc   = lc_other(rnd(12));
      return 1'b1;
    end
    if (p_resend.size() != 0) begin
      sent = p_resend[0];
      if (p_resend_credit) begin
        if (p_credit[sent.credit_class] == 0) return 1'b0;
        p_credit[sent.credit_class]--;
      end
      void'(p_resend.pop_front());
      item.kind = STIM_HDR;
      item.record = sent.record;
      item.record.hdr[3][25] = 1'b1;
      item.record.hdr[3][31:27] = crc5_field(item.record.hdr[3][26:16]);
      if (chance(p_error_pct)) item.record = corrupt(item.record);
      return 1'b1;
    end
    if (p_await_entry || p_unacked.size() >= m_mod - 1) return 1'b0;
    sent = partner_new();
    if (p_credit[sent.credit_class] == 0) begin
      // a header sent without a credit, held off the credit return so that the outcome is fixed
      if (!p_rogue || rnd(
              1000
          ) >= 3 || m_adv[sent.credit_class] != 0 || owed(
              sent.credit_class
          ) != 0)
        return 1'b0;
      crd_hold = 1'b1;
    end else begin
      p_credit[sent.credit_class]--;
    end
    p_seq = (p_seq + 1) % m_mod;
    p_unacked.push_back(sent);
    if (chance(p_error_pct)) begin
      // lost on the wire
      if (chance(25)) return 1'b0;
      sent.record = corrupt(sent.record);
    end
    item.kind   = STIM_HDR;
    item.record = sent.record;
    return 1'b1;
  endfunction

  // cycle engine: checks at the edge, then drives the next inputs

  always @(posedge clk_i) begin
    stim_t item;
    bit have_item;
    logic [SLOTS-1:0] frees;
    cycle++;

    if (!rst_ni) begin
      model_reset();
      buf_frees.delete();
      ack_held = 1'b0;
      crd_held = 1'b0;
      pkt_held = 1'b0;
      if (!rst_last && (bind_valid_o || pkt_valid_o || ack_valid_o || crd_valid_o || rx_lc_valid_o || recovery_o))
        fail("output valid during reset");
    end else begin
      // stability of offered items
      if (ack_held && (!ack_valid_o || ack_lc_o != ack_last) && !u0_entry_i && !link_reset_i)
        fail("ack_lc_o changed before it was taken");
      if (crd_held && (!crd_valid_o || crd_lc_o != crd_last) && !u0_entry_i && !link_reset_i)
        fail("crd_lc_o changed before it was taken");
      if (pkt_held && (!pkt_valid_o || pkt_o != pkt_last))
        fail("pkt_o changed before it was taken");
      if (u0_entry_i && (ack_valid_o || crd_valid_o))
        fail("acknowledgment or credit offered in the cycle of u0_entry_i");
      if (link_reset_i && link_reset_last && (ack_valid_o || crd_valid_o))
        fail("acknowledgment or credit offered while the link is down");
      if (!m_active && !link_reset_i && crd_valid_o) fail("credit offered before entry to U0");

      // the framer holds its next start on the busy flag
      if (ack_valid_o && !check_busy_o) fail("acknowledgment offered with check_busy_o low");
      if (hdr_recent != '0 && !check_busy_o) fail("check_busy_o low with a header in the checks");

      // outputs
      if (hdr_err_o) o_hdr_err++;
      if (seq_err_o) o_seq_err++;
      if (lbad_sent_o) o_lbad++;
      if (no_credit_o) o_no_credit++;
      if (recovery_o) o_recovery++;
      if (recovery_o) note("recovery_o");
      if (bind_valid_o) check_bind();
      if (pkt_valid_o && q_slot.size() == 0 && !pkt_held) fail("header on pkt_o before its bind");
      if (pkt_valid_o && pkt_ready_i) check_pkt();
      if (ack_valid_o && ack_ready_i) check_ack();
      if (crd_valid_o && crd_ready_i) check_crd();
      if (rx_lc_valid_o) check_rx_lc();
      if (!ack_ready_i) blocked_cycles++;

      // inputs seen at this edge
      if (link_reset_i) model_clear_link();
      else if (!m_up && !u0_entry_i) fail("testbench: link up without u0 entry");
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_free_i[k]) begin
          note($sformatf("free %0d", k));
          if (!m_held[k]) fail("testbench: slot freed while not held");
          m_held[k] = 1'b0;
        end
      end
      if (u0_entry_i) model_u0_entry();
      if (lc_valid_i) model_lc(lc_i);
      if (hdr_valid_i) model_header(hdr_i);
    end

    hdr_recent = {hdr_recent[0], rst_ni && hdr_valid_i};
    ack_held = rst_ni && ack_valid_o && !ack_ready_i;
    crd_held = rst_ni && crd_valid_o && !crd_ready_i;
    pkt_held = rst_ni && pkt_valid_o && !pkt_ready_i;
    ack_last = ack_lc_o;
    crd_last = crd_lc_o;
    pkt_last = pkt_o;
    link_reset_last = link_reset_i;
    rst_last = rst_ni;

    // partner reactions to what was taken at this edge
    if (rst_ni && ack_valid_o && ack_ready_i) partner_ack(ack_lc_o);
    if (rst_ni && crd_valid_o && crd_ready_i) p_credit[m_gen2?int'(crd_lc_o[3]) : 0]++;
    if (rst_ni && recovery_o && p_auto && ls == LS_U0) begin
      ls = LS_REC;
      fork
        begin
          repeat (20 + rnd(40)) @(negedge clk_i);
          req_entry = 1'b1;
        end
      join_none
    end

    // next inputs
    u0_entry_i  <= 1'b0;
    hdr_valid_i <= 1'b0;
    lc_valid_i  <= 1'b0;
    have_item = 1'b0;
    if (req_reset) begin
      req_reset = 1'b0;
      reset_cycles = 3;
      partner_reset();
      ls = LS_DOWN;
    end
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_ni <= 1'b0;
      link_reset_i <= 1'b1;
    end else begin
      rst_ni <= 1'b1;
    end
    if (req_down || req_down_dph) begin
      link_reset_i <= 1'b1;
      ls = LS_DOWN;
      if (req_down_dph) begin
        item.record = make_record(spec_dph(0, 0, 64));
        item.record.tag = tag_next;
        tag_next++;
        hdr_i <= item.record;
        hdr_valid_i <= 1'b1;
      end
      req_down = 1'b0;
      req_down_dph = 1'b0;
      partner_reset();
    end else if (req_up) begin
      req_up = 1'b0;
      link_reset_i <= 1'b0;
      u0_entry_i   <= 1'b1;
      ls = LS_U0;
      partner_entry();
    end else if (req_entry && ls == LS_REC) begin
      req_entry = 1'b0;
      u0_entry_i <= 1'b1;
      ls = LS_U0;
      partner_entry();
    end else if (ls == LS_U0 && reset_cycles == 0) begin
      if (stim_q.size() != 0) begin
        item = stim_q.pop_front();
        have_item = 1'b1;
      end else if (p_auto && !p_stop) begin
        have_item = partner_next(item);
      end
      if (have_item && item.kind == STIM_HDR) begin
        // with no credit of its class the outcome would depend on when the next LCRD is taken
        if (m_adv[m_gen2?int'(entry_class(item.record)) : 0] == 0) crd_hold = 1'b1;
        item.record.tag = tag_next;
        tag_next++;
        hdr_i <= item.record;
        hdr_valid_i <= 1'b1;
        last_inject = cycle;
      end else if (have_item && item.kind == STIM_LC) begin
        lc_i <= item.lc;
        lc_valid_i <= 1'b1;
        last_inject = cycle;
      end
    end
    if (ls != LS_REC) req_entry = 1'b0;
    if (ls == LS_DOWN) begin
      speed_i <= req_speed;
      x2_i <= req_x2;
      periodic_tt_i <= req_tt;
    end

    // pool frees
    frees = '0;
    if (!buf_hold && rst_ni) begin
      for (int i = buf_frees.size() - 1; i >= 0; i--) begin
        if (buf_frees[i].due <= cycle && !frees[buf_frees[i].slot]) begin
          frees[buf_frees[i].slot] = 1'b1;
          buf_frees.delete(i);
        end
      end
    end
    slot_free_i <= frees;

    // framer: acknowledgments first, then credits, none inside a packet
    if (framer_busy > 0) framer_busy--;
    else if (chance(framer_busy_pct)) framer_busy = 1 + rnd(60);
    if (framer_busy > 0 || framer_hold || ls != LS_U0) begin
      ack_ready_i <= 1'b0;
      crd_ready_i <= 1'b0;
    end else begin
      ack_ready_i <= 1'b1;
      crd_ready_i <= !crd_hold && !ack_valid_o && chance(85);
    end
    if (crd_hold && cycle - last_inject > 12) crd_hold = 1'b0;
    pkt_ready_i <= chance(pkt_ready_pct);
  end

  // directed helpers

  int d_seq = 0;

  task automatic step(int count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  // returns once the model has seen the item
  task automatic send_record(lnh_rx_hdr_t record);
    stim_q.push_back('{STIM_HDR, record, '0});
    while (stim_q.size() != 0) step();
    step();
  endtask

  task automatic send_lc(lnh_lc_info_t lc);
    stim_q.push_back('{STIM_LC, '0, lc});
    while (stim_q.size() != 0) step();
    step();
  endtask

  function automatic hdr_spec_t spec_tp(int seq);
    return
    '{
        kind: TYPE_TP,
        seq: seq,
        tt: 0,
        dl: 0,
        df: 0,
        depth: 0,
        len: 0,
        dph_start: 0,
        replica_ok: 0
    }
    ;
  endfunction

  function automatic hdr_spec_t spec_dph(int seq, int tt, int len);
    return
    '{
        kind: TYPE_DPH,
        seq: seq,
        tt: tt,
        dl: 0,
        df: 0,
        depth: 0,
        len: len,
        dph_start: m_gen2,
        replica_ok: m_gen2
    }
    ;
  endfunction

  // wait until the model holds a credit of the class, then send
  task automatic send_with_credit(hdr_spec_t spec, bit bump = 1'b1);
    lnh_rx_hdr_t record = make_record(spec);
    int credit_class = m_gen2 ? int'(entry_class(record)) : 0;
    int waited = 0;
    while (stim_q.size() != 0 || cycle <= last_inject || m_adv[credit_class] <= 0) begin
      step();
      if (++waited > 5000) begin
        for (int i = 0; i < o_crds.size(); i++) note($sformatf("crd %0d %h", i, o_crds[i]));
        fail($sformatf(
             "directed: no credit arrived in class %0d (owed %0d, held %p)",
             credit_class,
             owed(
                 credit_class
             ),
             m_held
             ));
        return;
      end
    end
    send_record(record);
    step();
    if (bump) d_seq = (d_seq + 1) % m_mod;
  endtask

  task automatic send_good(bit dph = 1'b0, int tt = 0);
    if (dph) send_with_credit(spec_dph(d_seq, tt, 1 + rnd(1024)));
    else send_with_credit(spec_tp(d_seq));
  endtask

  task automatic send_bad(int how, int seq);
    lnh_rx_hdr_t record = make_record(spec_tp(seq));
    if (how == 0) record.crc16_ok = 1'b0;
    if (how == 1) record.crc5_ok = 1'b0;
    if (how == 2) record.k_err = 1'b1;
    send_record(record);
    step();
  endtask

  function automatic bit drained();
    return stim_q.size() == 0 && q_bind.size() == 0 && q_pkt.size() == 0 && q_ack.size() == 0 &&
        q_rxlc.size() == 0 && (buf_hold || buf_frees.size() == 0) && m_pend[0] == 0 && m_pend[1] == 0;
  endfunction

  task automatic settle(string where, bit credits_done = 1'b1);
    int waited = 0;
    note($sformatf("settle %s", where));
    while (!drained() || cycle - last_inject < 10) begin
      step();
      if (++waited > 20000) begin
        fail($sformatf(
             "%s: did not drain (bind %0d pkt %0d ack %0d rx_lc %0d frees %0d)",
             where,
             q_bind.size(),
             q_pkt.size(),
             q_ack.size(),
             q_rxlc.size(),
             buf_frees.size()
             ));
        return;
      end
    end
    step(120);
    waited = 0;
    while (credits_done && ls == LS_U0 && (owed(
        0
    ) != 0 || owed(
        1
    ) != 0) && waited < 2000) begin
      step();
      waited++;
    end
    check_counters(where);
    if (credits_done && ls == LS_U0 && (owed(0) != 0 || owed(1) != 0))
      fail($sformatf("%s: free slots not advertised (owed %0d %0d)", where, owed(0), owed(1)));
  endtask

  // x2 follows the run unless given, and only on Gen 2
  task automatic link_up(lnh_speed_e speed, logic [7:0] tt = 8'h00, int x2 = -1);
    req_speed = speed;
    req_x2 = speed == LNH_GEN2 && (x2 < 0 ? x2_run : x2 != 0);
    req_tt = tt;
    step(3);
    req_up = 1'b1;
    step(2);
    d_seq = 0;
  endtask

  task automatic link_down();
    req_down = 1'b1;
    step(2);
  endtask

  task automatic enter_u0();
    req_entry = 1'b1;
    step(2);
  endtask

  task automatic recovery_and_entry();
    ls = LS_REC;
    step(20);
    enter_u0();
  endtask

  function automatic int count_acks(int from, lnh_lc_info_t lc);
    int count = 0;
    for (int i = from; i < o_acks.size(); i++) if (o_acks[i] == lc) count++;
    return count;
  endfunction

  task automatic expect_true(bit condition, string what);
    if (!condition) fail({"directed: ", what});
  endtask

  // directed cases

  task automatic case_advertise(lnh_speed_e speed);
    int acks_before = o_acks.size();
    int crds_before = o_crds.size();
    link_down();
    step(10);
    link_up(speed);
    settle("advertisement");
    expect_true(o_acks.size() == acks_before + 1 && o_acks[acks_before] == lc_lgood(
                speed == LNH_GEN2 ? 15 : 7), "LGOOD of the modulus minus one after Polling");
    if (speed == LNH_GEN2) begin
      bit order_ok = o_crds.size() == crds_before + SLOTS && o_crds[crds_before] == lc_lcrd(0, 0);
      for (int i = 1; i < SLOTS && order_ok; i++)
      order_ok = o_crds[crds_before+i] == lc_lcrd(1, i - 1);
      expect_true(order_ok, $sformatf(
                  "Gen 2 advertisement LCRD1_A, then LCRD2_A to LCRD2_%c", "A" + SLOTS - 2));
    end else
      expect_true(o_crds.size() == crds_before + 3 && o_crds[crds_before] == lc_lcrd(0, 0
                  ) && o_crds[crds_before+1] == lc_lcrd(0, 1) && o_crds[crds_before+2] == lc_lcrd(
                  0, 2), "Gen 1 advertisement LCRD_A, LCRD_B, LCRD_C");
  endtask

  task automatic case_traffic(int count);
    for (int i = 0; i < count; i++) send_good(chance(50), rnd(8));
    settle("traffic");
  endtask

  task automatic case_lbad_ignore();
    int acks_before;
    lnh_rx_hdr_t record;
    for (int how = 0; how < 3; how++) begin
      acks_before = o_acks.size();
      send_good();
      send_bad(how, d_seq);
      // ignored until lrty, a dph draws a reject bind
      record = make_record(spec_dph(d_seq, 0, 100));
      send_record(record);
      step();
      send_record(make_record(spec_tp(d_seq)));
      step(3);
      send_lc(LC_LRTY);
      step();
      send_good();
      settle("lbad and ignore");
      expect_true(count_acks(acks_before, LC_LBAD) == 1 && o_acks.size() == acks_before + 3,
                  "one LBAD between two LGOODs for a bad header");
    end
  endtask

  task automatic case_seq_mismatch();
    int acks_before = o_acks.size();
    int seq_before = o_seq_err;
    int rec_before = o_recovery;
    send_good();
    send_record(make_record(spec_tp((d_seq + 1) % m_mod)));
    step();
    step(10);
    send_lc(LC_LRTY);
    step();
    send_good();
    settle("R8 sequence mismatch");
    expect_true(count_acks(acks_before, LC_LBAD) == 1, "R8: a sequence mismatch draws LBAD");
    expect_true(o_seq_err == seq_before + 1 && o_recovery == rec_before,
                "R8: seq_err counted, no Recovery");
  endtask

  task automatic case_three_strikes();
    int acks_before = o_acks.size();
    int rec_before = o_recovery;
    send_good();
    send_bad(0, d_seq);
    step(10);
    send_lc(LC_LRTY);
    step();
    send_record(make_record(spec_tp((d_seq + 3) % m_mod)));
    step(10);
    send_lc(LC_LRTY);
    step();
    send_bad(2, d_seq);
    settle("three strikes", 1'b0);
    expect_true(count_acks(acks_before, LC_LBAD) == 2, "three strikes: two LBADs and no third");
    expect_true(o_recovery == rec_before + 1, "three strikes: Recovery on the third failure");
    // still ignoring until the entry to U0
    send_record(make_record(spec_tp(d_seq)));
    step(10);
    recovery_and_entry();
    settle("after three strikes");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood((d_seq + m_mod - 1) % m_mod),
                "LGOOD of the last good after Recovery");
    send_good();
    settle("traffic after Recovery");
  endtask

  // R7 on Gen 1: the LBAD is lost, so no LRTY comes and only the entry to U0 clears the ignore state
  task automatic case_r7_lost_lbad();
    int errors_before;
    int acks_before;
    hdr_spec_t spec;
    link_down();
    link_up(LNH_GEN1);
    settle("R7 setup");
    for (int i = 0; i < 8; i++) send_good();
    settle("R7 up to seq 7");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(7), "R7: LGOOD_7");
    send_bad(0, 0);
    settle("R7 LBAD", 1'b0);
    recovery_and_entry();
    settle("R7 entry");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(7), "R7: LGOOD_7 again after the entry");
    errors_before = o_hdr_err + o_seq_err;
    acks_before = o_acks.size();
    spec = spec_tp(0);
    spec.dl = 1'b1;
    send_with_credit(spec);
    settle("R7 resend accepted without LRTY");
    expect_true(o_acks.size() == acks_before + 1 && o_acks[acks_before] == lc_lgood(0),
                "R7: the resend draws LGOOD_0");
    expect_true(o_hdr_err + o_seq_err == errors_before, "R7: no error counted after the entry");

    // the same with the recovery arriving before the lrty
    send_good();
    send_bad(1, d_seq);
    step(3);
    recovery_and_entry();
    send_good();
    settle("R7 recovery before LRTY");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(d_seq == 0 ? 7 : d_seq - 1),
                "R7: the first good header after entry");
  endtask

  // lost LGOOD_15 at the wrap, the partner replays 15 and 0 twice
  task automatic case_wrap_lost_lgood();
    int acks_before;
    int rec_before;
    int seq_before;
    lnh_rx_hdr_t resend_15;
    lnh_rx_hdr_t resend_0;
    hdr_spec_t spec;
    link_down();
    link_up(LNH_GEN2);
    settle("wrap setup");
    for (int i = 0; i < 16; i++) send_good();
    settle("wrap to 15");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(15), "wrap: 14 and 15 accepted");
    acks_before = o_acks.size();
    rec_before = o_recovery;
    seq_before = o_seq_err;
    spec = spec_tp(15);
    spec.dl = 1'b1;
    resend_15 = make_record(spec);
    spec = spec_tp(0);
    spec.dl = 1'b1;
    resend_0 = make_record(spec);
    send_bad(0, 0);
    for (int round = 0; round < 2; round++) begin
      step(10);
      send_lc(LC_LRTY);
      send_record(resend_15);
      send_record(resend_0);
    end
    settle("lost LGOOD at the wrap", 1'b0);
    expect_true(count_acks(acks_before, LC_LBAD) == 2 && o_acks.size() == acks_before + 2,
                "wrap: LBAD for the hit header and for the first resend of 15 only");
    expect_true(o_seq_err >= seq_before + 1, "wrap: the resent 15 counts as a sequence error");
    expect_true(o_recovery == rec_before + 1, "wrap: the third failure requests Recovery");
    recovery_and_entry();
    settle("wrap entry");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(15), "wrap: LGOOD_15 after Recovery");
    d_seq = 0;
    send_with_credit(spec);
    settle("wrap resend");
    expect_true(o_acks[o_acks.size()-1] == lc_lgood(0), "wrap: the resend of 0 is accepted");
  endtask

  task automatic case_replica();
    int acks_before = o_acks.size();
    int rec_before = o_recovery;
    lnh_rx_hdr_t record;
    send_good(1'b1);
    record = make_record(spec_dph(d_seq, 0, 512));
    record.crc16_ok = 1'b0;
    send_record(record);
    step(10);
    send_lc(LC_LRTY);
    step();
    send_good(1'b1);
    settle("DPH bad with a valid replica");
    expect_true(count_acks(acks_before, LC_LBAD) == 1 && o_recovery == rec_before,
                "bad DPH, valid replica: LBAD, no Recovery");
    acks_before = o_acks.size();
    record = make_record(spec_dph(d_seq, 0, 512));
    record.crc16_ok = 1'b0;
    record.replica_ok = 1'b0;
    send_record(record);
    step();
    settle("DPH bad with a bad replica", 1'b0);
    expect_true(count_acks(acks_before, LC_LBAD) == 0 && o_recovery == rec_before + 1,
                "bad DPH, bad replica: Recovery, no LBAD");
    recovery_and_entry();
    settle("replica entry");
  endtask

  task automatic case_no_credit();
    int rec_before = o_recovery;
    int nc_before = o_no_credit;
    buf_hold = 1'b1;
    while (m_adv[0] > 0) send_good();
    settle("credits used", 1'b0);
    crd_hold = 1'b1;
    send_record(make_record(spec_tp(d_seq)));
    step(20);
    settle("no credit", 1'b0);
    expect_true(o_no_credit == nc_before + 1 && o_recovery == rec_before + 1,
                "header without credit: dropped, Recovery");
    buf_hold = 1'b0;
    settle("frees after no credit", 1'b0);
    recovery_and_entry();
    settle("no credit entry");
  endtask

  // an unprompted lrty lets the partner fill the acknowledgment queue while the framer is inside a packet
  // gen 1 has the three credits that fill a queue of four, a larger queue needs the type 2 class of gen 2
  task automatic case_ack_full();
    int rec_before;
    int acks_before;
    bit on_gen2 = ACK_DEPTH > 4;
    link_down();
    link_up(on_gen2 ? LNH_GEN2 : LNH_GEN1);
    settle("ack full setup");
    rec_before  = o_recovery;
    acks_before = o_acks.size();
    framer_hold = 1'b1;
    for (int round = 0; round < ACK_DEPTH / 2; round++) begin
      send_record(make_record(on_gen2 ? spec_dph(d_seq, 0, 64) : spec_tp(d_seq)));
      d_seq++;
      step();
      send_bad(0, d_seq);
      send_lc(LC_LRTY);
      step();
    end
    send_record(make_record(on_gen2 ? spec_dph(d_seq, 0, 64) : spec_tp(d_seq)));
    step(12);
    expect_true(o_recovery == rec_before + 1, "acknowledgment queue full: Recovery");
    framer_hold = 1'b0;
    settle("ack full", 1'b0);
    expect_true(o_acks.size() == acks_before + ACK_DEPTH,
                "acknowledgment queue full: a full queue of acknowledgments delivered");
    recovery_and_entry();
    settle("ack full entry");
  endtask

  task automatic case_link_commands();
    lnh_lc_info_t lc;
    for (int i = 0; i < 24; i++) begin
      send_lc(lc_other(i));
      step();
    end
    send_good();
    send_bad(0, d_seq);
    for (int i = 0; i < 12; i++) begin
      send_lc(lc_other(i));
      step();
    end
    send_lc(LC_LRTY);
    step();
    send_good();
    settle("link commands");
  endtask

  task automatic case_link_reset_mid_traffic();
    int crds_before;
    int free_slots;
    pkt_ready_pct = 0;
    buf_hold = 1'b1;
    framer_hold = 1'b1;
    send_good();
    send_good(1'b1, 0);
    step(20);
    req_down_dph = 1'b1;
    step(2);
    step(30);
    pkt_ready_pct = 70;
    step(60);
    buf_hold = 1'b0;
    step(1);
    buf_hold = 1'b1;
    step(2);
    free_slots  = free_in_mode();
    framer_hold = 1'b0;
    crds_before = o_crds.size();
    link_up(speed_i, 8'h00, x2_i);
    step(200);
    expect_true(o_crds.size() - crds_before == free_slots, $sformatf(
                "link reset: %0d LCRDs for %0d free slots", o_crds.size() - crds_before, free_slots
                ));
    buf_hold = 1'b0;
    settle("link reset mid-traffic");
    case_traffic(6);
  endtask

  task automatic case_reset_mid_traffic(lnh_speed_e speed);
    framer_hold   = 1'b1;
    pkt_ready_pct = 30;
    send_good();
    send_good(1'b1, 0);
    send_good(1'b1, 0);
    step(6);
    check_counters("before core reset");
    req_reset = 1'b1;
    step(6);
    framer_hold = 1'b0;
    pkt_ready_pct = 70;
    e_hdr_err = o_hdr_err;
    e_seq_err = o_seq_err;
    e_no_credit = o_no_credit;
    e_recovery = o_recovery;
    e_lbad = o_lbad;
    acked_lbad = o_lbad;
    step(10);
    link_up(speed);
    settle("core reset");
    case_traffic(6);
  endtask

  task automatic case_recovery_with_held_slot();
    int crds_before;
    buf_hold = 1'b1;
    send_good();
    settle("held slot", 1'b0);
    ls = LS_REC;
    step(10);
    crds_before = o_crds.size();
    enter_u0();
    step(100);
    expect_true(o_crds.size() - crds_before == free_in_mode(),
                "entry advertises the free slots only");
    expect_true(o_crds[crds_before] == lc_lcrd(m_gen2 ? 1 : 0, 0),
                "letters restart at A after entry");
    buf_hold = 1'b0;
    settle("held slot freed");
  endtask

  // a slot freed while the framer takes no LCRD_x is still owed at the entry, behind advertised slot 0
  task automatic case_recovery_with_owed_slot();
    int crds_before;
    bit order_ok;
    buf_hold = 1'b1;
    send_good(1'b1);
    settle("slot held for a DPH", 1'b0);
    framer_hold = 1'b1;
    buf_hold = 1'b0;
    while (buf_frees.size() != 0) step();
    step(5);
    expect_true(owed(1) == 1, "freed Type 2 slot owed before Recovery");
    ls = LS_REC;
    step(10);
    crds_before = o_crds.size();
    framer_hold = 1'b0;
    enter_u0();
    step(100);
    order_ok = o_crds.size() == crds_before + SLOTS && o_crds[crds_before] == lc_lcrd(0, 0);
    for (int i = 1; i < SLOTS && order_ok; i++)
      order_ok = o_crds[crds_before+i] == lc_lcrd(1, i - 1);
    expect_true(order_ok,
                "entry after a free not yet advertised: LCRD1_A first, then LCRD2_A onwards");
    settle("owed slot entry");
  endtask

  // x2 cases

  // headers whose last symbols are two and three cycles apart in turn
  task automatic send_burst(hdr_spec_t specs[$]);
    for (int i = 0; i < specs.size(); i++) begin
      stim_q.push_back('{STIM_HDR, make_record(specs[i]), '0});
      if (i + 1 < specs.size()) repeat (i % 2 == 0 ? 1 : 2) stim_q.push_back('{STIM_IDLE, '0, '0});
    end
    while (stim_q.size() != 0) step();
    step();
  endtask

  // one TP and one DPH for every type 2 buffer, all credited, back to back, while the router takes none
  task automatic case_x2_back_to_back();
    hdr_spec_t specs[$];
    int acks_before;
    int first_seq;
    bit in_order;
    bit all_held;
    link_down();
    link_up(LNH_GEN2, 8'h00, 1);
    settle("x2 burst setup");
    buf_hold = 1'b1;
    pkt_ready_pct = 0;
    acks_before = o_acks.size();
    first_seq = d_seq;
    for (int i = 0; i < SLOTS; i++) begin
      specs.push_back(i == 0 ? spec_tp(d_seq) : spec_dph(d_seq, 0, 64 * i));
      d_seq = (d_seq + 1) % m_mod;
    end
    send_burst(specs);
    step(20);
    expect_true(q_pkt.size() == SLOTS && pkt_valid_o,
                "x2: the Rx header buffer holds every header");
    pkt_ready_pct = 70;
    settle("x2 burst", 1'b0);
    in_order = o_acks.size() == acks_before + SLOTS;
    for (int i = 0; i < SLOTS && in_order; i++)
      in_order = o_acks[acks_before+i] == lc_lgood((first_seq + i) % m_mod);
    expect_true(in_order, $sformatf("x2: %0d headers back to back draw LGOOD in order", SLOTS));
    all_held = 1'b1;
    for (int k = 0; k < SLOTS; k++) all_held &= m_held[k];
    expect_true(all_held, "x2: every buffer of the port holds one of the headers");
    buf_hold = 1'b0;
    settle("x2 burst frees");
  endtask

  // port 0 has one type 1 buffer, so the second of three TPs finds no credit and the third is ignored
  task automatic case_x2_three_tps();
    hdr_spec_t specs[$];
    int acks_before = o_acks.size();
    int rec_before = o_recovery;
    int nc_before = o_no_credit;
    int first_seq = d_seq;
    buf_hold = 1'b1;
    for (int i = 0; i < 3; i++) specs.push_back(spec_tp((first_seq + i) % m_mod));
    send_burst(specs);
    settle("x2 three TPs", 1'b0);
    expect_true(o_acks.size() == acks_before + 1 && o_acks[acks_before] == lc_lgood(first_seq),
                "x2 three TPs: LGOOD for the first only");
    expect_true(o_no_credit == nc_before + 1 && o_recovery == rec_before + 1,
                "x2 three TPs: the second has no credit and requests Recovery");
    buf_hold = 1'b0;
    settle("x2 three TPs frees", 1'b0);
    recovery_and_entry();
    settle("x2 three TPs entry");
    d_seq = (first_seq + 1) % m_mod;
    send_good();
    settle("x2 after three TPs");
  endtask

  // enough headers of each class for the letters to pass their last and start again at A
  task automatic case_letter_wrap(string where);
    for (int i = 0; i < m_letters + 2; i++) begin
      send_good(1'b0);
      send_good(1'b1, 0);
    end
    settle(where);
    expect_true(m_wrapped[0] && (!m_gen2 || m_wrapped[1]), $sformatf(
                "%s: letters wrap after %c in every class", where, "A" + m_letters - 1));
  endtask

  task automatic case_mode_change();
    link_down();
    link_up(LNH_GEN2, 8'h00, 0);
    settle("Gen 2x1");
    case_letter_wrap("Gen 2x1 letters");
    link_down();
    link_up(LNH_GEN2, 8'h00, 1);
    settle("Gen 2x2 after Gen 2x1");
    case_letter_wrap("Gen 2x2 letters");
    link_down();
    link_up(LNH_GEN1);
    settle("Gen 1 after Gen 2x2");
    case_letter_wrap("Gen 1 letters");
    link_down();
    link_up(LNH_GEN2, 8'h00, 1);
    settle("Gen 2x2 after Gen 1");
    case_letter_wrap("Gen 2x2 letters again");
  endtask

  // bursts at the two-cycle rate, checked against the model
  task automatic case_x2_rate(int cycles, int error_pct);
    int rec_before = o_recovery;
    int accepts_before = o_accepts_total;
    link_down();
    link_up(LNH_GEN2, 8'($urandom), 1);
    settle("x2 rate setup");
    p_pace = 1'b1;
    p_send_pct = 100;
    p_error_pct = error_pct;
    pkt_ready_pct = 100;
    framer_busy_pct = 0;
    buf_delay_max = 4;
    p_auto = 1'b1;
    p_stop = 1'b0;
    p_close_pairs = 0;
    p_rogue = 1'b0;
    step(cycles);
    p_stop = 1'b1;
    step(8);
    settle("x2 rate", 1'b0);
    p_auto = 1'b0;
    p_pace = 1'b0;
    note($sformatf(
         "x2 rate: %0d headers accepted, %0d two cycles apart",
         o_accepts_total - accepts_before,
         p_close_pairs
         ));
    expect_true(p_close_pairs >= 100,
                "x2 rate: at least 100 headers two cycles after the one before");
    expect_true(m_wrapped[0] && m_wrapped[1], "x2 rate: letters wrap after G in both classes");
    if (error_pct == 0)
      expect_true(o_recovery == rec_before, "x2 rate: no Recovery without line errors");
    p_send_pct = 60;
    p_rogue = 1'b1;
    framer_busy_pct = 3;
    pkt_ready_pct = 70;
    buf_delay_max = 40;
  endtask

  // the class of a DPH follows TT_PERIODIC on Gen 1 too, because the header may leave on a Gen 2 link
  task automatic case_gen1_periodic();
    int type1_before;
    link_down();
    link_up(LNH_GEN1, 8'b0010_0001);
    settle("Gen 1 periodic mask");
    type1_before = o_dph_type1;
    send_good(1'b1, 5);
    send_good(1'b1, 3);
    send_good(1'b1, 0);
    send_good();
    settle("Gen 1 periodic DPHs");
    expect_true(o_dph_type1 == type1_before + 2,
                "Gen 1 DPHs with TT 5 and TT 0 periodic: Type 1 entries");
  endtask

  // The speed changes in the cycle that the link goes down, as a port may report it. The lane count is
  // held until the next entry, as the port holds it.
  task automatic case_drop_to_gen1();
    case_traffic(6);
    req_speed = LNH_GEN1;
    link_down();
    step(10);
    link_up(LNH_GEN1);
    settle("Gen 1 after the speed changed with the drop");
    case_traffic(6);
  endtask

  task automatic run_x2_directed();
    case_advertise(LNH_GEN1);
    case_advertise(LNH_GEN2);
    case_x2_back_to_back();
    case_x2_three_tps();
    case_mode_change();
    case_x2_rate(6000, 0);
    case_x2_rate(6000, 2);
    run_directed();
  endtask

  task automatic run_directed();
    case_advertise(LNH_GEN1);
    case_advertise(LNH_GEN2);
    req_tt = 8'b0000_0100;
    link_down();
    link_up(LNH_GEN2, 8'b0000_0100);
    settle("periodic mask");
    case_traffic(20);
    case_lbad_ignore();
    case_seq_mismatch();
    case_three_strikes();
    case_r7_lost_lbad();
    link_down();
    link_up(LNH_GEN2, 8'b0000_0100);
    settle("back to Gen 2");
    case_replica();
    case_no_credit();
    case_link_commands();
    case_recovery_with_held_slot();
    case_recovery_with_owed_slot();
    case_wrap_lost_lgood();
    case_link_reset_mid_traffic();
    case_reset_mid_traffic(LNH_GEN2);
    case_drop_to_gen1();
    link_down();
    link_up(LNH_GEN1);
    settle("Gen 1");
    case_traffic(20);
    case_gen1_periodic();
    case_seq_mismatch();
    case_three_strikes();
    case_recovery_with_held_slot();
    case_reset_mid_traffic(LNH_GEN1);
    case_ack_full();
  endtask

  task automatic run_random();
    int phases = 12;
    for (int phase = 0; phase < phases; phase++) begin
      lnh_speed_e speed = chance(60) ? LNH_GEN2 : LNH_GEN1;
      bit x2 = x2_run && chance(70);
      link_down();
      step(5 + rnd(20));
      link_up(speed, 8'($urandom), x2);
      p_pace = x2 && speed == LNH_GEN2 && chance(50);
      p_send_pct = p_pace ? 100 : 60;
      p_auto = 1'b1;
      p_stop = 1'b0;
      p_error_pct = 1 + rnd(6);
      pkt_ready_pct = 30 + rnd(70);
      framer_busy_pct = rnd(6);
      buf_delay_max = 1 + rnd(80);
      step(3000 + rnd(3000));
      p_stop = 1'b1;
      // take the link down in mid-traffic, or reset the core, or drain and check
      case (rnd(
          3
      ))
        0: begin
          step(8);
          p_auto = 1'b0;
          link_down();
          step(50);
        end
        1: begin
          step(8);
          p_auto = 1'b0;
          check_counters($sformatf("random phase %0d before core reset", phase));
          req_reset = 1'b1;
          step(6);
          e_hdr_err = o_hdr_err;
          e_seq_err = o_seq_err;
          e_no_credit = o_no_credit;
          e_recovery = o_recovery;
          e_lbad = o_lbad;
          acked_lbad = o_lbad;
        end
        default: begin
          while (ls != LS_U0) step();
          settle($sformatf("random phase %0d", phase), 1'b0);
          p_auto = 1'b0;
        end
      endcase
    end
    p_pace = 1'b0;
    p_send_pct = 60;
    link_down();
    link_up(LNH_GEN2);
    settle("random end");
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("name=%s", test_name)) test_name = "rx_ack";
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_mode = mode inside {"random", "x2_random"};
    x2_run = mode inside {"x2_directed", "x2_random"};
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    model_reset();
    partner_reset();
    m_gen2 = 1'b1;
    m_mod = 16;
    req_reset = 1'b1;
    step(5);
    if (random_mode) run_random();
    else if (x2_run) run_x2_directed();
    else run_directed();
    note($sformatf("lowest slot checked %0d", lowest_checked));
    note($sformatf(
         "headers accepted %0d, LBAD %0d, hdr_err %0d, seq_err %0d, no_credit %0d, recovery %0d, LCRD %0d",
         o_accepts_total,
         e_lbad,
         e_hdr_err,
         e_seq_err,
         e_no_credit,
         e_recovery,
         o_crds.size()
         ));
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first at: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_i);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG);
    $fatal(1);
  end

endmodule
