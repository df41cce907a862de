module lnh_buf_smoke_tb;
  import lnh_pkg::*;

  localparam lnh_cfg_t Cfg = LNH_CFG_SMALL;
  localparam int unsigned NP = lnh_num_ports(Cfg);
  localparam int unsigned NE = NP + 1;
  localparam int unsigned NS = lnh_num_slots(Cfg);
  localparam int unsigned NR = 2 * NP + 2;
  localparam int unsigned Banks = int'(Cfg.pool_banks);
  localparam int unsigned RouterRelease = 2 * NP;
  localparam int unsigned WatchdogCycles = 200000;
  localparam string Name = "buf_smoke";

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic [2:0] cut_lines;
  lnh_bind_t [NE-1:0] bind_in;
  logic [NE-1:0] bind_valid;
  lnh_dpp_beat_t [NE-1:0] dpp;
  logic [NE-1:0] dpp_valid;
  logic [NS-1:0] slot_free;
  lnh_slot_stat_t [NS-1:0] slot_stat;
  lnh_hs_wr_t hs_wr;
  logic hs_wr_valid;
  logic [NE-1:0][LNH_DESC_W-1:0] hs_req;
  logic [NE-1:0] hs_req_valid;
  logic [NE-1:0] hs_req_ready;
  lnh_hs_rsp_t [NE-1:0] hs_rsp;
  logic [NE-1:0] hs_rsp_valid;
  lnh_rd_req_t [NE-1:0] rd_req;
  logic [NE-1:0] rd_req_valid;
  logic [NE-1:0] rd_req_ready;
  lnh_rd_beat_t [NE-1:0] rd;
  logic [NE-1:0] rd_valid;
  logic [NE-1:0] rd_ready;
  logic [NE-1:0] rd_abort;
  logic [NR-1:0][LNH_DESC_W-1:0] rel_desc;
  logic [NR-1:0] rel_valid;
  logic [NP-1:0] port_down;
  logic [NE-1:0] ecc_corr;
  logic [NE-1:0] ecc_uncorr;

  lnh_buf #(
      .CFG(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cut_lines_i   (cut_lines),
      .bind_i        (bind_in),
      .bind_valid_i  (bind_valid),
      .dpp_i         (dpp),
      .dpp_valid_i   (dpp_valid),
      .slot_free_o   (slot_free),
      .slot_stat_o   (slot_stat),
      .hs_wr_i       (hs_wr),
      .hs_wr_valid_i (hs_wr_valid),
      .hs_req_i      (hs_req),
      .hs_req_valid_i(hs_req_valid),
      .hs_req_ready_o(hs_req_ready),
      .hs_rsp_o      (hs_rsp),
      .hs_rsp_valid_o(hs_rsp_valid),
      .rd_req_i      (rd_req),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_o          (rd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_abort_i    (rd_abort),
      .rel_desc_i    (rel_desc),
      .rel_valid_i   (rel_valid),
      .port_down_i   (port_down),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr)
  );

  // checking
  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      if (errors == 0) first_error = what;
      errors++;
    end
  endfunction

  // event counters
  int free_count  [NS];
  int corr_count  [NE];
  int uncorr_count[NE];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NS; s++) if (slot_free[s]) free_count[s]++;
      for (int e = 0; e < NE; e++) begin
        if (ecc_corr[e]) corr_count[e]++;
        if (ecc_uncorr[e]) uncorr_count[e]++;
      end
    end
  end

  // writer progress seen by the testbench, bytes handed to the pool per ingress
  int pushed[NE];

  // reference bytes from a fixed xorshift sequence
  function automatic void make_bytes(int unsigned seed, int len, ref byte unsigned data[$]);
    int unsigned state = seed;
    data.delete();
    for (int i = 0; i < len; i++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      data.push_back(state[7:0]);
    end
  endfunction

  task automatic send_bind(int e, int slot, bit accept, bit has_dpp, int tag);
    @(negedge clk);
    bind_in[e] = '{
        slot: LNH_SLOT_W'(slot),
        accept: accept,
        has_dpp: has_dpp,
        tag: LNH_TAG_W'(tag)
    };
    bind_valid[e] = 1'b1;
    @(negedge clk);
    bind_valid[e] = 1'b0;
  endtask

  // a stream of full beats, the final beat holds the remainder
  task automatic send_dpp(int e, int tag, byte unsigned data[$], int gap, bit bad);
    int len = data.size();
    int beats = (len == 0) ? 1 : (len + 3) / 4;
    for (int b = 0; b < beats; b++) begin
      lnh_dpp_beat_t beat;
      int count = (b == beats - 1) ? len - 4 * b : 4;
      beat = '0;
      for (int i = 0; i < count; i++) beat.data[i] = data[4*b+i];
      beat.count = 4'(count);
      beat.first = (b == 0);
      beat.last  = (b == beats - 1);
      beat.bad   = bad && beat.last;
      beat.tag   = LNH_TAG_W'(tag);
      @(negedge clk);
      dpp[e] = beat;
      dpp_valid[e] = 1'b1;
      pushed[e] = 4 * b + count;
      @(negedge clk);
      dpp_valid[e] = 1'b0;
      repeat (gap) @(negedge clk);
    end
  endtask

  // endpoint 0 moves eight bytes a beat, every other endpoint four
  function automatic int beat_bytes(int e);
    return (e == 0) ? LNH_BEAT_BYTES : LNH_LANES;
  endfunction

  // reads a slot, checks every beat against the writer progress when asked
  task automatic read_slot(int e, int slot, int len, int ingress, bit follow,
                           ref byte unsigned data[$], output bit bad, output longint first_cycle);
    bit done = 1'b0;
    data.delete();
    first_cycle = -1;
    @(negedge clk);
    rd_req[e] = '{slot: LNH_SLOT_W'(slot), len: LNH_LEN_W'(len)};
    rd_req_valid[e] = 1'b1;
    do @(posedge clk); while (!rd_req_ready[e]);
    @(negedge clk);
    rd_req_valid[e] = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (rd_valid[e] && rd_ready[e]) begin
        if (first_cycle < 0) first_cycle = cycle;
        if (!rd[e].last) check(int'(rd[e].count) == beat_bytes(e), "short beat before the last");
        for (int i = 0; i < int'(rd[e].count); i++) data.push_back(rd[e].data[i]);
        if (follow) check(data.size() <= pushed[ingress], "reader ahead of the writer");
        bad  = rd[e].bad;
        done = rd[e].last;
      end
    end
  endtask

  task automatic release_desc(int source, int desc);
    @(negedge clk);
    rel_desc[source]  = LNH_DESC_W'(desc);
    rel_valid[source] = 1'b1;
    @(negedge clk);
    rel_valid[source] = 1'b0;
  endtask

  task automatic wait_closed(int slot);
    int guard = 0;
    while (!slot_stat[slot].closed && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    check(slot_stat[slot].closed, $sformatf("slot %0d never closed", slot));
  endtask

  task automatic compare(string what, byte unsigned got[$], byte unsigned want[$]);
    check(got.size() == want.size(), $sformatf(
          "%s: %0d bytes read, %0d written", what, got.size(), want.size()));
    for (int i = 0; i < want.size() && i < got.size(); i++) begin
      if (got[i] != want[i]) begin
        check(1'b0, $sformatf("%s: byte %0d differs", what, i));
        break;
      end
    end
  endtask

  // store and read back, header store, release and free
  task automatic test_store();
    byte unsigned data[$];
    byte unsigned got[$];
    bit bad;
    longint first;
    lnh_hentry_t entry;
    longint handshake;
    int frees;

    make_bytes(32'h1234_5678, 100, data);
    send_bind(1, 3, 1'b1, 1'b1, 1);
    send_dpp(1, 1, data, 0, 1'b0);
    wait_closed(3);
    check(slot_stat[3].len == 100, "stored length");
    check(!slot_stat[3].bad, "stored slot bad");
    check(slot_stat[3].cut_ready, "closed slot not cut_ready");

    read_slot(0, 3, 100, 1, 1'b0, got, bad, first);
    compare("store", got, data);
    check(!bad, "clean read marked bad");

    entry = '0;
    entry.hdr = {32'hcafe_f00d, 32'h0123_4567, 32'h89ab_cdef};
    entry.has_dpp = 1'b1;
    entry.len = 11'd100;
    entry.src = 4'd1;
    @(negedge clk);
    hs_wr = '{slot: 5'd3, copy: 1'b0, entry: entry};
    hs_wr_valid = 1'b1;
    @(negedge clk);
    hs_wr_valid = 1'b0;
    hs_req[0] = 6'd6;
    hs_req_valid[0] = 1'b1;
    do @(posedge clk); while (!hs_req_ready[0]);
    handshake = cycle;
    @(negedge clk);
    hs_req_valid[0] = 1'b0;
    do @(posedge clk); while (!hs_rsp_valid[0]);
    check(cycle - handshake == longint'(LNH_HS_LATENCY), "header store latency");
    check(hs_rsp[0].entry == entry && !hs_rsp[0].bad, "header store entry");

    repeat (20) @(negedge clk);
    check(free_count[3] == 0, "slot freed while live");
    release_desc(RouterRelease, 6);
    repeat (20) @(negedge clk);
    check(free_count[3] == 1, "slot 3 not freed once after release");
  endtask

  // cut-through behind a writer that delivers a beat every six cycles
  task automatic test_cut_through();
    byte unsigned data[$];
    byte unsigned got[$];
    bit bad;
    longint first;
    longint writer_done;

    make_bytes(32'h0bad_cafe, 300, data);
    send_bind(2, 6, 1'b1, 1'b1, 2);
    fork
      begin
        send_dpp(2, 2, data, 5, 1'b0);
        writer_done = cycle;
      end
      begin
        while (!slot_stat[6].cut_ready) @(negedge clk);
        read_slot(3, 6, 300, 2, 1'b1, got, bad, first);
      end
    join
    compare("cut-through", got, data);
    check(!bad, "cut-through read marked bad");
    check(first < writer_done, "reader waited for the writer to close");
    check(slot_stat[6].len == 300, "cut-through length");
    release_desc(RouterRelease, 12);
    repeat (20) @(negedge clk);
    check(free_count[6] == 1, "slot 6 not freed once");
  endtask

  // a release while the writer is open only marks the slot
  task automatic test_release_before_close();
    byte unsigned data[$];

    make_bytes(32'h5eed_0003, 200, data);
    send_bind(3, 9, 1'b1, 1'b1, 3);
    @(negedge clk);
    hs_wr = '{slot: 5'd9, copy: 1'b0, entry: '0};
    hs_wr_valid = 1'b1;
    @(negedge clk);
    hs_wr_valid = 1'b0;
    fork
      send_dpp(3, 3, data, 3, 1'b0);
      begin
        repeat (40) @(negedge clk);
        check(!slot_stat[9].closed, "writer closed too early for the test");
        release_desc(NP + 3, 18);
      end
      begin
        do @(posedge clk); while (!slot_free[9]);
        check(pushed[3] == 200, "slot freed while the writer was open");
      end
    join
    repeat (20) @(negedge clk);
    check(free_count[9] == 1, "slot 9 not freed once after close");
    check(slot_stat[9].len == 200 && !slot_stat[9].bad, "slot 9 status after close");
  endtask

  // a single flipped bit is corrected and counted
  task automatic test_ecc();
    byte unsigned data[$];
    byte unsigned got[$];
    bit bad;
    longint first;
    int line;
    int corr_before;
    int uncorr_before;

    make_bytes(32'h0ecc_0001, 64, data);
    send_bind(4, 12, 1'b1, 1'b1, 0);
    send_dpp(4, 0, data, 0, 1'b0);
    wait_closed(12);

    // line 0 of slot 12 is pool line 384 at address 192, in the first stream of writer 4, so in bank 0
    line = 32 * 12;
    check(dut.slot_bank_q[12] == '0, "first line of writer 4 is not in bank 0");
    dut.g_bank[0].u_bank.u_ram.flip_bit(8'(line / Banks), 9'd17);

    corr_before   = corr_count[1];
    uncorr_before = uncorr_count[1];
    read_slot(1, 12, 64, 4, 1'b0, got, bad, first);
    repeat (10) @(negedge clk);
    compare("ecc", got, data);
    check(!bad, "corrected read marked bad");
    check(corr_count[1] - corr_before == 1, "corrected error not counted once");
    check(uncorr_count[1] == uncorr_before, "uncorrectable error counted");
    release_desc(RouterRelease, 24);
    repeat (20) @(negedge clk);
    check(free_count[12] == 1, "slot 12 not freed once");
  endtask

  initial begin
    cut_lines = 3'd2;
    bind_in = '0;
    bind_valid = '0;
    dpp = '0;
    dpp_valid = '0;
    hs_wr = '0;
    hs_wr_valid = 1'b0;
    hs_req = '0;
    hs_req_valid = '0;
    rd_req = '0;
    rd_req_valid = '0;
    rd_ready = '1;
    rd_abort = '0;
    rel_desc = '0;
    rel_valid = '0;
    port_down = '0;
    for (int e = 0; e < NE; e++) pushed[e] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    test_store();
    test_cut_through();
    test_release_before_close();
    test_ecc();

    for (int s = 0; s < NS; s++) begin
      if (!(s inside {3, 6, 9, 12}))
        check(free_count[s] == 0, $sformatf("slot %0d freed unbound", s));
    end

    if (errors == 0) $display("PASS %s", Name);
    else begin
      $display("FAIL %s: %s (%0d errors)", Name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog expired", Name);
    $fatal(1);
  end

endmodule
