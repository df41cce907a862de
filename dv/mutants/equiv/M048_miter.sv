module lnh_buf_bank_miter
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [11:0]                         req_i,
    input logic [ 5:0]                         ahead_i,
    input logic [11:0][LNH_POOL_ADDR_W-1:0]    addr_i,
    input lnh_line_t [5:0]                     wdata_i
);

  logic [11:0] gold_grant;
  logic [ 5:0] gold_late;
  logic gold_ret_valid;
  lnh_buf_ret_t gold_ret;
  logic [11:0] mutant_grant;
  logic [ 5:0] mutant_late;
  logic mutant_ret_valid;
  lnh_buf_ret_t mutant_ret;

  lnh_buf_bank gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .ahead_i    (ahead_i),
      .addr_i     (addr_i),
      .wdata_i    (wdata_i),
      .grant_o    (gold_grant),
      .late_o     (gold_late),
      .ret_valid_o(gold_ret_valid),
      .ret_o      (gold_ret)
  );

  lnh_buf_bank_mutant mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .ahead_i    (ahead_i),
      .addr_i     (addr_i),
      .wdata_i    (wdata_i),
      .grant_o    (mutant_grant),
      .late_o     (mutant_late),
      .ret_valid_o(mutant_ret_valid),
      .ret_o      (mutant_ret)
  );

  // every register but sel_fwd_q
  logic same_state;

  assign same_state = gold.sel_valid_q == mutant.sel_valid_q &&
      gold.sel_write_q == mutant.sel_write_q &&
      gold.sel_addr_q == mutant.sel_addr_q &&
      gold.sel_reader_q == mutant.sel_reader_q &&
      gold.sel_data_q == mutant.sel_data_q &&
      gold.write_addr_q == mutant.write_addr_q &&
      gold.hold_write_q == mutant.hold_write_q &&
      gold.hold_addr_q == mutant.hold_addr_q &&
      gold.read_valid_q == mutant.read_valid_q &&
      gold.read_fwd_q == mutant.read_fwd_q &&
      gold.read_reader_q == mutant.read_reader_q &&
      gold.fwd_code_q == mutant.fwd_code_q &&
      gold.raw_valid_q == mutant.raw_valid_q &&
      gold.raw_reader_q == mutant.raw_reader_q &&
      gold.raw_q == mutant.raw_q &&
      gold.ret_valid_q == mutant.ret_valid_q &&
      gold.ret_q == mutant.ret_q &&
      gold.u_arb.phase_q == mutant.u_arb.phase_q &&
      gold.u_arb.turn_q == mutant.u_arb.turn_q &&
      gold.u_arb.other_q == mutant.u_arb.other_q &&
      gold.u_arb.u_rr.pointer_q == mutant.u_arb.u_rr.pointer_q;

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a reset start equal.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
    end
  end

  // The RAM is a cut point in each copy. Its read data is taken as equal in both, which is sound while
  // the two RAMs see the same accesses, and that is asserted through the select registers.
  always_comb assume (gold.rcode == mutant.rcode);

  // outputs and state
  // sel_fwd_q is read only together with sel_valid_q
  always_comb begin
    assert (gold_grant == mutant_grant);
    assert (gold_late == mutant_late);
    assert (gold_ret_valid == mutant_ret_valid);
    assert (gold_ret == mutant_ret);
    assert (same_state);
    assert (!gold.sel_valid_q || gold.sel_fwd_q == mutant.sel_fwd_q);
  end

  // An owner or pointer past the last requester reads a request that does not exist, whose value the solver
  // picks freely in each copy. The bounds hold from reset and are kept as invariants for the induction. The
  // count of the narrow cycles runs over the ten requesters other than port 0's writer and reader.
  always_comb begin
    assert (gold.u_arb.other_q <= 4'd9);
    assert (gold.u_arb.u_rr.pointer_q <= 4'd11);
  end

endmodule
