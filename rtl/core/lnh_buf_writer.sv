module lnh_buf_writer
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned NUM_PORTS = 5,
    parameter int unsigned BANKS = 2,
    parameter int unsigned LINES = 4,
    parameter int unsigned BEAT_BYTES = LNH_LANES,
    parameter int unsigned FIRST_SLOT = LNH_SLOTS_PER_PORT * ENDPOINT,
    parameter int unsigned OWN_SLOTS = (ENDPOINT < NUM_PORTS) ? LNH_SLOTS_PER_PORT : 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  down_i,
    input  lnh_bind_t                             bind_i,
    input  logic                                  bind_valid_i,
    input  lnh_dpp_beat_t                         dpp_i,
    input  logic                                  dpp_valid_i,
    output logic                                  req_valid_o,
    output logic            [  $clog2(BANKS)-1:0] req_bank_o,
    output logic            [LNH_POOL_ADDR_W-1:0] req_addr_o,
    output lnh_line_t                             wdata_o,
    input  logic                                  grant_i,
    output logic                                  commit_valid_o,
    output lnh_buf_commit_t                       commit_o,
    output logic                                  fill_valid_o,
    output logic            [     LNH_SLOT_W-1:0] fill_slot_o,
    output logic            [      LNH_LEN_W-1:0] fill_bytes_o,
    output logic                                  first_valid_o,
    output logic            [     LNH_SLOT_W-1:0] first_slot_o,
    output logic            [  $clog2(BANKS)-1:0] first_bank_o,
    output lnh_buf_win_t                          win_o
);

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned StageDepth = 8;
  localparam int unsigned BindDepth = 4;
  localparam int unsigned LineDepth = LINES;
  localparam logic [LNH_LEN_W-1:0] MaxBytes = LNH_LEN_W'(LNH_MAX_DPP);
  localparam logic [3:0] FullBeat = 4'(BEAT_BYTES);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned BeatsPerLine = LNH_LINE_BYTES / BEAT_BYTES;
  localparam int unsigned BeatIdxWidth = $clog2(BeatsPerLine);
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(BeatsPerLine - 1);

  typedef struct packed {
    logic [LNH_SLOT_W-1:0] slot;
    logic                  accept;
    logic [LNH_TAG_W-1:0]  tag;
  } bind_rec_t;

  // input registers
  // Binds and beats are registered once before their queues. The queues report
  // ready only from the first edge after reset, and a bind or beat may arrive in
  // the first cycle after reset with no way to hold it off.
  logic down_q;
  logic bind_in_valid_q;
  bind_rec_t bind_in_q;
  logic beat_in_valid_q;
  lnh_dpp_beat_t beat_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q          <= 1'b0;
      bind_in_valid_q <= 1'b0;
      beat_in_valid_q <= 1'b0;
    end else begin
      down_q          <= down_i;
      bind_in_valid_q <= bind_valid_i && bind_i.has_dpp && !down_i;
      beat_in_valid_q <= dpp_valid_i && !down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bind_valid_i) begin
      bind_in_q <= '{slot: bind_i.slot, accept: bind_i.accept, tag: bind_i.tag};
    end
    if (dpp_valid_i) begin
      beat_in_q <= dpp_i;
    end
  end

  // staging and bind queues
  lnh_dpp_beat_t beat;
  logic beat_valid;
  logic beat_take;
  logic stage_ready;
  logic [$clog2(StageDepth+1)-1:0] stage_count;
  logic [$clog2(BindDepth+1)-1:0] bind_count;
  logic [$clog2(LineDepth+1)-1:0] line_count;

  bind_rec_t bind_head;
  logic bind_ready;
  logic bind_head_valid;
  logic bind_pop;

  lnh_fifo #(
      .T    (lnh_dpp_beat_t),
      .DEPTH(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_in_valid_q),
      .in_ready_o (stage_ready),
      .in_data_i  (beat_in_q),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_take),
      .out_data_o (beat),
      .count_o    (stage_count)
  );

  lnh_fifo #(
      .T    (bind_rec_t),
      .DEPTH(BindDepth)
  ) u_binds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bind_in_valid_q),
      .in_ready_o (bind_ready),
      .in_data_i  (bind_in_q),
      .out_valid_o(bind_head_valid),
      .out_ready_i(bind_pop),
      .out_data_o (bind_head),
      .count_o    (bind_count)
  );

  // line assembler
  logic in_stream_q;
  logic accept_q;
  logic [LNH_SLOT_W-1:0] slot_q;
  logic [LNH_LEN_W-1:0] count_q;
  logic overflow_q;
  lnh_line_t line_q;

  lnh_dpp_beat_t cur_beat;
  logic cur_valid;
  logic have_bind;
  logic step;
  logic stray;
  logic start;
  logic cur_accept;
  logic [LNH_SLOT_W-1:0] cur_slot;
  logic [LNH_LEN_W-1:0] bytes;
  logic overflow;
  logic over;
  logic [BeatIdxWidth-1:0] word;
  lnh_line_t merged;
  logic [LNH_LEN_W-1:0] bytes_next;
  logic full_line;
  logic final_line;
  logic line_push;
  logic line_ready;
  lnh_buf_wline_t line_entry;
  logic [BankWidth-1:0] next_bank_q;
  logic first_valid_q;
  logic [LNH_SLOT_W-1:0] first_slot_q;
  logic [BankWidth-1:0] first_bank_q;

  // port down drain
  // Beats and binds queued before port down belong to records the link layer
  // delivered, so they are written out in order instead of flushed. The stream
  // still open at port down then closes bad, and every queued bind left without
  // a stream closes its slot bad and empty.
  logic draining_q;
  logic [$clog2(StageDepth+1)-1:0] drain_beats_q;
  logic [$clog2(BindDepth+1)-1:0] drain_binds_q;
  logic draining;
  logic early_beat;
  logic early_bind;
  logic filler;

  assign draining   = down_q || draining_q;
  assign early_beat = beat_valid && (down_q || (drain_beats_q != '0));
  assign early_bind = bind_head_valid && (down_q || (drain_binds_q != '0));
  assign filler     = draining && !early_beat && (in_stream_q || early_bind);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q    <= 1'b0;
      drain_beats_q <= '0;
      drain_binds_q <= '0;
    end else if (down_q) begin
      draining_q    <= 1'b1;
      drain_beats_q <= stage_count - {{($bits(stage_count)-1){1'b0}}, beat_take};
      drain_binds_q <= bind_count - {{($bits(bind_count)-1){1'b0}}, bind_pop};
    end else begin
      if (beat_take && (drain_beats_q != '0)) begin
        drain_beats_q <= drain_beats_q - 1'b1;
      end
      if (bind_pop && (drain_binds_q != '0)) begin
        drain_binds_q <= drain_binds_q - 1'b1;
      end
      if ((drain_beats_q == '0) && (drain_binds_q == '0) && !in_stream_q) begin
        draining_q <= 1'b0;
      end
    end
  end

  // A filler is an empty bad last beat that takes the place of the stage head.
  // It ends the stream cut by port down, or stands for the missing stream of a
  // bind queued before it. Entries queued after port down wait behind the drain.
  always_comb begin
    cur_beat = beat;
    if (filler) begin
      cur_beat       = '0;
      cur_beat.first = !in_stream_q;
      cur_beat.last  = 1'b1;
      cur_beat.bad   = 1'b1;
    end
  end

  assign cur_valid = draining ? (early_beat || filler) : beat_valid;
  assign have_bind = draining ? early_bind : bind_head_valid;

  assign stray = cur_valid && !in_stream_q && !cur_beat.first;
  assign start = cur_valid && !in_stream_q && cur_beat.first;
  assign cur_accept = in_stream_q ? accept_q : (have_bind && bind_head.accept);
  assign cur_slot = in_stream_q ? slot_q : bind_head.slot;
  assign bytes = in_stream_q ? count_q : '0;
  assign overflow = in_stream_q && overflow_q;
  assign word = bytes[4:BeatShift];

  // bytes past the largest DPP are dropped so that a runaway stream can never
  // spill into the next slot. The stream is closed bad instead.
  assign over = (bytes == MaxBytes) && (cur_beat.count != '0);
  assign bytes_next = over ? bytes : bytes + LNH_LEN_W'(cur_beat.count);
  assign full_line = !over && (cur_beat.count == FullBeat) && (word == LastBeat);
  assign final_line = cur_beat.last && !full_line && !over &&
      ((bytes[4:0] != '0) || (cur_beat.count != '0));

  // a line starts from zeros, so that the words past the end of a final line hold defined data with
  // matching check bits
  always_comb begin
    merged = (word == '0) ? '0 : line_q;
    merged[8*BEAT_BYTES*word+:8*BEAT_BYTES] = cur_beat.data[BEAT_BYTES-1:0];
  end

  // a stream queued before port down without a bind of its own is dropped. A stream that is not accepted
  // queues no line, so it never waits for room in the line queue.
  assign step = cur_valid && (stray || ((in_stream_q || have_bind || draining) && (line_ready || !cur_accept)));
  assign beat_take = step && !filler;
  assign bind_pop = step && start && have_bind;
  assign line_push = step && !stray && cur_accept && (full_line || cur_beat.last);

  assign line_entry.commit = '{
          slot: cur_slot,
          line: bytes[LNH_LINE_IDX_W+4:5],
          write: full_line || final_line,
          last: cur_beat.last,
          bad: cur_beat.bad || overflow || over,
          len: bytes_next
      };
  assign line_entry.bank = 2'(next_bank_q);
  assign line_entry.data = merged;

  // The lines of a writer go to the banks in turn, across streams as within one, so that each line
  // meets the writer's next owned cycle. Line 0 of a stream takes the bank after the previous stream's
  // last line, and the slot records it for the readers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bank_q   <= '0;
      first_valid_q <= 1'b0;
    end else begin
      if (line_push && line_entry.commit.write) begin
        next_bank_q <= next_bank_q + 1'b1;
      end
      first_valid_q <= step && start && cur_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step && start) begin
      first_slot_q <= cur_slot;
      first_bank_q <= next_bank_q;
    end
  end

  assign first_valid_o = first_valid_q;
  assign first_slot_o  = first_slot_q;
  assign first_bank_o  = first_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stream_q <= 1'b0;
      accept_q    <= 1'b0;
      slot_q      <= '0;
      count_q     <= '0;
      overflow_q  <= 1'b0;
    end else if (step && !stray) begin
      in_stream_q <= !cur_beat.last;
      accept_q    <= cur_accept;
      slot_q      <= cur_slot;
      count_q     <= bytes_next;
      overflow_q  <= overflow || over;
    end
  end

  // A beat without data leaves the line as it is. At 1,024 bytes the window still shows the last line, so the
  // empty last beat of a full DPP must not reach its data.
  always_ff @(posedge clk_i) begin
    if (step && !stray && !over && (cur_beat.count != '0)) begin
      line_q <= merged;
    end
  end

  // window: the open line as the assembler holds it, for the reader bound to this writer's slot. A beat
  // taken at 1,024 bytes leaves the window on the last line, and an empty last beat after a full line
  // shows the next line with no bytes.
  logic win_valid_q;
  logic [LNH_LINE_IDX_W-1:0] win_line_q;
  logic win_ended_q;
  logic win_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_line_q  <= '0;
      win_ended_q <= 1'b0;
      win_bad_q   <= 1'b0;
    end else if (step && !stray) begin
      win_valid_q <= cur_accept;
      win_ended_q <= cur_beat.last;
      win_bad_q   <= cur_beat.bad || overflow || over;
      if (!bytes[LNH_LINE_IDX_W+5]) begin
        win_line_q <= bytes[LNH_LINE_IDX_W+4:5];
      end
    end
  end

  assign win_o = '{
          valid: win_valid_q,
          slot: slot_q,
          line: win_line_q,
          bytes: count_q,
          ended: win_ended_q,
          bad: win_bad_q,
          data: line_q
      };

  // lines waiting for a bank
  lnh_buf_wline_t head;
  logic head_valid;
  logic head_pop;

  lnh_fifo #(
      .T    (lnh_buf_wline_t),
      .DEPTH(LineDepth)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (line_push),
      .in_ready_o (line_ready),
      .in_data_i  (line_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (line_count)
  );

  logic [LNH_SLOT_W+LNH_LINE_IDX_W-1:0] pool_line;

  assign pool_line   = {head.commit.slot, head.commit.line};
  assign req_valid_o = head_valid && head.commit.write;
  assign req_bank_o  = BankWidth'(head.bank);
  assign req_addr_o  = LNH_POOL_ADDR_W'(pool_line >> BankWidth);
  assign wdata_o     = head.data;

  // an empty closing entry needs no bank
  assign head_pop    = head_valid && (!head.commit.write || grant_i);

  // progress report
  logic commit_valid_q;
  lnh_buf_commit_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      commit_q <= head.commit;
    end
  end

  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;

  // bytes taken into the open stream so far
  assign fill_valid_o = in_stream_q && accept_q;
  assign fill_slot_o = slot_q;
  assign fill_bytes_o = count_q;

`ifndef LNH_NO_SVA
  localparam int unsigned OwnFirstSlot = FIRST_SLOT;
  localparam int unsigned OwnLastSlot = FIRST_SLOT + OWN_SLOTS - 1;

  a_stage_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_in_valid_q |-> stage_ready);
  // the line queue is sized so that it never holds back the assembler
  a_line_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid && cur_accept |-> line_ready);
  a_line_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(line_count) <= LineDepth);
  a_bind_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_in_valid_q |-> bind_ready);

  // every bind that opens a slot reaches the queue, also in the first cycle after reset
  a_bind_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_i && bind_i.has_dpp && !down_i |=> bind_in_valid_q && bind_ready);
  a_beat_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dpp_valid_i && !down_i |=> beat_in_valid_q && stage_ready);

  a_bind_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_i && bind_i.accept |-> int'(bind_i.slot) inside {[OwnFirstSlot : OwnLastSlot]});
  a_stream_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_pop && !filler |-> cur_beat.tag == bind_head.tag);
  logic [LNH_TAG_W-1:0] stream_tag_q;

  always_ff @(posedge clk_i) begin
    if (beat_take && start) begin
      stream_tag_q <= cur_beat.tag;
    end
  end

  a_stream_tag_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && in_stream_q |-> cur_beat.tag == stream_tag_q);

  // port down only cuts a stream whose last beat had not arrived
  logic input_open_q;
  logic [1:0] cut_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_open_q <= 1'b0;
      cut_count_q  <= '0;
    end else begin
      if (down_q) begin
        input_open_q <= 1'b0;
      end else if (beat_in_valid_q) begin
        input_open_q <= !beat_in_q.last && (beat_in_q.first || input_open_q);
      end
      cut_count_q <= cut_count_q + {1'b0, down_q && input_open_q} -
          {1'b0, step && filler && in_stream_q};
    end
  end

  a_cut_open_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filler && in_stream_q |-> (cut_count_q != '0) || (down_q && input_open_q));
  a_cut_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_count_q != 2'd3);

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |-> beat.count <= FullBeat);
  a_middle_beat_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid && !beat.last |-> beat.count == FullBeat);
  a_write_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_push && line_entry.commit.write |-> bytes < MaxBytes);
  a_no_grant_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> req_valid_o);
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= MaxBytes);
`endif

endmodule
