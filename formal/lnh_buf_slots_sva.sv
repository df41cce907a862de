module lnh_buf_slots_sva
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 1,
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned NUM_REL = 4,
    parameter int unsigned PORT0_SLOTS = LNH_SLOTS_PER_PORT
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic            [           2:0]                     cut_lines_i,
    input lnh_bind_t       [   NUM_PORTS:0]                     bind_i,
    input logic            [   NUM_PORTS:0]                     bind_valid_i,
    input lnh_buf_commit_t [   NUM_PORTS:0]                     commit_i,
    input logic            [   NUM_PORTS:0]                     commit_valid_i,
    input logic            [   NUM_PORTS:0]                     fill_valid_i,
    input logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] fill_slot_i,
    input logic            [   NUM_PORTS:0][     LNH_LEN_W-1:0] fill_bytes_i,
    input logic            [LNH_SLOT_W-1:0]                     hs_wr_slot_i,
    input logic                                                 hs_wr_copy_i,
    input logic                                                 hs_wr_valid_i,
    input logic            [   NUM_REL-1:0][    LNH_DESC_W-1:0] rel_desc_i,
    input logic            [   NUM_REL-1:0]                     rel_valid_i,
    input logic            [ NUM_PORTS-1:0]                     port_down_i,
    input logic            [   NUM_PORTS:0]                     read_busy_i,
    input logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] read_slot_i,
    input logic            [   NUM_PORTS:0]                     read_start_i,
    input logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] read_start_slot_i,
    input logic            [   NUM_PORTS:0]                     read_uncorr_i,
    input lnh_slot_stat_t  [ NUM_SLOTS-1:0]                     slot_stat_o,
    input logic            [ NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_o,
    input logic            [ NUM_SLOTS-1:0]                     slot_free_o,
    input logic            [ NUM_SLOTS-1:0]                     slot_live_o
);

  localparam int unsigned NumEp = NUM_PORTS + 1;
  localparam int unsigned NumDesc = 2 * NUM_SLOTS;

  // descriptors
  logic [NumDesc-1:0] desc_live_q;
  logic [NumDesc-1:0] desc_set;
  logic [NumDesc-1:0] desc_clear;

  // readers on each slot, a read starting in the cycle included
  logic [NUM_SLOTS-1:0] reading;
  logic [NUM_SLOTS-1:0] read_uncorr;

  // packet bound to each slot
  logic [NUM_SLOTS-1:0] bind_hit;
  logic [NUM_SLOTS-1:0] in_use_q;
  logic [NUM_SLOTS-1:0] ended;
  logic [NUM_SLOTS-1:0] expect_free_q;
  logic [NUM_SLOTS-1:0] writer_open_q;
  logic [NUM_SLOTS-1:0] bad_q;
  logic [NUM_SLOTS-1:0][LNH_LEN_W-1:0] len_q;
  logic [NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_q;
  logic [NUM_SLOTS-1:0] fill_hit;
  logic [2:0] cut_lines_q;

  function automatic int unsigned owner(int unsigned slot);
    if (slot < PORT0_SLOTS) return 0;
    if (slot < PORT0_SLOTS + LNH_SLOTS_PER_PORT * (NUM_PORTS - 1)) begin
      return (slot - PORT0_SLOTS) / LNH_SLOTS_PER_PORT + 1;
    end
    return NUM_PORTS;
  endfunction

  always_comb begin
    desc_set    = '0;
    desc_clear  = '0;
    reading     = '0;
    read_uncorr = '0;
    bind_hit    = '0;
    fill_hit    = '0;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      bind_hit[s] = bind_valid_i[owner(s)] && bind_i[owner(s)].accept &&
          bind_i[owner(s)].slot == LNH_SLOT_W'(s);
      fill_hit[s] = fill_valid_i[owner(s)] && fill_slot_i[owner(s)] == LNH_SLOT_W'(s) &&
          writer_open_q[s];
      if (bind_hit[s]) desc_set[2*s] = 1'b1;
      for (int e = 0; e < NumEp; e++) begin
        if (read_busy_i[e] && read_slot_i[e] == LNH_SLOT_W'(s)) reading[s] = 1'b1;
        if (read_start_i[e] && read_start_slot_i[e] == LNH_SLOT_W'(s)) reading[s] = 1'b1;
        if (read_uncorr_i[e] && read_slot_i[e] == LNH_SLOT_W'(s)) read_uncorr[s] = 1'b1;
      end
    end

    if (hs_wr_valid_i && int'(hs_wr_slot_i) < NUM_SLOTS) begin
      desc_set[2*hs_wr_slot_i] = 1'b1;
      if (hs_wr_copy_i) desc_set[2*hs_wr_slot_i+1] = 1'b1;
    end

    for (int r = 0; r < NUM_REL; r++) begin
      if (rel_valid_i[r] && int'(rel_desc_i[r]) < NumDesc) desc_clear[rel_desc_i[r]] = 1'b1;
    end

    // the credit goes back once every descriptor is released, the writer has closed and no reader is on it
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ended[s] = in_use_q[s] && !writer_open_q[s] && !desc_live_q[2*s] && !desc_live_q[2*s+1] &&
          !reading[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_live_q   <= '0;
      in_use_q      <= '0;
      expect_free_q <= '0;
      writer_open_q <= '0;
      bad_q         <= '0;
      len_q         <= '0;
      lines_q       <= '0;
      cut_lines_q   <= '0;
    end else begin
      desc_live_q   <= (desc_live_q & ~desc_clear) | desc_set;
      expect_free_q <= ended;
      cut_lines_q   <= cut_lines_i;

      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ended[s]) in_use_q[s] <= 1'b0;

        if (fill_hit[s]) len_q[s] <= fill_bytes_i[owner(s)];

        if (read_uncorr[s]) bad_q[s] <= 1'b1;

        if (commit_valid_i[owner(s)] && commit_i[owner(s)].slot == LNH_SLOT_W'(s)) begin
          if (commit_i[owner(s)].write) lines_q[s] <= lines_q[s] + 1'b1;
          if (commit_i[owner(s)].last) begin
            writer_open_q[s] <= 1'b0;
            len_q[s] <= commit_i[owner(s)].len;
            if (commit_i[owner(s)].bad) bad_q[s] <= 1'b1;
          end
        end

        if (bind_hit[s]) begin
          in_use_q[s] <= 1'b1;
          writer_open_q[s] <= bind_i[owner(
              s
          )].has_dpp && !(owner(
              s
          ) < NUM_PORTS && port_down_i[owner(
              s
          )]);
          bad_q[s] <= bind_i[owner(s)].has_dpp && owner(s) < NUM_PORTS && port_down_i[owner(s)];
          len_q[s] <= '0;
          lines_q[s] <= '0;
        end
      end
    end
  end

`ifdef LNH_FORMAL
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    p_bind_exclusive :
    assert property (@(posedge clk_i) !rst_ni || !bind_hit[s] || !in_use_q[s]);
    p_free_once :
    assert property (@(posedge clk_i) !rst_ni || !slot_free_o[s] || expect_free_q[s]);
    p_free_progress :
    assert property (@(posedge clk_i) !rst_ni || !expect_free_q[s] || slot_free_o[s]);
    p_live :
    assert property (@(posedge clk_i) !rst_ni ||
        slot_live_o[s] == (desc_live_q[2*s] || desc_live_q[2*s+1]));
    p_closed :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] ||
        slot_stat_o[s].closed == !writer_open_q[s]);
    p_bad :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] || slot_stat_o[s].bad == bad_q[s]);
    p_len :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] || slot_stat_o[s].len == len_q[s]);
    p_lines :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] || lines_o[s] == lines_q[s]);
    p_cut_ready :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] || slot_stat_o[s].cut_ready ==
        (slot_stat_o[s].closed || slot_stat_o[s].len >= LNH_LEN_W'({cut_lines_q, 5'd0})));
    p_begun :
    assert property (@(posedge clk_i) !rst_ni || !in_use_q[s] ||
        slot_stat_o[s].begun == (fill_hit[s] || len_q[s] != '0));
  end
`else
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_bind_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bind_hit[s] |-> !in_use_q[s])
    else $error("slot %0d bound while its packet is still in use", s);
    a_free_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free_o[s] |-> expect_free_q[s])
    else $error("slot %0d freed while in use or freed twice", s);
    a_free_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ended[s] |=> slot_free_o[s])
    else $error("slot %0d not freed after its packet ended", s);
    a_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_live_o[s] == (desc_live_q[2*s] || desc_live_q[2*s+1]));
    a_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_use_q[s] |-> slot_stat_o[s].closed == !writer_open_q[s]);
    a_bad :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_use_q[s] |-> slot_stat_o[s].bad == bad_q[s]);
    a_len :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_use_q[s] |-> slot_stat_o[s].len == len_q[s]);
    a_lines :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[s] |-> lines_o[s] == lines_q[s]);
    a_cut_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[s] |-> slot_stat_o[s].cut_ready ==
        (slot_stat_o[s].closed || slot_stat_o[s].len >= LNH_LEN_W'({cut_lines_q, 5'd0})));
    a_begun :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_use_q[s] |-> slot_stat_o[s].begun == (fill_hit[s] || len_q[s] != '0));
  end
`endif

endmodule
