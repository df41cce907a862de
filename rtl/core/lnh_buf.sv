module lnh_buf
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter lnh_pkg::lnh_cfg_t CFG = lnh_pkg::LNH_CFG_SMALL,
    localparam int unsigned NP = lnh_num_ports(CFG),
    localparam int unsigned NE = NP + 1,
    localparam int unsigned NS = lnh_num_slots(CFG),
    localparam int unsigned NR = 2 * NP + 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic           [   2:0]                 cut_lines_i,
    input  lnh_bind_t      [NE-1:0]                 bind_i,
    input  logic           [NE-1:0]                 bind_valid_i,
    input  lnh_dpp_beat_t  [NE-1:0]                 dpp_i,
    input  logic           [NE-1:0]                 dpp_valid_i,
    output logic           [NS-1:0]                 slot_free_o,
    output lnh_slot_stat_t [NS-1:0]                 slot_stat_o,
    input  lnh_hs_wr_t                              hs_wr_i,
    input  logic                                    hs_wr_valid_i,
    input  logic           [NE-1:0][LNH_DESC_W-1:0] hs_req_i,
    input  logic           [NE-1:0]                 hs_req_valid_i,
    output logic           [NE-1:0]                 hs_req_ready_o,
    output lnh_hs_rsp_t    [NE-1:0]                 hs_rsp_o,
    output logic           [NE-1:0]                 hs_rsp_valid_o,
    input  lnh_rd_req_t    [NE-1:0]                 rd_req_i,
    input  logic           [NE-1:0]                 rd_req_valid_i,
    output logic           [NE-1:0]                 rd_req_ready_o,
    output lnh_rd_beat_t   [NE-1:0]                 rd_o,
    output logic           [NE-1:0]                 rd_valid_o,
    input  logic           [NE-1:0]                 rd_ready_i,
    input  logic           [NE-1:0]                 rd_abort_i,
    input  logic           [NR-1:0][LNH_DESC_W-1:0] rel_desc_i,
    input  logic           [NR-1:0]                 rel_valid_i,
    input  logic           [NP-1:0]                 port_down_i,
    output logic           [NE-1:0]                 ecc_corr_o,
    output logic           [NE-1:0]                 ecc_uncorr_o
);

  localparam int unsigned Banks = int'(CFG.pool_banks);
  localparam int unsigned BankWidth = $clog2(Banks);

  // The pool sees port down one cycle after the ports, so that no hub link input reaches the slot state or a
  // reader in the cycle it changes. Writers, readers and the slot state all take this copy, so they agree on
  // the cycle in which a bind counts as arriving during port down.
  logic [NE-1:0] down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
    end else begin
      down_q <= {1'b0, port_down_i};
    end
  end

  // writers
  logic [NE-1:0] wr_req;
  logic [NE-1:0][BankWidth-1:0] wr_bank;
  logic [NE-1:0][LNH_POOL_ADDR_W-1:0] wr_addr;
  lnh_line_t [NE-1:0] wr_data;
  logic [NE-1:0] wr_grant;
  logic [NE-1:0] commit_valid;
  lnh_buf_commit_t [NE-1:0] commit;
  logic [NE-1:0] fill_valid;
  logic [NE-1:0][LNH_SLOT_W-1:0] fill_slot;
  logic [NE-1:0][LNH_LEN_W-1:0] fill_bytes;
  lnh_buf_win_t [NE-1:0] win;
  logic [NE-1:0] first_valid;
  logic [NE-1:0][LNH_SLOT_W-1:0] first_slot;
  logic [NE-1:0][BankWidth-1:0] first_bank;

  for (genvar e = 0; e < NE; e++) begin : g_writer
    lnh_buf_writer #(
        .ENDPOINT  (e),
        .NUM_PORTS (NP),
        .BANKS     (Banks),
        .LINES     (lnh_writer_lines(CFG, e)),
        .BEAT_BYTES((e == 0) ? LNH_BEAT_BYTES : LNH_LANES),
        .FIRST_SLOT(lnh_slot_base(CFG, e)),
        .OWN_SLOTS ((e < NP) ? lnh_port_slots(CFG, e) : 1)
    ) u_writer (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .down_i        (down_q[e]),
        .bind_i        (bind_i[e]),
        .bind_valid_i  (bind_valid_i[e]),
        .dpp_i         (dpp_i[e]),
        .dpp_valid_i   (dpp_valid_i[e]),
        .req_valid_o   (wr_req[e]),
        .req_bank_o    (wr_bank[e]),
        .req_addr_o    (wr_addr[e]),
        .wdata_o       (wr_data[e]),
        .grant_i       (wr_grant[e]),
        .commit_valid_o(commit_valid[e]),
        .commit_o      (commit[e]),
        .fill_valid_o  (fill_valid[e]),
        .fill_slot_o   (fill_slot[e]),
        .fill_bytes_o  (fill_bytes[e]),
        .first_valid_o (first_valid[e]),
        .first_slot_o  (first_slot[e]),
        .first_bank_o  (first_bank[e]),
        .win_o         (win[e])
    );
  end

  // bank of line 0 of each slot, from the writer that starts its stream
  logic [NS-1:0][BankWidth-1:0] slot_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_bank_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (first_valid[e]) begin
          slot_bank_q[first_slot[e]] <= first_bank[e];
        end
      end
    end
  end

  // readers
  logic [NE-1:0] rd_bank_req;
  logic [NE-1:0][BankWidth-1:0] rd_bank;
  logic [NE-1:0][LNH_POOL_ADDR_W-1:0] rd_addr;
  logic [NE-1:0] rd_grant;
  logic [NE-1:0] rd_ahead;
  logic [NE-1:0] rd_late;
  logic [NE-1:0] read_busy;
  logic [NE-1:0][LNH_SLOT_W-1:0] read_slot;
  logic [NE-1:0] read_start;
  logic [NE-1:0] hint_valid;
  logic [NS-1:0] slot_live;
  logic [2**LNH_SLOT_W-1:0] live_all;

  assign live_all = (2 ** LNH_SLOT_W)'(slot_live);
  logic [NE-1:0][LNH_SLOT_W-1:0] read_start_slot;
  logic [NE-1:0] read_uncorr;
  logic [NE-1:0] pool_corr;
  logic [NE-1:0] pool_uncorr;
  logic [NS-1:0][LNH_LINE_CNT_W-1:0] lines;
  logic [Banks-1:0] ret_valid;
  lnh_buf_ret_t [Banks-1:0] ret;

  // Each reader sees the window of the writer that owns its slot. The select follows the reader's slot
  // one cycle later and the window is registered once more, so no reader compares against every writer.
  // A window from the wrong writer carries another slot and is ignored.
  lnh_buf_win_t [NE-1:0] win_q;
  logic [NE-1:0][LNH_EP_W-1:0] win_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_sel_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        win_sel_q[e] <= LNH_EP_W'(lnh_slot_owner(CFG, int'(read_slot[e])));
      end
    end
  end

  logic [NE-1:0] win_valid_q;
  lnh_buf_win_t [NE-1:0] win_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) win_valid_q[e] <= win[win_sel_q[e]].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NE; e++) win_q[e] <= win[win_sel_q[e]];
  end

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      win_seen[e] = win_q[e];
      win_seen[e].valid = win_valid_q[e];
    end
  end

  for (genvar e = 0; e < NE; e++) begin : g_reader
    lnh_buf_reader #(
        .ENDPOINT  (e),
        .NUM_SLOTS (NS),
        .BANKS     (Banks),
        .LINES     (lnh_reader_lines(CFG, e)),
        .BEAT_BYTES((e == 0) ? LNH_BEAT_BYTES : LNH_LANES)
    ) u_reader (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .down_i        (down_q[e]),
        .rd_req_i      (rd_req_i[e]),
        .rd_req_valid_i(rd_req_valid_i[e]),
        .rd_req_ready_o(rd_req_ready_o[e]),
        .rd_o          (rd_o[e]),
        .rd_valid_o    (rd_valid_o[e]),
        .rd_ready_i    (rd_ready_i[e]),
        .rd_abort_i    (rd_abort_i[e]),
        .hint_valid_i  (hint_valid[e]),
        .hint_slot_i   (hs_req_i[e][LNH_DESC_W-1:1]),
        .stat_i        (slot_stat_o),
        .lines_i       (lines),
        .first_bank_i  (slot_bank_q),
        .live_i        (slot_live),
        .win_i         (win_seen[e]),
        .req_valid_o   (rd_bank_req[e]),
        .req_bank_o    (rd_bank[e]),
        .req_addr_o    (rd_addr[e]),
        .req_ahead_o   (rd_ahead[e]),
        .grant_i       (rd_grant[e]),
        .ret_valid_i   (ret_valid),
        .ret_i         (ret),
        .busy_o        (read_busy[e]),
        .start_o       (read_start[e]),
        .start_slot_o  (read_start_slot[e]),
        .slot_o        (read_slot[e]),
        .uncorr_slot_o (read_uncorr[e]),
        .ecc_corr_o    (pool_corr[e]),
        .ecc_uncorr_o  (pool_uncorr[e])
    );

    // a primary descriptor read from the header store tells the reader which slot comes next
    assign hint_valid[e] = hs_req_valid_i[e] && hs_req_ready_o[e] && !hs_req_i[e][0] &&
        live_all[hs_req_i[e][LNH_DESC_W-1:1]];
  end

  // pool banks
  logic [Banks-1:0][2*NE-1:0] bank_grant;
  logic [Banks-1:0][  NE-1:0] bank_late;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [2*NE-1:0] req;
    logic [NE-1:0] ahead;
    logic [2*NE-1:0][LNH_POOL_ADDR_W-1:0] addr;

    for (genvar e = 0; e < NE; e++) begin : g_route
      assign req[e] = wr_req[e] && (wr_bank[e] == BankWidth'(b));
      assign req[NE+e] = rd_bank_req[e] && !rd_ahead[e] && (rd_bank[e] == BankWidth'(b));
      assign ahead[e] = rd_bank_req[e] && rd_ahead[e] && (rd_bank[e] == BankWidth'(b));
      assign addr[e] = wr_addr[e];
      assign addr[NE+e] = rd_addr[e];
    end

    lnh_buf_bank #(
        .NUM_EP(NE),
        .BANKS (Banks),
        .BANK  (b)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req),
        .ahead_i    (ahead),
        .addr_i     (addr),
        .wdata_i    (wr_data),
        .grant_o    (bank_grant[b]),
        .late_o     (bank_late[b]),
        .ret_valid_o(ret_valid[b]),
        .ret_o      (ret[b])
    );
  end

  always_comb begin
    wr_grant = '0;
    rd_grant = '0;
    rd_late  = '0;
    for (int b = 0; b < Banks; b++) begin
      wr_grant = wr_grant | bank_grant[b][NE-1:0];
      rd_grant = rd_grant | bank_grant[b][2*NE-1:NE];
      rd_late  = rd_late | bank_late[b];
    end
  end

  // slot state
  lnh_buf_slots #(
      .NUM_PORTS  (NP),
      .NUM_SLOTS  (NS),
      .NUM_REL    (NR),
      .PORT0_SLOTS(lnh_port_slots(CFG, 0))
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cut_lines_i      (cut_lines_i),
      .bind_i           (bind_i),
      .bind_valid_i     (bind_valid_i),
      .commit_i         (commit),
      .commit_valid_i   (commit_valid),
      .fill_valid_i     (fill_valid),
      .fill_slot_i      (fill_slot),
      .fill_bytes_i     (fill_bytes),
      .hs_wr_slot_i     (hs_wr_i.slot),
      .hs_wr_copy_i     (hs_wr_i.copy),
      .hs_wr_valid_i    (hs_wr_valid_i),
      .rel_desc_i       (rel_desc_i),
      .rel_valid_i      (rel_valid_i),
      .port_down_i      (down_q[NP-1:0]),
      .read_busy_i      (read_busy),
      .read_slot_i      (read_slot),
      .read_start_i     (read_start),
      .read_start_slot_i(read_start_slot),
      .read_uncorr_i    (read_uncorr),
      .slot_stat_o      (slot_stat_o),
      .lines_o          (lines),
      .slot_free_o      (slot_free_o),
      .slot_live_o      (slot_live)
  );

  // header store
  logic [NE-1:0] hs_corr;
  logic [NE-1:0] hs_uncorr;

  lnh_buf_hstore #(
      .NUM_EP   (NE),
      .NUM_SLOTS(NS)
  ) u_hstore (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hs_wr_slot_i  (hs_wr_i.slot),
      .hs_wr_entry_i (hs_wr_i.entry),
      .hs_wr_valid_i (hs_wr_valid_i),
      .hs_req_i      (hs_req_i),
      .hs_req_valid_i(hs_req_valid_i),
      .hs_req_ready_o(hs_req_ready_o),
      .hs_rsp_o      (hs_rsp_o),
      .hs_rsp_valid_o(hs_rsp_valid_o),
      .ecc_corr_o    (hs_corr),
      .ecc_uncorr_o  (hs_uncorr)
  );

  // ecc events
  logic [NE-1:0] ecc_corr_q;
  logic [NE-1:0] ecc_uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q   <= '0;
      ecc_uncorr_q <= '0;
    end else begin
      ecc_corr_q   <= pool_corr | hs_corr;
      ecc_uncorr_q <= pool_uncorr | hs_uncorr;
    end
  end

  assign ecc_corr_o   = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;

