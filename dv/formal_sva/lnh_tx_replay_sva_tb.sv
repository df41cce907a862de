module lnh_tx_replay_sva_tb #(
    // read errors injected, as in the harness
    parameter int unsigned ERRORS = 0,
    // seven credits per class on a Gen 2 link
    parameter bit X2 = 1'b0
);
  import lnh_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string name = ERRORS != 0 ? "tx_replay_ecc_sva" : (X2 ? "tx_replay_x2_sva" : "tx_replay_sva");

  logic [1:0] link_choice;
  logic speed_choice;
  logic pkt_choice;
  logic class_choice;
  logic dl_choice;
  logic df_choice;
  logic dpp_choice;
  logic local_choice;
  logic itp_choice;
  logic stale_corr_choice;
  logic symbol_choice;
  logic lc_choice;
  logic [1:0] lc_kind_choice;
  logic [3:0] lgood_offset;
  logic lcrd_type2;
  logic [2:0] lcrd_letter;
  logic [10:0] lc_other;
  logic [1:0] wait_credit;
  logic tick_choice;
  logic hdr_ready_choice;
  logic start_choice;
  logic rty_ready_choice;
  logic [156:0] word_flip = '0;
  logic [18:0] corr_flip = '0;

  int unsigned release_count = 0;
  int unsigned replay_count = 0;
  int unsigned local_ack_count = 0;
  int unsigned corr_count = 0;
  int unsigned late_corr_count = 0;
  int unsigned held_withdraw_count = 0;
  int unsigned offer_withdraw_count = 0;
  int unsigned word_corr_count = 0;
  int unsigned code_corr_count = 0;
  int unsigned uncorr_count = 0;
  int unsigned seven_count = 0;

  lnh_tx_replay_fv #(
      .PORT  (1),
      .SPEED (2),
      .ERRORS(ERRORS),
      .X2    (X2)
  ) u_fv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .link_choice_i      (link_choice),
      .speed_choice_i     (speed_choice),
      .pkt_choice_i       (pkt_choice),
      .class_choice_i     (class_choice),
      .dl_choice_i        (dl_choice),
      .df_choice_i        (df_choice),
      .dpp_choice_i       (dpp_choice),
      .local_choice_i     (local_choice),
      .itp_choice_i       (itp_choice),
      .lc_choice_i        (lc_choice),
      .lc_kind_choice_i   (lc_kind_choice),
      .lgood_offset_i     (lgood_offset),
      .lcrd_type2_i       (lcrd_type2),
      .lcrd_letter_i      (lcrd_letter),
      .lc_other_i         (lc_other),
      .wait_credit_i      (wait_credit),
      .tick_choice_i      (tick_choice),
      .hdr_ready_choice_i (hdr_ready_choice),
      .start_choice_i     (start_choice),
      .rty_ready_choice_i (rty_ready_choice),
      .symbol_choice_i    (symbol_choice),
      .stale_corr_choice_i(stale_corr_choice),
      .word_flip_i        (word_flip),
      .corr_flip_i        (corr_flip)
  );

  bind lnh_tx_replay lnh_tx_replay_sva #(.PORT(PORT)) u_sva (.*);

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  logic [1:0][2:0] partner_letter;
  logic [2:0] last_letter;
  assign last_letter = u_fv.x2 ? 3'd6 : 3'd3;
  logic retrain = 1'b0;

  function automatic logic [156:0] flips(int unsigned width, int unsigned count);
    logic [156:0] pattern;
    int unsigned first;
    int unsigned second;
    first = $urandom % width;
    second = (first + 1 + $urandom % (width - 1)) % width;
    pattern = 157'(1) << first;
    if (count > 1) pattern = pattern | (157'(1) << second);
    return pattern;
  endfunction

  always #1 clk = !clk;

  always @(posedge clk) begin
    logic type2;
    type2 = 1'($urandom);
    // the port retrains the link after an uncorrectable read
    if (retrain) link_choice <= 2'd1;
    else if (chance(1) && chance(30)) link_choice <= chance(30) ? 2'd1 : 2'd3;
    else if (u_fv.state_q != LNH_LS_U0 && chance(10)) link_choice <= 2'd2;
    else link_choice <= 2'd0;
    speed_choice <= 1'($urandom);
    pkt_choice <= chance(40);
    class_choice <= 1'($urandom);
    dl_choice <= chance(10);
    df_choice <= chance(10);
    dpp_choice <= 1'($urandom);
    local_choice <= chance(20);
    itp_choice <= chance(60);
    stale_corr_choice <= chance(5);
    symbol_choice <= chance(20);
    lc_choice <= chance(25);
    lc_kind_choice <= chance(50) ? 2'd0 : (chance(15) ? 2'd1 : (chance(85) ? 2'd2 : 2'd3));
    lgood_offset <= chance(85) ? 4'd1 : 4'($urandom % 4);
    lcrd_type2 <= type2;
    lcrd_letter <= chance(90) ? partner_letter[type2&&u_fv.speed==LNH_GEN2] : 3'($urandom);
    lc_other <= 11'($urandom);
    wait_credit <= 2'($urandom);
    tick_choice <= chance(2);
    hdr_ready_choice <= chance(70);
    start_choice <= chance(60);
    rty_ready_choice <= chance(60);
    if (ERRORS != 0) begin
      word_flip <= chance(20) ? flips(157, ERRORS > 1 && chance(3) ? 2 : 1) : '0;
      corr_flip <= chance(20) ? 19'(flips(19, ERRORS > 1 && chance(3) ? 2 : 1)) : '0;
    end
  end

  always @(posedge clk) begin
    if (u_fv.ecc_uncorr) retrain <= 1'b1;
    else if (u_fv.state_q == LNH_LS_DOWN) retrain <= 1'b0;
    if (u_fv.single_due && u_fv.word_weight == 8'd1) word_corr_count <= word_corr_count + 1;
    if (u_fv.single_due && u_fv.corr_weight == 5'd1) code_corr_count <= code_corr_count + 1;
    if (u_fv.double_due) uncorr_count <= uncorr_count + 1;
  end

  // letters the partner has sent since entry to U0
  always @(posedge clk) begin
    if (!rst_n || u_fv.u0_entry) begin
      partner_letter <= '0;
    end else if (u_fv.rx_lc_valid && lnh_lc_kind(u_fv.rx_lc) == LNH_LC_K_LCRD) begin
      partner_letter[u_fv.rx_lc[3]] <= (partner_letter[u_fv.rx_lc[3]] == last_letter) ? 3'd0 :
          partner_letter[u_fv.rx_lc[3]] + 3'd1;
    end
    if (u_fv.release_valid) release_count <= release_count + 1;
    if (u_fv.credit[0] == 3'd7 || u_fv.credit[1] == 3'd7) seven_count <= seven_count + 1;
    if (u_fv.replay) replay_count <= replay_count + 1;
    if (u_fv.local_ack) local_ack_count <= local_ack_count + 1;
    if (u_fv.hdr_valid && u_fv.hdr_ready && u_fv.hdr.corr_fixed) corr_count <= corr_count + 1;
    // write-backs that reach a resend already in the read stage or the output register
    if (u_fv.u_dut.u_hdr_buf.corr_hit &&
        ((u_fv.u_dut.read_issue && u_fv.u_dut.u_hdr_buf.corr_index == u_fv.u_dut.cursor_index) ||
         (u_fv.u_dut.u_hdr_buf.rd_pending_q && u_fv.u_dut.u_hdr_buf.rd_hit) ||
         (u_fv.u_dut.u_hdr_buf.hdr_valid_q && u_fv.u_dut.u_hdr_buf.corr_index == u_fv.u_dut.u_hdr_buf.hdr_index_q)))
      late_corr_count <= late_corr_count + 1;
    // headers withdrawn from the framer by the LRTY, and from the output register or read stage by the LBAD
    if (u_fv.withdraw) held_withdraw_count <= held_withdraw_count + 1;
    if (u_fv.u_dut.lbad_act && (u_fv.u_dut.u_hdr_buf.hdr_valid_q || u_fv.u_dut.u_hdr_buf.rd_pending_q))
      offer_withdraw_count <= offer_withdraw_count + 1;
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    if (release_count < 2000 || replay_count < 20 || local_ack_count < 200 || corr_count < 20 ||
        late_corr_count < 20 || held_withdraw_count < 20 || offer_withdraw_count < 20 ||
        (ERRORS != 0 && (word_corr_count < 200 || code_corr_count < 20 || uncorr_count < 20)) ||
        (X2 && seven_count < 1000)) begin
      $display("FAIL %s: stimulus too weak", name);
    end else begin
      $display("PASS %s", name);
    end
    $display(
        "%0d releases, %0d replays, %0d LMP acknowledgments, %0d resends with a written Correction,",
        release_count, replay_count, local_ack_count, corr_count);
    $display("%0d write-backs into the read stage or the output register", late_corr_count);
    $display("%0d held headers withdrawn by LRTY, %0d offered or read headers withdrawn by LBAD",
             held_withdraw_count, offer_withdraw_count);
    if (X2) $display("%0d cycles with seven credits in a class", seven_count);
    if (ERRORS != 0)
      $display("%0d reads with a corrected word, %0d with a corrected Correction, %0d uncorrectable",
               word_corr_count, code_corr_count, uncorr_count);
    $finish;
  end

  initial begin
    #(4 * Cycles + 1000);
    $display("FAIL %s: watchdog", name);
    $fatal(1);
  end

endmodule
