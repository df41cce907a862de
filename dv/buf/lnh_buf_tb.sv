module lnh_buf_tb;
  import lnh_pkg::*;

`ifdef LNH_BUF_TB_LARGE
  localparam lnh_cfg_t Cfg = LNH_CFG_LARGE;
`else
  localparam lnh_cfg_t Cfg = LNH_CFG_SMALL;
`endif
  localparam int NP = lnh_num_ports(Cfg);
  localparam int NE = NP + 1;
  localparam int NS = lnh_num_slots(Cfg);
  localparam int ND = 2 * NS;
  localparam int NR = 2 * NP + 2;
  localparam int Banks = int'(Cfg.pool_banks);
  localparam int Others = 2 * NE - 2;
  localparam int WaitBound = Others + (Others + 2) / 3 - 1;
  localparam int CloseBound = 8 + 4 * (WaitBound + 1);
  localparam int FreeBound = 8;
  localparam int LineBytes = 32;
  localparam int OtherStride = (Others + Banks - 1) / Banks;
  localparam int OwnedStep = OtherStride + (OtherStride + 2) / 3;
  localparam int IdleLatency = 10;
  localparam int EarlyGiveUp = 127;
  localparam int EarlyLead = 7 + WaitBound + OwnedStep;
  localparam int EarlyBeat = 2;
  localparam int WindowPath = 6;
  localparam int GateBytes = 8;

  // beats per thousand cycles: Gen 2 is about 2.7 bytes per cycle, Gen 1 about 1.1
  localparam int Gen2Pace = 675;
  localparam int Gen1Pace = 275;
  localparam int SlowPace = 166;

  localparam int None = -2;
  localparam int Rejected = -1;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic [2:0] cut_lines_i;
  lnh_bind_t [NE-1:0] bind_i;
  logic [NE-1:0] bind_valid_i;
  lnh_dpp_beat_t [NE-1:0] dpp_i;
  logic [NE-1:0] dpp_valid_i;
  logic [NS-1:0] slot_free_o;
  lnh_slot_stat_t [NS-1:0] slot_stat_o;
  lnh_hs_wr_t hs_wr_i;
  logic hs_wr_valid_i;
  logic [NE-1:0][LNH_DESC_W-1:0] hs_req_i;
  logic [NE-1:0] hs_req_valid_i;
  logic [NE-1:0] hs_req_ready_o;
  lnh_hs_rsp_t [NE-1:0] hs_rsp_o;
  logic [NE-1:0] hs_rsp_valid_o;
  lnh_rd_req_t [NE-1:0] rd_req_i;
  logic [NE-1:0] rd_req_valid_i;
  logic [NE-1:0] rd_req_ready_o;
  lnh_rd_beat_t [NE-1:0] rd_o;
  logic [NE-1:0] rd_valid_o;
  logic [NE-1:0] rd_ready_i;
  logic [NE-1:0] rd_abort_i;
  logic [NR-1:0][LNH_DESC_W-1:0] rel_desc_i;
  logic [NR-1:0] rel_valid_i;
  logic [NP-1:0] port_down_i;
  // port down as the pool acts on it, one cycle after the port
  logic [NP-1:0] pool_down = '0;
  logic [NE-1:0] ecc_corr_o;
  logic [NE-1:0] ecc_uncorr_o;

  always #1 clk_i = !clk_i;

  lnh_buf #(
      .CFG(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cut_lines_i   (cut_lines_i),
      .bind_i        (bind_i),
      .bind_valid_i  (bind_valid_i),
      .dpp_i         (dpp_i),
      .dpp_valid_i   (dpp_valid_i),
      .slot_free_o   (slot_free_o),
      .slot_stat_o   (slot_stat_o),
      .hs_wr_i       (hs_wr_i),
      .hs_wr_valid_i (hs_wr_valid_i),
      .hs_req_i      (hs_req_i),
      .hs_req_valid_i(hs_req_valid_i),
      .hs_req_ready_o(hs_req_ready_o),
      .hs_rsp_o      (hs_rsp_o),
      .hs_rsp_valid_o(hs_rsp_valid_o),
      .rd_req_i      (rd_req_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_o          (rd_o),
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_abort_i    (rd_abort_i),
      .rel_desc_i    (rel_desc_i),
      .rel_valid_i   (rel_valid_i),
      .port_down_i   (port_down_i),
      .ecc_corr_o    (ecc_corr_o),
      .ecc_uncorr_o  (ecc_uncorr_o)
  );

  typedef struct {
    bit has_dpp;
    int len;
    bit bad_end;
    bit empty_tail;
    int pace;
    int bind_delay;
    int start_gap;
    bit router_release;
    bit copy;
    int router_delay;
    int reads;
    int rd_egress[2];
    bit rd_cut[2];
    int rd_ready[2];
    int rd_abort[2];
    bit rd_drain[2];
    int rd_delay[2];
    int rd_pick[2];
    int rd_stall_at[2];
    int rd_stall_len[2];
    int rel_delay[2];
    int flip;
    int flip_line;
    int flip_bit;
  } plan_t;

  typedef struct {
    int slot;
    bit has_bind;
    bit accept;
    bit has_dpp;
    int len;
    bit bad_end;
    bit empty_tail;
    int pace;
    int bind_delay;
    int start_gap;
    int bind_slot;
  } record_t;

  typedef struct {
    lnh_bind_t word;
    int due;
  } bind_item_t;

  typedef struct {
    int slot;
    int read;
  } job_t;

  typedef struct {
    int desc;
    int due;
  } release_t;

  typedef struct {
    int slot;
    bit copy;
  } hs_write_t;

  typedef struct {
    int due;
    int slot;
    lnh_hentry_t entry;
    int flip;
  } hs_expect_t;

  typedef struct {
    int addr;
    int bit_index;
  } flip_t;

  typedef enum int {
    SlotIdle,
    SlotQueued,
    SlotHeld
  } slot_state_e;

  typedef enum int {
    IngressIdle,
    IngressGap,
    IngressStream
  } ingress_state_e;

  typedef enum int {
    ReaderIdle,
    ReaderRequest,
    ReaderStream,
    ReaderAbort
  } reader_state_e;

  typedef enum int {
    FollowNone,
    FollowPicked,
    FollowAsked,
    FollowTaken
  } follow_state_e;

  // run control
  string name;
  int seed;
  int cycle = 0;
  int errors = 0;
  string first_error = "";
  bit traffic_on = 0;
  // 1: long DPPs at the Gen 2 rate, 2: long DPPs at every writer's and reader's full rate, 3: short DPPs
  // in a row at full rate
  int contention = 0;
  bit random_hs = 0;
  bit random_faults = 0;
  int reject_rate = 0;
  int watchdog = 0;
  int trace_slot = -1;

  // slot model
  slot_state_e slot_state[NS];
  plan_t plan[NS];
  plan_t plan_queue[NS][$];
  int idle_wait[NS];
  byte unsigned wdata[NS][LNH_MAX_DPP];
  int delivered[NS];
  bit stream_ended[NS];
  int end_edge[NS];
  int line0_edge[NS];
  int line1_edge[NS];
  bit truncated[NS];
  bit runaway[NS];
  int bound_edge[NS];
  int closed_edge[NS];
  int closed_len[NS];
  bit last_bad[NS];
  int cut_edge[NS];
  int gate_edge[NS];
  bit gate_closed[NS];
  bit router_sent[NS];
  bit hs_done[NS];
  int reads_issued[NS];
  int reads_resolved[NS];
  bit read_pending[NS];
  bit read_busy[NS];
  int read_wait[NS];
  bit release_armed[NS];
  bit flip_applied[NS];
  bit uncorr_done[NS];
  bit bad_uncertain[NS];
  int pending_total[NS];
  int eligible_edge[NS];
  int read_end_edge[NS];
  bit free_late_reported[NS];
  bit pick_sent[NS];
  int primary_read_edge[NS];
  bit live[ND];

  // ingress drivers
  record_t record_queue[NE][$];
  bind_item_t bind_queue[NE][$];
  int stream_queue[NE][$];
  int stream_slot[NE];
  ingress_state_e ingress_state[NE];
  record_t current[NE];
  int ingress_wait[NE];
  int stream_pos[NE];
  bit stream_sent[NE];
  logic [LNH_TAG_W-1:0] tag_count[NE];
  logic [LNH_TAG_W-1:0] stream_tag[NE];
  int junk_beats[NE];

  // port down
  int down_timer[NP];
  bit down_seen[NP];
  bit down_trailing[NP];
  int down_junk[NP];
  int down_request[NP];
  bit down_start[NP];

  // readers
  job_t job_queue[NE][$];
  job_t job[NE];
  reader_state_e reader_state[NE];
  int read_pos[NE];
  int read_beats[NE];
  int read_start[NE];
  bit first_seen[NE];
  int quiet_from[NE];
  bit prev_stall[NE];
  lnh_rd_beat_t prev_beat[NE];
  int fifo_bytes[NE];
  bit detached[NE];
  byte unsigned detached_data[NE][LNH_MAX_DPP];
  int detached_len[NE];
  bit detached_bad[NE];
  bit detached_uncertain[NE];
  int detached_flip[NE];
  int detached_line[NE];
  int detached_bit[NE];
  int pace_credit[NE];
  int stall_left[NE];

  // The next read, asked for while a read streams, as port 0's framer does, in three cases out of ten after
  // the scheduler's pick of its slot. follow_last is the edge of the previous read's last beat for a read taken
  // that way, and -1 otherwise.
  bit follow_on[NE];
  follow_state_e follow_state[NE];
  job_t follow_job[NE];
  int follow_start[NE];
  int follow_last[NE];
  int follow_wait[NE];
  bit follow_picked[NE];
  bit stream_picked[NE];
  int follow_taken = 0;
  int follow_picked_taken = 0;
  int follow_empty_taken = 0;
  int follow_next = 0;
  int follow_gap_max = 0;
  int dry_events = 0;

  // early start and ahead request timing
  int idle_edge[NE];
  bit pick_valid[NE];
  bit pick_blocked[NE];
  int pick_slot[NE];
  int pick_edge[NE];
  bit early_read[NE];
  int line_wait_from[NE];
  int early_checked = 0;
  int early_skipped = 0;
  int early_latency_min = 1 << 30;
  int early_latency_max = 0;
  int window_checked = 0;
  int window_latency_max = 0;
  int gate_from[NE];
  int up_read_slot = -1;
  int up_first = -1;
  int up_last = -1;
  int line1_checked = 0;
  int line1_margin_min = 1 << 30;
  int gate_checked = 0;
  int gate_latency_max = 0;

  // header store
  lnh_hentry_t hs_mem[NS];
  bit hs_written[NS];
  int hs_flip[NS];
  hs_write_t hs_write_queue[$];
  hs_expect_t hs_expect[NE][$];
  int hs_direct[NE][$];
  bit hs_busy[NE];
  int collide_slot = -1;
  int collide_port = 0;
  int collisions = 0;
  int hs_reads = 0;

  // releases
  release_t release_queue[$];

  // ecc accounting
  int corr_seen[NE];
  int uncorr_seen[NE];
  int corr_min[NE];
  int corr_max[NE];
  int uncorr_min[NE];
  int uncorr_max[NE];
  flip_t flip_queue[Banks][$];

  // reset
  int reset_timer = 0;
  int reset_request = 0;
  int release_edge = -1;
  bit check_first_bind = 0;

  // statistics
  int frees = 0;
  int reads_done = 0;
  int reads_aborted = 0;
  int streams_done = 0;
  int idle_latency = -1;
  int latency_min = 1 << 30;
  int latency_max = 0;
  longint latency_sum = 0;
  int latency_count = 0;
  int close_latency_max = 0;
  int free_latency_max = 0;

  function automatic int rnd(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  function automatic bit chance(int per_mille);
    return int'($urandom % 1000) < per_mille;
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int owner(int slot);
    return lnh_slot_owner(Cfg, slot);
  endfunction

  // endpoint 0 moves eight bytes a beat, every other endpoint four
  function automatic int beat_bytes(int e);
    return (e == 0) ? LNH_BEAT_BYTES : LNH_LANES;
  endfunction

  function automatic int stored_len(int slot);
    return plan[slot].len > LNH_MAX_DPP ? LNH_MAX_DPP : plan[slot].len;
  endfunction

  function automatic int lines_of(int bytes);
    return (bytes + LineBytes - 1) / LineBytes;
  endfunction

  // Codeword w of a line holds its bytes 8w to 8w+7 in RAM bits 72w to 72w+71, and a flip counts only in a
  // codeword that holds a byte of the stream as stored.
  function automatic bit flip_counts(int line, int bit_index, int len);
    return line * LineBytes + 8 * (bit_index / 72) < len;
  endfunction

  // a byte may leave once its beat has been delivered, because the reader takes the open line from the
  // writer's window
  function automatic int available(int slot);
    return delivered[slot] > LNH_MAX_DPP ? LNH_MAX_DPP : delivered[slot];
  endfunction

  function automatic lnh_hentry_t random_entry();
    return lnh_hentry_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  // plans

  function automatic plan_t base_plan();
    plan_t p;
    p.has_dpp = 1;
    p.len = 100;
    p.bad_end = 0;
    p.empty_tail = 0;
    p.pace = 1000;
    p.bind_delay = 0;
    p.start_gap = 1;
    p.router_release = 0;
    p.copy = 0;
    p.router_delay = 2;
    p.reads = 1;
    for (int r = 0; r < 2; r++) begin
      p.rd_egress[r] = 0;
      p.rd_cut[r] = 0;
      p.rd_ready[r] = 1000;
      p.rd_abort[r] = -1;
      p.rd_drain[r] = 0;
      p.rd_delay[r] = 0;
      p.rd_pick[r] = -1;
      p.rd_stall_at[r] = -1;
      p.rd_stall_len[r] = 0;
      p.rel_delay[r] = 1;
    end
    p.flip = 0;
    p.flip_line = 0;
    p.flip_bit = 0;
    return p;
  endfunction

  function automatic int random_len();
    int pick;
    pick = rnd(0, 99);
    if (pick < 25) return rnd(0, 40);
    if (pick < 45) return LineBytes * rnd(1, 32) + rnd(-1, 1);
    return rnd(0, LNH_MAX_DPP);
  endfunction

  function automatic plan_t random_plan(int slot);
    plan_t p;
    int pick;
    p = base_plan();
    if (contention >= 2) begin
      p.len = (contention == 2) ? rnd(900, LNH_MAX_DPP) : rnd(0, 40);
      p.empty_tail = contention == 3 && p.len > 0 && p.len % beat_bytes(owner(slot)) == 0 && chance(200);
      p.pace = 1000;
      p.bind_delay = 0;
      p.start_gap = 1;
      p.router_delay = rnd(2, 8);
      p.rd_egress[0] = (owner(slot) + 1 + slot % 3) % NE;
      p.rd_ready[0] = 1000;
      p.rel_delay[0] = rnd(0, 4);
      return p;
    end
    if (contention == 1) begin
      p.len = rnd(900, LNH_MAX_DPP);
      p.pace = Gen2Pace;
      p.bind_delay = rnd(0, 6);
      p.router_delay = rnd(2, 8);
      p.rd_egress[0] = (owner(slot) + 1 + slot % 3) % NE;
      p.rd_drain[0] = 1;
      p.rel_delay[0] = rnd(0, 20);
      return p;
    end
    p.has_dpp = chance(900);
    p.len = p.has_dpp ? random_len() : 0;
    if (p.len < 0) p.len = 0;
    if (p.len > LNH_MAX_DPP) p.len = LNH_MAX_DPP;
    p.bad_end = p.has_dpp && chance(100);
    p.empty_tail = p.len > 0 && p.len % beat_bytes(owner(slot)) == 0 && chance(250);
    pick = rnd(0, 4);
    p.pace = pick == 0 ? 1000 : pick == 1 ? Gen2Pace : pick == 2 ? Gen1Pace : pick == 3 ? SlowPace :
        rnd(100, 1000);
    p.bind_delay = rnd(0, 6);
    p.start_gap = rnd(1, 3);
    p.router_release = chance(80);
    p.copy = !p.router_release && chance(300);
    p.router_delay = rnd(2, 20);
    pick = rnd(0, 99);
    p.reads = (!p.has_dpp || p.router_release) ? 0 : pick < 15 ? 0 : pick < 80 ? 1 : 2;
    for (int r = 0; r < 2; r++) begin
      p.rd_egress[r] = rnd(0, NE - 1);
      p.rd_cut[r] = chance(500);
      p.rd_ready[r] = chance(400) ? 1000 : rnd(150, 1000);
      p.rd_abort[r] = chance(60) ? rnd(0, p.len / 4) : -1;
      p.rd_delay[r] = chance(300) ? rnd(0, 200) : rnd(0, 10);
      p.rd_pick[r] = chance(700) ? -1 : chance(100) ? rnd(110, 160) : rnd(0, 70);
    end
    p.rel_delay[0] = chance(300) ? 0 : rnd(0, 400);
    p.rel_delay[1] = rnd(0, 600);
    if (p.reads > 0 && !p.rd_cut[0] && p.len > 0) begin
      pick = rnd(0, 99);
      p.flip = pick < 8 ? 1 : pick < 12 ? 2 : 0;
      p.flip_line = rnd(0, lines_of(p.len) - 1);
      p.flip_bit = p.flip == 1 ? rnd(0, 287) : 8 * rnd(0, 6);
    end
    return p;
  endfunction

  // Double flips use bits 8j and 8j+8 (j < 7), which share one SECDED word whether the words are
  // packed 72 bits each, split into data and check fields, or interleaved by four.
  function automatic void pool_flip(int slot, int line, int bit_index, int kind);
    int pool_line;
    int bank;
    // line 0 of a stream lies in the bank its writer chose at the stream's start
    pool_line = LineBytes * slot + line;
    bank = (int'(dut.slot_bank_q[slot]) + line) % Banks;
    flip_queue[bank].push_back(flip_t'{pool_line / Banks, bit_index});
    if (kind == 2) flip_queue[bank].push_back(flip_t'{pool_line / Banks, bit_index + 8});
  endfunction

  for (genvar b = 0; b < Banks; b++) begin : g_flip
    always @(negedge clk_i) begin
      while (flip_queue[b].size() > 0) begin
        dut.g_bank[b].u_bank.u_ram.flip_bit(8'(flip_queue[b][0].addr), 9'(flip_queue[b][0].bit_index));
        void'(flip_queue[b].pop_front());
      end
    end
  end

  // bank owner schedule
  // Cycle t counts from the first cycle out of reset. In the cycles with t mod 4 = 0 the writer of
  // port 0 owns bank (t / 4) mod Banks and its reader bank (t / 4 + Banks / 2) mod Banks. The other
  // cycles are counted apart as v, and requester j of the others owns bank b when
  // (v - b * OtherStride) mod Others = j. Sampled on the falling edge, when requests and grants have settled.
  function automatic int scheduled_owner(int t, int b);
    int v;
    int j;
    if (t % 4 == 0) begin
      if ((t / 4) % Banks == b) return 0;
      if ((t / 4 + Banks / 2) % Banks == b) return NE;
      return -1;
    end
    v = 3 * (t / 4) + t % 4 - 1;
    j = ((v - b * OtherStride) % Others + Others) % Others;
    return (j < NE - 1) ? j + 1 : j + 2;
  endfunction

  for (genvar b = 0; b < Banks; b++) begin : g_owner
    int step = 0;
    always @(negedge clk_i) begin
      int owned;
      if (!rst_ni) begin
        step = 0;
      end else begin
        owned = scheduled_owner(step, b);
        if (owned >= 0 && dut.g_bank[b].u_bank.arb_req[owned] && !dut.g_bank[b].u_bank.arb_grant[owned]) begin
          error($sformatf("bank %0d: requester %0d asked in its owned cycle and was not granted", b, owned));
        end
        step = (step + 1) % (4 * Banks * Others);
      end
    end
  end

  task automatic hs_flip_bit(int slot, int bit_index);
    dut.u_hstore.u_ram.flip_bit(slot, bit_index);
  endtask

  // slot lifecycle

  function automatic void start_slot(int slot, plan_t p);
    record_t rec;
    int e;
    e = owner(slot);
    plan[slot] = p;
    slot_state[slot] = SlotQueued;
    for (int i = 0; i < LNH_MAX_DPP; i++) wdata[slot][i] = 8'($urandom);
    delivered[slot] = 0;
    stream_ended[slot] = 0;
    end_edge[slot] = -1;
    line0_edge[slot] = -1;
    line1_edge[slot] = -1;
    truncated[slot] = 0;
    runaway[slot] = 0;
    bound_edge[slot] = -1;
    closed_edge[slot] = -1;
    closed_len[slot] = -1;
    last_bad[slot] = 0;
    cut_edge[slot] = -1;
    gate_edge[slot] = -1;
    gate_closed[slot] = 0;
    router_sent[slot] = 0;
    hs_done[slot] = 0;
    reads_issued[slot] = 0;
    reads_resolved[slot] = 0;
    read_pending[slot] = 0;
    read_busy[slot] = 0;
    read_wait[slot] = -1;
    release_armed[slot] = 0;
    flip_applied[slot] = 0;
    uncorr_done[slot] = 0;
    bad_uncertain[slot] = 0;
    pending_total[slot] = -1;
    eligible_edge[slot] = -1;
    read_end_edge[slot] = -1;
    free_late_reported[slot] = 0;
    pick_sent[slot] = 0;
    primary_read_edge[slot] = -(1 << 20);
    rec.slot = slot;
    rec.has_bind = 1;
    rec.accept = 1;
    rec.has_dpp = p.has_dpp;
    rec.len = p.len;
    rec.bad_end = p.bad_end;
    rec.empty_tail = p.empty_tail;
    rec.pace = p.pace;
    rec.bind_delay = p.bind_delay;
    rec.start_gap = p.start_gap;
    rec.bind_slot = slot;
    record_queue[e].push_back(rec);
  endfunction

  function automatic void push_reject(int e, bit has_dpp, int len);
    record_t rec;
    rec.slot = Rejected;
    rec.has_bind = has_dpp;
    rec.accept = 0;
    rec.has_dpp = has_dpp;
    rec.len = len;
    rec.bad_end = chance(300);
    rec.empty_tail = 0;
    rec.pace = chance(500) ? 1000 : rnd(150, 1000);
    rec.bind_delay = rnd(0, 6);
    rec.start_gap = rnd(1, 3);
    rec.bind_slot = (e == NP) ? lnh_ctl_slot(Cfg) : lnh_slot_base(Cfg, e) + rnd(0, lnh_port_slots(Cfg, e) - 1);
    record_queue[e].push_back(rec);
  endfunction

  function automatic void slot_step(int slot);
    plan_t p;
    int r;
    p = plan[slot];
    case (slot_state[slot])
      SlotIdle: begin
        if (idle_wait[slot] > 0) begin
          idle_wait[slot]--;
        end else if (owner(slot) < NP && down_timer[owner(slot)] > 0) begin
        end else if (plan_queue[slot].size() > 0) begin
          start_slot(slot, plan_queue[slot].pop_front());
        end else if (traffic_on) begin
          start_slot(slot, random_plan(slot));
        end
      end
      SlotHeld: begin
        if (!router_sent[slot] && cycle >= bound_edge[slot] + p.router_delay) begin
          router_sent[slot] = 1;
          if (p.router_release) release_queue.push_back(release_t'{2 * slot, cycle});
          else hs_write_queue.push_back(hs_write_t'{slot, p.copy});
        end
        r = reads_issued[slot];
        if (hs_done[slot] && r < p.reads && !read_pending[slot] && !read_busy[slot]) begin
          if (read_wait[slot] < 0) begin
            if (p.rd_cut[r] ? slot_stat_o[slot].cut_ready && cycle >= bound_edge[slot] + 2 :
                closed_edge[slot] >= 0) begin
              read_wait[slot] = p.rd_delay[r];
            end
          end else if (read_wait[slot] > 0) begin
            read_wait[slot]--;
          end else begin
            // The flip goes in before the pick, because an early start fetches the lines at once. A slot that
            // an early start may already hold keeps clean lines, so it gets no flip.
            if (p.flip != 0 && !flip_applied[slot] && r == 0 &&
                cycle - primary_read_edge[slot] <= EarlyGiveUp + 2 * WaitBound + 16) begin
              plan[slot].flip = 0;
              p.flip = 0;
            end
            if (p.flip != 0 && !flip_applied[slot] && r == 0) begin
              flip_applied[slot] = 1;
              if ($test$plusargs("verbose")) begin
                $display("%0d flip slot %0d line %0d kind %0d len %0d", cycle, slot, p.flip_line, p.flip, p.len);
              end
              pool_flip(slot, p.flip_line, p.flip_bit, p.flip);
            end
            if (p.rd_pick[r] >= 0 && !pick_sent[slot]) begin
              // the scheduler's pick reads the primary descriptor ahead of the framer's request
              hs_direct[p.rd_egress[r]].push_back(2 * slot);
              pick_sent[slot] = 1;
              read_wait[slot] = p.rd_pick[r];
            end else begin
              pick_sent[slot] = 0;
              job_queue[p.rd_egress[r]].push_back(job_t'{slot, r});
              reads_issued[slot]++;
              read_pending[slot] = 1;
              read_wait[slot] = -1;
            end
          end
        end
        if (hs_done[slot] && !release_armed[slot] && reads_resolved[slot] >= p.reads) begin
          release_armed[slot] = 1;
          release_queue.push_back(release_t'{2 * slot, cycle + p.rel_delay[0]});
        end
      end
      default: ;
    endcase
  endfunction

  // model events at a clock edge

  function automatic void on_bind(int e, lnh_bind_t b);
    int slot;
    slot = int'(b.slot);
    if (!b.accept) return;
    if (slot_state[slot] != SlotQueued) begin
      error($sformatf("testbench: bind of slot %0d in state %s", slot, slot_state[slot].name()));
      return;
    end
    slot_state[slot] = SlotHeld;
    bound_edge[slot] = cycle;
    live[2*slot] = 1;
    if (!plan[slot].has_dpp) begin
      stream_ended[slot] = 1;
      end_edge[slot] = cycle;
      gate_edge[slot] = cycle;
    end
  endfunction

  // A reader that has handed out every whole beat of its own width delivered so far gives the next beat
  // from the writer's window, WindowPath cycles after the writer's beat that completes it is on dpp_i. A
  // final beat without last waits for the end, so it is left out.
  function automatic void beat_done(int slot, int first_byte, lnh_dpp_beat_t b);
    int total;
    int width;
    total = first_byte + int'(b.count);
    for (int e = 0; e < NE; e++) begin
      width = beat_bytes(e);
      if (!b.last && read_pos[e] + width >= stored_len(slot)) continue;
      if (reader_state[e] == ReaderStream && job[e].slot == slot && !detached[e] && first_seen[e] &&
          line_wait_from[e] < 0 && read_pos[e] == (first_byte / width) * width &&
          read_pos[e] + width <= total && !rd_valid_o[e]) begin
        line_wait_from[e] = cycle;
      end
    end
  endfunction

  function automatic void on_beat(int e, lnh_dpp_beat_t b);
    int slot;
    int total;
    if (b.first) begin
      if (stream_queue[e].size() == 0) begin
        error($sformatf("testbench: stream at ingress %0d without a record", e));
        return;
      end
      stream_slot[e] = stream_queue[e].pop_front();
    end else if (stream_slot[e] == None) begin
      return;
    end
    slot = stream_slot[e];
    if (slot >= 0) begin
      total = delivered[slot] + int'(b.count);
      if (total <= LNH_MAX_DPP && !truncated[slot]) beat_done(slot, delivered[slot], b);
      // the bad last beat sent with the port going down reaches the pool, which acts on port down a cycle later
      if (b.last && e < NP && port_down_i[e]) truncated[slot] = 1;
      if (gate_edge[slot] < 0 && (total >= GateBytes || b.last)) begin
        gate_edge[slot] = cycle;
        gate_closed[slot] = b.first && b.last;
      end
      if (line0_edge[slot] < 0 && (total >= LineBytes || b.last)) line0_edge[slot] = cycle;
      if (line1_edge[slot] < 0 && (total >= 2 * LineBytes || b.last)) line1_edge[slot] = cycle;
      delivered[slot] = total;
      if (delivered[slot] > LNH_MAX_DPP) runaway[slot] = 1;
      if (cut_edge[slot] < 0 && delivered[slot] >= LineBytes * int'(cut_lines_i)) cut_edge[slot] = cycle;
      if (b.last) begin
        stream_ended[slot] = 1;
        end_edge[slot] = cycle;
        streams_done++;
      end
    end
    if (b.last) stream_slot[e] = None;
  endfunction

  function automatic void account_ecc(int e, int slot, int total, bit complete);
    int corr;
    int uncorr;
    int kind;
    int line;
    int bit_index;
    corr = 0;
    uncorr = 0;
    kind = detached[e] ? detached_flip[e] : flip_applied[slot] ? plan[slot].flip : 0;
    line = detached[e] ? detached_line[e] : plan[slot].flip_line;
    bit_index = detached[e] ? detached_bit[e] : plan[slot].flip_bit;
    if (kind != 0 && flip_counts(line, bit_index, total)) begin
      if (kind == 1) corr = 1;
      else uncorr = 1;
    end
    corr_max[e] += corr;
    uncorr_max[e] += uncorr;
    if (detached[e]) return;
    if (complete) begin
      corr_min[e] += corr;
      uncorr_min[e] += uncorr;
      if (uncorr != 0) uncorr_done[slot] = 1;
    end else if (kind == 2) begin
      bad_uncertain[slot] = 1;
    end
  endfunction

  // A slot may be freed while its reader still drains two buffered lines and its output beats, because
  // those bytes have left the pool. The read then continues on a copy of the slot.
  function automatic void detach(int e, int slot);
    detached[e] = 1;
    for (int i = 0; i < LNH_MAX_DPP; i++) detached_data[e][i] = wdata[slot][i];
    detached_len[e] = closed_len[slot];
    detached_bad[e] = plan[slot].bad_end || truncated[slot] || runaway[slot] || uncorr_done[slot];
    detached_uncertain[e] = bad_uncertain[slot];
    detached_flip[e] = flip_applied[slot] ? plan[slot].flip : 0;
    detached_line[e] = plan[slot].flip_line;
    detached_bit[e] = plan[slot].flip_bit;
    read_busy[slot] = 0;
  endfunction

  function automatic void end_read(int e, bit complete);
    int slot;
    slot = job[e].slot;
    if (reader_state[e] == ReaderRequest) begin
      reads_resolved[slot]++;
      read_pending[slot] = 0;
    end else begin
      account_ecc(e, slot, complete ? read_pos[e] : stored_len(slot), complete);
      if (!detached[e]) begin
        read_busy[slot] = 0;
        read_end_edge[slot] = cycle;
      end
      if (complete) reads_done++;
      else reads_aborted++;
    end
    detached[e] = 0;
    reader_state[e] = ReaderIdle;
    prev_stall[e] = 0;
    idle_edge[e] = cycle;
    early_read[e] = 0;
    line_wait_from[e] = -1;

    // a read taken behind this one goes on, or ends with it on a stop, and a request still waiting stays
    if (follow_state[e] == FollowTaken) begin
      follow_state[e] = FollowNone;
      job[e] = follow_job[e];
      begin_read(e, follow_start[e]);
      follow_last[e] = cycle;
      gate_from[e] = -1;
      if (!complete) end_read(e, 0);
    end else if (follow_state[e] == FollowAsked || follow_state[e] == FollowPicked) begin
      follow_state[e] = FollowNone;
      job[e] = follow_job[e];
      reader_state[e] = ReaderRequest;
    end
  endfunction

  function automatic void begin_read(int e, int start);
    int slot;
    slot = job[e].slot;
    reader_state[e] = ReaderStream;
    read_start[e] = start;
    read_pos[e] = 0;
    read_beats[e] = 0;
    first_seen[e] = 0;
    fifo_bytes[e] = 0;
    pace_credit[e] = 0;
    early_read[e] = 0;
    follow_last[e] = -1;
    stream_picked[e] = 0;
    gate_from[e] = gate_edge[slot] < 0 ? start : -1;
    stall_left[e] = plan[slot].rd_stall_len[job[e].read];
  endfunction

  function automatic void on_detached_beat(int e, lnh_rd_beat_t b);
    int index;
    bit expect_bad;
    if (!b.last && b.count != beat_bytes(e)) error($sformatf("egress %0d middle beat with %0d bytes", e, b.count));
    for (int i = 0; i < int'(b.count) && i < beat_bytes(e); i++) begin
      index = read_pos[e] + i;
      if (index >= detached_len[e]) begin
        error($sformatf("egress %0d returned byte %0d past the length %0d of a freed slot", e, index,
                        detached_len[e]));
        break;
      end
      if (detached_flip[e] == 2 && index / LineBytes == detached_line[e] &&
          flip_counts(detached_line[e], detached_bit[e], detached_len[e])) begin
        continue;
      end
      if (b.data[i] != detached_data[e][index]) begin
        error($sformatf("egress %0d byte %0d read %02h after its slot was freed, written %02h", e, index,
                        b.data[i], detached_data[e][index]));
        break;
      end
    end
    read_pos[e] += int'(b.count);
    read_beats[e]++;
    fifo_bytes[e] += int'(b.count);
    if (!b.last) return;
    if (read_pos[e] != detached_len[e]) begin
      error($sformatf("egress %0d read %0d bytes of a freed slot of %0d", e, read_pos[e], detached_len[e]));
    end
    expect_bad = detached_bad[e] ||
        (detached_flip[e] == 2 && flip_counts(detached_line[e], detached_bit[e], read_pos[e]));
    if (!detached_uncertain[e] && b.bad != expect_bad) begin
      error($sformatf("egress %0d last beat bad=%0d after its slot was freed, expected %0d", e, b.bad,
                      expect_bad));
    end
    quiet_from[e] = cycle + 1;
    end_read(e, 1);
  endfunction

  function automatic void check_total(int slot, int total);
    if (total != closed_len[slot]) begin
      error($sformatf("slot %0d read returned %0d bytes, slot status length %0d", slot, total,
                      closed_len[slot]));
    end
  endfunction

  function automatic void on_read_beat(int e, lnh_rd_beat_t b);
    int slot;
    int avail;
    int total;
    bit expect_bad;
    int index;
    slot = job[e].slot;
    if (detached[e]) begin
      on_detached_beat(e, b);
      return;
    end
    avail = available(slot);
    if (b.count > beat_bytes(e)) error($sformatf("egress %0d beat count %0d", e, b.count));
    if (!b.last && b.count != beat_bytes(e)) error($sformatf("egress %0d middle beat with %0d bytes", e, b.count));
    if (!b.last && !truncated[slot] && !runaway[slot] && stored_len(slot) != 0 &&
        read_pos[e] + int'(b.count) >= stored_len(slot)) begin
      error($sformatf("egress %0d beat without last completes the %0d bytes of slot %0d", e, stored_len(slot), slot));
    end
    for (int i = 0; i < int'(b.count) && i < beat_bytes(e); i++) begin
      index = read_pos[e] + i;
      if (index >= avail) begin
        error($sformatf("egress %0d returned byte %0d of slot %0d with %0d bytes written", e, index,
                        slot, avail));
        break;
      end
      if (plan[slot].flip == 2 && flip_applied[slot] && index / LineBytes == plan[slot].flip_line &&
          flip_counts(plan[slot].flip_line, plan[slot].flip_bit, stored_len(slot))) begin
        continue;
      end
      if (b.data[i] != wdata[slot][index]) begin
        error($sformatf("egress %0d slot %0d byte %0d read %02h, written %02h", e, slot, index,
                        b.data[i], wdata[slot][index]));
        break;
      end
    end
    read_pos[e] += int'(b.count);
    read_beats[e]++;
    fifo_bytes[e] += int'(b.count);
    if (!b.last) return;
    total = read_pos[e];
    if (!stream_ended[slot]) error($sformatf("egress %0d ended slot %0d before its stream ended", e, slot));
    if (truncated[slot] || runaway[slot]) begin
      if (closed_edge[slot] >= 0) check_total(slot, total);
      else pending_total[slot] = total;
    end else if (total != stored_len(slot)) begin
      error($sformatf("egress %0d slot %0d read %0d bytes, written %0d", e, slot, total,
                      stored_len(slot)));
    end
    expect_bad = plan[slot].bad_end || truncated[slot] || runaway[slot] || uncorr_done[slot] ||
        (flip_applied[slot] && plan[slot].flip == 2 &&
         flip_counts(plan[slot].flip_line, plan[slot].flip_bit, total));
    if (!bad_uncertain[slot] && b.bad != expect_bad) begin
      error($sformatf("egress %0d slot %0d last beat bad=%0d, expected %0d", e, slot, b.bad, expect_bad));
    end
    quiet_from[e] = cycle + 1;
    end_read(e, 1);
  endfunction

  function automatic void check_slot_stat(int slot);
    lnh_slot_stat_t st;
    bit may_be_bad;
    int cut;
    st = slot_stat_o[slot];
    cut = int'(cut_lines_i);
    if (cycle < bound_edge[slot] + 2) return;
    may_be_bad = plan[slot].bad_end && stream_ended[slot] || truncated[slot] || runaway[slot] ||
        uncorr_done[slot] || bad_uncertain[slot] || (plan[slot].flip == 2 && flip_applied[slot] &&
        flip_counts(plan[slot].flip_line, plan[slot].flip_bit, stored_len(slot)));
    if (st.bad && !may_be_bad && !free_late_reported[slot]) begin
      error($sformatf("slot %0d reports bad", slot));
      free_late_reported[slot] = 1;
    end
    if (st.closed) begin
      if (!stream_ended[slot]) error($sformatf("slot %0d closed before its stream ended", slot));
      if (!st.cut_ready) error($sformatf("slot %0d closed without cut_ready", slot));
      if (closed_edge[slot] < 0) begin
        closed_edge[slot] = cycle;
        closed_len[slot] = int'(st.len);
        last_bad[slot] = st.bad;
        if (end_edge[slot] >= 0 && cycle - end_edge[slot] > close_latency_max) begin
          close_latency_max = cycle - end_edge[slot];
        end
        if (truncated[slot] || runaway[slot]) begin
          if (int'(st.len) > available(slot)) begin
            error($sformatf("slot %0d closed with %0d bytes, %0d delivered", slot, st.len,
                            available(slot)));
          end
          if (!st.bad) error($sformatf("slot %0d closed good after port down or overrun", slot));
          if (pending_total[slot] >= 0) check_total(slot, pending_total[slot]);
        end else begin
          if (int'(st.len) != stored_len(slot)) begin
            error($sformatf("slot %0d closed with length %0d, written %0d", slot, st.len,
                            stored_len(slot)));
          end
          if (st.bad != plan[slot].bad_end) begin
            error($sformatf("slot %0d closed with bad=%0d, stream bad=%0d", slot, st.bad,
                            plan[slot].bad_end));
          end
        end
      end else begin
        if (int'(st.len) != closed_len[slot]) error($sformatf("slot %0d length changed after close", slot));
        if (last_bad[slot] && !st.bad) error($sformatf("slot %0d bad flag cleared while held", slot));
        last_bad[slot] = st.bad;
      end
    end else begin
      if (closed_edge[slot] >= 0) error($sformatf("slot %0d reopened while held", slot));
      // an open slot counts the bytes its writer has taken in, in whole beats
      if (st.len % beat_bytes(owner(slot)) != 0) error($sformatf("slot %0d open with length %0d", slot, st.len));
      if (int'(st.len) > delivered[slot]) begin
        error($sformatf("slot %0d open length %0d ahead of %0d bytes delivered", slot, st.len,
                        delivered[slot]));
      end
      if (stream_ended[slot] && cycle - end_edge[slot] > CloseBound) begin
        error($sformatf("slot %0d not closed %0d cycles after its stream ended", slot, CloseBound));
        end_edge[slot] = cycle;
      end
    end
    if (st.cut_ready && !st.closed && delivered[slot] < LineBytes * cut) begin
      error($sformatf("slot %0d cut_ready with %0d bytes delivered, cut_lines %0d", slot,
                      delivered[slot], cut));
    end
    if (!st.cut_ready && cut_edge[slot] >= 0 && cycle - cut_edge[slot] > CloseBound) begin
      error($sformatf("slot %0d cut_ready missing %0d cycles after %0d lines", slot, CloseBound, cut));
      cut_edge[slot] = cycle;
    end
  endfunction

  function automatic void check_free(int slot);
    int due;
    int remaining;
    int held;
    if (slot_free_o[slot]) begin
      if (slot_state[slot] != SlotHeld) begin
        error($sformatf("slot %0d freed while not held (%s)", slot, slot_state[slot].name()));
        return;
      end
      if (eligible_edge[slot] < 0 || eligible_edge[slot] >= cycle || closed_edge[slot] < 0) begin
        error($sformatf("slot %0d freed early: live %0d%0d, stream ended %0d, closed %0d, read pending %0d",
                        slot, live[2*slot], live[2*slot+1], stream_ended[slot], closed_edge[slot] >= 0,
                        read_pending[slot]));
      end
      due = 0;
      for (int e = 0; e < NE; e++) begin
        if ((reader_state[e] == ReaderStream || reader_state[e] == ReaderAbort) && job[e].slot == slot &&
            !detached[e]) begin
          due = -1;
          remaining = closed_len[slot] - read_pos[e];
          held = int'(lnh_buf_pkg::lnh_reader_lines(Cfg, e)) * LineBytes + 2 * beat_bytes(e);
          if (closed_edge[slot] < 0 ||
              remaining > ((follow_state[e] == FollowTaken || stream_picked[e]) ? held : 2 * LineBytes + 8)) begin
            error($sformatf("slot %0d freed while egress %0d still had %0d bytes to read", slot, e,
                            remaining));
          end
          detach(e, slot);
        end
      end
      if (due == 0) begin
        due = eligible_edge[slot] > closed_edge[slot] ? eligible_edge[slot] : closed_edge[slot];
        if (read_end_edge[slot] > due) due = read_end_edge[slot];
        if (cycle - due > free_latency_max) free_latency_max = cycle - due;
      end
      slot_state[slot] = SlotIdle;
      idle_wait[slot] = (contention != 0) ? rnd(1, 4) : rnd(2, 40);
      frees++;
      return;
    end
    if (slot_state[slot] == SlotHeld && eligible_edge[slot] >= 0 && closed_edge[slot] >= 0 &&
        !read_busy[slot] && !free_late_reported[slot]) begin
      due = eligible_edge[slot] > closed_edge[slot] ? eligible_edge[slot] : closed_edge[slot];
      if (read_end_edge[slot] > due) due = read_end_edge[slot];
      if (cycle - due > FreeBound) begin
        error($sformatf("slot %0d not freed %0d cycles after its last release, close and read", slot,
                        FreeBound));
        free_late_reported[slot] = 1;
      end
    end
  endfunction

  function automatic void check_ecc_counts(string where);
    for (int e = 0; e < NE; e++) begin
      if (corr_seen[e] < corr_min[e] || corr_seen[e] > corr_max[e]) begin
        error($sformatf("%s: egress %0d corrected events %0d, expected %0d to %0d", where, e,
                        corr_seen[e], corr_min[e], corr_max[e]));
      end
      if (uncorr_seen[e] < uncorr_min[e] || uncorr_seen[e] > uncorr_max[e]) begin
        error($sformatf("%s: egress %0d uncorrectable events %0d, expected %0d to %0d", where, e,
                        uncorr_seen[e], uncorr_min[e], uncorr_max[e]));
      end
    end
  endfunction

  function automatic void on_port_down(int p);
    for (int s = 0; s < NS; s++) begin
      if (owner(s) == p && slot_state[s] == SlotHeld && plan[s].has_dpp && !stream_ended[s]) begin
        truncated[s] = 1;
        stream_ended[s] = 1;
        end_edge[s] = cycle;
        if (gate_edge[s] < 0) gate_edge[s] = cycle;
      end
    end
    stream_slot[p] = None;
    if (reader_state[p] == ReaderStream || reader_state[p] == ReaderAbort) begin
      end_read(p, 0);
      quiet_from[p] = cycle + 2;
    end
    if (reader_state[p] == ReaderRequest) begin
      end_read(p, 0);
    end
    while (job_queue[p].size() > 0) begin
      job[p] = job_queue[p].pop_front();
      reader_state[p] = ReaderRequest;
      end_read(p, 0);
    end
  endfunction

  function automatic void trace();
    int s;
    s = trace_slot;
    if (s < 0) return;
    for (int e = 0; e < NE; e++) begin
      if (bind_valid_i[e] && int'(bind_i[e].slot) == s) $display("%0d bind e%0d %p", cycle, e, bind_i[e]);
      if (rd_req_valid_i[e] && int'(rd_req_i[e].slot) == s)
        $display("%0d rd_req e%0d ready %0d", cycle, e, rd_req_ready_o[e]);
      if (reader_state[e] != ReaderIdle && job[e].slot == s && (rd_valid_o[e] || rd_abort_i[e]))
        $display("%0d rd e%0d valid %0d ready %0d %p abort %0d", cycle, e, rd_valid_o[e], rd_ready_i[e],
                 rd_o[e], rd_abort_i[e]);
    end
    for (int r = 0; r < NR; r++)
      if (rel_valid_i[r] && int'(rel_desc_i[r]) / 2 == s) $display("%0d release %0d src %0d", cycle, rel_desc_i[r], r);
    if (hs_wr_valid_i && int'(hs_wr_i.slot) == s) $display("%0d hs write copy %0d", cycle, hs_wr_i.copy);
    if (slot_free_o[s]) $display("%0d free", cycle);
    if (dpp_valid_i[owner(s)]) $display("%0d beat e%0d %p pd %b", cycle, owner(s), dpp_i[owner(s)], port_down_i);
    if (port_down_i != '0) $display("%0d port_down %b", cycle, port_down_i);
    $display("%0d stat %p", cycle, slot_stat_o[s]);
  endfunction

  // A primary descriptor read by an idle reader's endpoint starts that reader early, and a later read does not
  // replace it. Only the plain case is checked, a closed slot with data and a reader that has been idle long
  // enough for any dropped lines to return. The unit's reader is idle once it has fetched its last line, which
  // can be before the last beat leaves, so a read during a stream may start it too. Any such start leaves the
  // reader's state open until its next request. A copy descriptor or a slot that is not live starts nothing.
  function automatic void note_pick(int e, int desc);
    int slot;
    bit idle;
    bit starts;
    slot = desc / 2;
    starts = desc % 2 == 0 && (live[2*slot] || live[2*slot+1]);
    if ($test$plusargs("verbose")) begin
      $display("%0d hs read e%0d desc %0d live %0d%0d reader %s pick %0d/%0d slot %0d", cycle, e, desc, live[2*slot],
               live[2*slot+1], reader_state[e].name(), pick_valid[e], pick_blocked[e], pick_slot[e]);
    end
    if (desc % 2 == 0) primary_read_edge[slot] = cycle;
    if (desc % 2 == 0 && reader_state[e] == ReaderStream) stream_picked[e] = 1;
    idle = reader_state[e] == ReaderIdle && !(e < NP && pool_down[e]);
    if (pick_valid[e] || !starts) return;
    if (!idle) begin
      pick_blocked[e] = 1;
      pick_edge[e] = cycle;
      return;
    end
    if (!pick_blocked[e] && cycle - idle_edge[e] >= IdleLatency + WaitBound &&
        slot_state[slot] == SlotHeld && closed_edge[slot] >= 0 && closed_len[slot] > 0) begin
      pick_valid[e] = 1;
    end else begin
      pick_blocked[e] = 1;
    end
    pick_slot[e] = slot;
    pick_edge[e] = cycle;
  endfunction

  function automatic void check_early(int e);
    int latency;
    latency = cycle - read_start[e];
    early_checked++;
    if (latency < early_latency_min) early_latency_min = latency;
    if (latency > early_latency_max) early_latency_max = latency;
    if (latency != EarlyBeat) begin
      error($sformatf("egress %0d first beat of slot %0d %0d cycles after its request, early start %0d cycles before",
                      e, job[e].slot, latency, read_start[e] - pick_edge[e]));
    end
  endfunction

  function automatic void check_window(int e);
    int latency;
    latency = cycle - line_wait_from[e];
    line_wait_from[e] = -1;
    window_checked++;
    if (latency > window_latency_max) window_latency_max = latency;
    if (latency > WindowPath) begin
      error($sformatf("egress %0d byte %0d of slot %0d came %0d cycles after its beat, bound %0d", e, read_pos[e],
                      job[e].slot, latency, WindowPath));
    end
  endfunction

  // A cut-through read that starts before the start threshold is in gives its first beat only after the
  // threshold's beat, and from the window WindowPath cycles after it at the latest. A stream that ends in its
  // first beat is never shown open, so it is read from the pool after the close.
  function automatic void check_gate(int e);
    int slot;
    slot = job[e].slot;
    if (gate_edge[slot] < 0 || cycle <= gate_edge[slot]) begin
      error($sformatf("egress %0d first beat of slot %0d before %0d bytes were in", e, slot, GateBytes));
    end else if (gate_from[e] >= 0 && !gate_closed[slot]) begin
      gate_checked++;
      if (cycle - gate_edge[slot] > gate_latency_max) gate_latency_max = cycle - gate_edge[slot];
      if (cycle - gate_edge[slot] > WindowPath) begin
        error($sformatf("egress %0d first beat of slot %0d %0d cycles after its start threshold, bound %0d", e,
                        slot, cycle - gate_edge[slot], WindowPath));
      end
    end
  endfunction

  // The first beat of a read started at edge s leaves by max(c1, s + K) + 9 + W, with c1 the edge of the
  // last beat of line 1 on dpp_i (or of the stream's end), and W and K the reader's bank wait and owned
  // step. The bound holds for a reader whose egress takes every beat and whose slot was neither cut short
  // nor overrun.
  function automatic void check_line1(int e);
    int slot;
    int wait_bound;
    int step;
    int from;
    int bound;
    int start;
    slot = job[e].slot;
    if (plan[slot].rd_ready[job[e].read] != 1000 || plan[slot].rd_stall_at[job[e].read] >= 0) return;
    if (truncated[slot] || runaway[slot] || !plan[slot].has_dpp || line1_edge[slot] < 0) return;
    wait_bound = (e == 0) ? 4 * Banks - 1 : WaitBound;
    step = (e == 0) ? 4 : OwnedStep;
    start = follow_last[e] > read_start[e] ? follow_last[e] : read_start[e];
    from = start + step > line1_edge[slot] ? start + step : line1_edge[slot];
    bound = from + 9 + wait_bound;
    line1_checked++;
    if (bound - cycle < line1_margin_min) line1_margin_min = bound - cycle;
    if (cycle > bound) begin
      error($sformatf("egress %0d first beat of slot %0d at %0d, bound %0d (request %0d, line 1 in at %0d)", e,
                      slot, cycle, bound, start, line1_edge[slot]));
    end
  endfunction

  function automatic void monitor();
    lnh_hs_rsp_t rsp;
    hs_expect_t expect_rsp;
    int slot;
    int desc;

    trace();

    // outputs
    for (int e = 0; e < NE; e++) begin
      if (ecc_corr_o[e]) corr_seen[e]++;
      if ((ecc_corr_o[e] || ecc_uncorr_o[e]) && $test$plusargs("verbose")) begin
        $display("%0d ecc egress %0d corr %0d uncorr %0d state %s slot %0d pos %0d", cycle, e, ecc_corr_o[e],
                 ecc_uncorr_o[e], reader_state[e].name(), job[e].slot, read_pos[e]);
      end
      if (ecc_uncorr_o[e]) uncorr_seen[e]++;
    end
    for (int s = 0; s < NS; s++) if (slot_state[s] == SlotHeld) check_slot_stat(s);
    for (int s = 0; s < NS; s++) check_free(s);
    for (int e = 0; e < NE; e++) begin
      while (hs_expect[e].size() > 0 && hs_expect[e][0].due < cycle) begin
        error($sformatf("header store response to egress %0d missing", e));
        void'(hs_expect[e].pop_front());
      end
      if (hs_rsp_valid_o[e]) begin
        rsp = hs_rsp_o[e];
        if (hs_expect[e].size() == 0 || hs_expect[e][0].due != cycle) begin
          error($sformatf("header store response to egress %0d at an unexpected cycle", e));
        end else begin
          expect_rsp = hs_expect[e].pop_front();
          if (expect_rsp.flip == 2) begin
            if (!rsp.bad) error($sformatf("header store slot %0d double error not flagged", expect_rsp.slot));
          end else if (rsp.bad || rsp.entry != expect_rsp.entry) begin
            error($sformatf("header store slot %0d to egress %0d: bad=%0d entry %h, expected %h",
                            expect_rsp.slot, e, rsp.bad, rsp.entry, expect_rsp.entry));
          end
        end
      end
    end

    // readers
    for (int e = 0; e < NE; e++) begin
      if (prev_stall[e]) begin
        if (!rd_valid_o[e]) error($sformatf("egress %0d dropped rd_valid_o without a handshake", e));
        else if (rd_o[e] != prev_beat[e]) error($sformatf("egress %0d changed a stalled beat", e));
      end
      prev_stall[e] = 0;
      if (rd_valid_o[e] && reader_state[e] != ReaderStream && reader_state[e] != ReaderAbort &&
          cycle >= quiet_from[e]) begin
        error($sformatf("egress %0d rd_valid_o with no read in progress", e));
        quiet_from[e] = 1 << 30;
      end
      if (reader_state[e] == ReaderStream) begin
        if (rd_valid_o[e] && line_wait_from[e] >= 0) check_window(e);
        if (rd_valid_o[e] && !first_seen[e]) begin
          first_seen[e] = 1;
          pace_credit[e] = 0;
          if (cycle - read_start[e] < EarlyBeat) begin
            error($sformatf("egress %0d first beat %0d cycles after its request", e, cycle - read_start[e]));
          end
          if (early_read[e]) check_early(e);
          check_gate(e);
          check_line1(e);
          if (follow_last[e] >= 0) begin
            if (cycle - follow_last[e] == 1) follow_next++;
            if (cycle - follow_last[e] > follow_gap_max) follow_gap_max = cycle - follow_last[e];
          end
          if (!plan[job[e].slot].rd_cut[job[e].read] && follow_last[e] < 0) begin
            if (idle_latency < 0) begin
              idle_latency = cycle - read_start[e];
              if (idle_latency != IdleLatency) begin
                error($sformatf("first beat on an idle pool %0d cycles after the request, expected %0d",
                                idle_latency, IdleLatency));
              end
            end
            if (cycle - read_start[e] > latency_max) latency_max = cycle - read_start[e];
            if (cycle - read_start[e] < latency_min) latency_min = cycle - read_start[e];
            latency_sum += cycle - read_start[e];
            latency_count++;
          end
        end
        if (rd_valid_o[e] && rd_ready_i[e] && e == 0 && job[e].slot == up_read_slot) begin
          if (up_first < 0) up_first = cycle;
          if (rd_o[e].last) up_last = cycle;
        end
        if (rd_valid_o[e] && rd_ready_i[e]) on_read_beat(e, rd_o[e]);
        else if (rd_valid_o[e]) begin
          prev_stall[e] = 1;
          prev_beat[e] = rd_o[e];
        end
      end else if (reader_state[e] == ReaderAbort && rd_abort_i[e]) begin
        end_read(e, 0);
        quiet_from[e] = cycle + 2;
      end
      if (reader_state[e] == ReaderStream && follow_state[e] == FollowAsked && rd_req_valid_i[e] &&
          rd_req_ready_o[e]) begin
        slot = follow_job[e].slot;
        follow_state[e] = FollowTaken;
        follow_start[e] = cycle;
        follow_taken++;
        if (follow_picked[e]) follow_picked_taken++;
        if (plan[job[e].slot].empty_tail && stored_len(job[e].slot) % LineBytes == 0) follow_empty_taken++;
        read_pending[slot] = 0;
        read_busy[slot] = 1;
        reads_resolved[slot]++;
        pick_valid[e] = 0;
        pick_blocked[e] = 0;
      end
      if (reader_state[e] == ReaderRequest && rd_req_valid_i[e] && rd_req_ready_o[e]) begin
        slot = job[e].slot;
        begin_read(e, cycle);
        read_pending[slot] = 0;
        read_busy[slot] = 1;
        reads_resolved[slot]++;
        if (pick_valid[e] && pick_slot[e] == slot) begin
          if (cycle - pick_edge[e] >= EarlyLead && cycle - pick_edge[e] <= EarlyGiveUp - 4) begin
            early_read[e] = 1;
          end else begin
            early_skipped++;
          end
        end
        pick_valid[e] = 0;
        pick_blocked[e] = 0;
      end
    end

    // header store requests, then writes
    for (int e = 0; e < NE; e++) begin
      if (hs_req_valid_i[e] && hs_req_ready_o[e]) begin
        slot = int'(hs_req_i[e]) / 2;
        hs_expect[e].push_back(hs_expect_t'{cycle + LNH_HS_LATENCY, slot, hs_mem[slot], hs_flip[slot]});
        if (hs_flip[slot] == 1) begin
          corr_min[e]++;
          corr_max[e]++;
        end else if (hs_flip[slot] == 2) begin
          uncorr_min[e]++;
          uncorr_max[e]++;
        end
        if (hs_wr_valid_i && int'(hs_wr_i.slot) == slot) collisions++;
        hs_busy[e] = 0;
        hs_reads++;
        note_pick(e, int'(hs_req_i[e]));
      end
    end
    if (hs_wr_valid_i) begin
      slot = int'(hs_wr_i.slot);
      hs_mem[slot] = hs_wr_i.entry;
      hs_written[slot] = 1;
      hs_flip[slot] = 0;
      live[2*slot] = 1;
      if (hs_wr_i.copy) live[2*slot+1] = 1;
      if (slot_state[slot] == SlotHeld && !hs_done[slot]) begin
        hs_done[slot] = 1;
        if (hs_wr_i.copy) release_queue.push_back(release_t'{2 * slot + 1, cycle + plan[slot].rel_delay[1]});
      end
    end

    // releases
    for (int r = 0; r < NR; r++) begin
      if (rel_valid_i[r]) begin
        desc = int'(rel_desc_i[r]);
        if (!live[desc]) error($sformatf("testbench: release of descriptor %0d that is not live", desc));
        live[desc] = 0;
      end
    end

    // ingress
    for (int p = 0; p < NP; p++) begin
      if (pool_down[p] && !down_seen[p]) on_port_down(p);
      down_seen[p] = pool_down[p];
    end
    for (int e = 0; e < NE; e++) begin
      if (e < NP && pool_down[e]) continue;
      if (bind_valid_i[e]) on_bind(e, bind_i[e]);
      if (dpp_valid_i[e]) on_beat(e, dpp_i[e]);
    end

    // early starts that end without a request
    for (int e = 0; e < NE; e++) begin
      if (e < NP && pool_down[e]) idle_edge[e] = cycle;
      if (pick_valid[e] && (!live[2*pick_slot[e]] && !live[2*pick_slot[e]+1] ||
                            e < NP && pool_down[e] || cycle - pick_edge[e] > EarlyGiveUp)) begin
        pick_valid[e] = 0;
        pick_blocked[e] = 1;
      end
      if (pick_blocked[e] && cycle - pick_edge[e] > EarlyGiveUp + 2 * WaitBound + 16) pick_blocked[e] = 0;
    end

    // free eligibility
    for (int s = 0; s < NS; s++) begin
      if (slot_state[s] == SlotHeld && eligible_edge[s] < 0 && !live[2*s] && !live[2*s+1] &&
          stream_ended[s] && !read_pending[s]) begin
        eligible_edge[s] = cycle;
      end
    end
  endfunction

  function automatic void check_reset_outputs();
    if (rd_req_ready_o != '0 || hs_req_ready_o != '0 || rd_valid_o != '0 || hs_rsp_valid_o != '0 ||
        slot_free_o != '0 || ecc_corr_o != '0 || ecc_uncorr_o != '0) begin
      error("an output is active during reset");
    end
  endfunction

  // drivers

  function automatic void clear_inputs();
    bind_valid_i <= '0;
    dpp_valid_i <= '0;
    hs_wr_valid_i <= 1'b0;
    hs_req_valid_i <= '0;
    rd_req_valid_i <= '0;
    rd_ready_i <= '0;
    rd_abort_i <= '0;
    rel_valid_i <= '0;
    port_down_i <= '0;
  endfunction

  function automatic void clear_model();
    for (int s = 0; s < NS; s++) begin
      slot_state[s] = SlotIdle;
      idle_wait[s] = check_first_bind ? 0 : 2;
      hs_written[s] = 0;
      hs_flip[s] = 0;
    end
    for (int d = 0; d < ND; d++) live[d] = 0;
    for (int e = 0; e < NE; e++) begin
      record_queue[e].delete();
      bind_queue[e].delete();
      stream_queue[e].delete();
      stream_slot[e] = None;
      ingress_state[e] = IngressIdle;
      ingress_wait[e] = 0;
      tag_count[e] = '0;
      junk_beats[e] = 0;
      job_queue[e].delete();
      reader_state[e] = ReaderIdle;
      follow_state[e] = FollowNone;
      follow_last[e] = -1;
      quiet_from[e] = cycle + 2;
      detached[e] = 0;
      prev_stall[e] = 0;
      idle_edge[e] = cycle;
      pick_valid[e] = 0;
      pick_blocked[e] = 0;
      early_read[e] = 0;
      line_wait_from[e] = -1;
      hs_expect[e].delete();
      hs_direct[e].delete();
      hs_busy[e] = 0;
      corr_seen[e] = 0;
      uncorr_seen[e] = 0;
      corr_min[e] = 0;
      corr_max[e] = 0;
      uncorr_min[e] = 0;
      uncorr_max[e] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      down_timer[p] = 0;
      down_seen[p] = 0;
      down_request[p] = 0;
      down_trailing[p] = 0;
      down_junk[p] = 0;
      down_start[p] = 0;
    end
    hs_write_queue.delete();
    release_queue.delete();
    collide_slot = -1;
  endfunction

  function automatic void drive_port_down(int p);
    bit start;
    lnh_dpp_beat_t beat;
    start = 0;
    down_start[p] = 0;
    // the port sends nothing in the cycle its link comes up, which the pool still counts as port down
    if (down_timer[p] > 0) begin
      down_timer[p]--;
      if (down_timer[p] <= 1) port_down_i[p] <= 1'b0;
      if (down_timer[p] == 0) junk_beats[p] = down_junk[p];
      return;
    end
    if (down_request[p] > 0) begin
      down_timer[p] = down_request[p];
      down_request[p] = 0;
      start = 1;
    end else if (random_faults && chance(1) && chance(400)) begin
      down_timer[p] = rnd(5, 200);
      down_trailing[p] = chance(500);
      down_junk[p] = chance(300) ? rnd(1, 3) : 0;
      start = 1;
    end
    if (!start) return;
    port_down_i[p] <= 1'b1;
    bind_valid_i[p] <= 1'b0;
    dpp_valid_i[p] <= 1'b0;
    rd_req_valid_i[p] <= 1'b0;
    rd_ready_i[p] <= 1'b0;
    rd_abort_i[p] <= 1'b0;
    down_start[p] = 1;
    if (down_trailing[p] && ingress_state[p] == IngressStream) begin
      beat.data = {$urandom, $urandom};
      beat.count = 4'(rnd(0, beat_bytes(p)));
      // the pool still takes this beat, so it carries the stream's own bytes
      for (int i = 0; i < int'(beat.count); i++) begin
        if (current[p].slot >= 0 && stream_pos[p] + i < LNH_MAX_DPP) begin
          beat.data[i] = wdata[current[p].slot][stream_pos[p]+i];
        end
      end
      beat.first = 1'b0;
      beat.last = 1'b1;
      beat.bad = 1'b1;
      beat.tag = stream_tag[p];
      dpp_i[p] <= beat;
      dpp_valid_i[p] <= 1'b1;
    end

    // the link layer behind the port restarts, so queued records are lost
    for (int s = 0; s < NS; s++) begin
      if (owner(s) == p && slot_state[s] == SlotQueued) begin
        slot_state[s] = SlotIdle;
        idle_wait[s] = rnd(0, 20);
      end
    end
    record_queue[p].delete();
    bind_queue[p].delete();
    stream_queue[p].delete();
    ingress_state[p] = IngressIdle;
    ingress_wait[p] = 0;
    tag_count[p] = '0;
  endfunction

  function automatic void drive_ingress(int e);
    lnh_dpp_beat_t beat;
    int remaining;
    int count;
    record_t rec;
    bind_item_t item;
    if (e < NP && down_timer[e] > 0) begin
      if (!down_start[e]) begin
        bind_valid_i[e] <= 1'b0;
        dpp_valid_i[e] <= 1'b0;
      end
      return;
    end
    bind_valid_i[e] <= 1'b0;
    dpp_valid_i[e] <= 1'b0;

    case (ingress_state[e])
      IngressIdle: begin
        if (ingress_wait[e] > 0) begin
          ingress_wait[e]--;
        end else if (junk_beats[e] > 0) begin
          junk_beats[e]--;
          beat.data = {$urandom, $urandom};
          beat.count = 4'(beat_bytes(e));
          beat.first = 1'b0;
          beat.last = junk_beats[e] == 0 && chance(500);
          beat.bad = 1'b0;
          beat.tag = 2'($urandom);
          dpp_i[e] <= beat;
          dpp_valid_i[e] <= 1'b1;
        end else if (record_queue[e].size() > 0) begin
          rec = record_queue[e].pop_front();
          current[e] = rec;
          stream_tag[e] = tag_count[e];
          tag_count[e] = tag_count[e] + 1'b1;
          if (rec.has_bind) begin
            item.word.slot = LNH_SLOT_W'(rec.bind_slot);
            item.word.accept = rec.accept;
            item.word.has_dpp = rec.has_dpp;
            item.word.tag = stream_tag[e];
            item.due = cycle + rec.bind_delay;
            bind_queue[e].push_back(item);
          end
          if (rec.has_dpp) begin
            stream_queue[e].push_back(rec.slot);
            ingress_state[e] = IngressGap;
            ingress_wait[e] = rec.start_gap - 1;
            stream_pos[e] = 0;
            stream_sent[e] = 0;
          end else begin
            ingress_wait[e] = rnd(4, 10);
          end
        end
      end
      IngressGap: begin
        if (ingress_wait[e] > 0) ingress_wait[e]--;
        else ingress_state[e] = IngressStream;
      end
      default: ;
    endcase

    if (ingress_state[e] == IngressStream && chance(current[e].pace)) begin
      rec = current[e];
      remaining = rec.len - stream_pos[e];
      count = remaining > beat_bytes(e) ? beat_bytes(e) : remaining;
      beat.first = !stream_sent[e];
      beat.last = remaining <= beat_bytes(e) && !(rec.empty_tail && remaining == beat_bytes(e));
      beat.count = 4'(count);
      beat.bad = beat.last && rec.bad_end;
      beat.tag = stream_tag[e];
      beat.data = '0;
      for (int i = 0; i < beat_bytes(e); i++) begin
        if (i < count && rec.slot >= 0 && stream_pos[e] + i < LNH_MAX_DPP) begin
          beat.data[i] = wdata[rec.slot][stream_pos[e]+i];
        end else begin
          beat.data[i] = 8'($urandom);
        end
      end
      dpp_i[e] <= beat;
      dpp_valid_i[e] <= 1'b1;
      stream_pos[e] += count;
      stream_sent[e] = 1;
      if (beat.last) begin
        ingress_state[e] = IngressIdle;
        ingress_wait[e] = rnd(4, 10);
      end
    end

    // rx_ack binds in record order, up to six cycles after the record
    if (bind_queue[e].size() > 0 && bind_queue[e][0].due <= cycle) begin
      bind_i[e] <= bind_queue[e][0].word;
      bind_valid_i[e] <= 1'b1;
      void'(bind_queue[e].pop_front());
    end
  endfunction

  function automatic void drive_reader(int e);
    plan_t p;
    lnh_rd_req_t request;
    rd_abort_i[e] <= 1'b0;
    if (e < NP && down_timer[e] > 0) return;
    case (reader_state[e])
      ReaderIdle: begin
        rd_ready_i[e] <= 1'b0;
        if (job_queue[e].size() > 0) begin
          job[e] = job_queue[e].pop_front();
          reader_state[e] = ReaderRequest;
          request.slot = LNH_SLOT_W'(job[e].slot);
          request.len = LNH_LEN_W'(stored_len(job[e].slot));
          rd_req_i[e] <= request;
          rd_req_valid_i[e] <= 1'b1;
        end else begin
          rd_req_valid_i[e] <= 1'b0;
        end
      end
      ReaderRequest: begin
        rd_ready_i[e] <= 1'b0;
        rd_req_valid_i[e] <= 1'b1;
      end
      ReaderStream: begin
        p = plan[job[e].slot];
        if (follow_on[e] && follow_state[e] == FollowNone && job_queue[e].size() > 0) begin
          follow_job[e] = job_queue[e].pop_front();
          follow_picked[e] = chance(300);
          request.slot = LNH_SLOT_W'(follow_job[e].slot);
          request.len = LNH_LEN_W'(stored_len(follow_job[e].slot));
          rd_req_i[e] <= request;
          if (follow_picked[e]) begin
            hs_direct[e].push_back(2 * follow_job[e].slot);
            follow_wait[e] = rnd(0, 24);
            follow_state[e] = FollowPicked;
          end else begin
            follow_state[e] = FollowAsked;
          end
        end else if (follow_state[e] == FollowPicked) begin
          if (follow_wait[e] > 0) follow_wait[e]--;
          else follow_state[e] = FollowAsked;
        end
        rd_req_valid_i[e] <= follow_state[e] == FollowAsked;
        if (p.rd_stall_at[job[e].read] >= 0 && read_pos[e] >= p.rd_stall_at[job[e].read] && stall_left[e] > 0) begin
          // the egress stops taking beats, as a link whose tx_ready_i is low
          stall_left[e]--;
          rd_ready_i[e] <= 1'b0;
        end else if (p.rd_abort[job[e].read] >= 0 && read_beats[e] >= p.rd_abort[job[e].read]) begin
          rd_abort_i[e] <= 1'b1;
          rd_ready_i[e] <= 1'b0;
          reader_state[e] = ReaderAbort;
        end else if (p.rd_drain[job[e].read]) begin
          // a framer that sends 2.7 bytes per cycle from an eight-byte buffer
          if (first_seen[e]) begin
            pace_credit[e] += 27;
            while (pace_credit[e] >= 10 && fifo_bytes[e] > 0) begin
              fifo_bytes[e]--;
              pace_credit[e] -= 10;
            end
            if (pace_credit[e] >= 10) begin
              dry_events++;
              if (dry_events <= 5) begin
                error($sformatf("egress %0d ran dry at byte %0d of slot %0d", e, read_pos[e], job[e].slot));
              end
              pace_credit[e] = 0;
            end
          end
          rd_ready_i[e] <= fifo_bytes[e] <= 4;
        end else begin
          rd_ready_i[e] <= chance(p.rd_ready[job[e].read]);
        end
      end
      default: begin
        rd_ready_i[e] <= 1'b0;
        rd_req_valid_i[e] <= follow_state[e] == FollowAsked;
      end
    endcase
  endfunction

  function automatic void drive_hs(int e);
    int slots[$];
    int desc;
    if (hs_busy[e]) return;
    hs_req_valid_i[e] <= 1'b0;
    desc = -1;
    if (hs_direct[e].size() > 0) begin
      desc = hs_direct[e].pop_front();
    end else if (random_hs && !pick_valid[e] && chance((contention != 0) ? 30 : 60)) begin
      for (int s = 0; s < NS; s++) if (hs_written[s]) slots.push_back(s);
      if (slots.size() > 0) desc = 2 * slots[rnd(0, slots.size() - 1)] + rnd(0, 1);
    end
    if (desc < 0) return;
    hs_req_i[e] <= LNH_DESC_W'(desc);
    hs_req_valid_i[e] <= 1'b1;
    hs_busy[e] = 1;
  endfunction

  function automatic void drive_hs_write();
    hs_write_t item;
    lnh_hs_wr_t write;
    hs_wr_valid_i <= 1'b0;
    if (collide_slot >= 0 && hs_busy[collide_port]) begin
      item = hs_write_t'{collide_slot, 1'b0};
    end else if (hs_write_queue.size() > 0) begin
      item = hs_write_queue.pop_front();
    end else begin
      return;
    end
    write.slot = LNH_SLOT_W'(item.slot);
    write.copy = item.copy;
    write.entry = random_entry();
    hs_wr_i <= write;
    hs_wr_valid_i <= 1'b1;
  endfunction

  function automatic void drive_releases();
    int sources[$];
    int source;
    int i;
    rel_valid_i <= '0;
    for (int r = 0; r < NR; r++) sources.push_back(r);
    for (int r = NR - 1; r > 0; r--) begin
      i = rnd(0, r);
      source = sources[r];
      sources[r] = sources[i];
      sources[i] = source;
    end
    i = 0;
    while (i < release_queue.size() && sources.size() > 0) begin
      if (release_queue[i].due <= cycle) begin
        source = sources.pop_front();
        rel_desc_i[source] <= LNH_DESC_W'(release_queue[i].desc);
        rel_valid_i[source] <= 1'b1;
        release_queue.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function automatic void drive_rejects();
    for (int e = 0; e < NE; e++) begin
      if (e < NP && down_timer[e] > 0) continue;
      if (traffic_on && reject_rate > 0 && chance(reject_rate) && record_queue[e].size() < 2) begin
        push_reject(e, chance(600), rnd(0, LNH_MAX_DPP));
      end
    end
  endfunction

  function automatic void drive();
    if (reset_timer > 0) begin
      reset_timer--;
      if (reset_timer > 0) return;
      rst_ni <= 1'b1;
      release_edge = cycle + 1;
    end else if (reset_request > 0) begin
      for (int e = 0; e < NE; e++) begin
        if (reader_state[e] == ReaderStream || reader_state[e] == ReaderAbort) end_read(e, 0);
      end
      check_ecc_counts("before reset");
      reset_timer = reset_request;
      reset_request = 0;
      rst_ni <= 1'b0;
      clear_inputs();
      clear_model();
      return;
    end
    for (int p = 0; p < NP; p++) drive_port_down(p);
    for (int s = 0; s < NS; s++) slot_step(s);
    drive_rejects();
    for (int e = 0; e < NE; e++) drive_ingress(e);
    for (int e = 0; e < NE; e++) drive_reader(e);
    for (int e = 0; e < NE; e++) drive_hs(e);
    drive_hs_write();
    drive_releases();
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      if (cycle > 1) check_reset_outputs();
    end else begin
      monitor();
    end
    pool_down = rst_ni ? port_down_i : '0;
    if (check_first_bind && cycle == release_edge) begin
      if (!bind_valid_i[0]) error("no bind reached the first edge after reset");
      check_first_bind = 0;
    end
    drive();
    if (watchdog > 0 && cycle > watchdog) begin
      $display("FAIL %s: watchdog at cycle %0d%s", name, cycle, errors > 0 ? {", ", first_error} : "");
      $fatal(1);
    end
  end

  // sequencing helpers

  function automatic bit pool_idle();
    for (int s = 0; s < NS; s++) if (slot_state[s] != SlotIdle || plan_queue[s].size() > 0) return 0;
    for (int e = 0; e < NE; e++) begin
      if (record_queue[e].size() > 0 || bind_queue[e].size() > 0 || ingress_state[e] != IngressIdle ||
          job_queue[e].size() > 0 || reader_state[e] != ReaderIdle || follow_state[e] != FollowNone ||
          hs_expect[e].size() > 0 ||
          hs_busy[e] || hs_direct[e].size() > 0 || junk_beats[e] > 0) begin
        return 0;
      end
    end
    for (int p = 0; p < NP; p++) if (down_timer[p] > 0 || down_request[p] > 0) return 0;
    return release_queue.size() == 0 && hs_write_queue.size() == 0 && reset_timer == 0 &&
        reset_request == 0;
  endfunction

  task automatic wait_idle(string what, int limit);
    int start;
    start = cycle;
    if (trace_slot >= -1 && $test$plusargs("verbose")) $display("%0d wait %s", cycle, what);
    repeat (2) @(posedge clk_i);
    while (!pool_idle() && cycle - start < limit) @(posedge clk_i);
    if (!pool_idle()) begin
      for (int s = 0; s < NS; s++) begin
        if (slot_state[s] != SlotIdle) begin
          $display("slot %0d %s live %0d%0d ended %0d closed %0d busy %0d pending %0d reads %0d/%0d",
                   s, slot_state[s].name(), live[2*s], live[2*s+1], stream_ended[s], closed_edge[s] >= 0,
                   read_busy[s], read_pending[s], reads_resolved[s], plan[s].reads);
        end
      end
      error($sformatf("%s: pool not idle after %0d cycles", what, limit));
    end
    repeat (4) @(posedge clk_i);
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic do_reset(int cycles);
    reset_request = cycles;
    @(posedge clk_i);
    while (reset_request > 0 || reset_timer > 0) @(posedge clk_i);
  endtask

  function automatic int slot_of(int e, int k);
    return e == NP ? lnh_ctl_slot(Cfg) : lnh_slot_base(Cfg, e) + k % lnh_port_slots(Cfg, e);
  endfunction

  task automatic expect_ecc(string what, int e, int corr, int uncorr);
    if (corr_seen[e] != corr || uncorr_seen[e] != uncorr) begin
      error($sformatf("%s: egress %0d saw %0d corrected and %0d uncorrectable events, expected %0d and %0d",
                      what, e, corr_seen[e], uncorr_seen[e], corr, uncorr));
    end
  endtask

  // directed cases

  task automatic case_lengths();
    int lengths[$] = '{0, 1, 3, 4, 5, 31, 32, 33, 63, 64, 65, 100, 255, 256, 500, 1000, 1023, 1024};
    plan_t p;
    int k;
    p = base_plan();
    p.len = 256;
    p.rd_egress[0] = 1;
    plan_queue[0].push_back(p);
    wait_idle("idle read", 2000);
    k = 0;
    foreach (lengths[i]) begin
      for (int e = 0; e < NE; e++) begin
        p = base_plan();
        p.len = lengths[i];
        p.empty_tail = (i % 2 == 1) && p.len % beat_bytes(e) == 0 && p.len > 0;
        p.bad_end = (i % 5 == 4);
        p.rd_egress[0] = (e + i) % NE;
        p.rd_ready[0] = (i % 3 == 0) ? 1000 : 400;
        p.reads = (i % 4 == 3) ? 2 : 1;
        p.rd_egress[1] = (e + i + 2) % NE;
        p.copy = (i % 3 == 1);
        p.bind_delay = i % 7;
        p.pace = (i % 2 == 0) ? 1000 : Gen2Pace;
        plan_queue[slot_of(e, k)].push_back(p);
        k++;
      end
    end
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.has_dpp = 0;
      p.len = 0;
      p.reads = 0;
      p.copy = e % 2;
      plan_queue[slot_of(e, 1)].push_back(p);
    end
    wait_idle("lengths", 60000);
  endtask

  task automatic case_rejects();
    plan_t p;
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 700;
      p.pace = Gen2Pace;
      p.rd_egress[0] = (e + 1) % NE;
      p.rel_delay[0] = 200;
      plan_queue[slot_of(e, 0)].push_back(p);
    end
    run_cycles(3);
    for (int e = 0; e < NE; e++) begin
      push_reject(e, 1, 64);
      push_reject(e, 0, 0);
      push_reject(e, 1, 0);
      push_reject(e, 1, 1024);
    end
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 90;
      p.bind_delay = 6;
      p.rd_egress[0] = e;
      plan_queue[slot_of(e, 1)].push_back(p);
    end
    wait_idle("rejects", 30000);
  endtask

  // A rejected bind may name a slot that still holds a stream. Each slot here holds three lines, so the
  // writer's next bank, which a rejected start would record, differs from the bank of the slot's line 0.
  task automatic case_reject_held_slot();
    plan_t p;
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 3 * LineBytes - 16;
      p.rd_egress[0] = (e + 2) % NE;
      p.rd_delay[0] = 300;
      plan_queue[slot_of(e, 0)].push_back(p);
    end
    run_cycles(3);
    for (int e = 0; e < NE; e++) begin
      push_reject(e, 1, 40);
      record_queue[e][$].bind_slot = slot_of(e, 0);
    end
    wait_idle("reject naming a held slot", 20000);
  endtask

  task automatic case_cut_through(int lines);
    plan_t p;
    cut_lines_i = 3'(lines);
    @(posedge clk_i);
    p = base_plan();
    p.len = 1024;
    p.pace = SlowPace;
    p.rd_cut[0] = 1;
    p.rd_egress[0] = 2;
    p.rel_delay[0] = 0;
    plan_queue[3].push_back(p);
    p = base_plan();
    p.len = 300;
    p.pace = Gen1Pace;
    p.rd_cut[0] = 1;
    p.rd_egress[0] = NP;
    p.reads = 2;
    p.rd_cut[1] = 1;
    p.rd_egress[1] = 0;
    plan_queue[lnh_ctl_slot(Cfg)].push_back(p);
    wait_idle($sformatf("cut-through, cut_lines %0d", lines), 20000);
  endtask

  task automatic case_release_early();
    plan_t p;
    int freed_before;

    // released while the writer is open
    p = base_plan();
    p.len = 1024;
    p.pace = SlowPace;
    p.reads = 0;
    p.copy = 1;
    p.rel_delay[0] = 0;
    p.rel_delay[1] = 0;
    plan_queue[9].push_back(p);

    // cut-through read aborted like an underrun after LGOOD, writer still open
    p = base_plan();
    p.len = 1024;
    p.pace = SlowPace;
    p.rd_cut[0] = 1;
    p.rd_egress[0] = 3;
    p.rd_abort[0] = 20;
    p.rel_delay[0] = 0;
    p.copy = 1;
    plan_queue[10].push_back(p);

    // egress port goes down in mid-DPP
    p = base_plan();
    p.len = 1024;
    p.rd_egress[0] = 1;
    p.rd_ready[0] = 200;
    p.rel_delay[0] = 0;
    plan_queue[6].push_back(p);
    while (!(reader_state[1] == ReaderStream && read_beats[1] >= 20)) @(posedge clk_i);
    down_trailing[1] = 0;
    down_junk[1] = 0;
    down_request[1] = 40;
    freed_before = frees;
    wait_idle("release before close", 20000);

    // traffic that reuses the whole pool
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < NS; s++) begin
        p = base_plan();
        p.len = LNH_MAX_DPP - 4 * s;
        p.pace = Gen2Pace;
        p.rd_egress[0] = (s + round) % NE;
        plan_queue[s].push_back(p);
      end
      wait_idle("pool reuse", 40000);
    end
    if (frees - freed_before < 2 * NS + 2) error("pool reuse: not every slot was freed");
  endtask

  task automatic case_ingress_down();
    plan_t p;
    p = base_plan();
    p.len = 1024;
    p.pace = SlowPace;
    p.rd_egress[0] = 0;
    p.copy = 1;
    plan_queue[6].push_back(p);
    p.rd_cut[0] = 1;
    p.rd_egress[0] = 3;
    plan_queue[7].push_back(p);
    while (delivered[6] < 200) @(posedge clk_i);
    down_trailing[2] = 1;
    down_junk[2] = 3;
    down_request[2] = 30;
    wait_idle("ingress port down", 20000);
    p = base_plan();
    p.len = 333;
    p.rd_egress[0] = 4;
    plan_queue[6].push_back(p);
    plan_queue[8].push_back(p);
    wait_idle("after ingress port down", 20000);

    // port down between the bind and the first beat
    p = base_plan();
    p.len = 64;
    p.start_gap = 6;
    p.bind_delay = 0;
    plan_queue[9].push_back(p);
    while (slot_state[9] != SlotHeld) @(posedge clk_i);
    down_trailing[3] = 0;
    down_junk[3] = 0;
    down_request[3] = 10;
    wait_idle("port down before the first beat", 20000);

    // port down just after the last beat, the packet has been received whole
    p = base_plan();
    p.len = 739;
    p.rd_egress[0] = 1;
    plan_queue[6].push_back(p);
    while (!(slot_state[6] == SlotHeld && stream_ended[6])) @(posedge clk_i);
    down_trailing[2] = 0;
    down_junk[2] = 0;
    down_request[2] = 20;
    wait_idle("port down after the last beat", 20000);
  endtask

  task automatic case_abort();
    plan_t p;
    p = base_plan();
    p.len = 800;
    p.reads = 2;
    p.rd_egress[0] = 2;
    p.rd_abort[0] = 10;
    p.rd_egress[1] = 2;
    plan_queue[1].push_back(p);
    p.rd_abort[0] = 0;
    p.rd_egress[0] = NP;
    p.rd_egress[1] = NP;
    plan_queue[10].push_back(p);
    wait_idle("rd_abort", 20000);
  endtask

  task automatic case_early_start();
    plan_t p;
    int checked_before;
    checked_before = early_checked;
    for (int round = 0; round < 6; round++) begin
      for (int e = 0; e < NE; e++) begin
        p = base_plan();
        p.len = 200 + 36 * e;
        p.rd_egress[0] = e;
        p.rd_pick[0] = 40;
        p.rd_delay[0] = 4;
        case (round)
          1: begin
            // the copy stays live until after the read
            p.copy = 1;
            p.rel_delay[1] = 400;
            p.rd_pick[0] = 60;
          end
          2: begin
            // the copy is released before the pick, so only the primary descriptor is live
            p.copy = 1;
            p.rel_delay[1] = 0;
            p.rd_delay[0] = 20;
          end
          3: begin
            p.len = 600;
            p.pace = SlowPace;
            p.rd_cut[0] = 1;
            p.rd_pick[0] = 30;
          end
          4: p.rd_pick[0] = (e % 2 == 0) ? EarlyGiveUp + 20 : 3;
          5: begin
            p.flip = 1;
            p.flip_line = 0;
            p.flip_bit = 40 + e;
          end
          default: ;
        endcase
        plan_queue[slot_of((e + 1) % NE, round)].push_back(p);
      end
      wait_idle($sformatf("early start, round %0d", round), 20000);
    end
    if (early_checked - checked_before < 4 * NE) begin
      error($sformatf("early start: %0d reads qualified for the check, expected at least %0d",
                      early_checked - checked_before, 4 * NE));
    end
  endtask

  // the reader follows the writer's window from before the first beat, on every egress
  task automatic case_window_path();
    int lengths[7] = '{1, 7, 8, 9, 64, 100, 1024};
    int paces[3] = '{1000, Gen2Pace, Gen1Pace};
    plan_t p;
    int checked_before;
    checked_before = gate_checked;
    cut_lines_i = 3'd0;
    foreach (lengths[i]) begin
      for (int e = 0; e < NE; e++) begin
        p = base_plan();
        p.len = lengths[i];
        p.pace = paces[(i + e) % 3];
        p.start_gap = 8;
        p.bad_end = (i == 3 && e % 2 == 1);
        p.empty_tail = (i == 4 && e % 2 == 0);
        p.rd_cut[0] = 1;
        p.rd_egress[0] = e;
        p.rd_pick[0] = (e % 3 == 0) ? 0 : -1;
        p.reads = (i == 6 && e == 0) ? 2 : 1;
        p.rd_egress[1] = (e + 2) % NE;
        plan_queue[slot_of((e + 1) % NE, i)].push_back(p);
      end
      wait_idle($sformatf("window path, %0d bytes", lengths[i]), 20000);
    end
    if (gate_checked - checked_before < 2 * NE) begin
      error($sformatf("window path: %0d first beats waited for the start threshold, expected at least %0d",
                      gate_checked - checked_before, 2 * NE));
    end
  endtask

  // A stall of the egress at each line fills the reader's buffer, so the lines after it come from the pool
  // until the reader takes up the window again. After the stall the egress takes 2.7 bytes per cycle and
  // must not run dry.
  task automatic case_fallback();
    plan_t p;
    cut_lines_i = 3'd0;
    for (int line = 0; line < LNH_SLOT_LINES; line += NE) begin
      for (int e = 0; e < NE; e++) begin
        if (line + e >= LNH_SLOT_LINES) continue;
        p = base_plan();
        p.len = LNH_MAX_DPP;
        p.pace = 1000;
        p.start_gap = 4;
        p.rd_cut[0] = 1;
        p.rd_egress[0] = e;
        p.rd_stall_at[0] = LineBytes * (line + e) + 4;
        p.rd_stall_len[0] = 30 + 7 * e;
        p.rd_ready[0] = (e % 2 == 0) ? 1000 : 700;
        plan_queue[slot_of((e + 2) % NE, line)].push_back(p);
      end
      wait_idle($sformatf("fallback after a stall at line %0d", line), 20000);
    end

    // an egress slower than the ingress
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 700 + 50 * e;
      p.pace = (e % 2 == 0) ? 1000 : Gen2Pace;
      p.start_gap = 4;
      p.rd_cut[0] = 1;
      p.rd_egress[0] = e;
      p.rd_ready[0] = 280;
      plan_queue[slot_of((e + 1) % NE, 1)].push_back(p);
    end
    wait_idle("slow egress", 40000);

    // a long stall behind a slow writer, after which the egress catches up and takes up the window again
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 600;
      p.pace = SlowPace;
      p.start_gap = 4;
      p.rd_cut[0] = 1;
      p.rd_egress[0] = e;
      p.rd_stall_at[0] = 40 + 8 * e;
      p.rd_stall_len[0] = 220;
      plan_queue[slot_of((e + 5) % NE, 2)].push_back(p);
    end
    wait_idle("window taken up again", 40000);

    // a full DPP whose empty last beat arrives while its reader has no room for the last line. The stall ends
    // at every cycle around the close, so that in some round the reader takes the last line from the window
    // of a writer that has gone idle.
    for (int stall = 20; stall < 200; stall++) begin
      p = base_plan();
      p.len = LNH_MAX_DPP;
      p.empty_tail = 1;
      p.pace = 1000;
      p.start_gap = 4;
      p.rd_cut[0] = 1;
      p.rd_egress[0] = stall % NE;
      p.rd_stall_at[0] = LNH_MAX_DPP - 4 * LineBytes + 4;
      p.rd_stall_len[0] = stall;
      plan_queue[slot_of((stall + 3) % NE, 0)].push_back(p);
      wait_idle($sformatf("empty last beat of a full DPP behind a stall of %0d cycles", stall), 20000);
    end
  endtask

  // reads that start after the writer has passed line k, for k up to two past the reader's buffer, drained at
  // 2.7 bytes per cycle from their first beat
  task automatic case_late_start();
    plan_t p;
    cut_lines_i = 3'd0;
    for (int line = 0; line < 8; line++) begin
      for (int e = 0; e < NE; e++) begin
        p = base_plan();
        p.len = LNH_MAX_DPP - 40 * e;
        p.pace = 1000;
        p.start_gap = 1;
        p.rd_cut[0] = 1;
        p.rd_egress[0] = (e + 3) % NE;
        p.rd_delay[0] = 8 * line + e;
        p.rd_drain[0] = 1;
        plan_queue[slot_of(e, line)].push_back(p);
      end
      wait_idle($sformatf("late start at line %0d", line), 20000);
    end
  endtask

  // a read stopped while it follows the window, then a whole read of the same slot, and an ingress that goes
  // down while a reader follows its window
  task automatic case_window_stop();
    plan_t p;
    cut_lines_i = 3'd0;
    for (int e = 0; e < NE; e++) begin
      p = base_plan();
      p.len = 600;
      p.pace = SlowPace;
      p.start_gap = 4;
      p.rd_cut[0] = 1;
      p.rd_egress[0] = e;
      p.rd_abort[0] = 3 + 2 * e;
      p.reads = 2;
      p.rd_egress[1] = (e + 1) % NE;
      plan_queue[slot_of((e + 4) % NE, 2)].push_back(p);
    end
    wait_idle("abort on the window", 20000);

    p = base_plan();
    p.len = 1024;
    p.pace = Gen1Pace;
    p.start_gap = 4;
    p.rd_cut[0] = 1;
    p.rd_egress[0] = 4;
    plan_queue[7].push_back(p);
    while (!(reader_state[4] == ReaderStream && read_pos[4] >= 100)) @(posedge clk_i);
    down_trailing[2] = 0;
    down_junk[2] = 0;
    down_request[2] = 25;
    wait_idle("ingress down under the window", 20000);
    cut_lines_i = 3'd2;
  endtask

  task automatic case_ecc();
    plan_t p;
    int e;
    int slot;

    // pool, single and double errors
    check_ecc_counts("before ecc case");
    for (int i = 0; i < NE; i++) begin
      corr_seen[i] = 0;
      uncorr_seen[i] = 0;
      corr_min[i] = 0;
      corr_max[i] = 0;
      uncorr_min[i] = 0;
      uncorr_max[i] = 0;
    end
    p = base_plan();
    p.len = 200;
    p.reads = 2;
    p.rd_egress[0] = 1;
    p.rd_egress[1] = 1;
    p.flip = 1;
    p.flip_line = 3;
    p.flip_bit = 131;
    plan_queue[2].push_back(p);
    wait_idle("single pool error", 5000);
    expect_ecc("single pool error", 1, 2, 0);
    p.flip = 2;
    p.flip_line = 6;
    p.flip_bit = 16;
    p.rd_egress[0] = 2;
    p.rd_egress[1] = 2;
    plan_queue[2].push_back(p);
    wait_idle("double pool error", 5000);
    expect_ecc("double pool error", 2, 0, 2);

    // header store, single then double error
    e = 3;
    slot = 2;
    hs_flip_bit(slot, 77);
    hs_flip[slot] = 1;
    hs_direct[e].push_back(2 * slot + 1);
    wait_idle("single header store error", 200);
    expect_ecc("single header store error", e, 1, 0);
    hs_flip_bit(slot, 77);
    hs_flip_bit(slot, 24);
    hs_flip_bit(slot, 32);
    hs_flip[slot] = 2;
    hs_direct[e].push_back(2 * slot);
    wait_idle("double header store error", 200);
    expect_ecc("double header store error", e, 1, 1);
    check_ecc_counts("ecc case");
    hs_flip_bit(slot, 24);
    hs_flip_bit(slot, 32);
    hs_flip[slot] = 0;
  endtask

  // Every length class modulo 32 gets DPPs with one and two flipped bits in each codeword of its last line
  // past the end, which must leave the DPP intact and good with no event, and in the codeword that holds its
  // last byte, which must count and, with two bits, end the read bad.
  task automatic case_ecc_tail();
    plan_t p;
    plan_t plans[$];
    int corr_want[NE];
    int uncorr_want[NE];
    int len;
    int last_line;
    int end_word;
    int k;
    int reads_before;

    check_ecc_counts("before ecc tail case");
    for (int i = 0; i < NE; i++) begin
      corr_seen[i] = 0;
      uncorr_seen[i] = 0;
      corr_min[i] = 0;
      corr_max[i] = 0;
      uncorr_min[i] = 0;
      uncorr_max[i] = 0;
      corr_want[i] = 0;
      uncorr_want[i] = 0;
    end
    for (int tail = 0; tail < LineBytes; tail++) begin
      len = LineBytes * (1 + (7 * tail) % 31) + tail;
      last_line = lines_of(len) - 1;
      end_word = (len - 1) % LineBytes / 8;
      for (int w = 0; w < 4; w++) begin
        if (w < end_word) continue;
        for (int kind = 1; kind <= 2; kind++) begin
          p = base_plan();
          p.len = len;
          p.flip = kind;
          p.flip_line = last_line;
          p.flip_bit = 72 * w + (kind == 1 ? (5 * tail + 11 * w) % 72 : (3 * tail + w) % 64);
          p.rd_egress[0] = (plans.size() + tail) % NE;
          p.rd_ready[0] = (tail % 2 == 0) ? 1000 : 400;
          p.pace = (w % 2 == 0) ? 1000 : Gen2Pace;
          if (w == end_word) begin
            if (kind == 1) corr_want[p.rd_egress[0]]++;
            else uncorr_want[p.rd_egress[0]]++;
          end
          plans.push_back(p);
        end
      end
    end
    reads_before = reads_done;
    k = 0;
    foreach (plans[i]) begin
      plan_queue[slot_of(i % NE, k)].push_back(plans[i]);
      if (i % NE == NE - 1) k++;
    end
    wait_idle("ecc past the end", 100000);
    if (reads_done - reads_before != plans.size()) begin
      error($sformatf("ecc past the end: %0d of %0d reads completed", reads_done - reads_before, plans.size()));
    end
    for (int e = 0; e < NE; e++) expect_ecc("ecc past the end", e, corr_want[e], uncorr_want[e]);
    check_ecc_counts("ecc past the end");
  endtask

  task automatic case_hs_collide();
    plan_t p;
    p = base_plan();
    p.reads = 0;
    p.rel_delay[0] = 300;
    plan_queue[5].push_back(p);
    while (!hs_done[5]) @(posedge clk_i);
    run_cycles(2);
    collide_slot = 5;
    collide_port = 4;
    hs_direct[4].push_back(10);
    run_cycles(LNH_HS_LATENCY + 10);
    collide_slot = -1;
    wait_idle("header store collision", 2000);
    if (collisions == 0) error("header store collision: no read met a write to its slot");

    // every requester at once
    for (int s = 0; s < NS; s++) begin
      p = base_plan();
      p.reads = 0;
      p.rel_delay[0] = 200;
      p.copy = 1;
      p.rel_delay[1] = 250;
      plan_queue[s].push_back(p);
    end
    run_cycles(30);
    for (int s = 0; s < NS; s++) while (!hs_done[s]) @(posedge clk_i);
    for (int round = 0; round < 8; round++) begin
      for (int e = 0; e < NE; e++) hs_direct[e].push_back(rnd(0, ND - 1));
    end
    wait_idle("header store readers", 5000);
  endtask

  task automatic case_runaway();
    plan_t held;
    plan_t over;
    held = base_plan();
    held.len = 500;
    held.reads = 2;
    held.rd_egress[0] = 0;
    held.rd_egress[1] = 1;
    held.rd_delay[1] = 1500;
    held.rel_delay[0] = 0;
    over = base_plan();
    over.len = LNH_MAX_DPP + 40;
    over.rd_egress[0] = 2;

    // the slot after an overrun slot, and the first slot after the last one
    plan_queue[1].push_back(held);
    plan_queue[0].push_back(over);
    wait_idle("overrun into the next slot", 20000);
    plan_queue[0].push_back(held);
    plan_queue[lnh_ctl_slot(Cfg)].push_back(over);
    wait_idle("overrun of the last slot", 20000);

    // an overrun whose last beat carries no bytes must still close bad
    over.len = LNH_MAX_DPP + 4;
    over.empty_tail = 1;
    plan_queue[0].push_back(over);
    wait_idle("overrun ended by an empty beat", 20000);

    // The tail above is empty only where a beat holds four bytes. Port 0 carries wider beats, so its
    // overrun is made one full beat long, and a slot of port 1 takes the four-byte case.
    over.len = LNH_MAX_DPP + beat_bytes(owner(0));
    plan_queue[0].push_back(over);
    wait_idle("overrun of port 0 ended by an empty beat", 20000);
    for (int s = 0; s < NS; s++) begin
      if (owner(s) == 1) begin
        over.len = LNH_MAX_DPP + beat_bytes(1);
        plan_queue[s].push_back(over);
        break;
      end
    end
    wait_idle("overrun of port 1 ended by an empty beat", 20000);
  endtask

  task automatic case_reset();
    plan_t p;
    traffic_on = 1;
    random_hs = 1;
    run_cycles(700);
    do_reset(4);
    traffic_on = 0;
    random_hs = 0;
    run_cycles(1);
    wait_idle("after reset", 20000);

    // access in the first cycle after reset
    p = base_plan();
    p.len = 40;
    if (!$value$plusargs("first_delay=%d", p.bind_delay)) p.bind_delay = 0;
    p.start_gap = 1;
    check_first_bind = 1;
    reset_request = 3;
    @(posedge clk_i);
    plan_queue[0].push_back(p);
    while (reset_request > 0 || reset_timer > 0) @(posedge clk_i);
    wait_idle("first cycle after reset", 5000);
    if (check_first_bind) error("first cycle after reset was not checked");
  endtask

  task automatic case_contention(int cycles);
    int reads_before;
    traffic_on = 0;
    wait_idle("before contention", 20000);
    latency_min = 1 << 30;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    close_latency_max = 0;
    reads_before = reads_done;
    contention = 1;
    traffic_on = 1;
    random_hs = 1;
    run_cycles(cycles);
    traffic_on = 0;
    random_hs = 0;
    wait_idle("contention", 20000);
    contention = 0;
    $display("contention: %0d reads, first beat after %0d to %0d cycles (mean %0d), idle %0d",
             reads_done - reads_before, latency_min, latency_max,
             latency_count > 0 ? int'(latency_sum / latency_count) : 0, idle_latency);
    $display("contention: worst bank wait seen by a reader %0d cycles (bound %0d), close latency up to %0d",
             latency_max - idle_latency, WaitBound, close_latency_max);
    if (latency_max - idle_latency > WaitBound) begin
      error($sformatf("contention: first beat %0d cycles after the request, idle %0d plus wait bound %0d",
                      latency_max, idle_latency, WaitBound));
    end
    if (reads_done - reads_before < NE) error("contention: too few reads completed");
  endtask

  // every writer and reader at its full rate, endpoint 0 at eight bytes a beat
  task automatic case_full_rate(int kind, int cycles, string what);
    int reads_before;
    int frees_before;
    traffic_on = 0;
    wait_idle($sformatf("before %s", what), 20000);
    reads_before = reads_done;
    frees_before = frees;
    contention = kind;
    traffic_on = 1;
    random_hs = 1;
    run_cycles(cycles);
    traffic_on = 0;
    random_hs = 0;
    wait_idle(what, 20000);
    contention = 0;
    $display("%s: %0d reads, %0d frees in %0d cycles", what, reads_done - reads_before, frees - frees_before,
             cycles);
    if (reads_done - reads_before < NE) error($sformatf("%s: too few reads completed", what));
  endtask

  // A closed 1,024-byte DPP of port 0 read by egress 0 while every other requester asks for every bank:
  // after the first beat the reader gives eight bytes in every cycle but for one bank wait of port 0
  // and the return pipeline.
  task automatic case_up_stream();
    plan_t p;
    int slot;
    int first;
    int last;
    traffic_on = 0;
    wait_idle("before port 0 stream", 20000);
    slot = lnh_slot_base(Cfg, 0) + 1;
    up_read_slot = slot;
    up_first = -1;
    up_last = -1;
    p = base_plan();
    p.len = LNH_MAX_DPP;
    p.rd_egress[0] = 0;
    p.rd_cut[0] = 0;
    plan_queue[slot].push_back(p);
    contention = 2;
    traffic_on = 1;
    random_hs = 1;
    while (up_last < 0) @(posedge clk_i);
    up_read_slot = -1;
    first = up_first;
    last = up_last;
    traffic_on = 0;
    random_hs = 0;
    wait_idle("port 0 stream", 20000);
    contention = 0;
    $display("port 0 stream: 1,024 bytes from the first beat to the last in %0d cycles", last - first + 1);
    if (last - first + 1 > LNH_MAX_DPP / LNH_BEAT_BYTES + 4 * Banks + 8) begin
      error($sformatf("port 0 stream took %0d cycles from its first beat, bound %0d", last - first + 1,
                      LNH_MAX_DPP / LNH_BEAT_BYTES + 4 * Banks + 8));
    end
  endtask

  // port 0's slots with single and double errors read by egress 0 and a downstream egress, and a
  // downstream slot read by egress 0
  task automatic case_up_ecc();
    plan_t p;
    check_ecc_counts("before port 0 ecc case");
    for (int i = 0; i < NE; i++) begin
      corr_seen[i] = 0;
      uncorr_seen[i] = 0;
      corr_min[i] = 0;
      corr_max[i] = 0;
      uncorr_min[i] = 0;
      uncorr_max[i] = 0;
    end
    p = base_plan();
    p.len = 700;
    p.reads = 2;
    p.rd_egress[0] = 0;
    p.rd_egress[1] = 1;
    p.flip = 1;
    p.flip_line = 5;
    p.flip_bit = 200;
    plan_queue[lnh_slot_base(Cfg, 0) + lnh_port_slots(Cfg, 0) - 1].push_back(p);
    wait_idle("port 0 single pool error", 5000);
    expect_ecc("port 0 single pool error", 0, 1, 0);
    expect_ecc("port 0 single pool error", 1, 1, 0);
    p.flip = 2;
    p.flip_line = 9;
    p.flip_bit = 40;
    p.rd_egress[1] = 2;
    plan_queue[lnh_slot_base(Cfg, 0)].push_back(p);
    wait_idle("port 0 double pool error", 5000);
    expect_ecc("port 0 double pool error", 0, 1, 1);
    expect_ecc("port 0 double pool error", 2, 0, 1);
    p.flip = 1;
    p.flip_line = 2;
    p.flip_bit = 9;
    p.rd_egress[1] = 0;
    plan_queue[lnh_slot_base(Cfg, 1)].push_back(p);
    wait_idle("downstream single pool error", 5000);
    expect_ecc("downstream single pool error", 0, 3, 1);
    check_ecc_counts("port 0 ecc case");
  endtask

  // port 0's receive buffers all in use at once, with long and short DPPs
  task automatic case_up_slots();
    plan_t p;
    traffic_on = 0;
    wait_idle("before port 0 slots", 20000);
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < lnh_port_slots(Cfg, 0); i++) begin
        p = base_plan();
        p.len = (i % 2 == 0) ? LNH_MAX_DPP - 8 * k : 1 + 13 * i + k;
        p.empty_tail = (k == 1) && p.len % LNH_BEAT_BYTES == 0;
        p.rd_egress[0] = (i + k) % NE;
        p.rd_delay[0] = 20 * i;
        plan_queue[lnh_slot_base(Cfg, 0) + i].push_back(p);
      end
    end
    wait_idle("port 0 slots", 40000);
  endtask

  // Port 0 DPPs of whole lines that end with an empty beat, read from the window, each with a read of a short
  // DPP of port 0 asked for behind it. The empty beat opens the next window line with no bytes, and the read
  // behind must start from its own first line. The short DPP is closed before the long one starts, and the
  // delay of its read moves the request across the long read.
  task automatic case_follow_empty_line();
    plan_t p;
    int short_slot;
    int taken;
    traffic_on = 0;
    wait_idle("before reads behind an empty last beat", 20000);
    cut_lines_i = 3'd1;
    short_slot = lnh_slot_base(Cfg, 0);
    taken = follow_empty_taken;
    for (int round = 0; round < 96; round++) begin
      p = base_plan();
      p.len = 16 + 8 * (round % 5);
      p.rd_egress[0] = 0;
      p.rd_delay[0] = 8 + 2 * (round % 16);
      plan_queue[short_slot].push_back(p);
      for (int t = 0; t < 2000 && !(slot_state[short_slot] != SlotIdle && closed_edge[short_slot] >= 0); t++) begin
        @(posedge clk_i);
      end
      p = base_plan();
      p.len = LineBytes * (1 + round / 16);
      p.empty_tail = 1;
      p.rd_egress[0] = 0;
      p.rd_cut[0] = 1;
      plan_queue[short_slot+1].push_back(p);
      wait_idle($sformatf("read behind an empty last beat, round %0d", round), 20000);
    end
    cut_lines_i = 3'd2;
    taken = follow_empty_taken - taken;
    $display("%0d of 96 reads taken behind a read of whole lines that ended with an empty beat", taken);
    if (taken < 20) error($sformatf("only %0d reads taken behind a read that ended with an empty beat", taken));
  endtask

  task automatic run_random(int cycles);
    traffic_on = 1;
    random_hs = 1;
    random_faults = 1;
    reject_rate = 3;
    for (int phase = 0; phase < 4; phase++) begin
      traffic_on = 0;
      random_faults = 0;
      wait_idle("random phase end", 40000);
      cut_lines_i = 3'(rnd(0, 7));
      traffic_on = 1;
      random_faults = 1;
      run_cycles(cycles / 4);
      if (phase == 1) do_reset(rnd(2, 8));
    end
    traffic_on = 0;
    random_faults = 0;
    reject_rate = 0;
    random_hs = 0;
    wait_idle("random end", 40000);
  endtask

  initial begin
    string mode;
    int cycles;
    if (!$value$plusargs("name=%s", name)) name = "buf";
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("trace=%d", trace_slot)) trace_slot = -1;
    void'($urandom(seed));
    rst_ni = 1'b0;
    cut_lines_i = 3'd2;
    bind_i = '0;
    dpp_i = '0;
    hs_wr_i = '0;
    hs_req_i = '0;
    rd_req_i = '0;
    rel_desc_i = '0;
    bind_valid_i = '0;
    dpp_valid_i = '0;
    hs_wr_valid_i = 1'b0;
    hs_req_valid_i = '0;
    rd_req_valid_i = '0;
    rd_ready_i = '0;
    rd_abort_i = '0;
    rel_valid_i = '0;
    port_down_i = '0;
    for (int s = 0; s < NS; s++) begin
      plan[s] = base_plan();
      hs_mem[s] = '0;
    end
    clear_model();
    follow_on[0] = mode != "directed";
    reset_timer = 5;
    watchdog = (mode == "directed") ? 400000 : 8 * cycles + 400000;
    dut.u_hstore.u_ram.fill_random(seed + 100);
    @(posedge clk_i);
    while (reset_timer > 0) @(posedge clk_i);

    if (mode == "directed") begin
      case_lengths();
      case_rejects();
      case_reject_held_slot();
      case_cut_through(2);
      case_cut_through(1);
      case_cut_through(7);
      cut_lines_i = 3'd2;
      case_release_early();
      case_ingress_down();
      case_abort();
      case_early_start();
      case_window_path();
      case_fallback();
      case_late_start();
      case_window_stop();
      case_ecc();
      case_ecc_tail();
      case_hs_collide();
      case_runaway();
      case_contention(6000);
      case_reset();
    end else if (mode == "x2") begin
      case_lengths();
      case_up_slots();
      case_follow_empty_line();
      case_up_ecc();
      case_up_stream();
      case_full_rate(2, cycles / 2, "full rate");
      case_full_rate(3, cycles / 2, "short DPPs");
      if (line1_checked < 50) error($sformatf("only %0d first beats met the line 1 check", line1_checked));
      if (follow_taken < 20 || follow_picked_taken < 5) begin
        error($sformatf("only %0d reads were taken behind a read still sending, %0d of them picked first",
                        follow_taken, follow_picked_taken));
      end
    end else begin
      case_lengths();
      run_random(cycles);
      cut_lines_i = 3'd2;
      case_contention(cycles / 4);
      if (early_checked < 10 || window_checked < 100) begin
        error($sformatf("only %0d early starts and %0d window waits qualified for the timing checks", early_checked,
                        window_checked));
      end
      if (follow_taken < 20 || follow_picked_taken < 5) begin
        error($sformatf("only %0d reads were taken behind a read still sending, %0d of them picked first",
                        follow_taken, follow_picked_taken));
      end
    end
    check_ecc_counts("end");
    for (int s = 0; s < NS; s++) if (slot_state[s] != SlotIdle) error($sformatf("slot %0d still held", s));

    $display("%s: %0d cycles, %0d streams, %0d frees, %0d reads (%0d aborted), %0d header store reads",
             name, cycle, streams_done, frees, reads_done, reads_aborted, hs_reads);
    $display("%s: first beat on an idle pool after %0d cycles, worst free latency %0d", name, idle_latency,
             free_latency_max);
    $display("%s: %0d early starts checked, first beat %0d to %0d cycles after the request, %0d outside the window",
             name, early_checked, early_latency_min, early_latency_max, early_skipped);
    $display("%s: %0d window waits checked, worst %0d cycles from the beat", name, window_checked,
             window_latency_max);
    $display("%s: %0d first beats checked against the line 1 bound, least margin %0d cycles", name,
             line1_checked, line1_margin_min);
    $display("%s: %0d start thresholds checked, first beat up to %0d cycles after the threshold's beat", name,
             gate_checked, gate_latency_max);
    $display("%s: %0d reads taken behind a read still sending (%0d of them picked first), %0d first beats in the cycle after the last beat before, worst %0d cycles after it",
             name, follow_taken, follow_picked_taken, follow_next, follow_gap_max);
    if (errors == 0 && dry_events == 0 && frees > 0 && reads_done > 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      if (errors == 0) first_error = $sformatf("%0d dry events, %0d reads", dry_events, reads_done);
      $display("FAIL %s: %0d errors, first at %s", name, errors, first_error);
      $fatal(1);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_fill
    initial begin
      int fill_seed;
      if (!$value$plusargs("seed=%d", fill_seed)) fill_seed = 1;
      dut.g_bank[b].u_bank.u_ram.fill_random(32'(fill_seed + b + 1));
    end
  end

endmodule
