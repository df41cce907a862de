module lnh_buf_arb_fv #(
    parameter int unsigned NUM_REQ = 4,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BANK = 0,
    localparam int unsigned IndexWidth = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NUM_REQ-1:0] want_i
);

  // a requester raises its request at will and holds it until granted
  logic [NUM_REQ-1:0] held_q;
  logic [NUM_REQ-1:0] req;
  logic [NUM_REQ-1:0] grant;
  logic [IndexWidth-1:0] grant_idx;
  logic grant_valid;

  assign req = held_q | want_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= req & ~grant;
    end
  end

  lnh_buf_arb #(
      .NUM_REQ(NUM_REQ),
      .BANKS  (BANKS),
      .BANK   (BANK)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  lnh_buf_arb_sva #(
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
`endif

endmodule
