module lnh_buf_bank
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_EP = 6,
    parameter int unsigned BANKS  = 2,
    parameter int unsigned BANK   = 0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [2*NUM_EP-1:0]                      req_i,
    input  logic         [  NUM_EP-1:0]                      ahead_i,
    input  logic         [2*NUM_EP-1:0][LNH_POOL_ADDR_W-1:0] addr_i,
    input  lnh_line_t    [  NUM_EP-1:0]                      wdata_i,
    output logic         [2*NUM_EP-1:0]                      grant_o,
    output logic         [  NUM_EP-1:0]                      late_o,
    output logic                                             ret_valid_o,
    output lnh_buf_ret_t                                     ret_o
);

  // requesters 0 to NUM_EP-1 are the writers, the readers follow
  localparam int unsigned NumReq = 2 * NUM_EP;
  localparam int unsigned ReqWidth = $clog2(NumReq);

  // arbitration
  logic [NumReq-1:0] arb_req;
  logic [NumReq-1:0] arb_grant;
  logic [ReqWidth-1:0] grant_idx;
  logic grant_valid;
  logic grant_write;

  lnh_buf_arb #(
      .NUM_REQ(NumReq),
      .BANKS  (BANKS),
      .BANK   (BANK)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .grant_o    (arb_grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  assign grant_write = int'(grant_idx) < NUM_EP;

  logic fwd_valid;
  logic [LNH_EP_W-1:0] fwd_reader;

  // selected access
  logic sel_valid_q;
  logic sel_write_q;
  logic sel_fwd_q;
  logic [LNH_POOL_ADDR_W-1:0] sel_addr_q;
  logic [LNH_EP_W-1:0] sel_reader_q;
  lnh_line_t sel_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_write_q <= 1'b0;
      sel_fwd_q   <= 1'b0;
    end else begin
      sel_valid_q <= grant_valid;
      sel_write_q <= grant_write;
      sel_fwd_q   <= fwd_valid;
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
    if (fwd_valid) begin
      sel_reader_q <= fwd_reader;
    end
  end

  // The slot state shows a write three cycles after its grant, so a reader can still place an ahead
  // request for a line written in one of the two cycles before. Such a request is arbitrated at once
  // as a read instead of waiting for a write that has already passed.
  logic [LNH_POOL_ADDR_W-1:0] write_addr_q;
  logic hold_write_q;
  logic [LNH_POOL_ADDR_W-1:0] hold_addr_q;
  logic [NUM_EP-1:0] late;
  logic [NUM_EP-1:0] waiting;

  // a copy of the write address apart from the ram address, to keep the load on this path small
  always_ff @(posedge clk_i) begin
    if (grant_valid && grant_write) begin
      write_addr_q <= addr_i[grant_idx];
    end
    hold_addr_q <= write_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_write_q <= 1'b0;
    end else begin
      hold_write_q <= sel_valid_q && sel_write_q;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_EP; e++) begin
      late[e] = ahead_i[e] && (
          (sel_valid_q && sel_write_q && (write_addr_q == addr_i[NUM_EP+e])) ||
          (hold_write_q && (hold_addr_q == addr_i[NUM_EP+e])));
    end
  end

  assign waiting = ahead_i & ~late;
  assign arb_req = req_i | {late, {NUM_EP{1'b0}}};
  assign late_o  = late;

  // A reader waiting ahead of the writer for this very line takes it from the write, so a
  // cut-through line costs one bank wait instead of two. When several readers wait for the
  // same line, the lowest takes it and the others are arbitrated as reads from the next cycle.
  logic [NUM_EP-1:0] fwd_match;
  logic [NUM_EP-1:0] fwd_grant;

  // compared against every writer so that the match does not wait for the arbiter
  always_comb begin
    for (int e = 0; e < NUM_EP; e++) begin
      fwd_match[e] = 1'b0;
      for (int w = 0; w < NUM_EP; w++) begin
        if (arb_grant[w] && waiting[e] && addr_i[NUM_EP+e] == addr_i[w]) fwd_match[e] = 1'b1;
      end
    end
    fwd_grant  = fwd_match & (~fwd_match + 1'b1);
    fwd_reader = '0;
    for (int e = 0; e < NUM_EP; e++) begin
      if (fwd_grant[e]) fwd_reader = LNH_EP_W'(e);
    end
  end

  assign fwd_valid = |fwd_match;
  assign grant_o   = arb_grant | {fwd_grant, {NUM_EP{1'b0}}};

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
      .rst_ni (rst_ni),
      .en_i   (sel_valid_q),
      .we_i   (sel_write_q),
      .addr_i (sel_addr_q),
      .wdata_i(wcode),
      .rdata_o(rcode)
  );

  // read data capture, a forwarded write returns its own code word
  logic read_valid_q;
  logic read_fwd_q;
  logic [LNH_EP_W-1:0] read_reader_q;
  logic [LNH_LINE_CODE_W-1:0] fwd_code_q;
  logic raw_valid_q;
  logic [LNH_EP_W-1:0] raw_reader_q;
  logic [LNH_LINE_CODE_W-1:0] raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_fwd_q   <= 1'b0;
      raw_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= sel_valid_q && (!sel_write_q || sel_fwd_q);
      read_fwd_q   <= sel_valid_q && sel_fwd_q;
      raw_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q && (!sel_write_q || sel_fwd_q)) begin
      read_reader_q <= sel_reader_q;
    end
    if (sel_valid_q && sel_fwd_q) begin
      fwd_code_q <= wcode;
    end
    if (read_valid_q) begin
      raw_q        <= read_fwd_q ? fwd_code_q : rcode;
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
      ret_q <= '{reader: raw_reader_q, corr: single, uncorr: double, data: fixed};
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_o = ret_q;

`ifndef LNH_NO_SVA
  // Every arbitrated requester holds its request until granted. Port 0's writer and reader own the bank once
  // in every 4·BANKS cycles, and the others once in every NumReq-2 narrow cycles, which span up to a third more.
  localparam int unsigned UpWait = 4 * BANKS - 1;
  localparam int unsigned OtherWait = NumReq - 2 + (NumReq - 2 + 2) / 3 - 1;

  logic [NumReq-1:0][ReqWidth:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < NumReq; r++) begin
        wait_q[r] <= (arb_req[r] && !grant_o[r]) ? wait_q[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(wait_q[r]) <= ((r == 0 || r == NUM_EP) ? UpWait : OtherWait));
  end
  a_arb_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_grant));
  a_grant_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arb_grant & ~arb_req) == '0);
  a_ahead_not_arbitrated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ahead_i & req_i[2*NUM_EP-1:NUM_EP]) == '0);
  a_one_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fwd_grant));
  a_forward_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> grant_valid && grant_write);
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_q |-> !$isunknown(sel_addr_q));
`endif

endmodule
