module lnh_tx_idle_tb
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_UP_LANES
);

  localparam int unsigned CountW = $clog2(LANES + 1);
  localparam int unsigned UsCycles = 100;
  localparam int unsigned IdleUs = 2;
  localparam int unsigned Allowance = 4;
  localparam int unsigned Least = IdleUs * UsCycles + 1;
  localparam int unsigned Most = (IdleUs + 1) * UsCycles + Allowance;
  localparam longint PhaseCycles = 60000;
  localparam int unsigned MinChecked = 40;

  typedef struct packed {
    logic [LANES-1:0][7:0] data;
    lnh_kind_e [LANES-1:0] kind;
  } word_t;

  typedef struct packed {
    word_t             word;
    logic [CountW-1:0] count;
    logic              valid;
  } wide_sym_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  logic u0_entry = 1'b0;
  logic tick = 1'b0;
  lnh_lc_info_t ack_lc = '0;
  logic ack_valid = 1'b0;
  logic ack_ready;
  logic rty_ready;
  logic crd_ready;
  logic pm_ready;
  logic hdr_ready;
  logic rd_ready;
  lnh_rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_abort;
  logic sym_ready = 1'b0;
  wide_sym_t tx_sym;
  logic hdr_start;
  logic hdr_sent;
  lnh_lc_info_t pm_sent_lc;
  logic pm_sent;
  lnh_tx_hdr_t framer_hdr;
  logic tx_edb;

  lnh_tx_framer #(
      .UPSTREAM_FACING(1'b1),
      .LANES          (LANES),
      .sym_t          (wide_sym_t)
  ) u_framer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_reset_i  (1'b0),
      .u0_entry_i    (u0_entry),
      .tick_i        (tick),
      .link_state_i  (LNH_LS_U0),
      .ack_lc_i      (ack_lc),
      .ack_valid_i   (ack_valid),
      .ack_ready_o   (ack_ready),
      .rty_lc_i      ('0),
      .rty_valid_i   (1'b0),
      .rty_ready_o   (rty_ready),
      .crd_lc_i      ('0),
      .crd_valid_i   (1'b0),
      .crd_ready_o   (crd_ready),
      .pm_lc_i       ('0),
      .pm_valid_i    (1'b0),
      .pm_ready_o    (pm_ready),
      .hdr_i         ('0),
      .hdr_valid_i   (1'b0),
      .hdr_ready_o   (hdr_ready),
      .rd_i          ('0),
      .rd_valid_i    (1'b0),
      .rd_ready_o    (rd_ready),
      .rd_req_o      (rd_req),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(1'b1),
      .rd_abort_o    (rd_abort),
      .sym_ready_i   (sym_ready),
      .idle_us_i     (16'(IdleUs)),
      .rx_busy_i     (1'b0),
      .sym_o         (tx_sym),
      .hdr_start_o   (hdr_start),
      .hdr_sent_o    (hdr_sent),
      .pm_sent_lc_o  (pm_sent_lc),
      .pm_sent_o     (pm_sent),
      .hdr_o         (framer_hdr),
      .tx_edb_o      (tx_edb)
  );

  string test_name = "tx_idle";
  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycle, reason);
  endfunction

  // tick, pacing and link commands

  int ready_period = 1;
  int command_percent = 0;
  bit checking = 1'b0;
  bit hold = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick  <= (cycle % UsCycles) == 0;
    if (!rst_n || hold) sym_ready <= 1'b0;
    else if (ready_period <= 1) sym_ready <= 1'b1;
    else sym_ready <= $urandom_range(0, ready_period - 1) == 0;
    if (ack_valid && ack_ready) ack_valid <= 1'b0;
    if ((!ack_valid || ack_ready) && checking && $urandom_range(0, 9999) < command_percent) begin
      ack_lc    <= lnh_lc_lgood(4'($urandom));
      ack_valid <= 1'b1;
    end
  end

  // LUP timing from the last word taken to the first offer of the word that starts it

  longint last_take = -1;
  longint offer_at = -1;
  wide_sym_t offer_word;
  longint set_gap = -1;
  bit set_open = 1'b0;
  lnh_lc_info_t info;
  int checked = 0;
  int lups = 0;
  int closest = 0;
  int widest = 0;

  // at four lanes the command word follows its set in the next word
  always @(negedge clk) begin
    if (rst_n && tx_sym.valid) begin
      if (offer_at < 0 || tx_sym != offer_word) offer_at = cycle;
      offer_word = tx_sym;
      if (sym_ready) begin
        if (set_open) begin
          info = {tx_sym.word.data[1][2:0], tx_sym.word.data[0]};
          if (info == LNH_LC_LUP) begin
            lups++;
            if (checking && set_gap >= 0) time_lup(set_gap);
          end
          set_open = 1'b0;
        end else if (tx_sym.word.kind[0] == LNH_K_SLC) begin
          set_gap = last_take >= 0 ? offer_at - last_take : -1;
          if (LANES > 4) begin
            info = {tx_sym.word.data[5][2:0], tx_sym.word.data[4]};
            if (info == LNH_LC_LUP) begin
              lups++;
              if (checking && set_gap >= 0) time_lup(set_gap);
            end
          end else begin
            set_open = 1'b1;
          end
        end
        last_take = cycle;
        offer_at  = -1;
      end
    end
  end

  function automatic void time_lup(longint gap);
    checked++;
    if (closest == 0 || gap < closest) closest = int'(gap);
    if (gap > widest) widest = int'(gap);
    if (gap < Least || gap > Most)
      fail($sformatf("LUP offered %0d cycles after the word before it, allowed %0d to %0d", gap, Least, Most));
  endfunction

  task automatic phase(int period, int percent, string label);
    int first;
    first = checked;
    ready_period = period;
    command_percent = percent;
    last_take = -1;
    checking = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    checking = 1'b0;
    $display("%s: %s, %0d LUP timed", test_name, label, checked - first);
    if (checked - first < MinChecked) fail($sformatf("%s: too few LUP timed", label));
  endtask

  // tx_ready_i held low from hold_at cycles after a LUP for longer than an interval, so that the next one
  // falls due inside the hold and must be offered there
  task automatic hold_phase(int period, string label);
    int first;
    int seen;
    first = checked;
    ready_period = period;
    command_percent = 0;
    last_take = -1;
    checking = 1'b1;
    for (int round = 0; round < 3 * MinChecked; round++) begin
      seen = lups;
      while (lups == seen) @(posedge clk);
      repeat (10 + (round % 3) * (IdleUs * UsCycles / 3)) @(posedge clk);
      hold <= 1'b1;
      repeat (Most + 60) @(posedge clk);
      hold <= 1'b0;
    end
    checking = 1'b0;
    $display("%s: %s, %0d LUP timed", test_name, label, checked - first);
    if (checked - first < MinChecked) fail($sformatf("%s: too few LUP timed", label));
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    u0_entry <= 1'b1;
    @(posedge clk);
    u0_entry <= 1'b0;
    repeat (4) @(posedge clk);

    phase(1, 0, "idle link, tx_ready_i always set");
    phase(3, 0, "idle link, tx_ready_i in one cycle of three");
    phase(7, 0, "idle link, tx_ready_i in one cycle of seven");
    phase(3, 20, "link commands now and then, tx_ready_i in one cycle of three");
    hold_phase(1, "tx_ready_i held across the expiry");
    hold_phase(3, "tx_ready_i held across the expiry, otherwise in one cycle of three");

    $display("%s: %0d LUP timed, %0d to %0d cycles, allowed %0d to %0d", test_name, checked, closest, widest,
             Least, Most);
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
