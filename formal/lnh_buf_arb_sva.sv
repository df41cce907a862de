module lnh_buf_arb_sva #(
    parameter int unsigned NUM_REQ = 4,
    parameter int unsigned BANKS = 2,
    localparam int unsigned IndexWidth = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   NUM_REQ-1:0] req_i,
    input logic [   NUM_REQ-1:0] grant_o,
    input logic [IndexWidth-1:0] grant_idx_o,
    input logic                  valid_o
);

  // Port 0's writer (requester 0) and reader (NUM_REQ/2) own the bank once in every 4·BANKS cycles.
  // The others own it once in every Others narrow cycles, and at most one cycle in four is wide.
  localparam int unsigned Others = NUM_REQ - 2;
  localparam int unsigned UpBound = 4 * BANKS - 1;
  localparam int unsigned OtherBound = Others + (Others + 2) / 3 - 1;
  localparam int unsigned WaitWidth = $clog2(OtherBound + 2);

  function automatic int unsigned bound_of(int unsigned r);
    return (r == 0 || r == NUM_REQ / 2) ? UpBound : OtherBound;
  endfunction

  // cycles each request has waited without a grant
  logic [NUM_REQ-1:0][WaitWidth-1:0] wait_q;
  logic [NUM_REQ-1:0] index_hit;
  logic grant_single;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if (req_i[r] && !grant_o[r]) begin
          if (wait_q[r] != '1) wait_q[r] <= wait_q[r] + 1'b1;
        end else begin
          wait_q[r] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) index_hit[r] = grant_o[r] && (grant_idx_o == IndexWidth'(r));
  end

  assign grant_single = (grant_o & (grant_o - 1'b1)) == '0;

`ifdef LNH_FORMAL
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    p_wait_bound :
    assert property (@(posedge clk_i) !rst_ni || int'(wait_q[r]) <= bound_of(r));
  end
  p_grant_onehot :
  assert property (@(posedge clk_i) !rst_ni || grant_single);
  p_grant_requested :
  assert property (@(posedge clk_i) !rst_ni || (grant_o & ~req_i) == '0);
  p_grant_when_requested :
  assert property (@(posedge clk_i) !rst_ni || valid_o == (req_i != '0));
  p_grant_every_cycle :
  assert property (@(posedge clk_i) !rst_ni || (req_i == '0) || (grant_o != '0));
  p_grant_index :
  assert property (@(posedge clk_i) !rst_ni || (grant_o == '0) || (index_hit == grant_o));
`else
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q[r]) <= bound_of(r))
    else $error("request %0d waited %0d cycles", r, wait_q[r]);
  end
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_single);
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (req_i != '0));
  a_grant_every_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> grant_o != '0);
  a_grant_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o != '0 |-> index_hit == grant_o);
`endif

endmodule
