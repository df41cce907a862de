module lnh_buf_slots_sva_tb;
  import lnh_pkg::*;
  import lnh_buf_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned MinFrees = 5000;
  localparam int unsigned MinEvents = 50;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string name = "buf_slots_sva";

  always #1 clk = !clk;

  bind lnh_buf_slots_fv lnh_buf_slots_sva #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REL  (NUM_REL)
  ) u_sva (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cut_lines_i      (cut_lines_i),
      .bind_i           (bind_rec),
      .bind_valid_i     (bind_valid),
      .commit_i         (commit),
      .commit_valid_i   (commit_valid),
      .fill_valid_i     (fill_valid),
      .fill_slot_i      (fill_slot),
      .fill_bytes_i     (fill_bytes_i),
      .hs_wr_slot_i     (hs_wr_slot),
      .hs_wr_copy_i     (hs_wr_copy),
      .hs_wr_valid_i    (hs_wr_valid),
      .rel_desc_i       (rel_desc),
      .rel_valid_i      (rel_valid),
      .port_down_i      (port_down_i),
      .read_busy_i      (read_busy),
      .read_slot_i      (read_slot),
      .read_start_i     (read_start),
      .read_start_slot_i(read_start_slot),
      .read_uncorr_i    (read_uncorr),
      .slot_stat_o      (slot_stat),
      .lines_o          (lines),
      .slot_free_o      (slot_free),
      .slot_live_o      (slot_live)
  );

  // the proved size (one port) and the small build
  int unsigned frees[2];
  int unsigned read_waits[2];
  int unsigned down_binds[2];
  int unsigned copies[2];
  int unsigned uncorr_marks[2];
  int unsigned full_slots[2];

  for (genvar c = 0; c < 2; c++) begin : g_cfg
    localparam int unsigned NumPorts = (c == 0) ? 1 : 5;
    localparam int unsigned NumSlots = LNH_SLOTS_PER_PORT * NumPorts + 1;
    localparam int unsigned NumRel = 2 * NumPorts + 2;

    logic [2:0] cut_lines;
    logic [NumPorts-1:0] port_down;
    logic [NumPorts:0] bind_go;
    logic [NumPorts:0][1:0] bind_pick;
    logic [NumPorts:0] bind_accept;
    logic [NumPorts:0] bind_dpp;
    logic [NumPorts:0] commit_go;
    logic [NumPorts:0][1:0] commit_pick;
    logic [NumPorts:0] commit_write;
    logic [NumPorts:0] commit_last;
    logic [NumPorts:0] commit_bad;
    logic [NumPorts:0][LNH_LEN_W-1:0] commit_len;
    logic [NumPorts:0] fill_go;
    logic [NumPorts:0][1:0] fill_pick;
    logic [NumPorts:0][LNH_LEN_W-1:0] fill_bytes;
    logic hs_go;
    logic [LNH_SLOT_W-1:0] hs_slot;
    logic hs_copy;
    logic [NumRel-1:0] rel_go;
    logic [NumRel-1:0][LNH_DESC_W-1:0] rel_desc;
    logic [NumPorts:0] read_go;
    logic [NumPorts:0][LNH_SLOT_W-1:0] read_slot;
    logic [NumPorts:0] read_end;
    logic [NumPorts:0] read_uncorr;

    int unsigned release_rate;
    int unsigned read_rate;
    int unsigned down_rate;

    lnh_buf_slots_fv #(
        .NUM_PORTS(NumPorts),
        .NUM_SLOTS(NumSlots),
        .NUM_REL  (NumRel)
    ) u_fv (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .cut_lines_i   (cut_lines),
        .port_down_i   (port_down),
        .bind_go_i     (bind_go),
        .bind_pick_i   (bind_pick),
        .bind_accept_i (bind_accept),
        .bind_dpp_i    (bind_dpp),
        .commit_go_i   (commit_go),
        .commit_pick_i (commit_pick),
        .commit_write_i(commit_write),
        .commit_last_i (commit_last),
        .commit_bad_i  (commit_bad),
        .commit_len_i  (commit_len),
        .fill_go_i     (fill_go),
        .fill_pick_i   (fill_pick),
        .fill_bytes_i  (fill_bytes),
        .hs_go_i       (hs_go),
        .hs_slot_i     (hs_slot),
        .hs_copy_i     (hs_copy),
        .rel_go_i      (rel_go),
        .rel_desc_i    (rel_desc),
        .read_go_i     (read_go),
        .read_slot_i   (read_slot),
        .read_end_i    (read_end),
        .read_uncorr_i (read_uncorr)
    );

    // rates change every 1,000 cycles, so that slots fill up and drain
    always @(posedge clk) begin
      if ($urandom % 1000 == 0) begin
        release_rate <= 1 + $urandom % 30;
        read_rate    <= $urandom % 40;
        down_rate    <= $urandom % 3;
        cut_lines    <= 3'($urandom);
      end

      for (int p = 0; p < NumPorts; p++) begin
        if ($urandom % 200 < down_rate) port_down[p] <= !port_down[p];
      end

      for (int e = 0; e <= NumPorts; e++) begin
        bind_go[e]      <= $urandom % 4 == 0;
        bind_pick[e]    <= (e < NumPorts) ? 2'($urandom % 4) : 2'($urandom % 2);
        bind_accept[e]  <= $urandom % 8 != 0;
        bind_dpp[e]     <= $urandom % 4 != 0;
        commit_go[e]    <= $urandom % 3 == 0;
        commit_pick[e]  <= 2'($urandom % 3);
        commit_write[e] <= $urandom % 4 != 0;
        commit_last[e]  <= $urandom % 6 == 0;
        commit_bad[e]   <= $urandom % 8 == 0;
        commit_len[e]   <= LNH_LEN_W'($urandom % (LNH_MAX_DPP + 1));
        fill_go[e]      <= $urandom % 2 == 0;
        fill_pick[e]    <= 2'($urandom % 3);
        fill_bytes[e]   <= LNH_LEN_W'(4 * ($urandom % (LNH_MAX_DPP / 4 + 1)));
        read_go[e]      <= $urandom % 100 < read_rate;
        read_slot[e]    <= LNH_SLOT_W'($urandom % NumSlots);
        read_end[e]     <= $urandom % 6 == 0;
        read_uncorr[e]  <= $urandom % 50 == 0;
      end

      hs_go   <= $urandom % 2 == 0;
      hs_slot <= LNH_SLOT_W'($urandom % NumSlots);
      hs_copy <= $urandom % 4 == 0;

      for (int r = 0; r < NumRel; r++) begin
        rel_go[r]   <= $urandom % 100 < release_rate;
        rel_desc[r] <= LNH_DESC_W'($urandom % (2 * NumSlots));
      end
    end

    // evidence that the random drive reaches every rule
    always @(posedge clk) begin
      if (rst_n) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (u_fv.slot_free[s]) frees[c]++;
          if (u_fv.u_sva.in_use_q[s] && !u_fv.u_sva.writer_open_q[s] &&
              !u_fv.u_sva.desc_live_q[2*s] && !u_fv.u_sva.desc_live_q[2*s+1] && u_fv.u_sva.reading[s])
            read_waits[c]++;
          if (u_fv.u_sva.read_uncorr[s] && u_fv.u_sva.in_use_q[s]) uncorr_marks[c]++;
          if (u_fv.u_sva.in_use_q[s] && int'(u_fv.lines[s]) == LNH_SLOT_LINES) full_slots[c]++;
        end
        for (int e = 0; e < NumPorts; e++) begin
          if (u_fv.bind_valid[e] && u_fv.bind_rec[e].accept && u_fv.bind_rec[e].has_dpp && port_down[e])
            down_binds[c]++;
        end
        if (u_fv.hs_wr_valid && u_fv.hs_wr_copy) copies[c]++;
      end
    end

    initial begin
      release_rate = 10;
      read_rate = 20;
      down_rate = 1;
      cut_lines = 3'd1;
      port_down = '0;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    for (int c = 0; c < 2; c++) begin
      $display(
          "%s: %0d frees, %0d cycles freed late by a reader, %0d binds at port down, %0d copies,",
          c == 0 ? "one port" : "small build", frees[c], read_waits[c], down_binds[c], copies[c]);
      $display("  %0d uncorrectable lines marked, %0d cycles with a slot of 32 lines",
               uncorr_marks[c], full_slots[c]);
    end
    if (frees[0] < MinFrees || frees[1] < MinFrees) $display("FAIL %s: too few frees", name);
    else if (read_waits[0] < MinEvents || read_waits[1] < MinEvents || down_binds[0] < MinEvents ||
             down_binds[1] < MinEvents || copies[0] < MinEvents || copies[1] < MinEvents ||
             uncorr_marks[0] < MinEvents || uncorr_marks[1] < MinEvents)
      $display("FAIL %s: the random drive missed a rule", name);
    else $display("PASS %s", name);
    $finish;
  end

endmodule
