module lnh_tx_fr_read
  import lnh_pkg::*;
#(
    parameter int unsigned READS = 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         link_reset_i,
    input  logic         flush_i,
    input  lnh_rd_req_t  req_i,
    input  logic         want_i,
    input  logic         begin_i,
    input  logic         withdraw_i,
    input  logic         pop_i,
    input  logic         end_i,
    output lnh_rd_beat_t beat_o,
    output logic         beat_valid_o,
    output logic         first_valid_o,
    input  lnh_rd_beat_t rd_i,
    input  logic         rd_valid_i,
    output logic         rd_ready_o,
    output lnh_rd_req_t  rd_req_o,
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output logic         rd_abort_o
);

  localparam int unsigned DrainCycles = 3;
  localparam int unsigned SeqW = 2;
  localparam int unsigned OpenW = 2;

  typedef logic [SeqW-1:0] seq_t;

  typedef struct packed {
    lnh_rd_beat_t beat;
    seq_t         seq;
  } tagged_beat_t;

  // Reads are numbered in request order and every beat is tagged with its read as it enters. A beat whose
  // read is neither the packet's nor the held header's is left over from an ended read and is thrown away.

  seq_t issue_seq_q;
  seq_t in_seq_q;
  seq_t held_seq_q;
  seq_t cur_seq_q;
  seq_t kill_seq_q;
  seq_t pending_seq;
  logic [OpenW-1:0] open_q;
  logic req_pending_q;
  logic held_q;
  logic cur_q;
  logic kill_q;
  logic [1:0] drain_q;
  logic abort_q;
  lnh_rd_req_t req_q;

  logic accept;
  logic arrive;
  logic arrive_last;
  logic skid_in_ready;
  tagged_beat_t head;
  logic head_valid;
  logic head_stale;
  logic head_ready;
  logic issue;
  logic cur_arriving;
  logic kill_open;
  logic kill_waiting;
  logic abort_all;
  logic abort_kill;
  logic abort;
  logic in_flight_room;

  assign pending_seq = issue_seq_q - 1'b1;
  assign accept = req_pending_q && rd_req_ready_i;
  assign arrive = rd_valid_i && skid_in_ready && (drain_q == '0);
  assign arrive_last = arrive && rd_i.last;

  // a read is still arriving when it was accepted and its last beat has not come in
  function automatic logic seq_open(seq_t seq, seq_t in_seq, logic [OpenW-1:0] open);
    seq_t distance;
    distance = seq - in_seq;
    return OpenW'(distance) < open;
  endfunction

  always_comb begin
    cur_arriving = cur_q && seq_open(cur_seq_q, in_seq_q, open_q);
    kill_open = seq_open(kill_seq_q, in_seq_q, open_q);
    kill_waiting = kill_q && req_pending_q && (kill_seq_q == pending_seq);
    in_flight_room = (32'(open_q) + 32'(req_pending_q)) < READS;

    // the packet's dpp ends early while its read still arrives, or the link leaves U0
    abort_all = (end_i && cur_arriving) || (flush_i && open_q != '0);

    // A withdrawn read is ended once every read ahead of it has arrived whole. It is ended also when it came
    // in whole itself, which then ends nothing at the reader, so that every withdrawn read sees its abort.
    abort_kill = kill_q && !kill_waiting && (!kill_open || kill_seq_q == in_seq_q);
    abort = (abort_all || abort_kill) && !link_reset_i;

    issue = want_i && !abort && !held_q && !req_pending_q && !kill_q && (drain_q == '0) && in_flight_room &&
        !withdraw_i && !flush_i && !link_reset_i;
  end

  // read state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seq_q   <= '0;
      in_seq_q      <= '0;
      held_seq_q    <= '0;
      cur_seq_q     <= '0;
      kill_seq_q    <= '0;
      open_q        <= '0;
      req_pending_q <= 1'b0;
      held_q        <= 1'b0;
      cur_q         <= 1'b0;
      kill_q        <= 1'b0;
      drain_q       <= '0;
      abort_q       <= 1'b0;
    end else if (link_reset_i) begin
      // the port stops the pool reader itself
      in_seq_q      <= issue_seq_q;
      open_q        <= '0;
      req_pending_q <= 1'b0;
      held_q        <= 1'b0;
      cur_q         <= 1'b0;
      kill_q        <= 1'b0;
      drain_q       <= '0;
      abort_q       <= 1'b0;
    end else begin
      abort_q <= abort;

      if (issue) begin
        issue_seq_q   <= issue_seq_q + 1'b1;
        held_seq_q    <= issue_seq_q;
        held_q        <= 1'b1;
        req_pending_q <= 1'b1;
      end else if (accept) begin
        req_pending_q <= 1'b0;
      end

      open_q <= open_q + OpenW'(accept) - OpenW'(arrive_last);
      if (arrive_last) in_seq_q <= in_seq_q + 1'b1;

      if (begin_i) begin
        cur_q     <= 1'b1;
        cur_seq_q <= held_seq_q;
        held_q    <= 1'b0;
      end else if ((pop_i && head.beat.last) || end_i) begin
        cur_q <= 1'b0;
      end

      if (withdraw_i && held_q) begin
        held_q     <= 1'b0;
        kill_q     <= 1'b1;
        kill_seq_q <= held_seq_q;
      end

      if (flush_i) begin
        held_q <= 1'b0;
        cur_q  <= 1'b0;
      end

      if (drain_q != '0) drain_q <= drain_q - 1'b1;

      // An abort ends every read the reader has accepted. A request not yet accepted is ended in turn once
      // it is, and the held header asks again for its read. The beats of the packet in progress that are
      // already in the buffer stay when only a withdrawn read is ended.
      if (abort) begin
        open_q  <= '0;
        drain_q <= 2'(DrainCycles);
        if (abort_all) begin
          held_q <= 1'b0;
          cur_q  <= 1'b0;
        end
        in_seq_q <= (req_pending_q && !accept) ? pending_seq : issue_seq_q;
        kill_q   <= req_pending_q && !accept;
        if (req_pending_q && !accept) kill_seq_q <= pending_seq;
      end else if (flush_i && req_pending_q) begin
        kill_q     <= 1'b1;
        kill_seq_q <= pending_seq;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) req_q <= req_i;
  end

  assign rd_req_o       = req_q;
  assign rd_req_valid_o = req_pending_q;
  assign rd_abort_o     = abort_q;

  // beat buffer

  lnh_skid #(
      .T(tagged_beat_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_valid_i && (drain_q == '0)),
      .in_ready_o (skid_in_ready),
      .in_data_i  ('{beat: rd_i, seq: in_seq_q}),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head)
  );

  // beats of an ended read that still come in are dropped at the input
  assign rd_ready_o = skid_in_ready || (drain_q != '0);

  always_comb begin
    beat_o        = head.beat;
    beat_valid_o  = head_valid && cur_q && (head.seq == cur_seq_q);
    first_valid_o = head_valid && held_q && (head.seq == held_seq_q);
    head_stale    = head_valid && !beat_valid_o && !first_valid_o;
    head_ready    = (pop_i && beat_valid_o) || head_stale || link_reset_i;
  end

`ifndef LNH_NO_SVA
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> beat_valid_o);
  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_q) <= READS);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_begin_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) begin_i |-> first_valid_o);
  a_no_arrival_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || link_reset_i) arrive |-> open_q != '0 || accept);
`endif

endmodule
