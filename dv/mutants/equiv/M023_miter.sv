module lnh_rx_deframer_pair
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_LANES,
    parameter type         sym_t = lnh_rx_sym_t
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       started_i,
    input logic       link_reset_i,
    input logic       u0_entry_i,
    input lnh_speed_e speed_i,
    input logic       tick_i,
    input sym_t       sym_i,
    input logic       bind_valid_i,
    input logic [LNH_TAG_W-1:0] bind_tag_i,
    input logic       bind_accept_i,
    input logic       ignore_set_i
);

  lnh_rx_hdr_t   gold_hdr;
  logic          gold_hdr_valid;
  lnh_lc_info_t  gold_lc;
  logic          gold_lc_valid;
  lnh_dpp_beat_t gold_dpp;
  logic          gold_dpp_valid;
  logic          gold_lcmd_drop;
  logic          gold_dpp_bad;
  logic          gold_hdr_busy;

  lnh_rx_hdr_t   mutant_hdr;
  logic          mutant_hdr_valid;
  lnh_lc_info_t  mutant_lc;
  logic          mutant_lc_valid;
  lnh_dpp_beat_t mutant_dpp;
  logic          mutant_dpp_valid;
  logic          mutant_lcmd_drop;
  logic          mutant_dpp_bad;
  logic          mutant_hdr_busy;

  lnh_rx_deframer #(
      .LANES(LANES),
      .sym_t(sym_t)
  ) gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i(ignore_set_i),
      .hdr_o       (gold_hdr),
      .hdr_valid_o (gold_hdr_valid),
      .lc_o        (gold_lc),
      .lc_valid_o  (gold_lc_valid),
      .dpp_o       (gold_dpp),
      .dpp_valid_o (gold_dpp_valid),
      .lcmd_drop_o (gold_lcmd_drop),
      .dpp_bad_o   (gold_dpp_bad),
      .hdr_busy_o  (gold_hdr_busy)
  );

  lnh_rx_deframer_mutant #(
      .LANES(LANES),
      .sym_t(sym_t)
  ) mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i(ignore_set_i),
      .hdr_o       (mutant_hdr),
      .hdr_valid_o (mutant_hdr_valid),
      .lc_o        (mutant_lc),
      .lc_valid_o  (mutant_lc_valid),
      .dpp_o       (mutant_dpp),
      .dpp_valid_o (mutant_dpp_valid),
      .lcmd_drop_o (mutant_lcmd_drop),
      .dpp_bad_o   (mutant_dpp_bad),
      .hdr_busy_o  (mutant_hdr_busy)
  );

  // skp removal and realignment
  logic same_align;

  assign same_align = gold.u_align.pack_data_q == mutant.u_align.pack_data_q &&
      gold.u_align.pack_kind_q == mutant.u_align.pack_kind_q &&
      gold.u_align.pack_count_q == mutant.u_align.pack_count_q &&
      gold.u_align.lead_pack_q == mutant.u_align.lead_pack_q &&
      gold.u_align.data_q == mutant.u_align.data_q &&
      gold.u_align.kind_q == mutant.u_align.kind_q &&
      gold.u_align.count_q == mutant.u_align.count_q;

  // stripper state
  logic same_strip;

  assign same_strip = gold.u_strip.open_q == mutant.u_strip.open_q &&
      gold.u_strip.first_q == mutant.u_strip.first_q &&
      gold.u_strip.kerr_q == mutant.u_strip.kerr_q &&
      gold.u_strip.crc_q == mutant.u_strip.crc_q &&
      gold.u_strip.hold_q == mutant.u_strip.hold_q &&
      gold.u_strip.hold_count_q == mutant.u_strip.hold_count_q &&
      gold.u_strip.tag_q == mutant.u_strip.tag_q &&
      gold.u_strip.tail_valid_q == mutant.u_strip.tail_valid_q &&
      gold.u_strip.tail_q == mutant.u_strip.tail_q &&
      gold.u_strip.pending_q == mutant.u_strip.pending_q &&
      gold.u_strip.verdict_q == mutant.u_strip.verdict_q &&
      gold.u_strip.verdict_tag_q == mutant.u_strip.verdict_tag_q &&
      gold.u_strip.accept_q == mutant.u_strip.accept_q &&
      gold.u_strip.dpp_o == mutant.u_strip.dpp_o &&
      gold.u_strip.dpp_valid_o == mutant.u_strip.dpp_valid_o &&
      gold.u_strip.dpp_bad_o == mutant.u_strip.dpp_bad_o;

  // parser, records and events
  logic same_parser;
  logic same_events;

  assign same_parser = gold.state_q == mutant.state_q &&
      gold.index_q == mutant.index_q &&
      gold.skip_left_q == mutant.skip_left_q &&
      gold.owed_q == mutant.owed_q &&
      gold.owed_skip_q == mutant.owed_skip_q &&
      gold.owed_len_q == mutant.owed_len_q &&
      gold.owed_tag_q == mutant.owed_tag_q &&
      gold.byte_count_q == mutant.byte_count_q &&
      gold.tag_q == mutant.tag_q &&
      gold.ignore_q == mutant.ignore_q &&
      gold.hdr_q == mutant.hdr_q &&
      gold.replica_q == mutant.replica_q &&
      gold.lcmd_q == mutant.lcmd_q &&
      gold.hdr_valid_q == mutant.hdr_valid_q &&
      gold.rec_q == mutant.rec_q &&
      gold.lc_valid_q == mutant.lc_valid_q &&
      gold.lc_q == mutant.lc_q &&
      gold.lcmd_drop_q == mutant.lcmd_drop_q &&
      gold.hdr_busy_q == mutant.hdr_busy_q;

  assign same_events = gold.ev_valid_q == mutant.ev_valid_q &&
      gold.ev_data_q == mutant.ev_data_q &&
      gold.ev_count_q == mutant.ev_count_q &&
      gold.ev_kerr_q == mutant.ev_kerr_q &&
      gold.ev_start_q == mutant.ev_start_q &&
      gold.ev_stop_q == mutant.ev_stop_q &&
      gold.ev_check_q == mutant.ev_check_q &&
      gold.ev_quiet_q == mutant.ev_quiet_q &&
      gold.ev_drop_q == mutant.ev_drop_q &&
      gold.ev_extra_q == mutant.ev_extra_q &&
      gold.ev_tag_q == mutant.ev_tag_q;

  // every register but dph_start_q
  logic same_state;

  assign same_state = same_align && same_strip && same_parser && same_events;

  // Both copies power up in the same arbitrary state, so the registers without a reset start equal. Their
  // dph_start_q values part at the first restart.
  always_comb begin
    if (!started_i) assume (same_state);
  end

  // outputs and state
  // dph_start_q is read only while the parser collects a header or its replica (StHdr and StReplica, encoded
  // as 1 and 2), states that are entered only with a framing set that writes the register.
  localparam logic [2:0] HeaderState = 3'd1;
  localparam logic [2:0] ReplicaState = 3'd2;

  always_comb begin
    assert (gold_hdr == mutant_hdr);
    assert (gold_hdr_valid == mutant_hdr_valid);
    assert (gold_lc == mutant_lc);
    assert (gold_lc_valid == mutant_lc_valid);
    assert (gold_dpp == mutant_dpp);
    assert (gold_dpp_valid == mutant_dpp_valid);
    assert (gold_lcmd_drop == mutant_lcmd_drop);
    assert (gold_dpp_bad == mutant_dpp_bad);
    assert (gold_hdr_busy == mutant_hdr_busy);
    assert (same_state);
    assert (!(gold.state_q inside {HeaderState, ReplicaState}) || gold.dph_start_q == mutant.dph_start_q);
  end

  // Counts past these bounds index bytes that do not exist, whose values the solver picks freely in each copy.
  // The bounds hold from reset and are kept as invariants for the induction.
  always_comb begin
    assert (32'(gold.u_strip.hold_count_q) <= LANES + 3);
    assert (!gold.ev_valid_q || 32'(gold.ev_count_q) <= LANES);
    assert (32'(gold.u_align.pack_count_q) <= LANES);
    assert (32'(gold.u_align.count_q) <= LANES + 3);
  end

  // The eight-lane induction also needs these, which hold from reset: while a header, replica or link command
  // is collected the buffer holds at most LANES symbols, and the index stays below the item's length.
  localparam logic [2:0] CommandState = 3'd3;

  always_comb begin
    if (gold.state_q inside {HeaderState, ReplicaState, CommandState}) assert (32'(gold.u_align.count_q) <= LANES);
    if (gold.state_q == HeaderState) assert (32'(gold.index_q) < 16);
    if (gold.state_q inside {ReplicaState, CommandState}) assert (32'(gold.index_q) < 4);
  end

endmodule

module lnh_rx_deframer_miter
  import lnh_pkg::*;
#(
    parameter int unsigned LANES   = LNH_LANES,
    parameter bit          UP_WORD = 1'b0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           link_reset_i,
    input logic           u0_entry_i,
    input lnh_speed_e     speed_i,
    input logic           tick_i,
    input lnh_rx_sym_t    sym_i,
    input lnh_up_rx_sym_t up_sym_i,
    input logic           bind_valid_i,
    input logic [LNH_TAG_W-1:0] bind_tag_i,
    input logic           bind_accept_i,
    input logic           ignore_set_i
);

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // UP_WORD selects port 0's word, which the downstream ports of the hub also use at four lanes
  if (UP_WORD) begin : g_up_word
    lnh_rx_deframer_pair #(
        .LANES(LANES),
        .sym_t(lnh_up_rx_sym_t)
    ) u_pair (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .started_i   (started_q),
        .link_reset_i(link_reset_i),
        .u0_entry_i  (u0_entry_i),
        .speed_i     (speed_i),
        .tick_i      (tick_i),
        .sym_i       (up_sym_i),
        .bind_valid_i (bind_valid_i),
        .bind_tag_i   (bind_tag_i),
        .bind_accept_i(bind_accept_i),
        .ignore_set_i(ignore_set_i)
    );
  end else begin : g_word
    lnh_rx_deframer_pair #(
        .LANES(LANES),
        .sym_t(lnh_rx_sym_t)
    ) u_pair (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .started_i   (started_q),
        .link_reset_i(link_reset_i),
        .u0_entry_i  (u0_entry_i),
        .speed_i     (speed_i),
        .tick_i      (tick_i),
        .sym_i       (sym_i),
        .bind_valid_i (bind_valid_i),
        .bind_tag_i   (bind_tag_i),
        .bind_accept_i(bind_accept_i),
        .ignore_set_i(ignore_set_i)
    );
  end

endmodule
