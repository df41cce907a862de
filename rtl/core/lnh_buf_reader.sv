module lnh_buf_reader
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned BANKS = 2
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
    input  lnh_slot_stat_t [      NUM_SLOTS-1:0]                     stat_i,
    input  logic           [      NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_i,
    output logic                                                     req_valid_o,
    output logic           [  $clog2(BANKS)-1:0]                     req_bank_o,
    output logic           [LNH_POOL_ADDR_W-1:0]                     req_addr_o,
    input  logic                                                     grant_i,
    input  logic           [          BANKS-1:0]                     ret_valid_i,
    input  lnh_buf_ret_t   [          BANKS-1:0]                     ret_i,
    output logic                                                     busy_o,
    output logic           [     LNH_SLOT_W-1:0]                     slot_o,
    output logic                                                     uncorr_slot_o,
    output logic                                                     ecc_corr_o,
    output logic                                                     ecc_uncorr_o
);

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned Lines = 2;
  localparam logic [LNH_LEN_W-1:0] BeatBytes = LNH_LEN_W'(LNH_LANES);

  logic stop;
  logic start;

  // the requested length is not needed here. The stream follows the slot and
  // the framer compares its byte count with the header.
  /* verilator lint_off UNUSEDSIGNAL */
  lnh_rd_req_t request;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request = rd_req_i;

  assign stop = rd_abort_i || down_i;
  assign start = rd_req_valid_i && rd_req_ready_o;

  // read state
  logic active_q;
  logic [LNH_SLOT_W-1:0] slot_q;
  logic snap_ok_q;
  logic ready_q;

  // slot snapshot, one cycle behind the slot state
  logic [LNH_LINE_CNT_W-1:0] snap_lines_q;
  logic snap_closed_q;
  logic snap_bad_q;
  logic [LNH_LEN_W-1:0] snap_len_q;

  // only read while snap_ok_q is set
  always_ff @(posedge clk_i) begin
    snap_lines_q  <= lines_i[slot_q];
    snap_closed_q <= stat_i[slot_q].closed;
    snap_bad_q    <= stat_i[slot_q].bad;
    snap_len_q    <= stat_i[slot_q].len;
  end

  // line requests
  logic pending_q;
  logic [LNH_LINE_IDX_W-1:0] pending_line_q;
  logic [LNH_LINE_CNT_W-1:0] next_line_q;
  logic [1:0] inflight_q;
  logic [1:0] owned_q;
  logic issue;
  logic consume;
  logic [BANKS-1:0] ret_hit;
  logic returned;
  lnh_line_t ret_data;
  logic ret_corr;
  logic ret_uncorr;

  assign issue = active_q && snap_ok_q && !stop && (!pending_q || grant_i) &&
      (next_line_q < snap_lines_q) && (int'(owned_q) < Lines);

  always_comb begin
    ret_data   = '0;
    ret_corr   = 1'b0;
    ret_uncorr = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      ret_hit[b] = ret_valid_i[b] && (ret_i[b].reader == LNH_EP_W'(ENDPOINT));
      if (ret_hit[b]) begin
        ret_data   = ret_i[b].data;
        ret_corr   = ret_i[b].corr;
        ret_uncorr = ret_i[b].uncorr;
      end
    end
  end

  assign returned = |ret_hit;

  // line buffers
  lnh_line_t [Lines-1:0] line_q;
  logic [Lines-1:0] line_valid_q;
  logic write_ptr_q;
  logic read_ptr_q;
  logic uncorr_seen_q;
  logic keep;

  assign keep = returned && active_q && !stop;

  always_ff @(posedge clk_i) begin
    if (keep) begin
      line_q[write_ptr_q] <= ret_data;
    end
  end

  // beat assembly
  logic [LNH_LEN_W-1:0] sent_q;
  logic [LNH_LEN_W-1:0] remaining;
  logic [2:0] word;
  logic drained;
  logic have_data;
  logic emit;
  logic out_ready;
  lnh_rd_beat_t beat;
  // occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(3)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign remaining = snap_len_q - sent_q;
  assign word = sent_q[4:2];
  assign drained = snap_closed_q && (sent_q == snap_len_q);
  assign have_data = line_valid_q[read_ptr_q] && !drained;
  assign emit = active_q && snap_ok_q && !stop && out_ready && (drained || have_data);
  assign consume = emit && have_data && ((word == 3'd7) || beat.last);

  always_comb begin
    beat.data  = line_q[read_ptr_q][32*word+:32];
    beat.last  = snap_closed_q && (remaining <= BeatBytes);
    beat.count = beat.last ? remaining[2:0] : 3'(LNH_LANES);
    beat.bad   = beat.last && (snap_bad_q || uncorr_seen_q);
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
      pending_q      <= 1'b0;
      pending_line_q <= '0;
      next_line_q    <= '0;
      inflight_q     <= '0;
      owned_q        <= '0;
      line_valid_q   <= '0;
      write_ptr_q    <= 1'b0;
      read_ptr_q     <= 1'b0;
      uncorr_seen_q  <= 1'b0;
      sent_q         <= '0;
    end else begin
      inflight_q <= inflight_q + {1'b0, pending_q && grant_i} - {1'b0, returned};
      snap_ok_q  <= active_q && !start;

      if (issue) begin
        pending_q      <= 1'b1;
        pending_line_q <= next_line_q[LNH_LINE_IDX_W-1:0];
        next_line_q    <= next_line_q + 1'b1;
      end else if (grant_i) begin
        pending_q <= 1'b0;
      end

      if (keep) begin
        line_valid_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= !write_ptr_q;
        if (ret_uncorr) begin
          uncorr_seen_q <= 1'b1;
        end
      end

      if (emit) begin
        sent_q <= sent_q + LNH_LEN_W'(beat.count);
        if (beat.last) begin
          active_q <= 1'b0;
        end
      end

      if (consume) begin
        line_valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= !read_ptr_q;
      end

      owned_q <= owned_q + {1'b0, issue} - {1'b0, consume};

      if (start) begin
        active_q      <= 1'b1;
        slot_q        <= request.slot;
        next_line_q   <= '0;
        sent_q        <= '0;
        uncorr_seen_q <= 1'b0;
        owned_q       <= '0;
        line_valid_q  <= '0;
        write_ptr_q   <= 1'b0;
        read_ptr_q    <= 1'b0;
      end

      // a line already granted still comes back after a stop and is dropped,
      // so the next read waits for inflight_q to drain.
      if (stop) begin
        active_q     <= 1'b0;
        pending_q    <= 1'b0;
        owned_q      <= '0;
        line_valid_q <= '0;
        write_ptr_q  <= 1'b0;
        read_ptr_q   <= 1'b0;
      end

      ready_q <= !down_i && !start && (!active_q || stop || (emit && beat.last)) &&
          (inflight_q + {1'b0, pending_q && grant_i} - {1'b0, returned} == '0);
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

  assign rd_req_ready_o = ready_q;

  // pool request
  logic [LNH_SLOT_W+LNH_LINE_IDX_W-1:0] pool_line;

  assign pool_line   = {slot_q, pending_line_q};
  assign req_valid_o = pending_q;
  assign req_bank_o  = pool_line[BankWidth-1:0];
  assign req_addr_o  = LNH_POOL_ADDR_W'(pool_line >> BankWidth);

  // status and events
  logic uncorr_slot_q;
  logic ecc_corr_q;
  logic ecc_uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_slot_q <= 1'b0;
      ecc_corr_q    <= 1'b0;
      ecc_uncorr_q  <= 1'b0;
    end else begin
      uncorr_slot_q <= keep && ret_uncorr;
      ecc_corr_q    <= returned && ret_corr;
      ecc_uncorr_q  <= returned && ret_uncorr;
    end
  end

  assign busy_o = active_q;
  assign slot_o = slot_q;
  assign uncorr_slot_o = uncorr_slot_q;
  assign ecc_corr_o = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;

`ifndef LNH_NO_SVA
  a_one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ret_hit));
  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returned |-> inflight_q != '0);
  a_owned_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(owned_q) <= Lines);
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(inflight_q) <= Lines);
  a_no_line_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep |-> !line_valid_q[write_ptr_q]);
  a_behind_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && grant_i |-> {1'b0, pending_line_q} < lines_i[slot_q]);
  a_within_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && snap_closed_q |-> sent_q + LNH_LEN_W'(beat.count) <= snap_len_q);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q && inflight_q == '0);
  a_start_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> int'(rd_req_i.slot) < NUM_SLOTS);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !grant_i && !stop |=> req_valid_o && $stable(
      req_addr_o
  ) && $stable(
      req_bank_o
  ));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i && !stop |=> rd_valid_o && $stable(
      rd_o
  ));
`endif

endmodule
