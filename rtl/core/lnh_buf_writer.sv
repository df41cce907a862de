module lnh_buf_writer
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned NUM_PORTS = 5,
    parameter int unsigned BANKS = 2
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
    output lnh_buf_commit_t                       commit_o
);

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned StageDepth = 8;
  localparam int unsigned BindDepth = 4;
  localparam int unsigned LineDepth = 3;
  localparam logic [LNH_LEN_W-1:0] MaxBytes = LNH_LEN_W'(LNH_MAX_DPP);
  localparam logic [2:0] FullBeat = 3'(LNH_LANES);

  typedef struct packed {
    logic [LNH_SLOT_W-1:0] slot;
    logic                  accept;
    logic [LNH_TAG_W-1:0]  tag;
  } bind_rec_t;

  // staging and bind queues
  lnh_dpp_beat_t beat;
  logic beat_valid;
  logic beat_take;
  logic stage_ready;
  // occupancy counts are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(StageDepth+1)-1:0] stage_count;
  logic [$clog2(BindDepth+1)-1:0] bind_count;
  logic [$clog2(LineDepth+1)-1:0] line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bind_rec_t bind_rec;
  bind_rec_t bind_head;
  logic bind_ready;
  logic bind_head_valid;
  logic bind_pop;

  assign bind_rec = '{slot: bind_i.slot, accept: bind_i.accept, tag: bind_i.tag};

  lnh_fifo #(
      .T    (lnh_dpp_beat_t),
      .DEPTH(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (down_i),
      .in_valid_i (dpp_valid_i && !down_i),
      .in_ready_o (stage_ready),
      .in_data_i  (dpp_i),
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
      .flush_i    (down_i),
      .in_valid_i (bind_valid_i && bind_i.has_dpp && !down_i),
      .in_ready_o (bind_ready),
      .in_data_i  (bind_rec),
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

  logic stray;
  logic start;
  logic cur_accept;
  logic [LNH_SLOT_W-1:0] cur_slot;
  logic [LNH_LEN_W-1:0] bytes;
  logic overflow;
  logic over;
  logic [2:0] word;
  lnh_line_t merged;
  logic [LNH_LEN_W-1:0] bytes_next;
  logic full_line;
  logic final_line;
  logic line_push;
  logic line_ready;
  lnh_buf_wline_t line_entry;

  assign stray = beat_valid && !in_stream_q && !beat.first;
  assign start = beat_valid && !in_stream_q && beat.first;
  assign cur_accept = in_stream_q ? accept_q : bind_head.accept;
  assign cur_slot = in_stream_q ? slot_q : bind_head.slot;
  assign bytes = in_stream_q ? count_q : '0;
  assign overflow = in_stream_q && overflow_q;
  assign word = bytes[4:2];

  // bytes past the largest DPP are dropped so that a runaway stream can never
  // spill into the next slot. The stream is closed bad instead.
  assign over = (bytes == MaxBytes) && (beat.count != '0);
  assign bytes_next = over ? bytes : bytes + LNH_LEN_W'(beat.count);
  assign full_line = !over && (beat.count == FullBeat) && (word == 3'd7);
  assign final_line = beat.last && !full_line && !over && ((bytes[4:0] != '0) || (beat.count != '0));

  always_comb begin
    merged = line_q;
    merged[32*word+:32] = beat.data;
  end

  assign beat_take = !down_i && (stray || ((in_stream_q || bind_head_valid) && beat_valid && line_ready));
  assign bind_pop = beat_take && start;
  assign line_push = beat_take && !stray && cur_accept && (full_line || beat.last);

  assign line_entry.commit = '{
          slot: cur_slot,
          line: bytes[LNH_LINE_IDX_W+4:5],
          write: full_line || final_line,
          last: beat.last,
          bad: beat.bad || overflow || over,
          len: bytes_next
      };
  assign line_entry.data = merged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stream_q <= 1'b0;
      accept_q    <= 1'b0;
      slot_q      <= '0;
      count_q     <= '0;
      overflow_q  <= 1'b0;
    end else if (down_i) begin
      in_stream_q <= 1'b0;
    end else if (beat_take && !stray) begin
      in_stream_q <= !beat.last;
      accept_q    <= cur_accept;
      slot_q      <= cur_slot;
      count_q     <= bytes_next;
      overflow_q  <= overflow || over;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && !stray) begin
      line_q <= merged;
    end
  end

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
      .flush_i    (down_i),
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
  assign req_valid_o = head_valid && head.commit.write && !down_i;
  assign req_bank_o  = pool_line[BankWidth-1:0];
  assign req_addr_o  = LNH_POOL_ADDR_W'(pool_line >> BankWidth);
  assign wdata_o     = head.data;

  // an empty closing entry needs no bank
  assign head_pop    = head_valid && !down_i && (!head.commit.write || grant_i);

  // progress report
  logic commit_valid_q;
  lnh_buf_commit_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_q       <= '0;
    end else begin
      commit_valid_q <= head_pop;
      if (head_pop) begin
        commit_q <= head.commit;
      end
    end
  end

  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;

`ifndef LNH_NO_SVA
  localparam int unsigned OwnFirstSlot = LNH_SLOTS_PER_PORT * ENDPOINT;
  localparam int unsigned OwnLastSlot = OwnFirstSlot + ((ENDPOINT < NUM_PORTS) ? LNH_SLOTS_PER_PORT - 1 : 0);

  a_stage_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dpp_valid_i && !down_i |-> stage_ready);
  a_bind_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_i && bind_i.has_dpp && !down_i |-> bind_ready);
  a_bind_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_i && bind_i.accept |-> int'(bind_i.slot) inside {[OwnFirstSlot : OwnLastSlot]});
  a_stream_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_pop |-> beat.tag == bind_head.tag);
  logic [LNH_TAG_W-1:0] stream_tag_q;

  always_ff @(posedge clk_i) begin
    if (bind_pop) begin
      stream_tag_q <= bind_head.tag;
    end
  end

  a_stream_tag_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && in_stream_q |-> beat.tag == stream_tag_q);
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
