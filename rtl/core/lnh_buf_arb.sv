module lnh_buf_arb #(
    parameter int unsigned NUM_REQ = 12,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BANK = 0,
    localparam int unsigned IndexWidth = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [   NUM_REQ-1:0] req_i,
    output logic [   NUM_REQ-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_idx_o,
    output logic                  valid_o
);

  // Requester j owns this bank in every cycle t with (t - BANK * Stride) mod NUM_REQ == j, so its
  // owned cycles on consecutive banks are Stride cycles apart and a held request waits at most
  // NUM_REQ - 1 cycles whatever the other requesters do.
  localparam int unsigned Stride = (NUM_REQ + BANKS - 1) / BANKS;
  localparam int unsigned Offset = (BANK * Stride) % NUM_REQ;
  localparam logic [IndexWidth-1:0] OwnerReset = IndexWidth'((NUM_REQ - Offset) % NUM_REQ);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(NUM_REQ - 1);

  // owner of the cycle
  logic [IndexWidth-1:0] owner_q;
  logic owner_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OwnerReset;
    end else begin
      owner_q <= (owner_q == LastIndex) ? '0 : owner_q + 1'b1;
    end
  end

  assign owner_hit = req_i[owner_q];

  // round robin over the cycles the owner leaves
  logic [NUM_REQ-1:0] rr_grant;
  logic [IndexWidth-1:0] rr_idx;
  logic rr_valid;

  lnh_rr_arb #(
      .N(NUM_REQ)
  ) u_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .take_i     (rr_valid && !owner_hit),
      .grant_o    (rr_grant),
      .grant_idx_o(rr_idx),
      .valid_o    (rr_valid)
  );

  always_comb begin
    grant_o = rr_grant;
    grant_idx_o = rr_idx;
    if (owner_hit) begin
      grant_o = '0;
      grant_o[owner_q] = 1'b1;
      grant_idx_o = owner_q;
    end
  end

  assign valid_o = rr_valid;

`ifndef LNH_NO_SVA
  if (BANK >= BANKS || Stride * (BANKS - 1) >= NUM_REQ) begin : g_params
    $error("bank index or bank count does not fit the requester count");
  end

  a_owner_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_q <= LastIndex);
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (grant_o != '0));
  a_grant_is_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_owner_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_hit |-> grant_o[owner_q]);
`endif

endmodule
