module lnh_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    input  logic                               take_i,
    output logic [                      N-1:0] grant_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx_o,
    output logic                               valid_o
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(N - 1);

  logic [IndexWidth-1:0] pointer_q;
  logic [N-1:0] at_or_after_pointer;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick_req;
  logic [N-1:0] lowest_onehot;
  logic [IndexWidth-1:0] lowest_index;

  // requests at or after the pointer take priority
  always_comb begin
    for (int i = 0; i < N; i++) begin
      at_or_after_pointer[i] = (IndexWidth'(i) >= pointer_q);
    end
  end

  assign upper_req = req_i & at_or_after_pointer;
  assign pick_req = (|upper_req) ? upper_req : req_i;

  // lowest set bit
  assign lowest_onehot = pick_req & (~pick_req + 1'b1);

  always_comb begin
    lowest_index = '0;
    for (int i = 0; i < N; i++) begin
      if (lowest_onehot[i]) begin
        lowest_index = lowest_index | IndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && valid_o) begin
      pointer_q <= (lowest_index == LastIndex) ? '0 : lowest_index + 1'b1;
    end
  end

  assign grant_o     = lowest_onehot;
  assign grant_idx_o = lowest_index;
  assign valid_o     = |req_i;

`ifndef LNH_NO_SVA
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (grant_o != '0));
  a_grant_is_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_take_needs_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);
  if (N != 2 ** IndexWidth) begin : g_pointer_bound
    a_pointer_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_q <= LastIndex);
  end
`endif

endmodule
