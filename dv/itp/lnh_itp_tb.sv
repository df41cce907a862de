module lnh_itp_tb
  import lnh_pkg::*;
#(
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 200000
);

  localparam lnh_cfg_t Cfg = LNH_CFG_LARGE;
  localparam int unsigned NP = lnh_num_ports(Cfg);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  lnh_core_cfg_t cfg = '0;
  lnh_link_status_t [NP-1:0] link = '0;
  logic [NP-1:0] config_done = '0;
  lnh_local_hdr_t itp_in = '0;
  logic itp_in_valid = 1'b0;
  logic [LNH_ITP_TIME_W-1:0] time_out;
  lnh_local_hdr_t itp_out;
  logic [NP-1:0] itp_valid;
  logic [NP-1:0] itp_ready = '0;
  logic [NP-1:0] itp_miss;

  lnh_itp #(
      .CFG(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .link_i       (link),
      .config_done_i(config_done),
      .itp_i        (itp_in),
      .itp_valid_i  (itp_in_valid),
      .time_o       (time_out),
      .itp_o        (itp_out),
      .itp_valid_o  (itp_valid),
      .itp_ready_i  (itp_ready),
      .itp_miss_o   (itp_miss)
  );

  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endfunction

  // reference: a 24.16 counter, eligibility seen one cycle late, one held itp and its pending copies

  longint unsigned count = 0;
  bit [NP-1:0] eligible_seen = '0;
  bit [NP-1:0] pending = '0;
  bit [NP-1:0] miss_due = '0;
  lnh_local_hdr_t held;
  int arrivals = 0;
  int takes = 0;
  int misses = 0;
  int withdrawn = 0;
  int same_stamp = 0;
  int back_to_back = 0;
  int gap = 0;
  logic [LNH_ITP_TIME_W-1:0] last_stamp = '0;
  bit fixed_stamp = 1'b0;
  longint last_arrival = -10;

  function automatic bit eligible_now(int p);
    return p != 0 && link[p].state == LNH_LS_U0 && config_done[p];
  endfunction

  // the reference steps on the falling edge for the rising edge just past, with the inputs it sampled
  logic active = 1'b0;
  always @(posedge clk) active <= rst_n;

  always @(negedge clk) begin
    bit [NP-1:0] taken;
    bit [NP-1:0] next_pending;
    bit [NP-1:0] new_miss;
    cycle++;
    if (active) begin
      // no copy is offered in the cycle of an arrival, so every copy still pending is replaced
      taken = (itp_in_valid ? '0 : pending) & itp_ready;
      takes += $countones(taken);
      if (itp_in_valid) begin
        new_miss = pending;
        misses += $countones(new_miss);
        next_pending = eligible_seen;
        held = itp_in;
        held.itp = 1'b1;
        arrivals++;
        if (itp_in.stamp == last_stamp) same_stamp++;
        if (cycle - last_arrival == 1) back_to_back++;
        last_arrival = cycle;
        last_stamp   = itp_in.stamp;
      end else begin
        new_miss = '0;
        next_pending = pending & ~taken & eligible_seen;
        withdrawn += $countones(pending & ~taken & ~eligible_seen);
      end
      miss_due = new_miss;
      pending = next_pending;
      count = (count + longint'(cfg.itp_unit)) & ((64'd1 << 40) - 1);
      for (int p = 0; p < NP; p++) eligible_seen[p] = eligible_now(p);

      if (time_out != LNH_ITP_TIME_W'(count >> LNH_ITP_FRAC_W))
        fail($sformatf(
             "cycle %0d: time %h, expected %h", cycle, time_out, LNH_ITP_TIME_W'(count >> 16)));
      if (itp_miss != miss_due)
        fail($sformatf("cycle %0d: miss %b, expected %b", cycle, itp_miss, miss_due));
      if (pending != '0 && itp_out != held) fail($sformatf("cycle %0d: itp_o differs", cycle));
    end

    // next inputs
    if ($urandom_range(0, 500) == 0) cfg.itp_unit = LNH_ITP_UNIT_W'($urandom);
    for (int p = 1; p < NP; p++) begin
      if ($urandom_range(0, 60) == 0) begin
        link[p].state = ($urandom_range(0, 2) != 0) ? LNH_LS_U0 :
            lnh_link_state_e'($urandom_range(0, 6));
        link[p].speed = lnh_speed_e'($urandom_range(0, 1));
      end
      if ($urandom_range(0, 80) == 0) config_done[p] = $urandom_range(0, 3) != 0;
    end
    link[0].state = LNH_LS_U0;
    config_done[0] = 1'b1;
    itp_ready = NP'($urandom) & NP'($urandom);
    // ITPs come in bursts of consecutive cycles as well, and some phases repeat one stamp as ITP_UNIT 0 would
    if (gap > 0) gap--;
    itp_in_valid = (gap == 0 && $urandom_range(0, 8) == 0) ||
        (itp_in_valid && $urandom_range(0, 3) == 0);
    if (itp_in_valid) gap = 5;
    if ($urandom_range(0, 3000) == 0) fixed_stamp = !fixed_stamp;
    itp_in.hdr = {$urandom, $urandom, $urandom & 32'hffff_ffe0 | 32'(LNH_TYPE_ITP)};
    itp_in.dl = 1'($urandom);
    itp_in.itp = 1'b1;
    itp_in.stamp = fixed_stamp ? LNH_ITP_TIME_W'(24'h000123) : LNH_ITP_TIME_W'($urandom);

    // valid follows the new inputs at once
    #1;
    if (active && itp_valid != (itp_in_valid ? NP'(0) : pending))
      fail($sformatf(
           "cycle %0d: valid %b, expected %b", cycle, itp_valid, itp_in_valid ? NP'(0) : pending));
  end

  initial begin
    void'($urandom(SEED));
    cfg.itp_unit = LNH_ITP_UNIT_W'(24'h010000);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("itp: arrivals %0d, takes %0d, misses %0d, withdrawn %0d, repeated stamps %0d",
             arrivals, takes, misses, withdrawn, same_stamp);
    if (arrivals == 0 || takes == 0 || misses == 0 || withdrawn == 0 || same_stamp == 0 || back_to_back == 0)
      fail("the stimulus missed a case");
    if (errors == 0) $display("PASS itp");
    else begin
      $display("FAIL itp: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
