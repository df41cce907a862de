module lnh_buf_bank
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_EP = 6
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [2*NUM_EP-1:0]                      req_i,
    input  logic         [2*NUM_EP-1:0][LNH_POOL_ADDR_W-1:0] addr_i,
    input  lnh_line_t    [  NUM_EP-1:0]                      wdata_i,
    output logic         [2*NUM_EP-1:0]                      grant_o,
    output logic                                             ret_valid_o,
    output lnh_buf_ret_t                                     ret_o
);

  // requesters 0 to NUM_EP-1 are the writers, the readers follow
  localparam int unsigned NumReq = 2 * NUM_EP;
  localparam int unsigned ReqWidth = $clog2(NumReq);

  // arbitration
  logic [ReqWidth-1:0] grant_idx;
  logic grant_valid;
  logic grant_write;

  lnh_rr_arb #(
      .N(NumReq)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .take_i     (grant_valid),
      .grant_o    (grant_o),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  assign grant_write = int'(grant_idx) < NUM_EP;

  // selected access
  logic sel_valid_q;
  logic sel_write_q;
  logic [LNH_POOL_ADDR_W-1:0] sel_addr_q;
  logic [LNH_EP_W-1:0] sel_reader_q;
  lnh_line_t sel_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_write_q <= 1'b0;
    end else begin
      sel_valid_q <= grant_valid;
      sel_write_q <= grant_write;
    end
  end

  always_ff @(posedge clk_i) begin
    sel_addr_q <= addr_i[grant_idx];
    if (grant_valid && grant_write) begin
      sel_data_q <= wdata_i[grant_idx];
    end
    if (grant_valid && !grant_write) begin
      sel_reader_q <= LNH_EP_W'(int'(grant_idx) - NUM_EP);
    end
  end

  // ram access
  logic [LNH_LINE_CODE_W-1:0] wcode;
  logic [LNH_LINE_CODE_W-1:0] rcode;

  for (genvar w = 0; w < LNH_WORDS_PER_LINE; w++) begin : g_enc
    lnh_secded_enc u_enc (
        .data_i(sel_data_q[64*w+:64]),
        .code_o(wcode[72*w+:72])
    );
  end

  lnh_ram_1p #(
      .WIDTH(LNH_LINE_CODE_W),
      .DEPTH(LNH_BANK_LINES)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (sel_valid_q),
      .we_i   (sel_write_q),
      .addr_i (sel_addr_q),
      .wdata_i(wcode),
      .rdata_o(rcode)
  );

  // read data capture
  logic read_valid_q;
  logic [LNH_EP_W-1:0] read_reader_q;
  logic raw_valid_q;
  logic [LNH_EP_W-1:0] raw_reader_q;
  logic [LNH_LINE_CODE_W-1:0] raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      raw_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= sel_valid_q && !sel_write_q;
      raw_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q && !sel_write_q) begin
      read_reader_q <= sel_reader_q;
    end
    if (read_valid_q) begin
      raw_q        <= rcode;
      raw_reader_q <= read_reader_q;
    end
  end

  // correction
  lnh_line_t fixed;
  logic [LNH_WORDS_PER_LINE-1:0] single;
  logic [LNH_WORDS_PER_LINE-1:0] double;

  for (genvar w = 0; w < LNH_WORDS_PER_LINE; w++) begin : g_dec
    lnh_secded_dec u_dec (
        .code_i  (raw_q[72*w+:72]),
        .data_o  (fixed[64*w+:64]),
        .single_o(single[w]),
        .double_o(double[w])
    );
  end

  logic ret_valid_q;
  lnh_buf_ret_t ret_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_valid_q) begin
      ret_q <= '{reader: raw_reader_q, corr: |single, uncorr: |double, data: fixed};
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_o = ret_q;

`ifndef LNH_NO_SVA
  // every requester holds its request until granted, so a full round of the
  // arbiter bounds the wait
  logic [NumReq-1:0][ReqWidth:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < NumReq; r++) begin
        wait_q[r] <= (req_i[r] && !grant_o[r]) ? wait_q[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q[r]) < NumReq);
  end
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_q |-> !$isunknown(sel_addr_q));
`endif

endmodule
