module lnh_buf_slots_fv
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 1,
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned NUM_REL = 4,
    parameter int unsigned PORT0_SLOTS = LNH_SLOTS_PER_PORT
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [           2:0]                 cut_lines_i,
    input logic [ NUM_PORTS-1:0]                 port_down_i,
    input logic [   NUM_PORTS:0]                 bind_go_i,
    input logic [   NUM_PORTS:0][           2:0] bind_pick_i,
    input logic [   NUM_PORTS:0]                 bind_accept_i,
    input logic [   NUM_PORTS:0]                 bind_dpp_i,
    input logic [   NUM_PORTS:0]                 commit_go_i,
    input logic [   NUM_PORTS:0][           2:0] commit_pick_i,
    input logic [   NUM_PORTS:0]                 commit_write_i,
    input logic [   NUM_PORTS:0]                 commit_last_i,
    input logic [   NUM_PORTS:0]                 commit_bad_i,
    input logic [   NUM_PORTS:0][ LNH_LEN_W-1:0] commit_len_i,
    input logic [   NUM_PORTS:0]                 fill_go_i,
    input logic [   NUM_PORTS:0][           2:0] fill_pick_i,
    input logic [   NUM_PORTS:0][ LNH_LEN_W-1:0] fill_bytes_i,
    input logic                                  hs_go_i,
    input logic [LNH_SLOT_W-1:0]                 hs_slot_i,
    input logic                                  hs_copy_i,
    input logic [   NUM_REL-1:0]                 rel_go_i,
    input logic [   NUM_REL-1:0][LNH_DESC_W-1:0] rel_desc_i,
    input logic [   NUM_PORTS:0]                 read_go_i,
    input logic [   NUM_PORTS:0][LNH_SLOT_W-1:0] read_slot_i,
    input logic [   NUM_PORTS:0]                 read_end_i,
    input logic [   NUM_PORTS:0]                 read_uncorr_i
);

  localparam int unsigned NumEp = NUM_PORTS + 1;
  localparam int unsigned NumDesc = 2 * NUM_SLOTS;

  lnh_bind_t [NUM_PORTS:0] bind_rec;
  logic [NUM_PORTS:0] bind_valid;
  lnh_buf_commit_t [NUM_PORTS:0] commit;
  logic [NUM_PORTS:0] commit_valid;
  logic [NUM_PORTS:0] fill_valid;
  logic [NUM_PORTS:0][LNH_SLOT_W-1:0] fill_slot;
  logic [LNH_SLOT_W-1:0] hs_wr_slot;
  logic hs_wr_copy;
  logic hs_wr_valid;
  logic [NUM_REL-1:0][LNH_DESC_W-1:0] rel_desc;
  logic [NUM_REL-1:0] rel_valid;
  logic [NUM_PORTS:0] read_busy;
  logic [NUM_PORTS:0][LNH_SLOT_W-1:0] read_slot;
  logic [NUM_PORTS:0] read_start;
  logic [NUM_PORTS:0][LNH_SLOT_W-1:0] read_start_slot;
  logic [NUM_PORTS:0] read_uncorr;
  lnh_slot_stat_t [NUM_SLOTS-1:0] slot_stat;
  logic [NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines;
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_SLOTS-1:0] slot_live;

  // harness state
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] writer_open_q;
  logic [NUM_SLOTS-1:0] header_written_q;
  logic [NumDesc-1:0] live_q;
  logic [NumDesc-1:0] live_set;
  logic [NumDesc-1:0] live_clear;
  logic [NUM_PORTS:0] reader_busy_q;
  logic [NUM_PORTS:0][LNH_SLOT_W-1:0] reader_slot_q;
  logic [NUM_SLOTS-1:0] bound;
  logic [NUM_SLOTS-1:0] closing;

  function automatic int unsigned first_slot(int unsigned ep);
    return (ep == 0) ? 0 : PORT0_SLOTS + LNH_SLOTS_PER_PORT * (ep - 1);
  endfunction

  function automatic logic own_pick(int unsigned ep, logic [2:0] pick);
    if (ep == 0) return int'(pick) < PORT0_SLOTS;
    return (ep < NUM_PORTS) ? (int'(pick) < LNH_SLOTS_PER_PORT) : (pick == '0);
  endfunction

  always_comb begin
    bind_rec        = '0;
    bind_valid      = '0;
    commit          = '0;
    commit_valid    = '0;
    fill_valid      = '0;
    fill_slot       = '0;
    bound           = '0;
    closing         = '0;
    live_set        = '0;
    live_clear      = '0;
    rel_desc        = rel_desc_i;
    rel_valid       = '0;
    read_start      = '0;
    read_start_slot = read_slot_i;
    read_uncorr     = '0;

    for (int e = 0; e < NumEp; e++) begin
      automatic int unsigned slot;

      // ingress: binds only a slot it has seen freed, and its own slots only
      slot = first_slot(e) + int'(bind_pick_i[e]);
      if (bind_go_i[e] && own_pick(e, bind_pick_i[e])) begin
        bind_valid[e]       = 1'b1;
        bind_rec[e].slot    = LNH_SLOT_W'(slot);
        bind_rec[e].has_dpp = bind_dpp_i[e];
        bind_rec[e].accept  = bind_accept_i[e] && (!held_q[slot] || slot_free[slot]);
        if (bind_rec[e].accept) begin
          bound[slot] = 1'b1;
          live_set[2*slot] = 1'b1;
        end
      end else if (bind_go_i[e]) begin
        bind_valid[e]       = 1'b1;
        bind_rec[e].slot    = LNH_SLOT_W'(bind_pick_i[e]);
        bind_rec[e].has_dpp = bind_dpp_i[e];
      end

      // writer: lines in order, then one closing commit, to any of its open streams
      slot = first_slot(e) + int'(commit_pick_i[e]);
      if (commit_go_i[e] && own_pick(
              e, commit_pick_i[e]
          ) && writer_open_q[slot] && (commit_write_i[e] || commit_last_i[e]) &&
              (!commit_write_i[e] || int'(lines[slot]) < LNH_SLOT_LINES)) begin
        commit_valid[e] = 1'b1;
        commit[e].slot  = LNH_SLOT_W'(slot);
        commit[e].line  = LNH_LINE_IDX_W'(lines[slot]);
        commit[e].write = commit_write_i[e];
        commit[e].last  = commit_last_i[e];
        commit[e].bad   = commit_bad_i[e];
        commit[e].len   = commit_len_i[e];
        closing[slot]   = commit_last_i[e];
      end

      slot = first_slot(e) + int'(fill_pick_i[e]);
      if (fill_go_i[e] && own_pick(e, fill_pick_i[e]) && writer_open_q[slot]) begin
        fill_valid[e] = 1'b1;
        fill_slot[e]  = LNH_SLOT_W'(slot);
      end

      // reader: starts when idle or as its read ends, on a slot whose credit has not come back
      if (read_go_i[e] && int'(read_slot_i[e]) < NUM_SLOTS && held_q[read_slot_i[e]] &&
          !slot_free[read_slot_i[e]] && (!reader_busy_q[e] || read_end_i[e])) begin
        read_start[e] = 1'b1;
      end
      read_uncorr[e] = reader_busy_q[e] && read_uncorr_i[e];
    end

    // router: one header store write per packet, before its primary descriptor is released
    hs_wr_slot = hs_slot_i;
    hs_wr_copy = hs_copy_i;
    hs_wr_valid = hs_go_i && int'(hs_slot_i) < NUM_SLOTS && held_q[hs_slot_i] &&
        !slot_free[hs_slot_i] && !header_written_q[hs_slot_i] && live_q[2*hs_slot_i];
    if (hs_wr_valid) begin
      live_set[2*hs_slot_i] = 1'b1;
      if (hs_copy_i) live_set[2*hs_slot_i+1] = 1'b1;
    end

    // releases: each of a live descriptor that is not being set, one source per descriptor
    for (int r = 0; r < NUM_REL; r++) begin
      if (rel_go_i[r] && int'(rel_desc_i[r]) < NumDesc && live_q[rel_desc_i[r]] &&
          !live_set[rel_desc_i[r]] && !live_clear[rel_desc_i[r]]) begin
        rel_valid[r] = 1'b1;
        live_clear[rel_desc_i[r]] = 1'b1;
      end
    end
  end

  assign read_busy = reader_busy_q;
  assign read_slot = reader_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q           <= '0;
      writer_open_q    <= '0;
      header_written_q <= '0;
      live_q           <= '0;
      reader_busy_q    <= '0;
      reader_slot_q    <= '0;
    end else begin
      held_q <= (held_q & ~slot_free) | bound;
      writer_open_q <= (writer_open_q & ~closing);
      header_written_q <= header_written_q & ~bound;
      if (hs_wr_valid) header_written_q[hs_wr_slot] <= 1'b1;
      live_q <= (live_q & ~live_clear) | live_set;

      for (int e = 0; e < NumEp; e++) begin
        automatic int unsigned slot = first_slot(e) + int'(bind_pick_i[e]);
        if (bind_valid[e] && bind_rec[e].accept) begin
          writer_open_q[slot] <= bind_dpp_i[e] && !(e < NUM_PORTS && port_down_i[e]);
        end

        if (read_start[e]) begin
          reader_busy_q[e] <= 1'b1;
          reader_slot_q[e] <= read_slot_i[e];
        end else if (read_end_i[e]) begin
          reader_busy_q[e] <= 1'b0;
        end
      end
    end
  end

  lnh_buf_slots #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_REL    (NUM_REL),
      .PORT0_SLOTS(PORT0_SLOTS)
  ) u_slots (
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

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  lnh_buf_slots_sva #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_REL    (NUM_REL),
      .PORT0_SLOTS(PORT0_SLOTS)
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
`endif

endmodule
