module lnh_buf_arb_sva_tb;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned SmallReq = 12;
  localparam int unsigned LargeReq = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string name = "buf_arb_sva";

  logic [SmallReq-1:0] small_want;
  logic [LargeReq-1:0] large_want;
  int unsigned load;
  int unsigned small_grants = 0;
  int unsigned large_grants = 0;
  int unsigned small_worst = 0;
  int unsigned large_worst = 0;

  // bank 1 of the small build and bank 3 of the large build
  lnh_buf_arb_fv #(
      .NUM_REQ(SmallReq),
      .BANKS  (2),
      .BANK   (1)
  ) u_small (
      .clk_i (clk),
      .rst_ni(rst_n),
      .want_i(small_want)
  );

  lnh_buf_arb_fv #(
      .NUM_REQ(LargeReq),
      .BANKS  (4),
      .BANK   (3)
  ) u_large (
      .clk_i (clk),
      .rst_ni(rst_n),
      .want_i(large_want)
  );

  bind lnh_buf_arb_fv lnh_buf_arb_sva #(
      .NUM_REQ(NUM_REQ),
      .BANKS  (BANKS)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  always #1 clk = !clk;

  // a request that has waited its bound, port 0's or the others'
  covergroup lnh_buf_arb_sva_tb_wait_cg with function sample (int arbiter);
    cp_wait_at_bound: coverpoint arbiter {
      bins small_bank1 = {0}; bins large_bank3 = {1}; bins small_up = {2}; bins large_up = {3};
    }
  endgroup

  int unsigned small_up_worst = 0;
  int unsigned large_up_worst = 0;

  lnh_buf_arb_sva_tb_wait_cg wait_cg = new();

  // load changes every 1,000 cycles, up to every requester asking at once
  always @(posedge clk) begin
    if ($urandom % 1000 == 0) load <= $urandom % 101;
    for (int r = 0; r < SmallReq; r++) small_want[r] <= ($urandom % 100) < load;
    for (int r = 0; r < LargeReq; r++) large_want[r] <= ($urandom % 100) < load;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      small_grants += $countones(u_small.grant);
      large_grants += $countones(u_large.grant);
      for (int r = 0; r < SmallReq; r++) begin
        if (r == 0 || r == SmallReq / 2) begin
          if (u_small.u_sva.wait_q[r] > small_up_worst) small_up_worst = u_small.u_sva.wait_q[r];
          if (int'(u_small.u_sva.wait_q[r]) == u_small.u_sva.UpBound) wait_cg.sample(2);
        end else begin
          if (u_small.u_sva.wait_q[r] > small_worst) small_worst = u_small.u_sva.wait_q[r];
          if (int'(u_small.u_sva.wait_q[r]) == u_small.u_sva.OtherBound) wait_cg.sample(0);
        end
      end
      for (int r = 0; r < LargeReq; r++) begin
        if (r == 0 || r == LargeReq / 2) begin
          if (u_large.u_sva.wait_q[r] > large_up_worst) large_up_worst = u_large.u_sva.wait_q[r];
          if (int'(u_large.u_sva.wait_q[r]) == u_large.u_sva.UpBound) wait_cg.sample(3);
        end else begin
          if (u_large.u_sva.wait_q[r] > large_worst) large_worst = u_large.u_sva.wait_q[r];
          if (int'(u_large.u_sva.wait_q[r]) == u_large.u_sva.OtherBound) wait_cg.sample(1);
        end
      end
    end
  end

  initial begin
    load = 100;
    small_want = '0;
    large_want = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("grants %0d and %0d, longest wait %0d of %0d and %0d of %0d cycles, port 0 %0d of %0d and %0d of %0d",
             small_grants, large_grants, small_worst, u_small.u_sva.OtherBound, large_worst,
             u_large.u_sva.OtherBound, small_up_worst, u_small.u_sva.UpBound, large_up_worst,
             u_large.u_sva.UpBound);
    if (small_grants < Cycles / 4 || large_grants < Cycles / 4)
      $display("FAIL %s: too few grants", name);
    else if (small_worst < u_small.u_sva.OtherBound / 2 || large_worst < u_large.u_sva.OtherBound / 2 ||
             small_up_worst < u_small.u_sva.UpBound / 2 || large_up_worst < u_large.u_sva.UpBound / 2)
      $display("FAIL %s: the load never built a long wait", name);
    else $display("PASS %s", name);
    $finish;
  end

endmodule
