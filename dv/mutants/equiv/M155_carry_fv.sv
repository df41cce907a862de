module lnh_buf_reader_carry_fv
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter bit LARGE = 1'b0,
    parameter int unsigned ENDPOINT = 0,
    localparam lnh_cfg_t CFG = LARGE ? LNH_CFG_LARGE : LNH_CFG_SMALL,
    localparam int unsigned NS = lnh_num_slots(CFG),
    localparam int unsigned BANKS = int'(CFG.pool_banks)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                down_i,
    input lnh_rd_req_t                                         rd_req_i,
    input logic                                                rd_req_valid_i,
    input logic                                                rd_ready_i,
    input logic                                                rd_abort_i,
    input logic                                                hint_valid_i,
    input logic           [LNH_SLOT_W-1:0]                     hint_slot_i,
    input lnh_slot_stat_t [        NS-1:0]                     stat_i,
    input logic           [        NS-1:0][LNH_LINE_CNT_W-1:0] lines_i,
    input logic           [        NS-1:0][ $clog2(BANKS)-1:0] first_bank_i,
    input logic           [        NS-1:0]                     live_i,
    input lnh_buf_win_t                                        win_i,
    input logic                                                grant_i,
    input logic           [     BANKS-1:0]                     ret_valid_i,
    input lnh_buf_ret_t   [     BANKS-1:0]                     ret_i
);

  logic rd_req_ready;
  lnh_rd_beat_t rd;
  logic rd_valid;
  logic req_valid;
  logic [$clog2(BANKS)-1:0] req_bank;
  logic [LNH_POOL_ADDR_W-1:0] req_addr;
  logic req_ahead;
  logic busy;
  logic start;
  logic [LNH_SLOT_W-1:0] start_slot;
  logic [LNH_SLOT_W-1:0] slot;
  logic uncorr_slot;
  logic ecc_corr;
  logic ecc_uncorr;

  lnh_buf_reader #(
      .ENDPOINT  (ENDPOINT),
      .NUM_SLOTS (NS),
      .BANKS     (BANKS),
      .LINES     (lnh_reader_lines(CFG, ENDPOINT)),
      .BEAT_BYTES((ENDPOINT == 0) ? LNH_BEAT_BYTES : LNH_LANES)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (down_i),
      .rd_req_i      (rd_req_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready),
      .rd_o          (rd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready_i),
      .rd_abort_i    (rd_abort_i),
      .hint_valid_i  (hint_valid_i),
      .hint_slot_i   (hint_slot_i),
      .stat_i        (stat_i),
      .lines_i       (lines_i),
      .first_bank_i  (first_bank_i),
      .live_i        (live_i),
      .win_i         (win_i),
      .req_valid_o   (req_valid),
      .req_bank_o    (req_bank),
      .req_addr_o    (req_addr),
      .req_ahead_o   (req_ahead),
      .grant_i       (grant_i),
      .ret_valid_i   (ret_valid_i),
      .ret_i         (ret_i),
      .busy_o        (busy),
      .start_o       (start),
      .start_slot_o  (start_slot),
      .slot_o        (slot),
      .uncorr_slot_o (uncorr_slot),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The line of each buffer and the read it belongs to, kept as the assertions of lnh_buf_reader keep
  // them. The job reads the reader without its assertions, so they are built again here.
  localparam int unsigned Lines = lnh_reader_lines(CFG, ENDPOINT);

  logic [Lines-1:0][LNH_LINE_IDX_W-1:0] entry_line_q;
  logic [Lines-1:0] entry_read_q;
  logic [Lines-1:0] entry_held_q;
  logic [Lines-1:0] entry_current;
  logic read_q;

  assign entry_current = entry_held_q & ~(entry_read_q ^{Lines{read_q}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_held_q <= '0;
    end else if (dut.halt || (dut.start && !dut.follow)) begin
      entry_held_q <= '0;
    end else begin
      if (dut.consume) entry_held_q[dut.read_ptr_q] <= 1'b0;
      if (dut.take_win || dut.take_pool) entry_held_q[dut.alloc_ptr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else if (dut.start) begin
      read_q <= !read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dut.take_win || dut.take_pool) begin
      entry_line_q[dut.alloc_ptr_q] <= dut.next_line_q[LNH_LINE_IDX_W-1:0];
      entry_read_q[dut.alloc_ptr_q] <= read_q;
    end
  end

  // a_lines_in_stream, a_return_expected, a_window_grows and a_tail_known of lnh_buf_reader, which every
  // simulation of lnh_buf checks
  logic [Lines-1:0] past_end;

  always_comb begin
    for (int i = 0; i < int'(Lines); i++) begin
      past_end[i] = entry_current[i] && (LNH_LEN_W'({entry_line_q[i], 5'd0}) >= dut.end_len);
    end
  end

  always_comb begin
    if (rst_ni && dut.end_known) assume (past_end == '0);
    if (rst_ni && dut.returned) assume (dut.inflight_q != '0);
    if (rst_ni && dut.copy && !dut.take_win) assume (dut.win_fill >= dut.fill_q[dut.bound_ptr_q]);
    if (rst_ni && dut.tail_q) assume (dut.sent_q <= dut.tail_len_q);
  end

  // a pool request still waiting when the next read starts, as M155_reader_fv.sv sets it apart
  logic carried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carried_q <= 1'b0;
    else if (dut.take_pool || !dut.pending_q) carried_q <= 1'b0;
    else if (dut.start) carried_q <= 1'b1;
  end

  always_comb assert (!dut.pending_q || !carried_q);

  // reads that reach the cases above under the assumptions, for the cover job
  logic pooled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pooled_q <= 1'b0;
    else if (dut.start) pooled_q <= 1'b0;
    else if (dut.pending_q && dut.grant_i) pooled_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      cover (dut.emit && dut.beat.last && !dut.tail_q && pooled_q);
      cover (dut.follow);
      cover (dut.emit && dut.beat.last && dut.tail_q && dut.pending_q);
      cover (dut.pending_q && !dut.grant_i && dut.end_known);
    end
  end

  // invariants for the induction
  localparam int unsigned OwnWidth = $clog2(Lines + 1);

  function automatic int unsigned ring_offset(int unsigned index, int unsigned base);
    return (index >= base) ? index - base : index + Lines - base;
  endfunction

  logic [OwnWidth-1:0] current_count;
  logic [OwnWidth-1:0] earlier_count;

  always_comb begin
    current_count = '0;
    earlier_count = '0;
    for (int i = 0; i < int'(Lines); i++) begin
      if (entry_current[i]) current_count = current_count + 1'b1;
      if (entry_held_q[i] && !entry_current[i]) earlier_count = earlier_count + 1'b1;
    end
  end

  // buffer of each line in flight, oldest first
  logic [Lines-1:0][$clog2(Lines)-1:0] inflight_ptr;

  always_comb begin
    for (int m = 0; m < int'(Lines); m++) begin
      inflight_ptr[m] = dut.back_ptr_q[(int'(dut.back_rd_q)+m)%int'(Lines)];
    end
  end

  // lines of the previous read still to leave, from the read position to its end
  logic [LNH_LEN_W-1:0] tail_rest;
  logic [  LNH_LEN_W:0] tail_lines;

  assign tail_rest = dut.tail_len_q - dut.sent_q;
  assign tail_lines = (tail_rest == '0) ? ((dut.sent_q[4:0] != '0) ? 1 : 0) :
      ((dut.tail_len_q + 31) >> 5) - (dut.sent_q >> 5);

  always_comb begin
    if (rst_ni) begin
      assert (int'(dut.read_ptr_q) < int'(Lines));
      assert (int'(dut.alloc_ptr_q) < int'(Lines));
      assert (int'(dut.pending_ptr_q) < int'(Lines));
      assert (int'(dut.bound_ptr_q) < int'(Lines));
      assert (int'(dut.back_wr_q) < int'(Lines));
      assert (int'(dut.back_rd_q) < int'(Lines));
      assert (int'(dut.owned_q) <= int'(Lines));
      assert (int'(dut.inflight_q) <= int'(Lines));
      assert (int'(dut.alloc_ptr_q) == (int'(dut.read_ptr_q) + int'(dut.owned_q)) % int'(Lines));
      assert (int'(dut.back_wr_q) == (int'(dut.back_rd_q) + int'(dut.inflight_q)) % int'(Lines));
      assert (int'(dut.inflight_q) + int'(dut.pending_q) <= int'(Lines));
      assert (!dut.active_q || dut.dropped_q || int'(dut.inflight_q) + int'(dut.pending_q) <= int'(dut.owned_q));
      assert (!dut.ready_q || !dut.active_q);
      assert (!dut.pending_q || (dut.active_q && !dut.dropped_q));
      assert (!carried_q);
      for (int i = 0; i < int'(Lines); i++) begin
        assert (entry_held_q[i] == (ring_offset(i, int'(dut.read_ptr_q)) < int'(dut.owned_q)));
        assert (dut.fill_q[i] <= 6'd32);
        if (entry_held_q[i] && !dut.from_win_q[i]) begin
          assert (dut.fill_q[i] == '0 || dut.fill_q[i] == 6'd32);
        end
        // the lines of the current read end at next_line_q - 1
        if (entry_current[i]) begin
          assert (int'(entry_line_q[i]) + ((ring_offset(int'(dut.alloc_ptr_q), i) == 0) ? int'(Lines) :
                                           ring_offset(int'(dut.alloc_ptr_q), i)) == int'(dut.next_line_q));
        end
        // earlier lines ahead of the current ones
        if (entry_held_q[i] && !entry_current[i]) begin
          assert (ring_offset(i, int'(dut.read_ptr_q)) < int'(earlier_count));
        end
      end
      if (dut.pending_q) begin
        assert (entry_current[dut.pending_ptr_q]);
        assert (entry_line_q[dut.pending_ptr_q] == dut.pending_line_q);
        assert (dut.fill_q[dut.pending_ptr_q] == '0);
        assert (!dut.from_win_q[dut.pending_ptr_q]);
      end
      if (dut.bound_q && dut.active_q) begin
        assert (entry_current[dut.bound_ptr_q]);
        assert (dut.fill_q[dut.bound_ptr_q] < 6'd32);
        assert (dut.from_win_q[dut.bound_ptr_q]);
      end
      // lines granted and not yet back, in the order of the ring
      if (dut.active_q && !dut.dropped_q) begin
        for (int m = 0; m < int'(Lines); m++) begin
          if (m < int'(dut.inflight_q)) begin
            assert (int'(inflight_ptr[m]) < int'(Lines));
            assert (entry_current[inflight_ptr[m]]);
            assert (!dut.from_win_q[inflight_ptr[m]]);
            assert (dut.fill_q[inflight_ptr[m]] == '0);
            if (dut.pending_q) begin
              assert (ring_offset(int'(inflight_ptr[m]), int'(dut.read_ptr_q)) <
                      ring_offset(int'(dut.pending_ptr_q), int'(dut.read_ptr_q)));
            end
          end
          if (m + 1 < int'(dut.inflight_q)) begin
            assert (ring_offset(int'(inflight_ptr[m]), int'(dut.read_ptr_q)) <
                    ring_offset(int'(inflight_ptr[m+1]), int'(dut.read_ptr_q)));
          end
        end
      end
      // the read position
      assert (int'(dut.next_line_q) <= LNH_SLOT_LINES);
      if (dut.active_q && !dut.tail_q) begin
        assert (earlier_count == '0);
        assert (dut.sent_q <= {dut.next_line_q, 5'd0});
        if (dut.owned_q != '0) begin
          assert (entry_line_q[dut.read_ptr_q] == dut.sent_q[LNH_LINE_IDX_W+4:5]);
          assert (dut.from_win_q[dut.read_ptr_q] || dut.fill_q[dut.read_ptr_q] != '0 || dut.sent_q[4:0] == '0);
        end else begin
          assert (dut.sent_q == {dut.next_line_q, 5'd0});
        end
      end
      if (dut.tail_q) begin
        assert (dut.active_q);
        assert (dut.tail_len_q <= LNH_LEN_W'(LNH_SLOT_LINES * LNH_LINE_BYTES));
        assert (int'(current_count) == int'(dut.next_line_q));
        assert (int'(earlier_count) == int'(tail_lines));
        for (int i = 0; i < int'(Lines); i++) begin
          if (entry_held_q[i] && !entry_current[i]) begin
            assert (int'(entry_line_q[i]) ==
                    int'(dut.sent_q[LNH_LINE_IDX_W+4:5]) + ring_offset(i, int'(dut.read_ptr_q)));
          end
        end
      end
    end
  end

endmodule
