module lnh_buf_hstore
  import lnh_pkg::*;
#(
    parameter int unsigned NUM_EP = 6,
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [LNH_SLOT_W-1:0]                 hs_wr_slot_i,
    input  lnh_hentry_t                                  hs_wr_entry_i,
    input  logic                                         hs_wr_valid_i,
    input  logic        [    NUM_EP-1:0][LNH_DESC_W-1:0] hs_req_i,
    input  logic        [    NUM_EP-1:0]                 hs_req_valid_i,
    output logic        [    NUM_EP-1:0]                 hs_req_ready_o,
    output lnh_hs_rsp_t [    NUM_EP-1:0]                 hs_rsp_o,
    output logic        [    NUM_EP-1:0]                 hs_rsp_valid_o,
    output logic        [    NUM_EP-1:0]                 ecc_corr_o,
    output logic        [    NUM_EP-1:0]                 ecc_uncorr_o
);

  localparam int unsigned EntryWidth = $bits(lnh_hentry_t);
  localparam int unsigned DataWidth = 128;
  localparam int unsigned CodeWidth = 144;
  localparam int unsigned AddrWidth = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned EpWidth = $clog2(NUM_EP);

  // write side
  logic [DataWidth-1:0] wdata;
  logic [CodeWidth-1:0] wcode;

  assign wdata = DataWidth'(hs_wr_entry_i);

  for (genvar w = 0; w < 2; w++) begin : g_enc
    lnh_secded_enc u_enc (
        .data_i(wdata[64*w+:64]),
        .code_o(wcode[72*w+:72])
    );
  end

  // ready is granted a cycle ahead to one waiting requester, so the response
  // latency stays fixed and no input reaches ready combinationally.
  logic [NUM_EP-1:0] ready_q;
  logic [NUM_EP-1:0] accept;
  logic [NUM_EP-1:0] waiting;
  logic [NUM_EP-1:0] next_grant;
  logic [EpWidth-1:0] next_idx;
  logic next_valid;
  logic [EpWidth-1:0] ready_idx_q;

  assign accept  = hs_req_valid_i & ready_q;
  assign waiting = hs_req_valid_i & ~accept;

  lnh_rr_arb #(
      .N(NUM_EP)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (waiting),
      .take_i     (next_valid),
      .grant_o    (next_grant),
      .grant_idx_o(next_idx),
      .valid_o    (next_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= '0;
      ready_idx_q <= '0;
    end else begin
      ready_q     <= next_grant;
      ready_idx_q <= next_idx;
    end
  end

  // read pipeline
  logic [AddrWidth-1:0] raddr;
  logic [CodeWidth-1:0] rcode;

  assign raddr = AddrWidth'(hs_req_i[ready_idx_q][LNH_DESC_W-1:1]);

  lnh_ram_1r1w #(
      .WIDTH(CodeWidth),
      .DEPTH(NUM_SLOTS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hs_wr_valid_i),
      .waddr_i(AddrWidth'(hs_wr_slot_i)),
      .wdata_i(wcode),
      .re_i   (|accept),
      .raddr_i(raddr),
      .rdata_o(rcode)
  );

  logic read_valid_q;
  logic [EpWidth-1:0] read_idx_q;
  logic code_valid_q;
  logic [EpWidth-1:0] code_idx_q;
  logic [CodeWidth-1:0] code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      code_valid_q <= 1'b0;
    end else begin
      read_valid_q <= |accept;
      code_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|accept) begin
      read_idx_q <= ready_idx_q;
    end
    if (read_valid_q) begin
      code_q     <= rcode;
      code_idx_q <= read_idx_q;
    end
  end

  // the padding above the entry is stored but never read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DataWidth-1:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] single;
  logic [1:0] double;

  for (genvar w = 0; w < 2; w++) begin : g_dec
    lnh_secded_dec u_dec (
        .code_i  (code_q[72*w+:72]),
        .data_o  (rdata[64*w+:64]),
        .single_o(single[w]),
        .double_o(double[w])
    );
  end

  // response
  lnh_hs_rsp_t rsp_q;
  logic [NUM_EP-1:0] rsp_valid_q;
  logic [NUM_EP-1:0] corr_q;
  logic [NUM_EP-1:0] uncorr_q;
  logic [NUM_EP-1:0] target;

  assign target = code_valid_q ? NUM_EP'(1) << code_idx_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      corr_q      <= '0;
      uncorr_q    <= '0;
    end else begin
      rsp_valid_q <= target;
      corr_q      <= (|single) ? target : '0;
      uncorr_q    <= (|double) ? target : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (code_valid_q) begin
      rsp_q <= '{entry: lnh_hentry_t'(rdata[EntryWidth-1:0]), bad: |double};
    end
  end

  assign hs_req_ready_o = ready_q;
  assign hs_rsp_o       = {NUM_EP{rsp_q}};
  assign hs_rsp_valid_o = rsp_valid_q;
  assign ecc_corr_o     = corr_q;
  assign ecc_uncorr_o   = uncorr_q;

`ifndef LNH_NO_SVA
  if (EntryWidth > DataWidth) begin : g_entry_fits
    $error("header store entry does not fit two secded words");
  end
  if (LNH_HS_LATENCY != 3) begin : g_latency
    $error("header store pipeline is built for a latency of three");
  end

  a_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ready_q));
  a_one_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(accept));
  a_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |accept |-> ##LNH_HS_LATENCY hs_rsp_valid_o == $past(
      accept, LNH_HS_LATENCY
  ));
  a_req_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |accept |-> int'(hs_req_i[ready_idx_q][LNH_DESC_W-1:1]) < NUM_SLOTS);
  a_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hs_wr_valid_i |-> int'(hs_wr_slot_i) < NUM_SLOTS);
  for (genvar e = 0; e < NUM_EP; e++) begin : g_req
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hs_req_valid_i[e] && !hs_req_ready_o[e] |=> hs_req_valid_i[e] && $stable(
        hs_req_i[e]
    ));
  end
`endif

endmodule
