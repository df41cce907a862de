module lnh_itp
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // only itp_unit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnh_core_cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lnh_link_status_t [            NP-1:0] link_i,
    input  logic             [            NP-1:0] config_done_i,
    input  lnh_local_hdr_t                        itp_i,
    input  logic                                  itp_valid_i,
    output logic             [LNH_ITP_TIME_W-1:0] time_o,
    output lnh_local_hdr_t                        itp_o,
    output logic             [            NP-1:0] itp_valid_o,
    input  logic             [            NP-1:0] itp_ready_i,
    output logic             [            NP-1:0] itp_miss_o
);

  localparam int unsigned CountW = LNH_ITP_TIME_W + LNH_ITP_FRAC_W;

  // time counter

  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(cfg_i.itp_unit);
    end
  end

  assign time_o = count_q[CountW-1:LNH_ITP_FRAC_W];

  // eligibility, registered because link_i comes from outside the core

  logic [NP-1:0] eligible_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        eligible_q[p] <= (p != 0) && (link_i[p].state == LNH_LS_U0) && config_done_i[p];
      end
    end
  end

  // held itp

  lnh_local_hdr_t itp_q;

  always_ff @(posedge clk_i) begin
    if (itp_valid_i) begin
      itp_q <= itp_i;
      itp_q.itp <= 1'b1;
    end
  end

  assign itp_o = itp_q;

  // pending copies and replacement

  logic [NP-1:0] pending_q;
  logic [NP-1:0] pending_d;
  logic [NP-1:0] taken;
  logic [NP-1:0] miss_q;

  // Every valid is low in the cycle of an arrival, so each new copy starts with a rising valid, which is how
  // the scheduler tells it from the one before (two ITPs can carry the same stamp). A copy not taken before
  // that cycle is replaced, also when ITPs arrive in consecutive cycles.
  assign itp_valid_o = pending_q & ~{NP{itp_valid_i}};
  assign taken = itp_valid_o & itp_ready_i;

  always_comb begin
    if (itp_valid_i) begin
      pending_d = eligible_q;
    end else begin
      pending_d = pending_q & ~taken & eligible_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      miss_q    <= '0;
    end else begin
      pending_q <= pending_d;
      miss_q    <= itp_valid_i ? pending_q : '0;
    end
  end

  assign itp_miss_o = miss_q;

`ifndef LNH_NO_SVA
  a_upstream_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !itp_valid_o[0]);
  a_pending_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & ~$past(eligible_q)) == '0);
  a_miss_upstream_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !itp_miss_o[0]);
  a_arrival_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itp_valid_i |-> itp_valid_o == '0);
  a_miss_after_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itp_miss_o != '0 |-> $past(itp_valid_i));
  a_copy_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itp_valid_o != '0 && !itp_valid_i |=> $stable(
      itp_o
  ));
  a_input_is_itp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      itp_valid_i |-> itp_i.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_ITP);
`endif

endmodule
