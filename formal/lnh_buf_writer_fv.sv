module lnh_buf_writer_fv
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5,
    parameter int unsigned BANKS = 2,
    parameter int unsigned LINES = 4,
    // the writer of port 0 (eight-byte beats) or of port 1 (four-byte beats)
    parameter int unsigned ENDPOINT = 0,
    parameter int unsigned SLOTS = 3,
    // 1: any grant and one in every owned cycle, 2: the bank arbiters of lnh_buf with free other requesters
    parameter int unsigned GRANTS = 1,
    parameter int unsigned RX_SLIP = LNH_WRITER_RX_SLIP
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       bind_go_i,
    input logic                       bind_accept_i,
    input logic                       beat_go_i,
    input logic                       beat_last_i,
    input logic [                3:0] beat_count_i,
    input logic                       grant_go_i,
    input logic [2*(NUM_PORTS+1)-1:0] others_want_i
);

  localparam int unsigned BeatBytes = (ENDPOINT == 0) ? LNH_BEAT_BYTES : LNH_LANES;
  localparam int unsigned NumReq = 2 * (NUM_PORTS + 1);
  localparam int unsigned Others = NumReq - 2;

  lnh_bind_t bind_rec;
  logic bind_valid;
  lnh_dpp_beat_t beat;
  logic beat_valid;
  logic req_valid;
  logic [$clog2(BANKS)-1:0] req_bank;
  logic [LNH_POOL_ADDR_W-1:0] req_addr;
  lnh_line_t wdata;
  logic grant;
  logic commit_valid;
  lnh_buf_commit_t commit;
  logic fill_valid;
  logic [LNH_SLOT_W-1:0] fill_slot;
  logic [LNH_LEN_W-1:0] fill_bytes;
  lnh_buf_win_t window;
  logic first_valid;
  logic [LNH_SLOT_W-1:0] first_slot;
  logic [$clog2(BANKS)-1:0] first_bank;

  // The link delivers each DPH's bind ahead of its DPP and a beat per cycle at most. The beats must also fit
  // the link budget that lnh_port asserts on the beats to its writer, which is the same counter as budget_q here.
  localparam int unsigned BudgetCap = LNH_WRITER_FRAME_SYMBOLS + BeatBytes * (RX_SLIP + 1);

  logic [7:0] budget_q;
  logic [7:0] beat_cost;
  logic budget_ok;

  // The port has SLOTS receive buffers, and a buffer's credit returns only after its writer has closed the
  // slot with the commit of the stream's last entry. An accepted bind therefore waits while SLOTS accepted
  // streams are still open, and taking it one cycle after the closing commit is earlier than the hub can.
  // Nothing else limits how soon the partner sends the next DPH.
  localparam int unsigned Slots = SLOTS;

  logic [1:0] pending_q;
  logic in_stream_q;
  logic [2:0] open_q;
  logic closed;
  logic stream_start;

  assign closed = commit_valid && commit.last;
  assign bind_valid = bind_go_i && pending_q < 2'd2 && (!bind_accept_i || int'(open_q) < Slots);
  assign stream_start = beat_go_i && !in_stream_q && pending_q != '0 && budget_ok;
  assign beat_valid = beat_go_i && (in_stream_q || stream_start) && budget_ok;

  always_comb begin
    bind_rec = '0;
    bind_rec.accept = bind_accept_i;
    bind_rec.has_dpp = 1'b1;

    beat = '0;
    beat.first = !in_stream_q;
    beat.last = beat_last_i;
    beat.count = (beat_last_i && int'(beat_count_i) < BeatBytes) ? beat_count_i : 4'(BeatBytes);

    beat_cost = 8'(lnh_writer_beat_cost(beat.first, beat.last, beat.count));
    budget_ok = beat_cost <= budget_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      in_stream_q <= 1'b0;
      open_q      <= '0;
      budget_q    <= 8'(BudgetCap);
    end else begin
      budget_q <= 8'(lnh_writer_budget_next(
          int'(budget_q), beat_valid ? int'(beat_cost) : 0, BeatBytes, BudgetCap
      ));
      pending_q <= pending_q + 2'(bind_valid) - 2'(stream_start);
      open_q <= open_q + 3'(bind_valid && bind_accept_i) - 3'(closed);
      if (beat_valid) in_stream_q <= !beat_last_i;
    end
  end

  if (GRANTS == 1) begin : g_owner
    // The schedule of lnh_buf_arb from reset: in every fourth cycle the writer of port 0 owns bank
    // (n mod BANKS), n counting those cycles, and in the other cycles the writer of port 1 owns bank b
    // when their count v has (v - b * Stride) mod Others equal to 0. The owner is granted in an owned
    // cycle whenever it asks, and any other cycle may grant too.
    localparam int unsigned Stride = (Others + BANKS - 1) / BANKS;

    logic [1:0] phase_q;
    logic [$clog2(BANKS)-1:0] turn_q;
    logic [$clog2(Others)-1:0] other_q;
    logic owned;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q <= '0;
        turn_q  <= '0;
        other_q <= '0;
      end else begin
        phase_q <= phase_q + 1'b1;
        if (phase_q == '0) turn_q <= turn_q + 1'b1;
        else other_q <= (int'(other_q) == Others - 1) ? '0 : other_q + 1'b1;
      end
    end

    if (ENDPOINT == 0) begin : g_up
      assign owned = phase_q == '0 && turn_q == req_bank;
    end else begin : g_down
      assign owned = phase_q != '0 && int'(other_q) == (int'(req_bank) * Stride) % Others;
    end
    assign grant = req_valid && (grant_go_i || owned);
  end else begin : g_arbiters
    // every other requester raises a request on any bank at will and holds it until granted
    logic [BANKS-1:0][NumReq-1:0] held_q;
    logic [BANKS-1:0][NumReq-1:0] req;
    logic [BANKS-1:0][NumReq-1:0] bank_grant;
    logic [BANKS-1:0] writer_grant;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [$clog2(NumReq)-1:0] grant_idx;
      logic grant_valid;

      always_comb begin
        req[b] = held_q[b] | others_want_i;
        req[b][ENDPOINT] = req_valid && int'(req_bank) == b;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) held_q[b] <= '0;
        else held_q[b] <= req[b] & ~bank_grant[b];
      end

      lnh_buf_arb #(
          .NUM_REQ(NumReq),
          .BANKS  (BANKS),
          .BANK   (b)
      ) u_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .req_i      (req[b]),
          .grant_o    (bank_grant[b]),
          .grant_idx_o(grant_idx),
          .valid_o    (grant_valid)
      );

      assign writer_grant[b] = bank_grant[b][ENDPOINT];
    end

    assign grant = writer_grant != '0;
  end

  lnh_buf_writer #(
      .ENDPOINT  (ENDPOINT),
      .NUM_PORTS (NUM_PORTS),
      .BANKS     (BANKS),
      .LINES     (LINES),
      .BEAT_BYTES(BeatBytes),
      .FIRST_SLOT(0),
      .OWN_SLOTS (Slots)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .down_i        (1'b0),
      .bind_i        (bind_rec),
      .bind_valid_i  (bind_valid),
      .dpp_i         (beat),
      .dpp_valid_i   (beat_valid),
      .req_valid_o   (req_valid),
      .req_bank_o    (req_bank),
      .req_addr_o    (req_addr),
      .wdata_o       (wdata),
      .grant_i       (grant),
      .commit_valid_o(commit_valid),
      .commit_o      (commit),
      .fill_valid_o  (fill_valid),
      .fill_slot_o   (fill_slot),
      .fill_bytes_o  (fill_bytes),
      .first_valid_o (first_valid),
      .first_slot_o  (first_slot),
      .first_bank_o  (first_bank),
      .win_o         (window)
  );

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Lemmas. An accepted stream stays counted in open_q from its bind to the commit of its last entry, and the
  // assembler takes every staged beat in the cycle after it is staged.
  logic [3:0] open_count;
  logic [1:0] bind_index;
  logic [$clog2(LINES)-1:0] line_index;

  always_comb begin
    open_count = 4'(u_writer.bind_in_valid_q && u_writer.bind_in_q.accept) +
        4'(u_writer.in_stream_q && u_writer.accept_q) + 4'(commit_valid && commit.last);
    for (int i = 0; i < 4; i++) begin
      bind_index = 2'(int'(u_writer.u_binds.read_ptr_q) + i);
      if (i < int'(u_writer.bind_count) && u_writer.u_binds.storage[bind_index].accept) begin
        open_count = open_count + 4'd1;
      end
    end
    for (int i = 0; i < LINES; i++) begin
      line_index = ($clog2(LINES))'((int'(u_writer.u_lines.read_ptr_q) + i) % LINES);
      if (i < int'(u_writer.line_count) && u_writer.u_lines.storage[line_index].commit.last) begin
        open_count = open_count + 4'd1;
      end
    end
  end

  l_stage_fifo :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_writer.u_stage.write_ptr_q == 3'(u_writer.u_stage.read_ptr_q + u_writer.stage_count) &&
       u_writer.u_stage.out_valid_q == (u_writer.stage_count != '0)));
  l_bind_fifo :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_writer.u_binds.write_ptr_q == 2'(u_writer.u_binds.read_ptr_q + u_writer.bind_count) &&
       u_writer.u_binds.out_valid_q == (u_writer.bind_count != '0)));
  l_line_fifo :
  assert property (@(posedge clk_i) !rst_ni ||
      (int'(u_writer.u_lines.write_ptr_q) == (int'(u_writer.u_lines.read_ptr_q) + int'(u_writer.line_count)) % LINES &&
       int'(u_writer.line_count) <= LINES && u_writer.u_lines.out_valid_q == (u_writer.line_count != '0)));
  l_open_streams :
  assert property (@(posedge clk_i) !rst_ni || open_count == 4'(open_q));
  l_stage_count :
  assert property (@(posedge clk_i) !rst_ni || u_writer.stage_count <= 1);
  l_bind_count :
  assert property (@(posedge clk_i) !rst_ni || int'(u_writer.bind_count) + int'(u_writer.bind_in_valid_q) <= 3);

  p_line_queue_room :
  assert property (@(posedge clk_i) !rst_ni || !u_writer.cur_valid || !u_writer.cur_accept || u_writer.line_ready);
  p_stage_room :
  assert property (@(posedge clk_i) !rst_ni || !u_writer.beat_in_valid_q || u_writer.stage_ready);

  // a reachable full queue shows that the limit of open streams leaves the room property a case to check
  c_line_queue_full :
  cover property (@(posedge clk_i) rst_ni && int'(u_writer.line_count) == LINES);
`endif

endmodule
