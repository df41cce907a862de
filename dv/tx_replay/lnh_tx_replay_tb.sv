package lnh_tx_replay_tb_ram;
  typedef struct {
    int ram;
    int addr;
    int bit_index;
  } flip_t;

  string paths[$];
  int widths[$];
  int depths[$];
  flip_t flips[$];
endpackage

// Bound into every lnh_ram_1r1w, so the testbench reaches the unit's buffer without naming its instance.
module lnh_tx_replay_tb_ram_door #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input logic clk_i
);
  int index;

  initial begin
    index = lnh_tx_replay_tb_ram::paths.size();
    lnh_tx_replay_tb_ram::paths.push_back($sformatf("%m"));
    lnh_tx_replay_tb_ram::widths.push_back(int'(WIDTH));
    lnh_tx_replay_tb_ram::depths.push_back(int'(DEPTH));
  end

  always @(negedge clk_i) begin
    int i;
    i = 0;
    while (i < lnh_tx_replay_tb_ram::flips.size()) begin
      if (lnh_tx_replay_tb_ram::flips[i].ram == index) begin
        lnh_ram_1r1w.flip_bit(lnh_tx_replay_tb_ram::flips[i].addr, lnh_tx_replay_tb_ram::flips[i].bit_index);
        lnh_tx_replay_tb_ram::flips.delete(i);
      end else begin
        i++;
      end
    end
  end
endmodule

bind lnh_ram_1r1w lnh_tx_replay_tb_ram_door #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_door (
    .clk_i(clk_i)
);

module lnh_tx_replay_tb #(
    // Tx header buffer entries, 16 for port 0
    parameter int unsigned HDRS = lnh_pkg::LNH_TX_HDRS
);
  import lnh_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned NUM_DESC = 50;
  localparam int unsigned WATCHDOG = 3000000;
  localparam int unsigned PENDING_US = 10;
  localparam int unsigned CREDIT_US = 5000;

  localparam logic [4:0] TYPE_TP = 5'b00100;
  localparam logic [4:0] TYPE_DPH = 5'b01000;
  localparam logic [4:0] TYPE_LMP = 5'b00000;
  localparam logic [4:0] TYPE_ITP = 5'b01100;

  localparam int LS_DOWN = 0;
  localparam int LS_U0 = 1;
  localparam int LS_REC = 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic link_reset_i = 1'b1;
  logic u0_entry_i = 1'b0;
  lnh_speed_e speed_i = LNH_GEN2;
  logic x2_i = 1'b0;
  lnh_link_state_e link_state_i = LNH_LS_DOWN;
  logic tick_i = 1'b0;
  lnh_tx_pkt_t pkt_i = '0;
  logic pkt_valid_i = 1'b0;
  logic pkt_ready_o;
  lnh_lc_info_t rx_lc_i = '0;
  logic rx_lc_valid_i = 1'b0;
  logic [1:0] wait_credit_i = '0;
  logic hdr_start_i = 1'b0;
  logic hdr_sent_i = 1'b0;
  logic [1:0][2:0] credit_o;
  lnh_tx_hdr_t hdr_o;
  logic hdr_valid_o;
  logic hdr_ready_i = 1'b0;
  lnh_lc_info_t rty_lc_o;
  logic rty_valid_o;
  logic rty_ready_i = 1'b0;
  logic [LNH_DESC_W-1:0] release_o;
  logic release_valid_o;
  logic recovery_o;
  logic replay_o;
  logic idle_o;
  logic local_ack_o;
  lnh_corr_wr_t corr_wr_i = '0;
  logic corr_wr_valid_i = 1'b0;
  logic ecc_corr_o;
  logic ecc_uncorr_o;

  always #1 clk_i = ~clk_i;

  lnh_tx_replay #(
      .PORT(PORT),
      .HDRS(HDRS)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_reset_i   (link_reset_i),
      .u0_entry_i     (u0_entry_i),
      .speed_i        (speed_i),
      .x2_i           (x2_i),
      .link_state_i   (link_state_i),
      .tick_i         (tick_i),
      .pkt_i          (pkt_i),
      .pkt_valid_i    (pkt_valid_i),
      .pkt_ready_o    (pkt_ready_o),
      .rx_lc_i        (rx_lc_i),
      .rx_lc_valid_i  (rx_lc_valid_i),
      .wait_credit_i  (wait_credit_i),
      .hdr_start_i    (hdr_start_i),
      .hdr_sent_i     (hdr_sent_i),
      .credit_o       (credit_o),
      .hdr_o          (hdr_o),
      .hdr_valid_o    (hdr_valid_o),
      .hdr_ready_i    (hdr_ready_i),
      .rty_lc_o       (rty_lc_o),
      .rty_valid_o    (rty_valid_o),
      .rty_ready_i    (rty_ready_i),
      .release_o      (release_o),
      .release_valid_o(release_valid_o),
      .recovery_o     (recovery_o),
      .replay_o       (replay_o),
      .idle_o         (idle_o),
      .local_ack_o    (local_ack_o),
      .corr_wr_i      (corr_wr_i),
      .corr_wr_valid_i(corr_wr_valid_i),
      .ecc_corr_o     (ecc_corr_o),
      .ecc_uncorr_o   (ecc_uncorr_o)
  );

  // test control

  string test_name = "tx_replay";
  int unsigned seed = 1;
  bit verbose = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void note(string msg);
    if (verbose) $display("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("error at cycle %0d: %s", cycle, msg);
  endfunction

  // Keep every random draw out of && and || operands and ?: branches. Verilator calls them unconditionally in
  // the make test build but not with --coverage-line, so the two builds would draw different streams.
  function automatic int unsigned rnd(int unsigned range);
    int unsigned value = $urandom;
    return (range == 0) ? 0 : value % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // link command encodings

  localparam lnh_lc_info_t LC_LRTY = 11'b00_10_0000000;
  localparam lnh_lc_info_t LC_LBAD = 11'b00_11_0000000;

  function automatic lnh_lc_info_t lc_lgood(int n);
    return {2'b00, 2'b00, 3'b000, 4'(n)};
  endfunction

  function automatic lnh_lc_info_t lc_lcrd(int type2, int letter);
    return {2'b00, 2'b01, 3'b000, 1'(type2), 3'(letter)};
  endfunction

  function automatic bit is_lgood(lnh_lc_info_t lc);
    return lc[10:4] == 7'd0;
  endfunction

  function automatic bit is_lcrd(lnh_lc_info_t lc);
    return lc[10:7] == 4'b0001 && lc[6:4] == 3'd0;
  endfunction

  // reference model of the unit

  typedef struct {
    int desc;
    lnh_hentry_t entry;
    int seq;
    bit marked;
    bit needs_credit;
    bit handed;
    bit started;
    longint taken;
    bit local_hdr;
    bit itp;
    logic [LNH_ITP_TIME_W-1:0] stamp;
    bit fixed;
    logic [LNH_CORR_W-1:0] corr;
  } buffered_t;

  bit m_gen2 = 1'b1;
  bit m_x2 = 1'b0;
  int m_mod = 16;
  // valid LCRD_A right after the last letter of the mode, per class
  int m_letter_wraps[2] = '{0, 0};
  bit m_last_letter[2] = '{0, 0};
  int m_most_outstanding = 0;
  buffered_t m_buf[$];
  int m_next_seq;
  int m_next_index;
  int m_credit[2];
  int m_letter[2];
  bit m_adv_wait;
  bit m_lrty_due;
  int m_after_lbad;
  int m_expect_recovery;
  int m_release_q[$];
  bit m_desc_live[NUM_DESC];
  int m_rty_taken;
  int m_replay_seen;
  int m_recovery_seen;
  int m_recovery_free;
  int m_released;
  longint m_last_change;
  longint m_last_entry;
  int m_replay_left;
  int m_lbad_in_replay;
  int m_next_taken;
  int m_changed = 0;
  longint m_last_rty = -100;
  int m_replay_slack;
  bit link_reset_seen;
  longint m_lbad_cycle;
  int m_handouts;
  int m_local_ack_due;
  int m_local_acks;
  int m_fixed_resends;
  int m_itp_first;
  longint m_lc_error_cycle = -100;
  int m_withdrawn[$];
  longint m_local_ack_cycle = -100;
  int m_corr_pulses;
  int m_uncorr_pulses;
  bit ecc_window = 1'b0;
  bit ecc_flipped = 1'b0;
  int ecc_after_flip = 0;

  // credits per class and letters, four at x1 and seven at x2
  function automatic int credit_max();
    return m_x2 ? 7 : 4;
  endfunction

  // the buffer or the sequence window of the mode, whichever is smaller
  function automatic int capacity();
    int window = m_gen2 ? 15 : 7;
    return int'(HDRS) < window ? int'(HDRS) : window;
  endfunction

  function automatic int credit_class(lnh_hentry_t entry);
    return m_gen2 ? int'(entry.cls) : 0;
  endfunction

  function automatic void model_clear();
    m_buf.delete();
    m_next_seq = 0;
    m_next_index = 0;
    m_credit = '{0, 0};
    m_letter = '{0, 0};
    m_adv_wait = 1'b0;
    m_lrty_due = 1'b0;
    m_after_lbad = 0;
    m_withdrawn.delete();
  endfunction

  function automatic void model_reset();
    model_clear();
    m_release_q.delete();
    m_local_ack_due   = 0;
    m_expect_recovery = 0;
    for (int d = 0; d < NUM_DESC; d++) m_desc_live[d] = 1'b0;
  endfunction

  function automatic void model_link_reset();
    // a replay_o pulse may be lost when the link goes down right after the LRTY handshake
    if (!link_reset_seen && cycle - m_last_rty <= 2) m_replay_slack++;
    note($sformatf("link reset drains %0d", m_buf.size()));
    // a link command acts one cycle after it arrives, and a link reset in that cycle discards it
    if (cycle - m_lc_error_cycle == 1 && m_expect_recovery > 0) m_expect_recovery--;
    if (cycle - m_local_ack_cycle == 1 && m_local_ack_due > 0) m_local_ack_due--;
    foreach (m_buf[i]) if (!m_buf[i].local_hdr) m_release_q.push_back(m_buf[i].desc);
    model_clear();
    m_last_change = cycle;
    m_last_entry  = cycle;
  endfunction

  function automatic void model_u0_entry();
    m_gen2 = (speed_i == LNH_GEN2);
    m_x2 = x2_i;
    m_mod = m_gen2 ? 16 : 8;
    m_last_letter = '{0, 0};
    m_credit = '{0, 0};
    m_letter = '{0, 0};
    m_adv_wait = 1'b1;
    m_lrty_due = 1'b0;
    m_after_lbad = 0;
    // an LBAD cut off by the entry leaves no withdrawn entry, every buffered one is resent anyway
    m_withdrawn.delete();
    m_next_index = 0;
    foreach (m_buf[i]) begin
      m_buf[i].marked = 1'b1;
      m_buf[i].needs_credit = 1'b1;
    end
    unstart_all();
    m_replay_left = 0;
    m_last_entry  = cycle;
  endfunction

  function automatic void model_take(lnh_tx_pkt_t pkt);
    buffered_t item;
    int c = credit_class(pkt.entry);
    note($sformatf("take desc %0d seq %0d class %0d", pkt.desc, m_next_seq, c));
    if (m_credit[c] <= 0) fail($sformatf("header accepted in class %0d without a credit", c));
    if (m_adv_wait || (m_lrty_due && cycle - m_lbad_cycle > 2))
      fail("header accepted while the replay or advertisement is pending");
    if (m_buf.size() >= capacity())
      fail($sformatf("header accepted with %0d unacknowledged", m_buf.size()));
    if (!pkt.local_hdr) begin
      if (int'(pkt.desc) >= NUM_DESC || m_desc_live[pkt.desc]) fail("testbench: descriptor reused");
      m_desc_live[pkt.desc] = 1'b1;
    end
    m_credit[c]--;
    item = '{
        desc: int'(pkt.desc),
        entry: pkt.entry,
        seq: m_next_seq,
        marked: 1'b0,
        needs_credit: 1'b0,
        handed: 1'b0,
        started: 1'b0,
        taken: cycle,
        local_hdr: pkt.local_hdr,
        itp: pkt.itp,
        stamp: pkt.stamp,
        fixed: 1'b0,
        corr: '0
    };
    m_next_seq = (m_next_seq + 1) % m_mod;
    m_buf.push_back(item);
    if (m_buf.size() > m_most_outstanding) m_most_outstanding = m_buf.size();
    m_next_taken++;
    m_last_change = cycle;
  endfunction

  function automatic void model_hdr(lnh_tx_hdr_t hdr);
    buffered_t item;
    logic [15:0] lcw;
    bit dl;
    bit dph_start;
    int c;
    logic [2:0][31:0] words;
    if (m_adv_wait) fail("header sent before the advertisement");
    if (m_next_index >= m_buf.size()) begin
      fail($sformatf(
           "header sent with nothing left to send (index %0d of %0d)", m_next_index, m_buf.size()));
      return;
    end
    if (m_lrty_due && ++m_after_lbad > 3) fail("headers still sent long after LBAD");
    item = m_buf[m_next_index];
    lcw  = hdr.hdr[3][31:16];
    note($sformatf(
         "hdr seq %0d dl %0b resend %0b (index %0d of %0d)",
         lcw[3:0],
         lcw[9],
         hdr.resend,
         m_next_index,
         m_buf.size()
         ));
    dl = item.entry.dl | item.marked;
    dph_start = m_gen2 && item.entry.hdr[0][4:0] == TYPE_DPH && !item.entry.df;
    words = item.entry.hdr;
    if (item.fixed) words[1][LNH_CORR_LSB+:LNH_CORR_W] = item.corr;
    if (hdr.hdr[2:0] != words || hdr.itp != item.itp || hdr.stamp != item.stamp ||
        int'(lcw[3:0]) != item.seq || lcw[9] != dl || lcw[10] != item.entry.df || lcw[8:6] != item.entry.depth ||
        hdr.has_dpp != item.entry.has_dpp || hdr.dph_start != dph_start ||
        dph_start && hdr.len != item.entry.len) begin
      m_changed++;
    end

    if (hdr.hdr[2:0] != words) fail($sformatf("header words differ for seq %0d", item.seq));
    if ((hdr.itp != item.itp || hdr.stamp != item.stamp))
      fail($sformatf("itp flag or stamp not carried for seq %0d", item.seq));
    if (hdr.corr_fixed != item.fixed)
      fail($sformatf(
           "corr_fixed %0b, expected %0b for seq %0d", hdr.corr_fixed, item.fixed, item.seq));
    if (item.fixed) m_fixed_resends++;
    else if (item.itp) m_itp_first++;
    if (int'(lcw[3:0]) != item.seq)
      fail($sformatf(
           "sequence number %0d, expected %0d (index %0d)", lcw[3:0], item.seq, m_next_index));
    if (lcw[9] != dl || hdr.resend != item.marked)
      fail($sformatf(
           "seq %0d DL %0b resend %0b, expected %0b %0b",
           item.seq,
           lcw[9],
           hdr.resend,
           dl,
           item.marked
           ));
    if ((lcw[10] != item.entry.df || lcw[8:6] != item.entry.depth)) fail("DF or depth not carried");
    if ((hdr.has_dpp != item.entry.has_dpp || hdr.dph_start != dph_start))
      fail("has_dpp or dph_start wrong");
    if (dph_start && hdr.len != item.entry.len) fail("replica length wrong");
    if (int'(hdr.slot) != item.desc / 2) fail("slot is not the descriptor over two");
    if (item.needs_credit) begin
      c = credit_class(item.entry);
      if (m_credit[c] <= 0) fail($sformatf("resend after entry in class %0d without a credit", c));
      m_credit[c]--;
      m_buf[m_next_index].needs_credit = 1'b0;
    end
    m_buf[m_next_index].marked = 1'b1;
    m_buf[m_next_index].handed = 1'b1;
    m_handouts++;
    if (m_replay_left > 0) m_replay_left--;
    m_next_index++;
    m_last_change = cycle;
  endfunction

  // functional coverage
  // a lost LGOOD_n, its sequence number plus 16 at Gen 2
  covergroup lnh_tx_replay_tb_wrap_cg with function sample (int point);
    cp_wrap: coverpoint point {bins wrap_7_0 = {7}; bins wrap_15_0 = {31};}
  endgroup

  covergroup lnh_tx_replay_tb_replay_cg with function sample (bit gen2);
    cp_lbad_in_replay: coverpoint gen2 {bins gen1 = {0}; bins gen2 = {1};}
  endgroup

  covergroup lnh_tx_replay_tb_credit_cg with function sample (int credit_class, int count);
    cp_class: coverpoint credit_class {bins type1 = {0}; bins type2 = {1}; bins gen1 = {2};}
    cp_count: coverpoint count {bins zero = {0}; bins max = {4};}
    x_credit: cross cp_class, cp_count;
  endgroup

  lnh_tx_replay_tb_wrap_cg wrap_cg = new();
  lnh_tx_replay_tb_replay_cg replay_cg = new();
  lnh_tx_replay_tb_credit_cg credit_cg = new();

  function automatic void model_lc(lnh_lc_info_t lc);
    int c;
    int distance;
    note($sformatf("rx_lc %h", lc));
    m_last_change = cycle;
    if (is_lgood(lc)) begin
      if (m_adv_wait) begin
        m_adv_wait = 1'b0;
        if (m_buf.size() == 0) return;
        distance = (int'(lc[3:0]) - m_buf[0].seq + m_mod) % m_mod;
        if (distance < m_buf.size()) begin
          for (int i = 0; i <= distance; i++) begin
            model_ack_oldest();
            void'(m_buf.pop_front());
          end
        end
        return;
      end
      if (m_buf.size() != 0 && m_buf[0].started && m_buf[0].seq == int'(lc[3:0])) begin
        model_ack_oldest();
        void'(m_buf.pop_front());
        if (m_next_index > 0) m_next_index--;
      end else begin
        note($sformatf("LGOOD_%0d not for the oldest: recovery expected", lc[3:0]));
        m_expect_recovery++;
        m_lc_error_cycle = cycle;
      end
    end else if (is_lcrd(lc)) begin
      c = m_gen2 ? int'(lc[3]) : 0;
      if (int'(lc[2:0]) == m_letter[c] && m_credit[c] < credit_max()) begin
        m_credit[c]++;
        m_letter[c] = (m_letter[c] + 1) % credit_max();
        if (int'(lc[2:0]) == 0 && m_last_letter[c]) m_letter_wraps[c]++;
        m_last_letter[c] = int'(lc[2:0]) == credit_max() - 1;
      end else begin
        note($sformatf("LCRD %h out of order or over the maximum: recovery expected", lc));
        m_expect_recovery++;
        m_lc_error_cycle = cycle;
      end
    end else if (lc == LC_LBAD) begin
      if (!m_adv_wait && !m_lrty_due) begin
        if (m_replay_left > 0) begin
          m_lbad_in_replay++;
          replay_cg.sample(m_gen2);
        end
        m_lbad_cycle = cycle;
        m_lrty_due   = 1'b1;
        m_after_lbad = 0;
      end
    end
  endfunction

  // a local header has no descriptor, and only an lmp reports its acknowledgment
  function automatic void model_ack_oldest();
    if (!m_buf[0].local_hdr) m_release_q.push_back(m_buf[0].desc);
    else if (!m_buf[0].itp) begin
      m_local_ack_due++;
      m_local_ack_cycle = cycle;
    end
  endfunction

  // the Correction written back for a copy that started, found by sequence number like the unit does
  function automatic void model_corr(lnh_corr_wr_t wr);
    foreach (m_buf[i]) begin
      if (m_buf[i].seq == int'(wr.seq)) begin
        if (!m_buf[i].itp || m_buf[i].fixed)
          fail($sformatf("testbench: write-back for seq %0d", wr.seq));
        m_buf[i].fixed = 1'b1;
        m_buf[i].corr  = wr.corr;
        note($sformatf("corr write-back seq %0d corr %0h", wr.seq, wr.corr));
        return;
      end
    end
    note($sformatf("corr write-back seq %0d finds no entry", wr.seq));
  endfunction

  function automatic void unstart_all();
    foreach (m_buf[i]) begin
      m_buf[i].handed  = 1'b0;
      m_buf[i].started = 1'b0;
    end
  endfunction

  function automatic void model_rty();
    note("LRTY taken");
    if (!m_lrty_due) fail("LRTY without an LBAD");
    m_lrty_due = 1'b0;
    foreach (m_buf[i]) if (m_buf[i].seq inside {m_withdrawn}) m_buf[i].marked = 1'b1;
    m_withdrawn.delete();
    m_replay_left = m_next_index;
    m_last_rty = cycle;
    m_next_index = 0;
    unstart_all();
    m_rty_taken++;
  endfunction

  function automatic void model_start();
    note("hdr_start");
    foreach (m_buf[i]) begin
      if (m_buf[i].handed && !m_buf[i].started) begin
        m_buf[i].started = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void model_release();
    if (m_release_q.size() == 0) begin
      fail($sformatf("unexpected release of %0d", release_o));
      return;
    end
    note($sformatf("release %0d", release_o));
    if (int'(release_o) != m_release_q[0])
      fail($sformatf("release of %0d, expected %0d", release_o, m_release_q[0]));
    if (!m_desc_live[release_o]) fail($sformatf("descriptor %0d released twice", release_o));
    m_desc_live[release_o] = 1'b0;
    void'(m_release_q.pop_front());
    m_released++;
    sched_free(int'(release_o));
  endfunction

  // scheduler model

  lnh_tx_pkt_t sched_q[$];
  int desc_free[$];
  bit sched_offer = 1'b0;
  bit sched_stop = 1'b0;
  int sched_budget = -1;
  bit wait_mask = 1'b1;
  int sched_pct = 50;
  int sched_t2_pct = 60;
  int sched_local_pct = 0;
  int sched_itp_pct = 50;
  // Type 1 and Type 2 in turn, to spend both classes evenly
  bit sched_alternate = 1'b0;
  bit sched_next_t2 = 1'b0;

  function automatic void sched_free(int desc);
    desc_free.push_back(desc);
  endfunction

  function automatic lnh_tx_pkt_t sched_make();
    lnh_tx_pkt_t pkt;
    int pick = rnd(10);
    int index = rnd(desc_free.size());
    bit type2;
    pkt = '0;
    pkt.desc = LNH_DESC_W'(desc_free[index]);
    desc_free.delete(index);
    pkt.entry.hdr[0] = $urandom & 32'hffff_ffe0 | 32'(pick < 6 ? TYPE_DPH : TYPE_TP);
    pkt.entry.hdr[1] = $urandom;
    pkt.entry.hdr[2] = $urandom;
    pkt.entry.dl = chance(10);
    pkt.entry.df = chance(10);
    pkt.entry.depth = 3'(rnd(5));
    pkt.entry.has_dpp = pick < 6 && !pkt.entry.df;
    pkt.entry.len_ok = chance(50);
    pkt.entry.len = 11'(rnd(1025));
    type2 = chance(sched_t2_pct);
    pkt.entry.cls = (pick < 6 && type2) ? LNH_CLS_T2 : LNH_CLS_T1;
    pkt.entry.src = 4'(rnd(6));
    if (chance(sched_local_pct)) begin
      desc_free.push_back(int'(pkt.desc));
      pkt.desc = '0;
      pkt.local_hdr = 1'b1;
      pkt.itp = chance(sched_itp_pct);
      pkt.stamp = LNH_ITP_TIME_W'($urandom);
      pkt.entry.hdr[0][4:0] = pkt.itp ? TYPE_ITP : TYPE_LMP;
      pkt.entry.df = 1'b0;
      pkt.entry.depth = '0;
      pkt.entry.has_dpp = 1'b0;
      pkt.entry.len_ok = 1'b1;
      pkt.entry.cls = LNH_CLS_T1;
      pkt.entry.src = LNH_EP_W'(PORT);
    end
    if (sched_alternate && !pkt.local_hdr) begin
      pkt.entry.cls = sched_next_t2 ? LNH_CLS_T2 : LNH_CLS_T1;
      sched_next_t2 = !sched_next_t2;
    end
    return pkt;
  endfunction

  // framer, wire and link partner

  typedef struct {
    lnh_tx_hdr_t hdr;
    bit is_rty;
    bit bad;
    longint due;
  } wire_t;

  typedef struct {
    lnh_lc_info_t lc;
    longint due;
  } cmd_t;

  int ls = LS_DOWN;
  int framer_busy = 0;
  int framer_pct = 70;
  bit hdr_hold = 1'b0;
  bit rty_hold = 1'b0;
  bit start_pending = 1'b0;
  wire_t wire_q[$];
  cmd_t cmd_q[$];
  longint wire_last = 0;
  longint cmd_last = 0;

  int p_expected;
  bit p_ignore;
  int p_fail;
  int p_outstanding[2];
  int p_letter[2];
  int p_free[2];
  longint p_frees[$];
  int p_frees_class[$];
  lnh_tx_pkt_t p_deliver[$];
  int p_delivered;
  int p_corrupt_pct = 0;
  int p_lose_pct = 0;
  bit p_corrupt_next = 1'b0;
  int p_drop_lgood = -1;
  int p_dup_lgood = -1;
  bit p_drop_lbad = 1'b0;
  bit p_mute = 1'b0;
  bit p_manual = 1'b0;
  bit p_entry_silent = 1'b0;
  int p_keep[2] = '{0, 0};
  int p_skip_free[2] = '{0, 0};
  lnh_tx_pkt_t p_accepted[$];
  int p_corrupt_after = -1;
  bit p_auto_recovery = 1'b1;
  bit p_loss_seen = 1'b0;
  int p_lose_budget = 0;
  bit p_fresh = 1'b1;

  function automatic int partner_buffers();
    return m_x2 ? 7 : 4;
  endfunction

  function automatic void partner_send(lnh_lc_info_t lc);
    longint due = cycle + 3 + rnd(6);
    if (due <= cmd_last) due = cmd_last + 1;
    cmd_last = due;
    cmd_q.push_back('{lc, due});
  endfunction

  function automatic void partner_reset_link();
    p_expected = 0;
    p_ignore = 1'b0;
    p_fail = 0;
    p_outstanding = '{0, 0};
    p_letter = '{0, 0};
    p_fresh = 1'b1;
    p_frees.delete();
    p_frees_class.delete();
    p_skip_free = '{0, 0};
    cmd_q.delete();
    wire_q.delete();
    p_deliver.delete();
  endfunction

  function automatic void partner_entry();
    p_ignore = 1'b0;
    p_fail   = 0;
    if (p_fresh) p_free = '{partner_buffers(), partner_buffers()};
    p_fresh = 1'b0;
    p_free[0] += p_outstanding[0];
    p_free[1] += p_outstanding[1];
    p_outstanding = '{0, 0};
    p_letter = '{0, 0};
    cmd_q.delete();
    wire_q.delete();
    cmd_last = cycle + 4;
    if (p_entry_silent) return;
    partner_send(lc_lgood((p_expected + m_mod - 1) % m_mod));
    for (int c = 0; c < (m_gen2 ? 2 : 1); c++) begin
      while (p_free[c] > p_keep[c] && !p_mute) partner_advertise(c);
    end
  endfunction

  function automatic void partner_advertise(int c);
    partner_send(lc_lcrd(m_gen2 ? c : 0, p_letter[c]));
    p_letter[c] = (p_letter[c] + 1) % credit_max();
    p_outstanding[c]++;
    p_free[c]--;
  endfunction

  function automatic void partner_strike(string why);
    note($sformatf("partner strike: %s", why));
    p_ignore = 1'b1;
    if (p_fail == 2) begin
      p_fail = 0;
      if (p_auto_recovery) start_recovery("partner third failure");
      return;
    end
    p_fail++;
    if (p_manual) return;
    if (p_drop_lbad) begin
      p_drop_lbad = 1'b0;
      p_loss_seen = 1'b1;
      return;
    end
    partner_send(LC_LBAD);
  endfunction

  function automatic void partner_receive(wire_t item);
    int c;
    int seq;
    bit lose;
    lnh_tx_pkt_t expect_pkt;
    if (item.is_rty) begin
      p_ignore = 1'b0;
      return;
    end
    if (p_ignore) return;
    seq = int'(item.hdr.hdr[3][19:16]);
    if (item.bad) begin
      partner_strike("bad header");
      return;
    end
    if (seq != p_expected) begin
      partner_strike($sformatf("sequence %0d, expected %0d", seq, p_expected));
      return;
    end
    if (p_deliver.size() == 0) begin
      fail("partner received a header that was never taken");
      return;
    end
    expect_pkt = p_deliver.pop_front();
    begin
      logic [2:0][31:0] sent;
      sent = item.hdr.hdr[2:0];
      if (expect_pkt.itp)
        sent[1][LNH_CORR_LSB+:LNH_CORR_W] = expect_pkt.entry.hdr[1][LNH_CORR_LSB+:LNH_CORR_W];
      if (sent != expect_pkt.entry.hdr)
        fail($sformatf("header seq %0d delivered out of order", seq));
    end
    c = m_gen2 ? int'(expect_pkt.entry.cls) : 0;
    if (p_outstanding[c] <= 0)
      fail($sformatf("header seq %0d in class %0d arrived without a credit", seq, c));
    else p_outstanding[c]--;
    p_delivered++;
    p_accepted.push_back(expect_pkt);
    p_fail = 0;
    p_expected = (p_expected + 1) % m_mod;
    p_frees.push_back(cycle + 5 + rnd(60));
    p_frees_class.push_back(c);
    if (p_manual) return;
    if (p_drop_lgood == seq) begin
      wrap_cg.sample(m_gen2 ? seq + 16 : seq);
      p_drop_lgood = -1;
      p_loss_seen  = 1'b1;
      note($sformatf("LGOOD_%0d lost", seq));
      return;
    end
    lose = chance(p_lose_pct);
    if (p_lose_budget > 0 && lose) begin
      p_lose_budget--;
      wrap_cg.sample(m_gen2 ? seq + 16 : seq);
      p_loss_seen = 1'b1;
      note($sformatf("LGOOD_%0d lost at random", seq));
      return;
    end
    partner_send(lc_lgood(seq));
    if (p_dup_lgood == seq) begin
      p_dup_lgood = -1;
      partner_send(lc_lgood(seq));
    end
  endfunction

  // ltssm

  bit req_up = 1'b0;
  bit req_down = 1'b0;
  bit req_reset = 1'b0;
  bit req_entry = 1'b0;
  int reset_cycles = 0;
  lnh_speed_e req_speed = LNH_GEN2;
  bit req_x2 = 1'b0;
  bit req_down_speed = 1'b0;
  bit auto_recovery = 1'b1;
  int recovery_min = 30;

  function automatic void start_recovery(string why);
    if (ls != LS_U0) return;
    note($sformatf("recovery: %s", why));
    ls = LS_REC;
    fork
      begin
        repeat (recovery_min + rnd(30)) @(negedge clk_i);
        if (ls == LS_REC) req_entry = 1'b1;
      end
    join_none
  endfunction

  // tick

  int tick_period = 64;
  int tick_phase = 0;
  longint tick_count = 0;
  longint last_tick = 0;
  longint last_start = 0;
  longint last_recovery = 0;
  longint recovery_ticks = 0;
  longint recovery_last_tick = 0;
  longint start_ticks = 0;
  longint sent_ticks = 0;
  // a started header leaves in order after a few cycles, or later when it waits behind a DP
  longint sent_due[$];
  int sent_delay_min = 0;
  int sent_delay_max = 8;
  longint entry_ticks = 0;
  longint wait_ticks = 0;
  longint lc_ticks = 0;
  bit wait_last = 1'b0;

  // cycle engine

  lnh_tx_hdr_t hdr_last;
  bit hdr_held;
  bit rty_held;
  bit rst_last = 1'b1;
  int out_of_u0 = 0;
  longint start_due = 0;
  lnh_tx_hdr_t framer_hdr;
  bit corr_wr_last = 1'b0;
  longint wb_due[$];
  lnh_corr_wr_t wb_q[$];

  always @(posedge clk_i) begin
    bit took_hdr;
    int took_class;
    bit corrupt;
    bit lose;
    int packet_cycles;
    bit hdr_roll;
    bit rty_roll;
    bit sched_roll;
    cycle++;
    took_hdr   = 1'b0;
    took_class = -1;

    if (!rst_ni) begin
      if (rst_last && cycle - m_last_rty <= 2) m_replay_slack++;
      model_reset();
      if (!rst_last && (hdr_valid_o || rty_valid_o || release_valid_o || recovery_o || replay_o || ecc_corr_o ||
                        ecc_uncorr_o))
        fail("output valid during reset");
    end else begin
      // an LBAD withdraws the offered header, which has not started
      if (hdr_held && ls == LS_U0 && !u0_entry_i && !hdr_valid_o && !m_lrty_due)
        fail("hdr_o withdrawn before it was taken without an LBAD");
      if (hdr_held && ls == LS_U0 && !u0_entry_i && hdr_valid_o && hdr_o != hdr_last && !corr_wr_last)
        fail("hdr_o changed before it was taken");
      if (rty_held && ls == LS_U0 && !u0_entry_i && !rty_valid_o)
        fail("LRTY withdrawn before it was taken");
      if (credit_o[0] > credit_max() || credit_o[1] > credit_max())
        fail("credit count above the maximum");
      if (link_state_i != LNH_LS_U0 || link_reset_i) out_of_u0++;
      else out_of_u0 = 0;
      if (out_of_u0 > 2 && (hdr_valid_o || rty_valid_o)) fail("header or LRTY offered outside U0");
      for (int c = 0; c < 2; c++) begin
        if (int'(credit_o[c]) > m_credit[m_gen2?c : 0] && cycle - m_last_entry > 2)
          fail($sformatf(
               "credit_o[%0d] = %0d above the %0d received", c, credit_o[c], m_credit[m_gen2?c : 0]
               ));
      end
      if (!m_gen2 && credit_o[0] != credit_o[1]) fail("Gen 1 credit counts differ");
      if (ls == LS_U0 && !u0_entry_i) begin
        if (m_gen2) for (int c = 0; c < 2; c++) credit_cg.sample(c, int'(credit_o[c]));
        else credit_cg.sample(2, int'(credit_o[0]));
      end

      // outputs
      if (release_valid_o) model_release();
      if (replay_o) begin
        m_replay_seen++;
        note("replay_o");
      end
      if (recovery_o) begin
        m_recovery_seen++;
        if (m_expect_recovery > 0) m_expect_recovery--;
        else if (m_recovery_free > 0) m_recovery_free--;
        else if (!p_loss_seen) fail("unexpected recovery_o");
        note("recovery_o");
        recovery_ticks = tick_count;
        recovery_last_tick = last_tick;
        last_recovery = cycle;
        if (auto_recovery) start_recovery("recovery_o");
      end
      if (pkt_valid_i && pkt_ready_o) begin
        took_class = credit_class(pkt_i.entry);
        model_take(pkt_i);
        p_deliver.push_back(pkt_i);
        sched_offer = 1'b0;
      end
      if (hdr_valid_o && hdr_ready_i) begin
        model_hdr(hdr_o);
        took_hdr = 1'b1;
        ecc_after_flip++;
      end
      if (ecc_corr_o) m_corr_pulses++;
      if (ecc_uncorr_o) m_uncorr_pulses++;
      if ((ecc_corr_o || ecc_uncorr_o) && !ecc_window)
        fail($sformatf("ecc_corr_o %0b ecc_uncorr_o %0b with no flipped word in the buffer", ecc_corr_o, ecc_uncorr_o));
      if (rty_valid_o && rty_ready_i) model_rty();
      if (hdr_start_i) model_start();
      if (corr_wr_valid_i) model_corr(corr_wr_i);
      if (local_ack_o) begin
        m_local_acks++;
        if (m_local_ack_due > 0) m_local_ack_due--;
        else fail("local_ack_o with no local header acknowledged");
      end
      // the patch stage writes back the Correction of an itp copy a few cycles after its start
      if (hdr_start_i && framer_hdr.itp && !framer_hdr.corr_fixed) begin
        wb_due.push_back(cycle + 1 + rnd(2));
        wb_q.push_back('{seq: framer_hdr.hdr[3][19:16], corr: LNH_CORR_W'($urandom)});
      end

      // inputs
      if (link_reset_i) model_link_reset();
      link_reset_seen = link_reset_i;
      if (u0_entry_i) model_u0_entry();
      if (rx_lc_valid_i) model_lc(rx_lc_i);
      if (tick_i) begin
        tick_count++;
        last_tick = cycle;
      end
      if (hdr_start_i) begin
        last_start  = cycle;
        start_ticks = tick_count;
      end
      if (hdr_sent_i) sent_ticks = tick_count;
      if (u0_entry_i) entry_ticks = tick_count;
      if (wait_credit_i != 0 && !wait_last) wait_ticks = tick_count;
      if (rx_lc_valid_i) lc_ticks = tick_count;
      wait_last = wait_credit_i != 0;

      // a header offered until the LBAD acts was read out before it, so it goes out again after the LRTY with
      // DL even when the LBAD withdraws it untaken
      if (m_lrty_due && cycle - m_lbad_cycle <= 1 && hdr_valid_o && !hdr_ready_i && m_next_index < m_buf.size())
        m_withdrawn.push_back(m_buf[m_next_index].seq);

      // idle
      if (m_buf.size() != 0 && cycle - m_buf[0].taken > 4 && idle_o)
        fail("idle_o with headers buffered");
      if (m_buf.size() == 0 && !m_lrty_due && cycle - m_last_change > 8 && m_release_q.size() == 0 && !idle_o &&
          ls == LS_U0)
        fail("idle_o low with nothing buffered");
    end
    hdr_held = rst_ni && hdr_valid_o && !hdr_ready_i;
    corr_wr_last = rst_ni && corr_wr_valid_i;
    rty_held = rst_ni && rty_valid_o && !rty_ready_i;
    hdr_last = hdr_o;
    rst_last = rst_ni;

    // framer takes and starts headers and sends LRTY, the wire carries them to the partner
    if (rst_ni && took_hdr) begin
      wire_t item;
      corrupt = chance(p_corrupt_pct);
      item = '{
          hdr: hdr_o,
          is_rty: 1'b0,
          bad: p_corrupt_next || p_corrupt_after == 0 || corrupt,
          due: 0
      };
      p_corrupt_next = 1'b0;
      if (p_corrupt_after >= 0) p_corrupt_after--;
      item.due = cycle + 4 + rnd(8);
      if (item.due <= wire_last) item.due = wire_last + 1;
      wire_last = item.due;
      wire_q.push_back(item);
      framer_hdr = hdr_o;
      packet_cycles = rnd(60);
      framer_busy = 5 + (hdr_o.has_dpp ? packet_cycles : 0);
      start_pending = 1'b1;
      start_due = cycle + 1;
    end
    if (rst_ni && rty_valid_o && rty_ready_i) begin
      wire_t item;
      item = '{hdr: '0, is_rty: 1'b1, bad: 1'b0, due: 0};
      item.due = cycle + 4 + rnd(8);
      if (item.due <= wire_last) item.due = wire_last + 1;
      wire_last = item.due;
      lose = chance(p_lose_pct);
      if (p_lose_budget > 0 && lose) begin
        p_lose_budget--;
        p_loss_seen = 1'b1;
        note("LRTY lost");
      end else begin
        wire_q.push_back(item);
      end
      framer_busy = 2;
    end
    if (ls == LS_U0) begin
      while (wire_q.size() != 0 && wire_q[0].due <= cycle) partner_receive(wire_q.pop_front());
      for (int i = p_frees.size() - 1; i >= 0; i--) begin
        if (p_frees[i] <= cycle) begin
          if (p_skip_free[p_frees_class[i]] > 0) p_skip_free[p_frees_class[i]]--;
          else p_free[p_frees_class[i]]++;
          p_frees.delete(i);
          p_frees_class.delete(i);
        end
      end
      for (int c = 0; c < (m_gen2 ? 2 : 1); c++)
      while (p_free[c] > p_keep[c] && !p_mute) partner_advertise(c);
    end

    // next inputs
    corr_wr_valid_i <= 1'b0;
    if (wb_q.size() != 0 && wb_due[0] <= cycle) begin
      corr_wr_i <= wb_q.pop_front();
      void'(wb_due.pop_front());
      corr_wr_valid_i <= 1'b1;
    end
    u0_entry_i <= 1'b0;
    rx_lc_valid_i <= 1'b0;
    hdr_start_i <= 1'b0;
    hdr_sent_i <= 1'b0;
    if (req_reset) begin
      req_reset = 1'b0;
      reset_cycles = 3;
      ls = LS_DOWN;
      partner_reset_link();
      sched_q.delete();
      sched_offer = 1'b0;
      desc_free.delete();
      for (int d = 0; d < NUM_DESC; d++) desc_free.push_back(d);
    end
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_ni <= 1'b0;
      link_reset_i <= 1'b1;
      link_state_i <= LNH_LS_DOWN;
    end else begin
      rst_ni <= 1'b1;
    end
    if (req_down) begin
      req_down = 1'b0;
      ls = LS_DOWN;
      link_reset_i <= 1'b1;
      link_state_i <= LNH_LS_DOWN;
      // a port may report the next speed in the cycle that the link goes down
      if (req_down_speed) speed_i <= req_speed;
      req_down_speed = 1'b0;
      partner_reset_link();
    end else if (req_up && ls == LS_DOWN && reset_cycles == 0) begin
      req_up = 1'b0;
      ls = LS_U0;
      speed_i <= req_speed;
      x2_i <= req_x2;
      link_reset_i <= 1'b0;
      link_state_i <= LNH_LS_U0;
      u0_entry_i <= 1'b1;
      m_gen2 = (req_speed == LNH_GEN2);
      m_x2 = req_x2;
      m_mod = m_gen2 ? 16 : 8;
      p_loss_seen = 1'b0;
      partner_entry();
    end else if (req_entry && ls == LS_REC) begin
      req_entry = 1'b0;
      ls = LS_U0;
      link_state_i <= LNH_LS_U0;
      u0_entry_i   <= 1'b1;
      p_loss_seen = 1'b0;
      partner_entry();
    end else if (ls == LS_REC) begin
      link_state_i <= LNH_LS_RECOVERY;
      cmd_q.delete();
      wire_q.delete();
      start_pending = 1'b0;
    end
    if (ls != LS_REC) req_entry = 1'b0;

    // like the framer, nothing taken before the link left U0 starts or leaves afterwards
    if (ls != LS_U0) begin
      sent_due.delete();
      start_pending = 1'b0;
    end
    if (ls == LS_U0 && sent_due.size() != 0 && sent_due[0] <= cycle) begin
      hdr_sent_i <= 1'b1;
      void'(sent_due.pop_front());
    end
    if (ls == LS_U0 && start_pending && cycle >= start_due) begin
      longint due;
      hdr_start_i <= 1'b1;
      start_pending = 1'b0;
      due = cycle + 1 + sent_delay_min + rnd(sent_delay_max - sent_delay_min);
      if (sent_due.size() != 0 && due <= sent_due[$]) due = sent_due[$] + 1;
      sent_due.push_back(due);
    end
    if (ls == LS_U0 && cmd_q.size() != 0 && cmd_q[0].due <= cycle) begin
      rx_lc_i <= cmd_q.pop_front().lc;
      rx_lc_valid_i <= 1'b1;
    end

    if (framer_busy > 0) framer_busy--;
    hdr_roll = chance(framer_pct);
    rty_roll = chance(framer_pct);
    hdr_ready_i <= ls == LS_U0 && framer_busy == 0 && !hdr_hold && !rty_valid_o && hdr_roll;
    rty_ready_i <= ls == LS_U0 && framer_busy == 0 && !rty_hold && rty_roll;

    // scheduler
    // credit_o shows a header taken at this edge only from the next one
    if ((ls != LS_U0 || sched_stop || credit_o[credit_class(
            pkt_i.entry
        )] == 0) && sched_offer) begin
      sched_q.push_front(pkt_i);
      sched_offer = 1'b0;
      if (sched_budget >= 0) sched_budget++;
    end
    sched_roll = chance(sched_pct);
    if (!sched_offer && ls == LS_U0 && !sched_stop && sched_q.size() == 0 && desc_free.size() != 0 && sched_roll)
      sched_q.push_back(sched_make());
    if (!sched_offer && ls == LS_U0 && !sched_stop && sched_budget != 0 && sched_q.size() != 0 &&
        int'(credit_o[credit_class(
            sched_q[0].entry
        )]) - (took_class == credit_class(
            sched_q[0].entry
        ) ? 1 : 0) > 0) begin
      pkt_i <= sched_q.pop_front();
      sched_offer = 1'b1;
      if (sched_budget > 0) sched_budget--;
    end
    pkt_valid_i   <= sched_offer;
    wait_credit_i <= '0;
    if (ls == LS_U0 && !sched_offer && sched_q.size() != 0 && wait_mask)
      wait_credit_i[int'(sched_q[0].entry.cls)] <= 1'b1;

    tick_phase++;
    tick_i <= 1'b0;
    if (tick_phase >= tick_period) begin
      tick_phase = 0;
      tick_i <= 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) test_name = "tx_replay";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    model_reset();
    partner_reset_link();
    for (int d = 0; d < NUM_DESC; d++) desc_free.push_back(d);
    req_reset = 1'b1;
    step(6);
    if ($test$plusargs("random")) run_random();
    else if ($test$plusargs("credit_lbad")) case_credit_timer_lbad();
    else if ($test$plusargs("x2")) run_x2();
    else if ($test$plusargs("ecc")) run_ecc();
    else run_directed();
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

  // helpers

  task automatic step(int count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) fail({"directed: ", what});
  endtask

  function automatic bit quiet();
    return !sched_offer && m_buf.size() == 0 && m_release_q.size() == 0 && !m_lrty_due &&
        cmd_q.size() == 0 && wire_q.size() == 0 && ls == LS_U0 && !m_adv_wait;
  endfunction

  task automatic settle(string where);
    int waited = 0;
    note($sformatf("settle %s", where));
    sched_stop = 1'b1;
    while (!quiet()) begin
      step();
      if (++waited > 40000) begin
        fail($sformatf(
             "%s: did not drain (buffered %0d, releases %0d, lrty %0b, state %0d)",
             where,
             m_buf.size(),
             m_release_q.size(),
             m_lrty_due,
             ls
             ));
        return;
      end
    end
    step(100);
    if (m_expect_recovery != 0)
      fail($sformatf("%s: %0d expected recovery_o pulses missing", where, m_expect_recovery));
    m_expect_recovery = 0;
    if (m_replay_seen > m_rty_taken || m_replay_seen < m_rty_taken - m_replay_slack)
      fail($sformatf("%s: replay_o %0d for %0d LRTY", where, m_replay_seen, m_rty_taken));
    for (int c = 0; c < 2; c++) begin
      if (int'(credit_o[c]) != m_credit[m_gen2?c : 0])
        fail($sformatf(
             "%s: credit_o[%0d] = %0d, expected %0d", where, c, credit_o[c], m_credit[m_gen2?c : 0]
             ));
    end
    if (!idle_o) fail($sformatf("%s: idle_o low when drained", where));
    if (m_local_ack_due != 0)
      fail($sformatf("%s: %0d local_ack_o pulses missing", where, m_local_ack_due));
    if (p_deliver.size() != 0)
      fail($sformatf("%s: %0d headers never delivered", where, p_deliver.size()));
  endtask

  task automatic link_up(lnh_speed_e speed, bit x2 = 1'b0);
    req_speed = speed;
    req_x2 = x2;
    req_up = 1'b1;
    step(3);
    settle("link up");
  endtask

  task automatic link_down();
    req_down = 1'b1;
    step(2);
    step(20);
  endtask

  task automatic send_headers(int count);
    int target = p_delivered + count;
    int waited = 0;
    sched_budget = count;
    sched_stop   = 1'b0;
    while (p_delivered < target) begin
      step();
      if (++waited > 40000) begin
        fail("directed: headers not delivered");
        break;
      end
    end
    sched_stop   = 1'b1;
    sched_budget = -1;
  endtask

  // offer exactly count headers, then stop the scheduler
  task automatic offer_headers(int count);
    int waited = 0;
    int taken_target = m_next_taken + count;
    sched_budget = count;
    sched_stop = 1'b0;
    sched_pct = 100;
    while (m_next_taken < taken_target && waited < 5000) begin
      step();
      waited++;
    end
    sched_stop = 1'b1;
    sched_budget = -1;
    sched_pct = 50;
    expect_true(m_next_taken >= taken_target, "scheduler headers taken");
  endtask

  task automatic wait_handouts(int target, int limit);
    int waited = 0;
    while (m_handouts < target) begin
      if (++waited > limit) begin
        fail($sformatf("directed: timed out waiting for header %0d to be read out", target));
        return;
      end
      step();
    end
  endtask

  task automatic wait_for(string what, int limit);
    int waited = 0;
    while (waited < limit) begin
      step();
      waited++;
      case (what)
        "buffered_started": if (m_buf.size() != 0 && m_buf[m_buf.size()-1].started) return;
        "rty_valid": if (rty_valid_o) return;
        "recovery": if (cycle - last_recovery < 2) return;
        "u0": if (ls == LS_U0 && !m_adv_wait) return;
        "u0_entry": if (ls == LS_U0) return;
        default: ;
      endcase
    end
    fail($sformatf(
         "directed: timed out waiting for %s (credit_o %0d %0d, wait_credit_i %b, queued %0d, offered %0b)",
         what,
         credit_o[0],
         credit_o[1],
         wait_credit_i,
         sched_q.size(),
         sched_offer
         ));
  endtask

  // without an entry to U0 in between the resend takes the same partner buffer again
  task automatic rewind_partner(int count, bit same_session);
    for (int i = 0; i < count; i++) begin
      int c = m_gen2 ? int'(p_accepted[p_accepted.size()-1].entry.cls) : 0;
      if (same_session) begin
        p_outstanding[c]++;
        p_skip_free[c]++;
      end
      p_deliver.push_front(p_accepted.pop_back());
      p_expected = (p_expected + m_mod - 1) % m_mod;
      p_delivered--;
    end
  endtask

  task automatic align_tick(int offset);
    longint seen = tick_count;
    while (tick_count == seen) step();
    step(offset);
  endtask

  // the expiry must come with the T+1-th tick after the start, within a few cycles
  task automatic check_expiry(string what, longint from_ticks, int length);
    longint ticks = recovery_ticks - from_ticks;
    if (ticks != length + 1 || last_recovery - recovery_last_tick > 6)
      fail($sformatf(
           "%s expired after %0d ticks, %0d cycles past the last tick (expected %0d ticks)",
           what,
           ticks,
           last_recovery - recovery_last_tick,
           length + 1
           ));
  endtask

  // directed cases

  task automatic case_advertise(lnh_speed_e speed);
    link_down();
    link_up(speed);
    expect_true(credit_o[0] == 4 && credit_o[1] == 4,
                "four credits per class after the advertisement");
    expect_true(m_x2 == 1'b0, "x1 after the advertisement");
  endtask

  task automatic case_traffic(int count);
    send_headers(count);
    settle("traffic");
  endtask

  task automatic case_lbad_one_outstanding();
    int rty_before = m_rty_taken;
    p_corrupt_next = 1'b1;
    offer_headers(1);
    settle("LBAD with one header outstanding");
    expect_true(m_rty_taken == rty_before + 1, "one LRTY for one LBAD");
  endtask

  task automatic case_lbad_nothing_outstanding();
    int rty_before = m_rty_taken;
    int sent_before = m_handouts;
    partner_send(LC_LBAD);
    step(40);
    settle("LBAD with nothing outstanding");
    expect_true(m_rty_taken == rty_before + 1 && m_handouts == sent_before,
                "a single LRTY and no resend");
  endtask

  // The first LBAD is sent by hand once all four headers are out, so the replay has four resends. The framer
  // then stalls after the second resend, which is hit, until its LBAD has acted, so two resends are still owed.
  task automatic case_lbad_during_replay();
    int rty_before = m_rty_taken;
    int sent_before = m_handouts;
    int lbad_before;
    int resent_from;
    int waited = 0;

    // four headers out, the first one hit
    p_manual = 1'b1;
    p_corrupt_next = 1'b1;
    p_corrupt_after = -1;
    hdr_hold = 1'b1;
    offer_headers(4);
    hdr_hold = 1'b0;
    wait_handouts(sent_before + 4, 2000);
    while (wire_q.size() != 0) step();
    p_manual = 1'b0;
    partner_send(LC_LBAD);

    // second resend hit, framer held until its LBAD acts
    wait_for("rty_valid", 2000);
    resent_from = m_handouts;
    p_corrupt_after = 1;
    wait_handouts(resent_from + 2, 2000);
    hdr_hold = 1'b1;
    lbad_before = m_lbad_in_replay;
    while (!m_lrty_due && waited < 200) begin
      step();
      waited++;
    end
    expect_true(m_lbad_in_replay == lbad_before + 1,
                "an LBAD arrived while a replay was in progress");
    hdr_hold = 1'b0;

    settle("LBAD during a replay");
    expect_true(m_rty_taken == rty_before + 2, "two LRTYs for two LBADs");
  endtask

  task automatic case_lgood_out_of_order();
    int rec_before = m_recovery_seen;
    hdr_hold = 1'b1;
    offer_headers(2);
    p_drop_lgood = m_buf[0].seq;
    hdr_hold = 1'b0;
    settle("LGOOD out of order");
    expect_true(m_recovery_seen == rec_before + 1, "LGOOD not for the oldest requests Recovery");
  endtask

  task automatic case_duplicate_lgood();
    int rec_before = m_recovery_seen;
    int rel_before = m_released;
    hdr_hold = 1'b1;
    offer_headers(2);
    p_dup_lgood = m_buf[0].seq;
    hdr_hold = 1'b0;
    settle("duplicated LGOOD");
    expect_true(m_recovery_seen == rec_before + 1, "a duplicated LGOOD requests Recovery");
    expect_true(m_released == rel_before + 2, "both descriptors released once");
  endtask

  task automatic case_lcrd_errors();
    int rec_before = m_recovery_seen;
    // letter out of order
    partner_send(lc_lcrd(m_gen2 ? 1 : 0, (p_letter[m_gen2?1 : 0] + 1) % credit_max()));
    step(30);
    settle("LCRD out of order");
    expect_true(m_recovery_seen == rec_before + 1, "LCRD out of letter order requests Recovery");
    // a fifth credit
    expect_true(m_credit[0] == credit_max(), "every credit held before one more");
    partner_send(lc_lcrd(0, p_letter[0]));
    p_letter[0] = (p_letter[0] + 1) % credit_max();
    step(30);
    settle("LCRD over the maximum");
    expect_true(m_recovery_seen == rec_before + 2, "one LCRD over the maximum requests Recovery");
    // a letter past the last of the mode (E at x1, H at x2)
    partner_send(lc_lcrd(0, credit_max()));
    step(30);
    settle("LCRD past the last letter");
    expect_true(m_recovery_seen == rec_before + 3, "a letter past the last requests Recovery");
  endtask

  // lost LGOOD at the wrap to 0 (15 at Gen 2, 7 at Gen 1), the partner holds both headers
  task automatic case_wrap_lost_lgood(lnh_speed_e speed = LNH_GEN2);
    int rec_before;
    int rel_before;
    int last;
    last = (speed == LNH_GEN2) ? 15 : 7;
    link_down();
    link_up(speed);
    send_headers(last);
    settle($sformatf("up to seq %0d", last - 1));
    rec_before   = m_recovery_seen;
    rel_before   = m_released;
    p_drop_lgood = last;
    send_headers(2);
    settle($sformatf("LGOOD_%0d lost", last));
    expect_true(m_recovery_seen == rec_before + 1,
                $sformatf("wrap: LGOOD_0 without LGOOD_%0d requests Recovery", last));
    expect_true(m_released == rel_before + 2,
                $sformatf("wrap: the advertisement releases %0d and 0 once each", last));
  endtask

  // the partner took 15 only, the advertisement after Recovery names 15 and 0 is resent
  task automatic case_wrap_lost_lgood_resend();
    int rec_before;
    int rel_before;
    int credit_before;
    link_down();
    link_up(LNH_GEN2);
    send_headers(15);
    settle("up to seq 14 again");
    rec_before = m_recovery_seen;
    p_manual   = 1'b1;
    offer_headers(2);
    wait_for("buffered_started", 2000);
    step(30);
    partner_send(lc_lgood(0));
    wait_for("recovery", 200);
    expect_true(m_recovery_seen == rec_before + 1,
                "wrap: LGOOD_0 while 15 is oldest requests Recovery");
    p_manual = 1'b0;
    rewind_partner(1, 1'b0);
    rel_before = m_released;
    settle("wrap resend of 0");
    expect_true(m_released == rel_before + 2,
                "wrap: 15 released by the advertisement, 0 after its resend");
  endtask

  // an LRTY still pending at the entry to U0 is dropped and the resends wait for the advertisement
  task automatic case_entry_ends_replay();
    int rty_before;
    hdr_hold = 1'b1;
    offer_headers(3);
    rty_hold = 1'b1;
    p_corrupt_next = 1'b1;
    hdr_hold = 1'b0;
    wait_for("rty_valid", 2000);
    step(5);
    rty_before = m_rty_taken;
    start_recovery("R7 case");
    step(recovery_min + 40);
    rty_hold = 1'b0;
    settle("R7 entry ends the replay");
    expect_true(m_rty_taken == rty_before, "R7: no LRTY after the entry to U0");
  endtask

  // LBAD on the first resend after Recovery, Gen 1, then the same with one new credit
  task automatic case_replay_after_entry(int credits);
    int rty_before;
    int offset;
    // seven headers before and after a link reset put the buffer pointers at 14 and the next number at 7
    link_down();
    link_up(LNH_GEN1);
    send_headers(7);
    settle("replay after entry setup");
    link_down();
    link_up(LNH_GEN1);
    send_headers(7);
    settle("replay after entry, setup after link reset");
    for (int attempt = 0; attempt < 4; attempt++) begin
      rty_before = m_rty_taken;
      hdr_hold   = 1'b1;
      offer_headers(3);
      auto_recovery = 1'b1;
      p_keep[0] = partner_buffers() - credits;
      start_recovery("replay after entry");
      wait_for("u0", 400);
      step(attempt);
      p_corrupt_next = 1'b1;
      hdr_hold = 1'b0;
      step(200);
      p_keep[0] = 0;
      settle($sformatf("replay after entry with %0d credits", credits));
      expect_true(m_rty_taken == rty_before + 1, "replay after entry: one LRTY");
    end
  endtask

  // LGOOD acting in the cycle of the LRTY handshake
  task automatic case_lgood_at_lrty();
    int rel_before;
    int rec_before = m_recovery_seen;
    for (int offset = -1; offset <= 1; offset++) begin
      p_manual = 1'b1;
      hdr_hold = 1'b1;
      offer_headers(2);
      hdr_hold = 1'b0;
      wait_for("buffered_started", 2000);
      step(30);
      rty_hold = 1'b1;
      partner_send(LC_LBAD);
      wait_for("rty_valid", 200);
      rel_before = m_released;
      framer_pct = 100;
      partner_send(lc_lgood(m_buf[0].seq));
      while (cmd_q.size() != 0) step();
      step(1 + offset);
      rty_hold = 1'b0;
      step(3);
      framer_pct = 70;
      rewind_partner(1, 1'b1);
      p_manual = 1'b0;
      step(60);
      expect_true(m_released >= rel_before + 1, "LGOOD at LRTY: the oldest is released");
      settle("LGOOD at LRTY");
    end
    expect_true(m_recovery_seen == rec_before, "LGOOD at LRTY: no Recovery");
  endtask

  task automatic case_pending_timer(int period);
    int rec_before;
    tick_period = period;
    settle("pending timer setup");
    rec_before = m_recovery_seen;
    p_manual = 1'b1;
    m_recovery_free = 1;
    align_tick(period / 3);
    offer_headers(1);
    wait_for("recovery", (PENDING_US + 3) * period);
    check_expiry("PENDING_HP_TIMER from the first header", sent_ticks, PENDING_US);
    p_manual = 1'b0;
    rewind_partner(1, 1'b0);
    settle("pending timer");
    m_recovery_free = 0;
    tick_period = 64;
  endtask

  task automatic case_pending_restart();
    int period = 32;
    int rec_before;
    tick_period = period;
    settle("pending restart setup");
    rec_before = m_recovery_seen;
    p_manual = 1'b1;
    m_recovery_free = 1;
    align_tick(period / 3);
    offer_headers(3);
    wait_for("buffered_started", 400);
    // LGOODs after four and after seven more ticks keep the timer from expiring
    for (int i = 0; i < 2; i++) begin
      repeat (i == 0 ? 4 : 7) align_tick(period / 2);
      partner_send(lc_lgood(m_buf[0].seq));
      step(20);
    end
    expect_true(m_recovery_seen == rec_before, "PENDING_HP_TIMER restarted by each LGOOD");
    wait_for("recovery", (PENDING_US + 3) * period);
    check_expiry("PENDING_HP_TIMER after a restart", lc_ticks, PENDING_US);
    p_manual = 1'b0;
    rewind_partner(1, 1'b0);
    settle("pending restart");
    m_recovery_free = 0;
    tick_period = 64;
  endtask

  // a header that waits behind a DP starts the timer only when it leaves, and an LGOOD that leaves only such
  // a header outstanding stops the timer until it has left
  task automatic case_pending_from_wire();
    int period = 32;
    tick_period = period;
    settle("pending from the wire setup");
    p_manual = 1'b1;
    m_recovery_free = 1;
    sent_delay_min = 2 * period;
    sent_delay_max = 4 * period;
    align_tick(period / 3);
    offer_headers(1);
    wait_for("recovery", (PENDING_US + 8) * period);
    check_expiry("PENDING_HP_TIMER from a header behind a DP", sent_ticks, PENDING_US);
    p_manual = 1'b0;
    sent_delay_min = 0;
    sent_delay_max = 8;
    rewind_partner(1, 1'b0);
    settle("pending from the wire");

    p_manual = 1'b1;
    m_recovery_free = 1;
    align_tick(period / 3);
    offer_headers(1);
    wait_for("buffered_started", 400);
    step(20);
    sent_delay_min = 3 * period;
    sent_delay_max = 6 * period;
    offer_headers(1);
    wait_for("buffered_started", 400);
    step(2);
    partner_send(lc_lgood(m_buf[0].seq));
    wait_for("recovery", (PENDING_US + 10) * period);
    check_expiry("PENDING_HP_TIMER after an LGOOD that leaves only a header not yet sent", sent_ticks,
                 PENDING_US);
    sent_delay_min = 0;
    sent_delay_max = 8;
    p_manual = 1'b0;
    rewind_partner(1, 1'b0);
    settle("pending after an LGOOD");
    m_recovery_free = 0;
    tick_period = 64;
  endtask

  task automatic case_pending_stopped_by_lbad();
    int period = 32;
    int rec_before;
    tick_period = period;
    settle("pending LBAD setup");
    rec_before = m_recovery_seen;
    p_manual   = 1'b1;
    offer_headers(1);
    wait_for("buffered_started", 400);
    rty_hold = 1'b1;
    align_tick(period / 2);
    partner_send(LC_LBAD);
    repeat (20) align_tick(0);
    expect_true(m_recovery_seen == rec_before,
                "PENDING_HP_TIMER stopped from LBAD until the resend");
    m_recovery_free = 1;
    align_tick(period / 3);
    rty_hold = 1'b0;
    wait_for("recovery", (PENDING_US + 3) * period);
    check_expiry("PENDING_HP_TIMER from the first resend", sent_ticks, PENDING_US);
    p_manual = 1'b0;
    rewind_partner(1, 1'b0);
    settle("pending LBAD");
    m_recovery_free = 0;
    tick_period = 64;
  endtask

  task automatic case_advertisement_timer();
    int period = 32;
    tick_period = period;
    settle("advertisement timer setup");
    m_recovery_free = 2;
    p_entry_silent  = 1'b1;
    align_tick(period / 3);
    start_recovery("advertisement timer");
    wait_for("recovery", (recovery_min + 40) + (PENDING_US + 3) * period);
    check_expiry("PENDING_HP_TIMER awaiting the advertisement", entry_ticks, PENDING_US);
    p_entry_silent = 1'b0;
    wait_for("u0", 2000);
    m_recovery_free = 0;
    settle("advertisement timer");
    tick_period = 64;
  endtask

  // on Gen 1 a Type 2 head raises wait_credit_i[1], which counts for the one class
  task automatic case_credit_timer(lnh_speed_e speed);
    int period = 8;
    int waited = 0;
    tick_period = period;
    if (speed != speed_i) begin
      link_down();
      link_up(speed);
    end
    settle("credit timer setup");
    sched_t2_pct = 100;
    p_mute = 1'b1;
    wait_mask = 1'b0;
    sched_stop = 1'b0;
    sched_pct = 100;
    while ((credit_o[0] != 0 || credit_o[1] != 0 || sched_q.size() == 0) && waited < 20000) begin
      step();
      waited++;
    end
    step(20);
    m_recovery_free = 1;
    align_tick(period / 2);
    wait_mask = 1'b1;
    wait_for("recovery", (CREDIT_US + 3) * period);
    check_expiry("CREDIT_HP_TIMER", wait_ticks, CREDIT_US);
    p_mute = 1'b0;
    sched_t2_pct = 60;
    sched_pct = 50;
    m_recovery_free = 0;
    settle("credit timer");
    tick_period = 64;
  endtask

  // an LBAD before the partner's advertisement is ignored
  task automatic case_lbad_in_advertisement_wait();
    int rty_before;
    link_down();
    link_up(LNH_GEN2);
    send_headers(3);
    settle("LBAD before the advertisement setup");
    hdr_hold = 1'b1;
    offer_headers(2);
    rty_before = m_rty_taken;
    p_entry_silent = 1'b1;
    p_mute = 1'b1;
    start_recovery("LBAD before the advertisement");
    wait_for("u0_entry", 400);
    step(6);
    partner_send(LC_LBAD);
    step(20);
    expect_true(m_adv_wait, "the advertisement is still awaited");
    p_entry_silent = 1'b0;
    p_mute = 1'b0;
    partner_entry();
    hdr_hold = 1'b0;
    settle("LBAD before the advertisement");
    expect_true(m_rty_taken == rty_before, "an LBAD before the advertisement draws no LRTY");
  endtask

  task automatic case_capacity(lnh_speed_e speed, bit x2 = 1'b0);
    int most = 0;
    link_down();
    link_up(speed, x2);
    p_manual   = 1'b1;
    sched_stop = 1'b0;
    sched_pct  = 100;
    repeat (300) begin
      step();
      if (m_buf.size() > most) most = m_buf.size();
    end
    sched_stop = 1'b1;
    sched_pct  = 50;
    expect_true(most == capacity(), $sformatf("buffer filled to %0d", most));
    while (m_buf.size() != 0 && m_buf[0].started) begin
      partner_send(lc_lgood(m_buf[0].seq));
      step(12);
    end
    p_manual = 1'b0;
    settle("capacity");
  endtask

  task automatic case_link_reset_mid_traffic();
    int released_before;
    int buffered;
    sched_stop = 1'b0;
    hdr_hold   = 1'b1;
    step(40);
    hdr_hold = 1'b0;
    step(rnd(20));
    buffered = m_buf.size();
    released_before = m_released;
    link_down();
    step(30);
    expect_true(m_released >= released_before + buffered,
                "link reset releases every buffered descriptor");
    link_up(speed_i, m_x2);
    case_traffic(10);
  endtask

  // both credit counts are held and headers are offered when the speed changes as the link goes down
  task automatic case_drop_to_gen1();
    link_down();
    link_up(LNH_GEN2, HDRS > LNH_TX_HDRS);
    sched_stop = 1'b0;
    step(30 + rnd(20));
    expect_true(credit_o[1] != 0, "drop to Gen 1: Type 2 credits held before the drop");
    req_speed = LNH_GEN1;
    req_down_speed = 1'b1;
    link_down();
    link_up(LNH_GEN1);
    case_traffic(20);
  endtask

  task automatic case_core_reset();
    sched_stop = 1'b0;
    step(50 + rnd(50));
    req_reset = 1'b1;
    step(10);
    link_up(LNH_GEN2);
    case_traffic(10);
  endtask

  // headers made but not yet offered are dropped, so the next ones follow the new mix
  function automatic void flush_sched();
    foreach (sched_q[i]) if (!sched_q[i].local_hdr) sched_free(int'(sched_q[i].desc));
    sched_q.delete();
  endfunction

  // lmps are acknowledged without a release, itp copies keep the Correction of their first start
  task automatic case_local_headers();
    int acks_before = m_local_acks;
    int released_before = m_released;
    int fixed_before;
    int first_before;
    flush_sched();
    sched_local_pct = 100;
    sched_itp_pct   = 0;
    send_headers(4);
    settle("lmp headers");
    expect_true(m_local_acks == acks_before + 4, "one local_ack_o per lmp");
    expect_true(m_released == released_before, "no release for an lmp");
    sched_itp_pct = 100;
    flush_sched();
    first_before = m_itp_first;
    send_headers(4);
    settle("itp headers");
    expect_true(m_local_acks == acks_before + 4, "no local_ack_o for an itp copy");
    expect_true(m_released == released_before, "no release for an itp copy");
    expect_true(m_itp_first >= first_before + 4, "itp copies sent without a fixed Correction");
    for (int after = 0; after < 3; after++) begin
      fixed_before = m_fixed_resends;
      p_corrupt_after = after;
      send_headers(4);
      settle("itp copy resent after LBAD");
      expect_true(m_fixed_resends > fixed_before,
                  "a resent itp copy carries its written-back Correction");
    end
    sched_itp_pct   = 50;
    sched_local_pct = 40;
    p_corrupt_pct   = 10;
    send_headers(40);
    p_corrupt_pct = 0;
    settle("mixed local headers with errors");
    sched_local_pct = 0;
  endtask

  // x2 cases, run with HDRS at 16

  task automatic case_x2_letters();
    int wraps[2];
    link_down();
    link_up(LNH_GEN2, 1'b1);
    expect_true(credit_o[0] == 7 && credit_o[1] == 7, "seven credits per class at x2");
    wraps = m_letter_wraps;
    sched_alternate = 1'b1;
    send_headers(40);
    sched_alternate = 1'b0;
    settle("x2 letters");
    expect_true(m_letter_wraps[0] > wraps[0] && m_letter_wraps[1] > wraps[1],
                "LCRD1_G and LCRD2_G followed by LCRD_A");
  endtask

  // out of order below the maximum, then in order above it
  task automatic case_x2_lcrd_errors();
    int rec_before;
    link_down();
    p_keep[1] = 2;
    link_up(LNH_GEN2, 1'b1);
    expect_true(credit_o[1] == 5, "five Type 2 credits advertised");
    rec_before = m_recovery_seen;
    partner_send(lc_lcrd(1, (p_letter[1] + 1) % 7));
    step(20);
    p_keep[1] = 0;
    settle("x2 LCRD out of order");
    expect_true(m_recovery_seen == rec_before + 1,
                "LCRD2 out of letter order below the maximum requests Recovery");
    expect_true(credit_o[0] == 7 && credit_o[1] == 7, "seven credits per class again");
    rec_before = m_recovery_seen;
    partner_send(lc_lcrd(0, p_letter[0]));
    p_letter[0] = (p_letter[0] + 1) % 7;
    step(30);
    settle("x2 LCRD over seven");
    expect_true(m_recovery_seen == rec_before + 1, "an eighth LCRD1 requests Recovery");
    rec_before = m_recovery_seen;
    partner_send(lc_lcrd(1, 7));
    step(30);
    settle("x2 LCRD letter H");
    expect_true(m_recovery_seen == rec_before + 1, "LCRD2 with letter H requests Recovery");
  endtask

  // fourteen headers out from seq 10 across the wrap, LGOOD_15 lost
  task automatic case_x2_fourteen_wrap();
    int rec_before;
    int rel_before;
    int sent_before;
    int seqs[$];
    link_down();
    link_up(LNH_GEN2, 1'b1);
    sched_alternate = 1'b1;
    send_headers(10);
    settle("x2 wrap setup");
    flush_sched();
    p_manual = 1'b1;
    sent_before = p_delivered;
    offer_headers(14);
    while (p_delivered < sent_before + 14 && cycle < 2_000_000) step();
    expect_true(m_buf.size() == 14 && m_buf[0].seq == 10 && m_buf[13].seq == 7,
                "fourteen outstanding from 10 to 7");
    foreach (m_buf[i]) seqs.push_back(m_buf[i].seq);
    rec_before = m_recovery_seen;
    rel_before = m_released;
    sent_before = m_handouts;
    p_manual = 1'b0;
    sched_alternate = 1'b0;
    for (int i = 0; i < 7; i++) if (seqs[i] != 15) partner_send(lc_lgood(seqs[i]));
    settle("x2 LGOOD_15 lost");
    expect_true(m_recovery_seen == rec_before + 1, "LGOOD_0 while 15 is oldest requests Recovery");
    expect_true(m_released == rel_before + 14, "fourteen released once each");
    expect_true(m_handouts == sent_before, "nothing resent after the advertisement");
  endtask

  // The partner keeps every LGOOD_n and still frees its buffers, so credits keep coming. No header may
  // start past the window (15 at Gen 2, 7 at Gen 1). With resend set the partner then forgets every one, and
  // the advertisement (the number before an oldest of 0) must acknowledge none of them.
  task automatic case_window(lnh_speed_e speed, bit resend);
    int rec_before;
    int rel_before;
    int sent_before;
    int blocked = 0;
    int window;
    bit held;
    string what;
    link_down();
    link_up(speed, speed == LNH_GEN2);
    window = capacity();
    what = $sformatf("window of %0d%s", window, resend ? ", none received" : ", all received");
    m_most_outstanding = 0;
    tick_period = 256;
    p_manual = 1'b1;
    m_recovery_free = 1;
    sched_alternate = 1'b1;
    sched_stop = 1'b0;
    sched_pct = 100;
    repeat (1500) begin
      step();
      held = m_buf.size() == window && pkt_valid_i && !pkt_ready_o;
      if (held && credit_o[credit_class(pkt_i.entry)] != 0) blocked++;
    end
    sched_stop = 1'b1;
    sched_pct = 50;
    sched_alternate = 1'b0;
    expect_true(m_most_outstanding == window,
                $sformatf("%s: %0d unacknowledged at most", what, m_most_outstanding));
    expect_true(blocked > 100, {what, ": a header with a credit held back at the window"});
    rec_before  = m_recovery_seen;
    rel_before  = m_released;
    sent_before = m_handouts;
    wait_for("recovery", (PENDING_US + 3) * tick_period);
    p_manual = 1'b0;
    if (resend) rewind_partner(window, 1'b0);
    m_recovery_free = 0;
    tick_period = 64;
    settle(what);
    expect_true(m_recovery_seen == rec_before + 1, {what, ": PENDING_HP_TIMER requests Recovery"});
    expect_true(m_released == rel_before + window, {what, ": every header released once"});
    if (resend)
      expect_true(m_handouts == sent_before + window, {what, ": every header resent once"});
    else expect_true(m_handouts == sent_before, {what, ": nothing resent"});
  endtask

  // fourteen out and refused from the first, then an LBAD on the sixth resend
  task automatic case_x2_lbad_in_replay();
    int rty_before = m_rty_taken;
    int sent_before = m_handouts;
    int lbad_before;
    int resent_from;
    int waited = 0;
    link_down();
    link_up(LNH_GEN2, 1'b1);
    flush_sched();
    p_manual = 1'b1;
    p_corrupt_next = 1'b1;
    p_corrupt_after = -1;
    hdr_hold = 1'b1;
    sched_alternate = 1'b1;
    offer_headers(14);
    sched_alternate = 1'b0;
    hdr_hold = 1'b0;
    wait_handouts(sent_before + 14, 4000);
    while (wire_q.size() != 0) step();
    p_manual = 1'b0;
    partner_send(LC_LBAD);
    wait_for("rty_valid", 2000);
    resent_from = m_handouts;
    p_corrupt_after = 5;
    lbad_before = m_lbad_in_replay;
    while (m_lbad_in_replay == lbad_before && waited < 4000) begin
      step();
      waited++;
    end
    expect_true(m_lbad_in_replay == lbad_before + 1,
                "an LBAD arrived during the replay of fourteen");
    expect_true(m_handouts - resent_from < 14, "the LBAD cut the replay short");
    settle("x2 LBAD during a replay of fourteen");
    expect_true(m_rty_taken == rty_before + 2, "two LRTYs for two LBADs");
  endtask

  // x2 to x1 and back through link down, each mode with its own credit maximum and letter wrap
  task automatic case_x2_mode_change();
    int wraps[2];
    link_down();
    link_up(LNH_GEN2, 1'b1);
    send_headers(20);
    sched_stop = 1'b0;
    step(rnd(30));
    link_down();
    link_up(LNH_GEN2, 1'b0);
    expect_true(credit_o[0] == 4 && credit_o[1] == 4, "four credits per class at x1 after x2");
    wraps = m_letter_wraps;
    sched_alternate = 1'b1;
    send_headers(30);
    sched_alternate = 1'b0;
    settle("x1 after x2");
    expect_true(m_letter_wraps[0] > wraps[0] && m_letter_wraps[1] > wraps[1],
                "letters wrap after D at x1");
    case_lcrd_errors();
    case_capacity(LNH_GEN1);
    link_down();
    link_up(LNH_GEN2, 1'b1);
    expect_true(credit_o[0] == 7 && credit_o[1] == 7, "seven credits per class at x2 again");
    case_traffic(30);
  endtask

  // A resend after entry to U0 waits for a credit that never comes, and an LBAD for the resend ahead of it
  // arrives meanwhile. The waiting header waits for its credit all along, so CREDIT_HP_TIMER counts from the
  // first cycle of the wait and must expire no later than (T + 1) periods and 4 cycles after it.
  task automatic case_credit_timer_lbad();
    int period = 8;
    int sent_before;
    longint wait_cycle;
    longint limit;
    tick_period = period;
    link_down();
    link_up(LNH_GEN2, HDRS > LNH_TX_HDRS);
    flush_sched();
    sched_t2_pct = 0;
    hdr_hold = 1'b1;
    offer_headers(2);
    flush_sched();
    wait_mask = 1'b0;
    p_keep[0] = partner_buffers() - 1;
    p_keep[1] = partner_buffers();
    start_recovery("credit timer across an LBAD");
    wait_for("u0_entry", 400);
    p_mute = 1'b1;
    p_corrupt_next = 1'b1;
    sent_before = m_handouts;
    hdr_hold = 1'b0;
    wait_handouts(sent_before + 1, 2000);
    wait_cycle = cycle;
    m_recovery_free = 1;
    rty_hold = 1'b1;
    wait_for("rty_valid", 2000);
    step(100);
    rty_hold = 1'b0;
    wait_for("recovery", (CREDIT_US + 30) * period);
    limit = longint'(CREDIT_US + 1) * period + 4;
    if (last_recovery - wait_cycle > limit)
      fail($sformatf(
           "CREDIT_HP_TIMER across an LBAD expired %0d cycles after the wait began, limit %0d",
           last_recovery - wait_cycle,
           limit
           ));
    p_mute = 1'b0;
    p_keep = '{0, 0};
    wait_mask = 1'b1;
    sched_t2_pct = 60;
    m_recovery_free = 0;
    settle("credit timer across an LBAD");
    tick_period = 64;
  endtask

  task automatic run_x2();
    case_x2_letters();
    case_x2_lcrd_errors();
    case_x2_fourteen_wrap();
    case_window(LNH_GEN2, 1'b0);
    case_window(LNH_GEN2, 1'b1);
    case_window(LNH_GEN1, 1'b0);
    case_window(LNH_GEN1, 1'b1);
    case_x2_lbad_in_replay();
    case_x2_mode_change();
    case_capacity(LNH_GEN2, 1'b1);
    case_link_reset_mid_traffic();
    case_drop_to_gen1();
    case_local_headers();
  endtask

  task automatic run_directed();
    case_advertise(LNH_GEN1);
    case_advertise(LNH_GEN2);
    case_traffic(40);
    case_lbad_one_outstanding();
    case_lbad_nothing_outstanding();
    case_lbad_during_replay();
    case_lgood_out_of_order();
    case_duplicate_lgood();
    case_lcrd_errors();
    case_wrap_lost_lgood();
    case_wrap_lost_lgood(LNH_GEN1);
    case_wrap_lost_lgood_resend();
    case_entry_ends_replay();
    case_lgood_at_lrty();
    case_pending_timer(32);
    case_pending_timer(450);
    case_pending_restart();
    case_pending_stopped_by_lbad();
    case_pending_from_wire();
    case_advertisement_timer();
    case_credit_timer(LNH_GEN2);
    case_credit_timer(LNH_GEN1);
    case_lbad_in_advertisement_wait();
    case_capacity(LNH_GEN2);
    case_capacity(LNH_GEN1);
    case_replay_after_entry(3);
    case_replay_after_entry(1);
    case_traffic(30);
    case_link_reset_mid_traffic();
    case_drop_to_gen1();
    case_local_headers();
    link_down();
    link_up(LNH_GEN1);
    case_local_headers();
    case_core_reset();
  endtask

  // The buffer is reached through the RAM model, and every word is flipped because the ports do not tell
  // which word holds which entry. A header read into the output register before the flip leaves clean.
  int buffer_ram = -1;

  // +ecc_dry runs the same rounds without a flip, to show that every error comes from the flips
  task automatic buffer_flip(int bits[$]);
    ecc_flipped = !$test$plusargs("ecc_dry");
    ecc_window  = 1'b1;
    if (ecc_flipped) begin
      for (int a = 0; a < lnh_tx_replay_tb_ram::depths[buffer_ram]; a++) begin
        foreach (bits[b]) lnh_tx_replay_tb_ram::flips.push_back('{buffer_ram, a, bits[b]});
      end
    end
    step(2);
    ecc_after_flip = 0;
  endtask

  // Every round buffers four headers taken before the flip. With resend set they are all sent and held
  // unacknowledged, the first one refused by the partner without an LBAD, and a hand-made LBAD after the flip
  // makes the unit read every word again.
  task automatic case_buffer_error(int bits[$], bit double_error, bit resend);
    int changed_before;
    int corr_before;
    int uncorr_before;
    int errors_before;
    int released_before;
    int handouts_before;
    int buffered;
    int read_before;
    int expect_corr;
    int expect_sent;
    string what;

    what = double_error ? "double" : "single";
    what = $sformatf("%s error at bit %0d", what, bits[0]);
    if (resend) what = {what, " on resend"};
    changed_before = m_changed;
    errors_before = errors;
    hdr_hold = 1'b1;
    if (resend) begin
      handouts_before = m_handouts;
      p_manual = 1'b1;
      p_corrupt_next = 1'b1;
      hdr_hold = 1'b0;
    end
    offer_headers(4);
    if (resend) begin
      wait_handouts(handouts_before + 4, 2000);
      while (wire_q.size() != 0) step();
      hdr_hold = 1'b1;
    end
    step(20);
    buffered = m_buf.size();
    $assertoff(0, dut);
    buffer_flip(bits);

    // the header in the output register was read before the flip
    read_before = int'(hdr_valid_o);
    corr_before = m_corr_pulses;
    uncorr_before = m_uncorr_pulses;
    hdr_hold = 1'b0;
    if (resend) begin
      p_manual = 1'b0;
      partner_send(LC_LBAD);
    end
    step(3000);

    $display("ecc: %s, %0d buffered, %0d sent after the flip, %0d with changed content, %0d still buffered, ecc_corr_o %0d, ecc_uncorr_o %0d",
             what, buffered, ecc_after_flip, m_changed - changed_before, m_buf.size(), m_corr_pulses - corr_before,
             m_uncorr_pulses - uncorr_before);
    expect_true(m_changed == changed_before, {what, ": every header sent leaves as it was taken"});
    if (!double_error || !ecc_flipped) begin
      expect_sent = buffered;
      expect_corr = ecc_flipped ? buffered - read_before : 0;
      expect_true(m_buf.size() == 0, {what, ": every header acknowledged"});
      expect_true(m_uncorr_pulses == uncorr_before, {what, ": no ecc_uncorr_o"});
    end else begin
      expect_sent = read_before;
      expect_corr = 0;
      expect_true(m_uncorr_pulses == uncorr_before + 1, {what, ": one ecc_uncorr_o pulse"});
    end
    expect_true(ecc_after_flip == expect_sent,
                $sformatf("%s: %0d headers sent after the flip, expected %0d", what, ecc_after_flip, expect_sent));
    expect_true(m_corr_pulses == corr_before + expect_corr,
                $sformatf("%s: %0d ecc_corr_o pulses, expected %0d", what, m_corr_pulses - corr_before, expect_corr));

    // a link reset releases every descriptor still buffered, whatever the content of its word
    released_before = m_released;
    buffered = 0;
    foreach (m_buf[i]) if (!m_buf[i].local_hdr) buffered++;
    link_down();
    step(30);
    ecc_window = 1'b0;
    expect_true(m_released == released_before + buffered, {what, ": the link reset releases every descriptor"});
    p_deliver.delete();
    link_up(LNH_GEN2);
    $asserton(0, dut);
    case_traffic(20);
    $display("ecc: %s, %0d errors in the round", what, errors - errors_before);
  endtask

  // The unit's assertions presume intact storage, and a flipped sequence number trips a_sequence_order, so
  // they are off from each flip to the link reset that ends the round.
  task automatic run_ecc();
    int width;
    link_down();
    link_up(LNH_GEN2);
    foreach (lnh_tx_replay_tb_ram::paths[i]) begin
      $display("ecc: RAM %s, %0d words of %0d bits", lnh_tx_replay_tb_ram::paths[i], lnh_tx_replay_tb_ram::depths[i],
               lnh_tx_replay_tb_ram::widths[i]);
      if (lnh_tx_replay_tb_ram::paths[i] == "lnh_tx_replay_tb.dut.u_hdr_buf.u_buffer.u_tb_door") buffer_ram = i;
    end
    if (buffer_ram < 0) begin
      fail("ecc: no RAM named u_buffer in the unit");
      return;
    end
    width = lnh_tx_replay_tb_ram::widths[buffer_ram];

    // a single flip anywhere in the word, check bits included, is one error in one codeword
    for (int b = 2; b < width; b += 24) case_buffer_error('{b}, 1'b0, 1'b0);
    if ((width - 3) % 24 != 0) case_buffer_error('{width - 1}, 1'b0, 1'b0);
    case_buffer_error('{4}, 1'b0, 1'b1);

    // bits 2 and 4 are the only pair known to share a codeword
    case_buffer_error('{2, 4}, 1'b1, 1'b0);
    case_buffer_error('{2, 4}, 1'b1, 1'b1);
  endtask

  task automatic run_random();
    for (int phase = 0; phase < 30; phase++) begin
      lnh_speed_e speed = chance(60) ? LNH_GEN2 : LNH_GEN1;
      bit x2 = 1'b0;
      // the draw is made only in the port 0 build, so the stream of the eight-entry build is unchanged
      if (HDRS > LNH_TX_HDRS && speed == LNH_GEN2) x2 = chance(70);
      link_down();
      link_up(speed, x2);
      p_corrupt_pct = 1 + rnd(5);
      p_lose_pct = 2;
      p_lose_budget = 3;
      framer_pct = 30 + rnd(70);
      sched_pct = 20 + rnd(80);
      sched_t2_pct = rnd(100);
      sched_local_pct = rnd(30);
      sched_stop = 1'b0;
      step(4000 + rnd(4000));
      case (rnd(
          3
      ))
        0: begin
          link_down();
        end
        1: begin
          req_reset = 1'b1;
          step(10);
        end
        default: begin
          p_lose_budget = 0;
          settle($sformatf("random phase %0d", phase));
        end
      endcase
      p_corrupt_pct = 0;
      p_lose_budget = 0;
    end
    link_down();
    link_up(LNH_GEN2, HDRS > LNH_TX_HDRS);
    case_traffic(20);
    note($sformatf(
         "delivered %0d, released %0d, LRTY %0d, recovery %0d, local acks %0d, fixed resends %0d",
         p_delivered,
         m_released,
         m_rty_taken,
         m_recovery_seen,
         m_local_acks,
         m_fixed_resends
         ));
    expect_true(m_local_acks > 0 && m_fixed_resends > 0,
                "random mix reached lmp acks and itp resends");
  endtask

endmodule