`ifndef LNH_NO_SVA
  if (Banks < 2 || (Banks & (Banks - 1)) != 0) begin : g_banks_pow2
    $error("pool banks must be a power of two of at least two");
  end
  if (NS * LNH_SLOT_LINES > Banks * LNH_BANK_LINES) begin : g_pool_size
    $error("slots do not fit the pool");
  end
  if (NE > 2 ** LNH_EP_W) begin : g_ep_width
    $error("endpoint count exceeds the endpoint field");
  end

  // pool lines written since the bind of their slot, from the write grants
  logic [Banks*LNH_BANK_LINES-1:0] written_q;
  logic [NE-1:0][LNH_POOL_ADDR_W+BankWidth-1:0] rd_line;

  always_comb begin
    for (int e = 0; e < NE; e++) rd_line[e] = {rd_addr[e], rd_bank[e]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (bind_valid_i[e] && bind_i[e].accept) begin
          written_q[int'(bind_i[e].slot)*LNH_SLOT_LINES+:LNH_SLOT_LINES] <= '0;
        end
        if (wr_grant[e]) begin
          written_q[{wr_addr[e], wr_bank[e]}] <= 1'b1;
        end
      end
    end
  end

  // a full line a reader took from the window equals the line its writer stores in the pool
  for (genvar e = 0; e < NE; e++) begin : g_window_check
    for (genvar w = 0; w < NE; w++) begin : g_writer
      for (genvar i = 0; i < lnh_reader_lines(CFG, e); i++) begin : g_line
        logic [LNH_SLOT_W-1:0] slot;
        logic [LNH_LINE_IDX_W-1:0] line;
        logic [LNH_POOL_ADDR_W-1:0] line_addr;
        logic [BankWidth-1:0] line_bank;
        logic same_line;

        assign slot = g_reader[e].u_reader.entry_slot_q[i];
        assign line = g_reader[e].u_reader.entry_line_q[i];
        assign line_addr = LNH_POOL_ADDR_W'({slot, line} >> BankWidth);
        assign line_bank = slot_bank_q[slot] + BankWidth'(line);
        assign same_line = wr_addr[w] == line_addr && wr_bank[w] == line_bank;

        a_window_as_pool :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            wr_grant[w] && g_reader[e].u_reader.active_q && g_reader[e].u_reader.entry_current[i] &&
            g_reader[e].u_reader.from_win_q[i] &&
            g_reader[e].u_reader.fill_q[i] == 6'd32 && same_line
            |-> g_reader[e].u_reader.line_q[i] == wr_data[w]);
        c_window_as_pool :
        cover property (@(posedge clk_i) disable iff (!rst_ni)
            wr_grant[w] && g_reader[e].u_reader.active_q && g_reader[e].u_reader.entry_current[i] &&
            g_reader[e].u_reader.from_win_q[i] &&
            g_reader[e].u_reader.fill_q[i] == 6'd32 && same_line);
      end
    end
  end

  // A port withdraws a request only at its own port down, which it sees a cycle before the pool. It sends
  // no bind or beat in the cycle its link comes up, which the pool still takes for port down.
  logic [NE-1:0] port_down;

  assign port_down = {1'b0, port_down_i};

  for (genvar p = 0; p < NP; p++) begin : g_down_checks
    a_quiet_at_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        down_q[p] && !port_down_i[p] |-> !bind_valid_i[p] && !dpp_valid_i[p]);
  end

  for (genvar e = 0; e < NE; e++) begin : g_handshake
    // a reader never waits ahead for a line whose write was granted in an earlier cycle, and
    // reads from the bank only lines already written
    a_ahead_unwritten :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_bank_req[e] && rd_ahead[e] && !rd_late[e] |-> !written_q[rd_line[e]]);
    a_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_bank_req[e] && (!rd_ahead[e] || rd_late[e]) |-> written_q[rd_line[e]]);
    a_rd_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_i[e] && !rd_req_ready_o[e] && !port_down[e] |=> port_down[e] ||
        (rd_req_valid_i[e] && $stable(
        rd_req_i[e]
    )));
  end
`endif

endmodule
