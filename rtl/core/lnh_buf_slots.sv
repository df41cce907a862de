module lnh_buf_slots
  import lnh_pkg::*;
  import lnh_buf_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned NUM_REL = 12,
    parameter int unsigned PORT0_SLOTS = LNH_SLOTS_PER_PORT
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic            [           2:0]                     cut_lines_i,
    input  lnh_bind_t       [   NUM_PORTS:0]                     bind_i,
    input  logic            [   NUM_PORTS:0]                     bind_valid_i,
    input  lnh_buf_commit_t [   NUM_PORTS:0]                     commit_i,
    input  logic            [   NUM_PORTS:0]                     commit_valid_i,
    input  logic            [   NUM_PORTS:0]                     fill_valid_i,
    input  logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] fill_slot_i,
    input  logic            [   NUM_PORTS:0][     LNH_LEN_W-1:0] fill_bytes_i,
    input  logic            [LNH_SLOT_W-1:0]                     hs_wr_slot_i,
    input  logic                                                 hs_wr_copy_i,
    input  logic                                                 hs_wr_valid_i,
    input  logic            [   NUM_REL-1:0][    LNH_DESC_W-1:0] rel_desc_i,
    input  logic            [   NUM_REL-1:0]                     rel_valid_i,
    input  logic            [ NUM_PORTS-1:0]                     port_down_i,
    input  logic            [   NUM_PORTS:0]                     read_busy_i,
    input  logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] read_slot_i,
    input  logic            [   NUM_PORTS:0]                     read_start_i,
    input  logic            [   NUM_PORTS:0][    LNH_SLOT_W-1:0] read_start_slot_i,
    input  logic            [   NUM_PORTS:0]                     read_uncorr_i,
    output lnh_slot_stat_t  [ NUM_SLOTS-1:0]                     slot_stat_o,
    output logic            [ NUM_SLOTS-1:0][LNH_LINE_CNT_W-1:0] lines_o,
    output logic            [ NUM_SLOTS-1:0]                     slot_free_o,
    output logic            [ NUM_SLOTS-1:0]                     slot_live_o
);

  localparam int unsigned NumEp = NUM_PORTS + 1;
  localparam int unsigned NumDesc = 2 * NUM_SLOTS;
  localparam int unsigned DescIndexWidth = $clog2(NumDesc);

  // descriptor liveness
  logic [NumDesc-1:0] live_q;
  logic [NumDesc-1:0] live_set;
  logic [NumDesc-1:0] live_clear;

  always_comb begin
    live_set   = '0;
    live_clear = '0;
    for (int e = 0; e < NumEp; e++) begin
      if (bind_valid_i[e] && bind_i[e].accept) begin
        live_set[2*bind_i[e].slot] = 1'b1;
      end
    end
    if (hs_wr_valid_i) begin
      live_set[2*hs_wr_slot_i] = 1'b1;
      if (hs_wr_copy_i) begin
        live_set[2*hs_wr_slot_i+1] = 1'b1;
      end
    end
    for (int d = 0; d < NumDesc; d++) begin
      for (int r = 0; r < NUM_REL; r++) begin
        if (rel_valid_i[r] && rel_desc_i[r] == LNH_DESC_W'(d)) begin
          live_clear[d] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= (live_q & ~live_clear) | live_set;
    end
  end

  // readers holding a slot
  logic [NUM_SLOTS-1:0] reading;
  logic [NUM_SLOTS-1:0] read_bad;

  always_comb begin
    reading  = '0;
    read_bad = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int e = 0; e < NumEp; e++) begin
        if (read_busy_i[e] && read_slot_i[e] == LNH_SLOT_W'(s)) begin
          reading[s] = 1'b1;
        end
        if (read_start_i[e] && read_start_slot_i[e] == LNH_SLOT_W'(s)) begin
          reading[s] = 1'b1;
        end
        if (read_uncorr_i[e] && read_slot_i[e] == LNH_SLOT_W'(s)) begin
          read_bad[s] = 1'b1;
        end
      end
    end
  end

  // per slot state
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] open_q;
  logic [NUM_SLOTS-1:0] free_q;
  logic [NUM_SLOTS-1:0] free_now;
  logic [NUM_SLOTS-1:0] bound;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    // every slot is bound and written by exactly one ingress
    localparam int unsigned Owner = (s < PORT0_SLOTS) ? 0 :
        (s < PORT0_SLOTS + LNH_SLOTS_PER_PORT * (NUM_PORTS - 1)) ?
        (s - PORT0_SLOTS) / LNH_SLOTS_PER_PORT + 1 : NUM_PORTS;

    logic bind_hit;
    logic commit_hit;
    logic fill_hit;
    logic down;
    logic closed_q;
    logic bad_q;
    logic cut_q;
    logic [LNH_LINE_CNT_W-1:0] lines_q;
    logic [LNH_LEN_W-1:0] len_q;
    logic closed_next;
    logic [LNH_LINE_CNT_W-1:0] lines_next;
    logic [LNH_LEN_W-1:0] len_next;

    assign bind_hit = bind_valid_i[Owner] && bind_i[Owner].accept &&
        (bind_i[Owner].slot == LNH_SLOT_W'(s));
    assign bound[s] = bind_hit;
    assign commit_hit = commit_valid_i[Owner] && (commit_i[Owner].slot == LNH_SLOT_W'(s));
    assign fill_hit = fill_valid_i[Owner] && (fill_slot_i[Owner] == LNH_SLOT_W'(s)) && open_q[s];
    if (Owner < NUM_PORTS) begin : g_port
      assign down = port_down_i[Owner];
    end else begin : g_controller
      assign down = 1'b0;
    end

    assign free_now[s] = held_q[s] && !open_q[s] && !live_q[2*s] && !live_q[2*s+1] && !reading[s];

    // while the writer is open the length counts the bytes it has taken in, ahead of the lines
    // stored, and the closing commit sets the exact length
    always_comb begin
      closed_next = closed_q;
      lines_next  = lines_q;
      len_next    = len_q;
      if (fill_hit) begin
        len_next = fill_bytes_i[Owner];
      end
      if (commit_hit && commit_i[Owner].write) begin
        lines_next = LNH_LINE_CNT_W'(commit_i[Owner].line) + 1'b1;
      end
      if (commit_hit && commit_i[Owner].last) begin
        closed_next = 1'b1;
        len_next    = commit_i[Owner].len;
      end
      if (bind_hit) begin
        closed_next = !bind_i[Owner].has_dpp || down;
        lines_next  = '0;
        len_next    = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[s] <= 1'b0;
        open_q[s] <= 1'b0;
        free_q[s] <= 1'b0;
        closed_q  <= 1'b0;
        bad_q     <= 1'b0;
        cut_q     <= 1'b0;
        lines_q   <= '0;
        len_q     <= '0;
      end else begin
        free_q[s] <= free_now[s];
        closed_q  <= closed_next;
        lines_q   <= lines_next;
        len_q     <= len_next;
        cut_q     <= closed_next || (len_next >= LNH_LEN_W'({cut_lines_i, 5'd0}));

        if (free_now[s]) begin
          held_q[s] <= 1'b0;
        end

        if (commit_hit) begin
          if (commit_i[Owner].last) begin
            open_q[s] <= 1'b0;
            if (commit_i[Owner].bad) begin
              bad_q <= 1'b1;
            end
          end
        end

        if (read_bad[s]) begin
          bad_q <= 1'b1;
        end

        // the writer drops a bind that arrives during port down
        if (bind_hit) begin
          held_q[s] <= 1'b1;
          open_q[s] <= bind_i[Owner].has_dpp && !down;
          bad_q     <= bind_i[Owner].has_dpp && down;
        end
      end
    end

    // begun follows the writer's open stream a cycle ahead of len, because the pick of a cut-through dph
    // waits for it and gen 1 to gen 1 forwarding has no cycle to spare
    assign slot_stat_o[s] = '{
            closed: closed_q,
            bad: bad_q,
            cut_ready: cut_q,
            begun: fill_hit || (len_q != '0),
            len: len_q
        };
    assign lines_o[s] = lines_q;

`ifndef LNH_NO_SVA
    a_bind_free_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bind_hit |-> !held_q[s]);
    a_commit_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_hit |-> open_q[s]);
    a_hs_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hs_wr_valid_i && hs_wr_slot_i == LNH_SLOT_W'(s) |-> held_q[s] || bind_hit);
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reading[s] |-> held_q[s]);
    a_free_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free_o[s] |-> closed_q);
    a_free_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_free_o[s] |-> !held_q[s] && !open_q[s] && !live_q[2*s] && !live_q[2*s+1]);
    a_open_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q[s] |-> held_q[s] && !closed_q);
`endif
  end

  assign slot_free_o = free_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) slot_live_o[s] = live_q[2*s] || live_q[2*s+1];
  end

`ifndef LNH_NO_SVA
  // a slot is freed once per bind
  logic [NUM_SLOTS-1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '1;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (bound[s]) begin
          freed_q[s] <= 1'b0;
        end else if (free_now[s]) begin
          freed_q[s] <= 1'b1;
        end
      end
    end
  end

  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_now & freed_q) == '0);
  a_no_free_while_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_now & reading) == '0);

  for (genvar r = 0; r < NUM_REL; r++) begin : g_rel
    a_release_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[r] |-> int'(rel_desc_i[r]) < NumDesc);
    a_release_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[r] |-> live_q[DescIndexWidth'(rel_desc_i[r])]);
    a_release_not_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[r] |-> !live_set[DescIndexWidth'(rel_desc_i[r])]);
    for (genvar q = 0; q < r; q++) begin : g_pair
      a_release_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rel_valid_i[r] && rel_valid_i[q] |-> rel_desc_i[r] != rel_desc_i[q]);
    end
  end
`endif

endmodule
