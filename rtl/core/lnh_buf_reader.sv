module lnh_buf_reader
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned BANKS = 2,
    parameter int unsigned LINES = 3,
    parameter int unsigned BEAT_BYTES = LNH_LANES
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     down_i,
    input  lnh_rd_req_t                                              rd_req_i,
    input  logic                                                     rd_req_valid_i,
    output logic                                                     rd_req_ready_o,
    output lnh_rd_beat_t                                             rd_o,
    output logic                                                     rd_valid_o,
    input  logic                                                     rd_ready_i,
    input  logic                                                     rd_abort_i,
    input  logic                                                     hint_valid_i,
    input  logic           [     LNH_SLOT_W-1:0]                     hint_slot_i,
    input  lnh_slot_stat_t [      NUM_SLOTS-1:0]                     stat_i,
    input  logic           [      NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_i,
    input  logic           [      NUM_SLOTS-1:0][ $clog2(BANKS)-1:0] first_bank_i,
    input  logic           [      NUM_SLOTS-1:0]                     live_i,
    input  lnh_buf_win_t                                             win_i,
    output logic                                                     req_valid_o,
    output logic           [  $clog2(BANKS)-1:0]                     req_bank_o,
    output logic           [LNH_POOL_ADDR_W-1:0]                     req_addr_o,
    output logic                                                     req_ahead_o,
    input  logic                                                     grant_i,
    input  logic           [          BANKS-1:0]                     ret_valid_i,
    input  lnh_buf_ret_t   [          BANKS-1:0]                     ret_i,
    output logic                                                     busy_o,
    output logic                                                     start_o,
    output logic           [     LNH_SLOT_W-1:0]                     start_slot_o,
    output logic           [     LNH_SLOT_W-1:0]                     slot_o,
    output logic                                                     uncorr_slot_o,
    output logic                                                     ecc_corr_o,
    output logic                                                     ecc_uncorr_o
);

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned PtrWidth = $clog2(LINES);
  localparam int unsigned OwnWidth = $clog2(LINES + 1);
  localparam int unsigned FillWidth = 6;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(LINES - 1);
  localparam logic [LNH_LEN_W-1:0] BeatBytes = LNH_LEN_W'(BEAT_BYTES);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned BeatIdxWidth = $clog2(LNH_LINE_BYTES / BEAT_BYTES);
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(LNH_LINE_BYTES / BEAT_BYTES - 1);
  localparam logic [LNH_LEN_W-1:0] GateBytes = LNH_LEN_W'(LNH_CUT_GATE_BYTES);
  localparam logic [FillWidth-1:0] FullFill = FillWidth'(LNH_LINE_BYTES);
  localparam int unsigned SpecTimerW = 7;
  localparam int unsigned StallCycles = 4;
  localparam bit HintBehind = ENDPOINT == 0;

  logic stop;
  logic start;
  logic follow;
  logic follow_ok;
  logic req_start;
  logic hint_start;
  logic hint_whole;
  logic hint_follow;
  logic confirm;
  logic spec_drop;
  logic tail_on;
  logic drop_behind;
  logic halt;
  logic ecc_owed;
  logic [LNH_SLOT_W-1:0] start_slot;

  lnh_rd_req_t request;

  assign request = rd_req_i;

  // read state
  logic active_q;
  logic [LNH_SLOT_W-1:0] slot_q;
  logic snap_ok_q;
  logic ready_q;
  logic spec_q;
  logic [SpecTimerW-1:0] spec_timer_q;
  logic [LNH_LEN_W-1:0] req_len_q;

  // the previous read, still sending its last lines
  logic tail_q;
  logic [LNH_LEN_W-1:0] tail_len_q;
  logic tail_bad_q;

  // an early start behind that read, given up, and a pick that went by while the reader was busy
  logic dropped_q;
  logic passed_q;

  // slot snapshot, one cycle behind the slot state
  logic [LNH_LINE_CNT_W-1:0] snap_lines_q;
  logic snap_closed_q;
  logic snap_bad_q;
  logic [LNH_LEN_W-1:0] snap_len_q;
  logic snap_live_q;
  logic snap_begun_q;
  logic [BankWidth-1:0] snap_bank_q;
  logic [2**LNH_SLOT_W-1:0] live_all;

  assign live_all = (2 ** LNH_SLOT_W)'(live_i);

  // only read while snap_ok_q is set
  always_ff @(posedge clk_i) begin
    snap_lines_q  <= lines_i[slot_q];
    snap_closed_q <= stat_i[slot_q].closed;
    snap_bad_q    <= stat_i[slot_q].bad;
    snap_len_q    <= stat_i[slot_q].len;
    snap_live_q   <= live_all[slot_q];
    snap_begun_q  <= stat_i[slot_q].begun;
    snap_bank_q   <= first_bank_i[slot_q];
  end

  // An idle reader starts on the slot whose header its scheduler has just picked, so that the
  // first lines are fetched while the header travels to the framer. Nothing leaves until the
  // framer asks for that slot. Another request, a slot without data or a time-out gives it up.
  assign stop = rd_abort_i || down_i;
  assign confirm = spec_q && rd_req_valid_i && (rd_req_i.slot == slot_q) && !stop;
  assign req_start = rd_req_valid_i && (ready_q || follow_ok);
  assign start = req_start || hint_start;
  assign start_slot = req_start ? request.slot : hint_slot_i;
  assign spec_drop = spec_q && !confirm && (rd_req_valid_i || (spec_timer_q == '1) ||
      (snap_ok_q && (!snap_live_q || (snap_closed_q && (snap_len_q == '0)))));

  // At endpoint 0 a pick also starts the reader early behind a read that has all its lines, when the picked
  // slot is closed with data and no earlier pick went by unseen, so that the framer will ask for this slot
  // next. The framer's request takes its place at a mismatch.
  assign hint_whole = stat_i[hint_slot_i].closed && (stat_i[hint_slot_i].len != '0);
  assign hint_follow = HintBehind && hint_valid_i && follow_ok && hint_whole && !passed_q && !ecc_owed &&
      !rd_req_valid_i;
  assign hint_start = (hint_valid_i && ready_q && !rd_req_valid_i && !down_i) || hint_follow;
  assign follow = (req_start && !ready_q) || hint_follow;

  // window of the writer that owns the slot
  // The window is trusted once the slot state shows this stream begun, because begun comes from the same
  // writer registers as the window, and a slot is never bound again while it is read. Until then the
  // window may still show an earlier stream of the slot.
  logic trust;
  logic win_match;
  logic [FillWidth-1:0] win_fill;

  assign trust = snap_ok_q && (snap_begun_q || (snap_len_q != '0));
  assign win_match = active_q && trust && win_i.valid && (win_i.slot == slot_q);
  assign win_fill = (win_i.bytes[LNH_LEN_W-1:5] != {1'b0, win_i.line}) ? FullFill :
      {1'b0, win_i.bytes[4:0]};

  // end of the stream, from the slot state once closed or from the window as soon as the last beat is in
  logic end_q;
  logic [LNH_LEN_W-1:0] end_len_q;
  logic end_bad_q;
  logic end_known;
  logic [LNH_LEN_W-1:0] end_len;
  logic end_bad;

  assign end_known = snap_ok_q && (end_q || snap_closed_q);
  assign end_len   = end_q ? end_len_q : snap_len_q;
  assign end_bad   = (end_q && end_bad_q) || (snap_closed_q && snap_bad_q);

  // line buffers, each filled from one source: the pool or the window
  lnh_line_t [LINES-1:0] line_q;
  logic [LINES-1:0][FillWidth-1:0] fill_q;
  logic [LINES-1:0] from_win_q;
  logic [LINES-1:0][LNH_WORDS_PER_LINE-1:0] held_q;
  logic [PtrWidth-1:0] alloc_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] second_ptr;
  logic [OwnWidth-1:0] owned_q;
  logic [LNH_LINE_CNT_W-1:0] next_line_q;
  logic [LNH_LEN_W-1:0] next_first;
  logic uncorr_seen_q;

  // end of the read at the output, the previous one while it still sends
  logic out_known;
  logic [LNH_LEN_W-1:0] out_len;
  logic out_bad;

  assign out_known = tail_q || end_known;
  assign out_len   = tail_q ? tail_len_q : end_len;
  assign out_bad   = tail_q ? tail_bad_q : (end_bad || uncorr_seen_q);

  // the line bound to the window
  logic bound_q;
  logic [PtrWidth-1:0] bound_ptr_q;
  logic [LNH_LINE_IDX_W-1:0] bound_line_q;
  logic win_seen_q;
  logic [LNH_LINE_CNT_W-1:0] win_first_q;
  logic [LNH_LINE_CNT_W-1:0] pool_in_q;

  // pool requests, one waiting for a grant at a time, and the entries of the lines on their way back
  logic pending_q;
  logic [LNH_LINE_IDX_W-1:0] pending_line_q;
  logic [PtrWidth-1:0] pending_ptr_q;
  logic [OwnWidth-1:0] inflight_q;
  logic [LINES-1:0][PtrWidth-1:0] back_ptr_q;
  logic [PtrWidth-1:0] back_wr_q;
  logic [PtrWidth-1:0] back_rd_q;
  logic ahead;
  logic consume;
  logic [BANKS-1:0] ret_hit;
  logic returned;
  logic keep;
  lnh_line_t ret_data;
  logic ret_corr;
  logic ret_uncorr;
  logic [LNH_WORDS_PER_LINE-1:0] ret_word_corr;
  logic [LNH_WORDS_PER_LINE-1:0] ret_word_uncorr;

  always_comb begin
    ret_data        = '0;
    ret_word_corr   = '0;
    ret_word_uncorr = '0;
    for (int b = 0; b < BANKS; b++) begin
      ret_hit[b] = ret_valid_i[b] && (ret_i[b].reader == LNH_EP_W'(ENDPOINT));
      if (ret_hit[b]) begin
        ret_data        = ret_i[b].data;
        ret_word_corr   = ret_i[b].corr;
        ret_word_uncorr = ret_i[b].uncorr;
      end
    end
  end

  assign returned = |ret_hit;
  assign keep = returned && active_q && !halt && !dropped_q && !drop_behind;

  // The next line comes from the window while the writer holds it open. A line the writer has completed
  // before the reader could take it is read from the pool, where the bank hands it over at its write if
  // that is still to come. Lines of a closed slot are all in the pool. An empty last beat opens a window
  // line past the end, which is never taken, so that no buffer holds it when the next read follows.
  logic can_take;
  logic win_here;
  logic line_complete;
  logic take_win;
  logic take_pool;
  logic lines_done;

  assign next_first = {next_line_q, 5'd0};
  assign lines_done = end_known && (next_first >= end_len);
  assign can_take = active_q && snap_ok_q && !halt && !dropped_q && !drop_behind && (int'(owned_q) < LINES) &&
      !lines_done &&
      (int'(next_line_q) < LNH_SLOT_LINES);
  assign win_here = win_match && !snap_closed_q && ({1'b0, win_i.line} == next_line_q);
  assign line_complete = (snap_closed_q && (next_line_q < snap_lines_q)) ||
      (!snap_closed_q && (snap_len_q >= next_first + LNH_LEN_W'(LNH_LINE_BYTES))) ||
      (win_match && ({1'b0, win_i.line} > next_line_q));
  assign take_win = can_take && win_here && !bound_q && (win_fill != '0);
  assign ahead = pending_q && ({1'b0, pending_line_q} >= snap_lines_q);
  assign take_pool = can_take && !win_here && line_complete && (!pending_q || grant_i);

  // the bound line follows the window until it is full or the stream ends
  logic copy;
  logic [PtrWidth-1:0] copy_ptr;
  logic copy_done;

  assign copy = take_win || (bound_q && win_match && (win_i.line == bound_line_q) && !halt);
  assign copy_ptr = take_win ? alloc_ptr_q : bound_ptr_q;
  assign copy_done = copy && ((win_fill == FullFill) || win_i.ended);

  logic [PtrWidth-1:0] back_ptr;

  assign back_ptr = back_ptr_q[back_rd_q];

  // codewords that hold bytes of the stream
  // Errors in the codewords of the last line past the end are dropped, because those bytes are never sent.
  // A line taken before the end is known is full.
  logic [LNH_WORDS_PER_LINE-1:0] next_held;

  always_comb begin
    for (int w = 0; w < LNH_WORDS_PER_LINE; w++) begin
      next_held[w] = !end_known || (end_len > {next_line_q, 2'(w), 3'd0});
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_win || take_pool) begin
      held_q[alloc_ptr_q] <= next_held;
    end
  end

  assign ret_corr   = |(ret_word_corr & held_q[back_ptr]);
  assign ret_uncorr = |(ret_word_uncorr & held_q[back_ptr]);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LINES; i++) begin
      if (copy && (copy_ptr == PtrWidth'(i))) begin
        line_q[i] <= win_i.data;
      end else if (keep && (back_ptr == PtrWidth'(i))) begin
        line_q[i] <= ret_data;
      end
    end
  end

  // beat assembly
  logic [LNH_LEN_W-1:0] sent_q;
  logic [LNH_LEN_W-1:0] later_q;
  logic [LNH_LEN_W-1:0] remaining;
  logic [4:0] offset;
  logic [BeatIdxWidth-1:0] word;
  logic [1:0] codeword;
  logic [FillWidth-1:0] head_fill;
  logic is_last;
  logic drained;
  logic have_word;
  logic have_tail;
  logic more_known;
  logic not_last_ok;
  logic beat_ok;
  logic emit;
  logic out_ready;
  lnh_rd_beat_t beat;
  logic [$clog2(3)-1:0] out_count;

  // A first beat leaves once the writer has taken in the start threshold, or the DPP has ended, and the
  // lines ahead of it cannot fall behind: every pool line before the first window line is buffered, or,
  // without a window line, the first two lines are.
  logic gate_ok;
  logic all_in;
  logic two_in;
  logic start_ok;
  logic first_ok;

  assign second_ptr = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
  assign offset = sent_q[4:0];
  assign word = sent_q[4:BeatShift];
  assign codeword = sent_q[4:3];
  assign head_fill = fill_q[read_ptr_q];
  assign remaining = out_len - sent_q;
  assign is_last = out_known && (remaining <= BeatBytes);
  assign drained = out_known && (remaining == '0);
  assign have_word = (owned_q != '0) && (head_fill >= {1'b0, offset} + FillWidth'(BEAT_BYTES));
  assign have_tail = drained || ((owned_q != '0) && (head_fill >= {1'b0, offset} + FillWidth'(remaining)));

  // A beat without last must not be the final one, because the framer checks it against the Length
  // replica. It goes once the writer has taken in a later byte, or the length of the request, which the
  // framer gives from the replica, shows more to come. A request without a length leaves the end to last.
  assign more_known = (win_match && (win_i.bytes >= later_q)) ||
      (!snap_closed_q && (snap_len_q >= later_q));
  assign not_last_ok = out_known || more_known || (req_len_q == '0) || (sent_q + BeatBytes < req_len_q);
  assign beat_ok = is_last ? have_tail : (have_word && not_last_ok);

  assign gate_ok = end_known || (win_match && (win_i.bytes >= GateBytes)) ||
      (!snap_closed_q && (snap_len_q >= GateBytes));
  assign all_in = lines_done && !pending_q && (inflight_q == '0);
  assign two_in = (int'(owned_q) >= 2) && (head_fill == FullFill) && (fill_q[second_ptr] == FullFill);
  assign start_ok = win_seen_q ? (pool_in_q >= win_first_q) : (all_in || two_in);
  assign first_ok = tail_q || (sent_q != '0) || (gate_ok && start_ok);
  assign emit = (tail_q || (active_q && snap_ok_q && !spec_q)) && !stop && out_ready && first_ok && beat_ok;

  // An empty final beat also gives up a line that still holds the last bytes, so that the next read finds
  // its own first line at the read pointer.
  assign consume = emit && (drained ? (offset != '0) : ((word == LastBeat) || is_last));

  // The next request is taken once every line of this read is in its buffers and the end is known. Its
  // lines then fill the buffers that this read frees, and its first beat follows this read's last beat.
  assign follow_ok = active_q && snap_ok_q && !spec_q && !tail_q && !stop && end_known && lines_done &&
      !pending_q && (inflight_q == '0) && !bound_q;

  // An early start given up behind a read still sending leaves that read to finish. Its own lines are
  // dropped, and the reader is stopped, only once the last beat ahead has left.
  assign tail_on = tail_q && !(emit && beat.last);
  assign drop_behind = spec_drop && tail_on && !stop;
  assign halt = stop || (spec_drop && !tail_on) || (dropped_q && !tail_on);

  always_comb begin
    beat.data = '0;
    beat.data[BEAT_BYTES-1:0] = line_q[read_ptr_q][8*BEAT_BYTES*word+:8*BEAT_BYTES];
    beat.last = is_last;
    beat.count = is_last ? remaining[3:0] : 4'(BEAT_BYTES);
    beat.bad = is_last && out_bad;
    if (drained) begin
      beat.data = '0;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      slot_q         <= '0;
      snap_ok_q      <= 1'b0;
      ready_q        <= 1'b0;
      req_len_q      <= '0;
      pending_q      <= 1'b0;
      pending_line_q <= '0;
      pending_ptr_q  <= '0;
      next_line_q    <= '0;
      inflight_q     <= '0;
      back_wr_q      <= '0;
      back_rd_q      <= '0;
      owned_q        <= '0;
      fill_q         <= '0;
      from_win_q     <= '0;
      alloc_ptr_q    <= '0;
      read_ptr_q     <= '0;
      bound_q        <= 1'b0;
      bound_ptr_q    <= '0;
      bound_line_q   <= '0;
      win_seen_q     <= 1'b0;
      win_first_q    <= '0;
      pool_in_q      <= '0;
      end_q          <= 1'b0;
      end_len_q      <= '0;
      end_bad_q      <= 1'b0;
      uncorr_seen_q  <= 1'b0;
      sent_q         <= '0;
      later_q        <= '0;
      spec_q         <= 1'b0;
      spec_timer_q   <= '0;
      tail_q         <= 1'b0;
      tail_len_q     <= '0;
      tail_bad_q     <= 1'b0;
      dropped_q      <= 1'b0;
      passed_q       <= 1'b0;
    end else begin
      inflight_q <= inflight_q + OwnWidth'(pending_q && grant_i) - OwnWidth'(returned);
      snap_ok_q  <= active_q && !start;

      if (pending_q && grant_i) begin
        back_ptr_q[back_wr_q] <= pending_ptr_q;
        back_wr_q <= (back_wr_q == LastPtr) ? '0 : back_wr_q + 1'b1;
      end
      if (returned) begin
        back_rd_q <= (back_rd_q == LastPtr) ? '0 : back_rd_q + 1'b1;
      end

      if (take_pool) begin
        pending_q      <= 1'b1;
        pending_line_q <= next_line_q[LNH_LINE_IDX_W-1:0];
        pending_ptr_q  <= alloc_ptr_q;
      end else if (grant_i || drop_behind) begin
        pending_q <= 1'b0;
      end

      if (take_win || take_pool) begin
        next_line_q <= next_line_q + 1'b1;
        alloc_ptr_q <= (alloc_ptr_q == LastPtr) ? '0 : alloc_ptr_q + 1'b1;
        from_win_q[alloc_ptr_q] <= take_win;
        fill_q[alloc_ptr_q] <= '0;
      end

      if (take_win) begin
        bound_q      <= 1'b1;
        bound_ptr_q  <= alloc_ptr_q;
        bound_line_q <= next_line_q[LNH_LINE_IDX_W-1:0];
        if (!win_seen_q) begin
          win_seen_q  <= 1'b1;
          win_first_q <= next_line_q;
        end
      end
      if (copy) begin
        fill_q[copy_ptr] <= win_fill;
      end
      if (copy_done) begin
        bound_q <= 1'b0;
      end
      if (win_match && win_i.ended) begin
        end_q     <= 1'b1;
        end_len_q <= win_i.bytes;
        end_bad_q <= win_i.bad;
      end

      if (keep) begin
        fill_q[back_ptr] <= FullFill;
        pool_in_q <= pool_in_q + 1'b1;
        if (ret_uncorr) begin
          uncorr_seen_q <= 1'b1;
        end
      end

      if (emit) begin
        sent_q  <= sent_q + LNH_LEN_W'(beat.count);
        later_q <= sent_q + LNH_LEN_W'(beat.count) + BeatBytes + 1'b1;
        if (beat.last && !tail_q) begin
          active_q <= 1'b0;
        end
      end
      if (emit && beat.last && tail_q) begin
        tail_q  <= 1'b0;
        sent_q  <= '0;
        later_q <= BeatBytes + 1'b1;
      end

      if (consume) begin
        read_ptr_q <= second_ptr;
      end

      owned_q <= owned_q + OwnWidth'(take_win || take_pool) - OwnWidth'(consume);

      if (spec_q) begin
        spec_timer_q <= spec_timer_q + 1'b1;
      end
      if (confirm || halt || drop_behind) begin
        spec_q <= 1'b0;
      end
      if (drop_behind) begin
        dropped_q <= 1'b1;
      end

      if (req_start) begin
        passed_q <= 1'b0;
      end
      if (hint_valid_i && !hint_start) begin
        passed_q <= 1'b1;
      end
      if (confirm) begin
        req_len_q <= request.len;
      end

      if (start) begin
        spec_q        <= hint_start;
        spec_timer_q  <= '0;
        active_q      <= 1'b1;
        slot_q        <= start_slot;
        req_len_q     <= req_start ? request.len : '0;
        next_line_q   <= '0;
        uncorr_seen_q <= 1'b0;
        bound_q       <= 1'b0;
        win_seen_q    <= 1'b0;
        pool_in_q     <= '0;
        end_q         <= 1'b0;
      end

      // the ring keeps the lines of the previous read unless its last beat leaves now
      if (follow && !(emit && beat.last)) begin
        tail_q     <= 1'b1;
        tail_len_q <= end_len;
        tail_bad_q <= end_bad || uncorr_seen_q;
      end else if (start) begin
        sent_q  <= '0;
        later_q <= BeatBytes + 1'b1;
      end
      if (start && !follow) begin
        owned_q     <= '0;
        fill_q      <= '0;
        alloc_ptr_q <= '0;
        read_ptr_q  <= '0;
        back_wr_q   <= '0;
        back_rd_q   <= '0;
      end

      // a line already granted still comes back after a stop and is dropped,
      // so the next read waits for inflight_q to drain.
      if (halt) begin
        active_q    <= 1'b0;
        tail_q      <= 1'b0;
        dropped_q   <= 1'b0;
        pending_q   <= 1'b0;
        owned_q     <= '0;
        bound_q     <= 1'b0;
        alloc_ptr_q <= '0;
        read_ptr_q  <= '0;
      end

      ready_q <= !down_i && !start && (!active_q || halt || (emit && beat.last && !tail_q)) &&
          (inflight_q + OwnWidth'(pending_q && grant_i) - OwnWidth'(returned) == '0);
    end
  end

  // output queue, flushed by a stop
  lnh_fifo #(
      .T    (lnh_rd_beat_t),
      .DEPTH(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (stop),
      .in_valid_i (emit),
      .in_ready_o (out_ready),
      .in_data_i  (beat),
      .out_valid_o(rd_valid_o),
      .out_ready_i(rd_ready_i),
      .out_data_o (rd_o),
      .count_o    (out_count)
  );

  assign rd_req_ready_o = ready_q || confirm || follow_ok;
  assign start_o = start;
  assign start_slot_o = start_slot;

  // pool request
  logic [LNH_SLOT_W+LNH_LINE_IDX_W-1:0] pool_line;

  assign pool_line   = {slot_q, pending_line_q};
  assign req_valid_o = pending_q;
  assign req_ahead_o = ahead;
  assign req_bank_o  = snap_bank_q + BankWidth'(pending_line_q);
  assign req_addr_o  = LNH_POOL_ADDR_W'(pool_line >> BankWidth);

  // ecc events
  lnh_buf_reader_ecc #(
      .OWN_WIDTH(OwnWidth)
  ) u_ecc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .halt_i       (halt || drop_behind),
      .spec_i       (spec_q),
      .returned_i   (returned),
      .keep_i       (keep),
      .corr_i       (ret_corr),
      .uncorr_i     (ret_uncorr),
      .uncorr_slot_o(uncorr_slot_o),
      .ecc_corr_o   (ecc_corr_o),
      .ecc_uncorr_o (ecc_uncorr_o),
      .owed_o       (ecc_owed)
  );

  // a given-up early start no longer holds its slot, and its lines still in flight are dropped on return
  assign busy_o = active_q && !dropped_q;
  assign slot_o = slot_q;

`ifndef LNH_NO_SVA
  // line of the stream held by each buffer, and the cause of the last time the reader had no room for the
  // window's line
  logic [LINES-1:0][LNH_LINE_IDX_W-1:0] entry_line_q;
  logic [2:0] stall_count_q;
  logic blocked_q;
  logic [LNH_LINE_CNT_W-1:0] blocked_line_q;
  logic [1:0] blocked_cause_q;
  logic fell_back_q;
  logic want_blocked;
  logic [1:0] cause_now;
  logic open_take;
  logic by_block;

  assign want_blocked = active_q && !halt && win_match && !snap_closed_q &&
      ({1'b0, win_i.line} == next_line_q) && (int'(owned_q) == LINES);
  assign cause_now = (int'(stall_count_q) >= StallCycles) ? 2'd2 : (out_count == 2'd2) ? 2'd1 : 2'd0;
  assign open_take = take_pool && !snap_closed_q;
  assign by_block = win_seen_q && blocked_q && (blocked_line_q == next_line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_count_q <= '0;
      blocked_q     <= 1'b0;
      fell_back_q   <= 1'b0;
    end else begin
      if (rd_valid_o && !rd_ready_i) begin
        if (stall_count_q != '1) stall_count_q <= stall_count_q + 1'b1;
      end else begin
        stall_count_q <= '0;
      end
      if (start) begin
        blocked_q   <= 1'b0;
        fell_back_q <= 1'b0;
      end else begin
        if (want_blocked) begin
          blocked_q       <= 1'b1;
          blocked_line_q  <= next_line_q;
          blocked_cause_q <= cause_now;
        end
        if (open_take && win_seen_q) begin
          fell_back_q <= 1'b1;
        end
      end
    end
  end

  // slot and read of each buffer, the read numbered by its parity
  logic [LINES-1:0][LNH_SLOT_W-1:0] entry_slot_q;
  logic [LINES-1:0] entry_read_q;
  logic [LINES-1:0] entry_held_q;
  logic [LINES-1:0] entry_current;
  logic read_q;
  logic out_read;

  assign out_read = tail_q ? !read_q : read_q;
  assign entry_current = entry_held_q & ~(entry_read_q ^{LINES{read_q}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_held_q <= '0;
    end else if (halt || (start && !follow)) begin
      entry_held_q <= '0;
    end else begin
      if (consume) entry_held_q[read_ptr_q] <= 1'b0;
      if (take_win || take_pool) entry_held_q[alloc_ptr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else if (start) begin
      read_q <= !read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_win || take_pool) begin
      entry_line_q[alloc_ptr_q] <= next_line_q[LNH_LINE_IDX_W-1:0];
      entry_slot_q[alloc_ptr_q] <= slot_q;
      entry_read_q[alloc_ptr_q] <= read_q;
    end
  end

  a_one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ret_hit));
  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returned |-> inflight_q != '0);
  a_owned_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(owned_q) <= LINES);
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(inflight_q) <= LINES);

  // one source per line: a pool line lands only in an empty pool buffer, the window only fills its own
  a_pool_into_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep |-> !from_win_q[back_ptr] && fill_q[back_ptr] == '0);
  a_window_into_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy && !take_win |-> from_win_q[bound_ptr_q]);
  // the window never leaves a bound line before the line is full or the stream has ended
  a_window_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bound_q && active_q && !halt |-> win_match && win_i.line == bound_line_q);
  a_window_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy && !take_win |-> win_fill >= fill_q[bound_ptr_q]);

  // each byte once and in order: a beat takes the bytes at the read position from the buffer of their line
  a_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && !drained |-> entry_line_q[read_ptr_q] == sent_q[LNH_LINE_IDX_W+4:5]);
  a_within_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && out_known |-> sent_q + LNH_LEN_W'(beat.count) <= out_len);

  // only checked codewords are sent, and a pool line checks every codeword that holds bytes of the stream
  function automatic logic [LNH_WORDS_PER_LINE-1:0] words_of(logic [LNH_LINE_IDX_W-1:0] line,
                                                             logic [LNH_LEN_W-1:0] len);
    for (int w = 0; w < LNH_WORDS_PER_LINE; w++) begin
      words_of[w] = int'(line) * LNH_LINE_BYTES + 8 * w < int'(len);
    end
  endfunction

  a_sent_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && !drained |-> held_q[read_ptr_q][codeword]);
  a_held_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_win || take_pool |-> next_held[0] && (next_held & (next_held + 1'b1)) == '0);
  a_pool_held_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && !drained && out_known && !from_win_q[read_ptr_q] |->
      held_q[read_ptr_q] == words_of(
      entry_line_q[read_ptr_q], out_len
  ));

  // the end: never a beat without last that completes the DPP, and the window's end equal to the slot's
  // once closed
  a_not_last_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && !beat.last && out_known |-> sent_q + BeatBytes < out_len);
  a_end_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && end_q && snap_ok_q && snap_closed_q |-> end_len_q == snap_len_q &&
      (!end_bad_q || snap_bad_q));

  a_behind_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && grant_i && !ahead |-> {1'b0, pending_line_q} < lines_i[slot_q]);
  // an ahead request can be granted as a read up to two cycles after its write, while the slot
  // state already counts the line
  a_ahead_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && grant_i && ahead |-> {1'b0, pending_line_q} + 1'b1 >= lines_i[slot_q]);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> (!active_q || follow) && inflight_q == '0);

  // the next read: taken only behind a whole read, and its lines queued behind the previous read's
  a_follow_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      follow |-> !tail_q && !spec_q && end_known && lines_done && !pending_q && !bound_q && first_ok);
  a_follow_hint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      follow && hint_start |-> hint_whole && !passed_q && !ecc_owed);
  a_tail_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q |-> active_q && !start);
  a_dropped_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_q |-> tail_q && !spec_q && !pending_q && !take_win && !take_pool && !keep);
  a_tail_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q |-> out_known && sent_q <= tail_len_q);
  a_out_own_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && (!drained || consume) |-> owned_q != '0 && entry_read_q[read_ptr_q] == out_read);
  a_tail_lines_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && beat.last && tail_q |=> owned_q == '0 || entry_read_q[read_ptr_q] == read_q);
  a_owned_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(owned_q) == $countones(
      entry_held_q
  ));

  // no buffer of the current read holds a line at or past the end of its stream
  logic [LINES-1:0] past_end;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      past_end[i] = entry_current[i] && (LNH_LEN_W'({entry_line_q[i], 5'd0}) >= end_len);
    end
  end

  a_lines_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_known |-> past_end == '0);
  a_start_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> int'(start_slot) < NUM_SLOTS);
  a_nothing_before_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q && !tail_q |-> !emit);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !grant_i && !halt && !drop_behind |=> req_valid_o && $stable(
      req_addr_o
  ) && $stable(
      req_bank_o
  ));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i && !stop |=> rd_valid_o && $stable(
      rd_o
  ));

  // the window path and each kind of fallback to the pool
  c_window_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_done && win_fill == FullFill);
  c_window_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy && win_i.ended);
  c_window_end_bad :
  cover property (@(posedge clk_i) disable iff (!rst_ni) win_match && win_i.ended && win_i.bad && !end_q);
  c_window_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && sent_q == '0 && from_win_q[read_ptr_q]);
  c_window_rejoin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_win && fell_back_q);
  c_fallback_late_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_take && !win_seen_q);
  c_fallback_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_take && by_block && blocked_cause_q == 2'd0);
  c_fallback_slow_egress :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_take && by_block && blocked_cause_q == 2'd1);
  c_fallback_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_take && by_block && blocked_cause_q == 2'd2);
  c_fallback_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_take && win_seen_q && !by_block);
  c_gate_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && !spec_q && sent_q == '0 && start_ok && !gate_ok && beat_ok);
  c_hold_not_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && !spec_q && first_ok && have_word && !is_last && !not_last_ok);
  c_end_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && beat.last && beat.count == '0 && end_q);
  c_follow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) follow && !(emit && beat.last));
  c_follow_same_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) follow && emit && beat.last);
  c_follow_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && beat.last && tail_q ##1 emit);
  c_follow_hint :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hint_follow);
  c_follow_hint_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) confirm && tail_q);
  c_drop_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_behind);
  c_follow_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop && tail_q);
  c_stop_on_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop && bound_q);

  // an error past the end of the stream, dropped
  c_unchecked_corr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) keep && (ret_word_corr & ~held_q[back_ptr]) != '0);
  c_unchecked_uncorr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) keep && (ret_word_uncorr & ~held_q[back_ptr]) != '0);
`endif

endmodule
