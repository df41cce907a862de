module lnh_rx_ack_smoke_tb;
  import lnh_pkg::*;

  localparam int unsigned Port = 1;
  localparam int SlotBase = lnh_slot_base(LNH_CFG_SMALL, Port);
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned Settle = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b1;
  logic u0_entry = 1'b0;
  lnh_speed_e speed = LNH_GEN2;
  lnh_rx_hdr_t hdr = '0;
  logic hdr_valid = 1'b0;
  lnh_lc_info_t lc = '0;
  logic lc_valid = 1'b0;
  logic [2:0] slot_free = '0;
  logic [7:0] periodic_tt = 8'b0000_0010;

  lnh_bind_t bind_rec;
  logic bind_valid;
  lnh_rx_pkt_t pkt;
  logic pkt_valid;
  logic pkt_ready;
  lnh_lc_info_t ack_lc;
  logic ack_valid;
  logic ack_ready;
  lnh_lc_info_t crd_lc;
  logic crd_valid;
  logic crd_ready;
  lnh_lc_info_t rx_lc;
  logic rx_lc_valid;
  logic recovery;
  logic hdr_err;
  logic seq_err;
  logic lbad_sent;
  logic no_credit;

  always #1 clk = !clk;

  lnh_rx_ack #(
      .CFG (LNH_CFG_SMALL),
      .PORT(Port)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (speed),
      .x2_i         (1'b0),
      .hdr_i        (hdr),
      .hdr_valid_i  (hdr_valid),
      .lc_i         (lc),
      .lc_valid_i   (lc_valid),
      .slot_free_i  (slot_free),
      .periodic_tt_i(periodic_tt),
      .bind_o       (bind_rec),
      .bind_valid_o (bind_valid),
      .pkt_o        (pkt),
      .pkt_valid_o  (pkt_valid),
      .pkt_ready_i  (pkt_ready),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (rx_lc),
      .rx_lc_valid_o(rx_lc_valid),
      .recovery_o   (recovery),
      .hdr_err_o    (hdr_err),
      .seq_err_o    (seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (no_credit)
  );

  // ready patterns from a fixed lfsr
  logic [15:0] lfsr = 16'hace1;

  always @(posedge clk) begin
    lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  assign ack_ready = lfsr[0] | lfsr[3];
  assign crd_ready = lfsr[1] | lfsr[5];
  assign pkt_ready = lfsr[2] | lfsr[7];

  // monitors

  lnh_lc_info_t acks[$];
  lnh_lc_info_t credits[$];
  lnh_rx_pkt_t pkts[$];
  lnh_bind_t binds[$];
  lnh_lc_info_t rx_lcs[$];
  int recoveries = 0;
  int hdr_errs = 0;
  int seq_errs = 0;
  int lbads = 0;
  int no_credits = 0;
  int cycle = 0;
  int event_base[5] = '{default: 0};
  string failure = "";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ack_valid && ack_ready) acks.push_back(ack_lc);
    if (crd_valid && crd_ready) credits.push_back(crd_lc);
    if (pkt_valid && pkt_ready) pkts.push_back(pkt);
    if (bind_valid) binds.push_back(bind_rec);
    if (rx_lc_valid) rx_lcs.push_back(rx_lc);
    recoveries <= recoveries + int'(recovery);
    hdr_errs   <= hdr_errs + int'(hdr_err);
    seq_errs   <= seq_errs + int'(seq_err);
    lbads      <= lbads + int'(lbad_sent);
    no_credits <= no_credits + int'(no_credit);
  end

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("FAIL rx_ack_smoke: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string what);
    if (failure == "") failure = what;
  endfunction

  // stimulus

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send_hdr(input logic [3:0] seq, input logic is_dph, input logic [2:0] tt,
                          input logic crc_ok, input logic replica_ok,
                          input logic [LNH_LEN_W-1:0] len, input logic [LNH_TAG_W-1:0] tag);
    lnh_rx_hdr_t rec;
    lnh_lcw_t lcw;
    rec = '0;
    lcw = '0;
    lcw.seq = seq;
    lcw.depth = 3'd2;
    rec.hdr[0] = {7'h15, 20'h00002, is_dph ? LNH_TYPE_DPH : LNH_TYPE_TP};
    rec.hdr[1] = {16'h0200, 1'b0, tt, 12'h0a5};
    rec.hdr[2] = 32'h1234_5600 | 32'(seq);
    rec.hdr[3] = {lcw, 16'hbeef};
    rec.dph = is_dph;
    rec.crc16_ok = crc_ok;
    rec.crc5_ok = 1'b1;
    rec.dph_start = is_dph;
    rec.replica_ok = is_dph && replica_ok;
    rec.replica_len = (is_dph && replica_ok) ? len : '0;
    rec.tag = tag;
    @(negedge clk);
    hdr = rec;
    hdr_valid = 1'b1;
    @(negedge clk);
    hdr_valid = 1'b0;
    wait_cycles(5);
  endtask

  task automatic send_lc(input lnh_lc_info_t info);
    @(negedge clk);
    lc = info;
    lc_valid = 1'b1;
    @(negedge clk);
    lc_valid = 1'b0;
    wait_cycles(2);
  endtask

  task automatic pulse_u0_entry();
    @(negedge clk);
    u0_entry = 1'b1;
    @(negedge clk);
    u0_entry = 1'b0;
  endtask

  task automatic free_slots(input logic [2:0] mask);
    @(negedge clk);
    slot_free = mask;
    @(negedge clk);
    slot_free = '0;
  endtask

  // checks, each against values written out from the unit rules

  task automatic expect_acks(string step, lnh_lc_info_t expected[$]);
    wait_cycles(Settle);
    if (acks.size() != expected.size()) begin
      fail($sformatf("%s: %0d acknowledgments, expected %0d", step, acks.size(), expected.size()));
    end else begin
      foreach (expected[i]) begin
        if (acks[i] != expected[i]) begin
          fail($sformatf("%s: acknowledgment %0d is %h, expected %h", step, i, acks[i], expected[i]
               ));
        end
      end
    end
    acks.delete();
  endtask

  // credit order is only fixed within a class
  task automatic expect_credits(string step, logic type2_link, int type1, int type1_first,
                                int type2, int type2_first);
    int seen1;
    int seen2;
    wait_cycles(Settle);
    seen1 = 0;
    seen2 = 0;
    foreach (credits[i]) begin
      logic is_type2;
      int   letter;
      if (credits[i][10:4] != 7'b00_01_000 || credits[i][2] != 1'b0) begin
        fail($sformatf("%s: %h is not a credit", step, credits[i]));
        continue;
      end
      is_type2 = credits[i][3];
      letter   = int'(credits[i][1:0]);
      if (is_type2 && !type2_link) fail($sformatf("%s: type 2 credit on a gen 1 link", step));
      if (!is_type2) begin
        if (letter != (type1_first + seen1) % 4) begin
          fail($sformatf(
               "%s: type 1 letter %0d, expected %0d", step, letter, (type1_first + seen1) % 4));
        end
        seen1++;
      end else begin
        if (letter != (type2_first + seen2) % 4) begin
          fail($sformatf(
               "%s: type 2 letter %0d, expected %0d", step, letter, (type2_first + seen2) % 4));
        end
        seen2++;
      end
    end
    if (seen1 != type1 || seen2 != type2) begin
      fail($sformatf("%s: %0d/%0d credits, expected %0d/%0d", step, seen1, seen2, type1, type2));
    end
    credits.delete();
  endtask

  // event counts since the previous call
  task automatic expect_events(string step, int recovery_count, int hdr_err_count,
                               int seq_err_count, int lbad_count, int no_credit_count);
    int now[5];
    int expected[5];
    string event_names[5] = '{"recovery", "hdr_err", "seq_err", "lbad_sent", "no_credit"};
    now = '{recoveries, hdr_errs, seq_errs, lbads, no_credits};
    expected = '{recovery_count, hdr_err_count, seq_err_count, lbad_count, no_credit_count};
    foreach (now[i]) begin
      if (now[i] - event_base[i] != expected[i]) begin
        fail($sformatf(
             "%s: %0d %s events, expected %0d",
             step,
             now[i] - event_base[i],
             event_names[i],
             expected[i]
             ));
      end
    end
    event_base = now;
  endtask

  // binds: accept, has_dpp, tag, and the slots an accepted bind may use
  task automatic expect_bind(string step, logic accept, logic has_dpp, logic [LNH_TAG_W-1:0] tag,
                             logic [2:0] allowed, output int slot);
    slot = -1;
    if (binds.size() == 0) begin
      fail($sformatf("%s: no bind", step));
      return;
    end
    if (binds[0].accept != accept || binds[0].has_dpp != has_dpp || binds[0].tag != tag) begin
      fail($sformatf(
           "%s: bind accept %b has_dpp %b tag %0d, expected %b %b %0d",
           step,
           binds[0].accept,
           binds[0].has_dpp,
           binds[0].tag,
           accept,
           has_dpp,
           tag
           ));
    end
    if (accept) begin
      slot = int'(binds[0].slot) - SlotBase;
      if (slot < 0 || slot > 2 || !allowed[slot]) begin
        fail($sformatf("%s: bound slot %0d outside the class", step, binds[0].slot));
      end
    end
    void'(binds.pop_front());
  endtask

  task automatic expect_pkt(string step, logic [3:0] seq, logic is_dph, lnh_class_e cls,
                            logic len_ok, logic [LNH_LEN_W-1:0] len, int slot);
    if (pkts.size() == 0) begin
      fail($sformatf("%s: no header in the buffer", step));
      return;
    end
    if (pkts[0].entry.hdr[2] != (32'h1234_5600 | 32'(seq)) || pkts[0].entry.has_dpp != is_dph
        || pkts[0].entry.cls != cls || pkts[0].entry.src != LNH_EP_W'(Port)
        || pkts[0].entry.depth != 3'd2 || pkts[0].entry.len_ok != len_ok
        || (len_ok && pkts[0].entry.len != len) || int'(pkts[0].slot) != SlotBase + slot) begin
      fail($sformatf("%s: buffered header %p differs", step, pkts[0]));
    end
    void'(pkts.pop_front());
  endtask

  task automatic expect_quiet(string step);
    if (pkts.size() != 0 || binds.size() != 0) begin
      fail($sformatf("%s: %0d headers and %0d binds left over", step, pkts.size(), binds.size()));
    end
    pkts.delete();
    binds.delete();
  endtask

  int slot_tp;
  int slot_dph;
  int slot_dph2;
  int unused_slot;

  initial begin
    // reset and entry to U0 from Polling
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);
    link_reset = 1'b0;
    wait_cycles(3);
    pulse_u0_entry();
    expect_acks("advertisement", '{lnh_lc_lgood(4'd15)});
    expect_credits("advertisement", 1'b1, 1, 0, 2, 0);
    expect_events("advertisement", 0, 0, 0, 0, 0);

    // good headers
    send_hdr(4'd0, 1'b0, 3'd0, 1'b1, 1'b0, '0, 2'd0);
    expect_acks("tp", '{lnh_lc_lgood(4'd0)});
    expect_bind("tp", 1'b1, 1'b0, 2'd0, 3'b001, slot_tp);
    expect_pkt("tp", 4'd0, 1'b0, LNH_CLS_T1, 1'b0, '0, slot_tp);

    send_hdr(4'd1, 1'b1, 3'd0, 1'b1, 1'b1, 11'd512, 2'd1);
    expect_acks("dph", '{lnh_lc_lgood(4'd1)});
    expect_bind("dph", 1'b1, 1'b1, 2'd1, 3'b110, slot_dph);
    expect_pkt("dph", 4'd1, 1'b1, LNH_CLS_T2, 1'b1, 11'd512, slot_dph);
    expect_events("good headers", 0, 0, 0, 0, 0);
    expect_quiet("good headers");

    // bad header, then ignore until LRTY
    send_hdr(4'd2, 1'b0, 3'd0, 1'b0, 1'b0, '0, 2'd2);
    expect_acks("bad header", '{LNH_LC_LBAD});
    expect_events("bad header", 0, 1, 0, 1, 0);
    expect_quiet("bad header");

    send_hdr(4'd2, 1'b0, 3'd0, 1'b1, 1'b0, '0, 2'd3);
    send_hdr(4'd2, 1'b1, 3'd0, 1'b1, 1'b1, 11'd64, 2'd0);
    expect_acks("ignored", '{});
    expect_bind("ignored dph", 1'b0, 1'b1, 2'd0, 3'b000, unused_slot);
    expect_events("ignored", 0, 0, 0, 0, 0);
    expect_quiet("ignored");

    // link commands
    send_lc(LNH_LC_LRTY);
    send_lc(lnh_lc_lgood(4'd7));
    send_lc(11'b11_11_1111111);
    send_lc(lnh_lc_lcrd(1'b1, 3'd2));
    wait_cycles(Settle);
    if (rx_lcs.size() != 2 || rx_lcs[0] != lnh_lc_lgood(
            4'd7
        ) || rx_lcs[1] != lnh_lc_lcrd(
            1'b1, 3'd2
        )) begin
      fail("received link commands not passed on as sent");
    end
    rx_lcs.delete();

    // credit return, then the replay is accepted
    free_slots(3'b001 << slot_tp);
    expect_credits("type 1 return", 1'b1, 1, 1, 0, 0);

    send_hdr(4'd2, 1'b0, 3'd0, 1'b1, 1'b0, '0, 2'd1);
    expect_acks("after LRTY", '{lnh_lc_lgood(4'd2)});
    expect_bind("after LRTY", 1'b1, 1'b0, 2'd1, 3'b001, slot_tp);
    expect_pkt("after LRTY", 4'd2, 1'b0, LNH_CLS_T1, 1'b0, '0, slot_tp);

    send_hdr(4'd3, 1'b1, 3'd0, 1'b1, 1'b0, '0, 2'd2);
    expect_acks("second dph", '{lnh_lc_lgood(4'd3)});
    expect_bind("second dph", 1'b1, 1'b1, 2'd2, 3'b110 & ~(3'b001 << slot_dph), slot_dph2);
    expect_pkt("second dph", 4'd3, 1'b1, LNH_CLS_T2, 1'b0, '0, slot_dph2);
    expect_events("after LRTY", 0, 0, 0, 0, 0);

    // no type 2 credit left
    send_hdr(4'd4, 1'b1, 3'd0, 1'b1, 1'b1, 11'd8, 2'd3);
    expect_acks("no credit", '{});
    expect_bind("no credit", 1'b0, 1'b1, 2'd3, 3'b000, unused_slot);
    expect_events("no credit", 1, 0, 0, 0, 1);
    expect_quiet("no credit");

    free_slots(3'b110);
    expect_credits("type 2 return", 1'b1, 0, 0, 2, 2);

    // recovery: sequence advertised again, free slots from A
    pulse_u0_entry();
    expect_acks("recovery", '{lnh_lc_lgood(4'd3)});
    expect_credits("recovery", 1'b1, 0, 0, 2, 0);

    // three consecutive failures
    send_hdr(4'd9, 1'b0, 3'd0, 1'b1, 1'b0, '0, 2'd0);
    send_lc(LNH_LC_LRTY);
    send_hdr(4'd4, 1'b0, 3'd0, 1'b0, 1'b0, '0, 2'd1);
    send_lc(LNH_LC_LRTY);
    send_hdr(4'd4, 1'b0, 3'd0, 1'b0, 1'b0, '0, 2'd2);
    expect_acks("three failures", '{LNH_LC_LBAD, LNH_LC_LBAD});
    expect_events("three failures", 1, 2, 1, 2, 0);
    expect_quiet("three failures");

    // bad gen 2 dph whose replica cannot be used
    pulse_u0_entry();
    expect_acks("second recovery", '{lnh_lc_lgood(4'd3)});
    expect_credits("second recovery", 1'b1, 0, 0, 2, 0);
    send_hdr(4'd4, 1'b1, 3'd0, 1'b0, 1'b0, '0, 2'd3);
    expect_acks("replica lost", '{});
    expect_bind("replica lost", 1'b0, 1'b1, 2'd3, 3'b000, unused_slot);
    expect_events("replica lost", 1, 1, 0, 0, 0);
    expect_quiet("replica lost");

    // link down, then gen 1 from Polling with one slot still held
    @(negedge clk);
    link_reset = 1'b1;
    speed = LNH_GEN1;
    wait_cycles(6);
    link_reset = 1'b0;
    wait_cycles(3);
    acks.delete();
    credits.delete();
    pulse_u0_entry();
    expect_acks("gen 1 advertisement", '{lnh_lc_lgood(4'd7)});
    expect_credits("gen 1 advertisement", 1'b0, 2, 0, 0, 0);

    send_hdr(4'd0, 1'b1, 3'd1, 1'b1, 1'b0, '0, 2'd0);
    expect_acks("gen 1 dph", '{lnh_lc_lgood(4'd0)});
    expect_bind("gen 1 dph", 1'b1, 1'b1, 2'd0, ~(3'b001 << slot_tp), slot_dph);
    // tt 1 is periodic, so the entry is type 1 although gen 1 has one credit class
    expect_pkt("gen 1 dph", 4'd0, 1'b1, LNH_CLS_T1, 1'b0, '0, slot_dph);

    free_slots(3'b001 << slot_tp);
    expect_credits("gen 1 return", 1'b0, 1, 2, 0, 0);
    expect_events("gen 1", 0, 0, 0, 0, 0);
    expect_quiet("gen 1");

    if (failure == "") begin
      $display("PASS rx_ack_smoke");
      $finish;
    end else begin
      $display("FAIL rx_ack_smoke: %s", failure);
      $fatal(1);
    end
  end

endmodule
