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

  // Requester 0 is the writer of port 0 and requester NUM_REQ/2 its reader. Every fourth cycle is
  // a wide cycle, in which the writer owns bank (n mod BANKS) and the reader bank (n + BANKS/2) mod
  // BANKS, n counting the wide cycles. Port 0 therefore owns consecutive banks four cycles apart.
  // The other requesters share the remaining cycles: requester j owns bank b in the narrow cycles
  // v with (v - b * Stride) mod Others == j, v counting the narrow cycles only.
  localparam int unsigned Others = NUM_REQ - 2;
  localparam int unsigned Half = NUM_REQ / 2;
  localparam int unsigned Stride = (Others + BANKS - 1) / BANKS;
  localparam int unsigned Offset = (BANK * Stride) % Others;
  localparam int unsigned OtherWidth = $clog2(Others);
  localparam int unsigned TurnWidth = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam logic [OtherWidth-1:0] OtherReset = OtherWidth'((Others - Offset) % Others);
  localparam logic [OtherWidth-1:0] LastOther = OtherWidth'(Others - 1);
  localparam logic [TurnWidth-1:0] WriterTurn = TurnWidth'(BANK);
  localparam logic [TurnWidth-1:0] ReaderTurn = TurnWidth'((BANK + BANKS - BANKS / 2) % BANKS);
  localparam logic [TurnWidth-1:0] LastTurn = TurnWidth'(BANKS - 1);

  // schedule counters
  logic [1:0] phase_q;
  logic [TurnWidth-1:0] turn_q;
  logic [OtherWidth-1:0] other_q;
  logic wide;

  assign wide = (phase_q == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      turn_q  <= '0;
      other_q <= OtherReset;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (wide) begin
        turn_q <= (turn_q == LastTurn) ? '0 : turn_q + 1'b1;
      end else begin
        other_q <= (other_q == LastOther) ? '0 : other_q + 1'b1;
      end
    end
  end

  // owner of the cycle
  logic [IndexWidth-1:0] owner;
  logic owner_valid;
  logic owner_hit;

  always_comb begin
    owner_valid = 1'b1;
    if (wide) begin
      owner = '0;
      if (turn_q == ReaderTurn) begin
        owner = IndexWidth'(Half);
      end
      owner_valid = (turn_q == WriterTurn) || (turn_q == ReaderTurn);
    end else if (int'(other_q) < Half - 1) begin
      owner = IndexWidth'(other_q) + 1'b1;
    end else begin
      owner = IndexWidth'(other_q) + IndexWidth'(2);
    end
  end

  assign owner_hit = owner_valid && req_i[owner];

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
      grant_o[owner] = 1'b1;
      grant_idx_o = owner;
    end
  end

  assign valid_o = rr_valid;

`ifndef LNH_NO_SVA
  if (BANK >= BANKS || NUM_REQ % 2 != 0 || NUM_REQ < 4 || Stride * (BANKS - 1) >= Others ||
      BANKS % 2 != 0) begin : g_params
    $error("bank index or bank count does not fit the requester count");
  end

  if (Others != 2 ** OtherWidth) begin : g_other_range
    a_other_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) other_q <= LastOther);
  end
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (grant_o != '0));
  a_grant_is_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_owner_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_hit |-> grant_o[owner]);
`endif

endmodule
