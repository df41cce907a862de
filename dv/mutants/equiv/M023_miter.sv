module lnh_rx_deframer_miter
  import lnh_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        link_reset_i,
    input logic        u0_entry_i,
    input lnh_speed_e  speed_i,
    input logic        tick_i,
    input lnh_rx_sym_t sym_i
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

  lnh_rx_deframer gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .tick_i      (tick_i),
      .sym_i       (sym_i),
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

  lnh_rx_deframer_mutant mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .tick_i      (tick_i),
      .sym_i       (sym_i),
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
      gold.u_strip.dpp_o == mutant.u_strip.dpp_o &&
      gold.u_strip.dpp_valid_o == mutant.u_strip.dpp_valid_o &&
      gold.u_strip.dpp_bad_o == mutant.u_strip.dpp_bad_o;

  // parser and event state
  logic same_parser;
  logic same_events;

  assign same_parser = gold.pack_count_q == mutant.pack_count_q &&
      gold.pack_q == mutant.pack_q &&
      gold.buf_q == mutant.buf_q &&
      gold.count_q == mutant.count_q &&
      gold.state_q == mutant.state_q &&
      gold.owed_q == mutant.owed_q &&
      gold.owed_skip_q == mutant.owed_skip_q &&
      gold.owed_len_q == mutant.owed_len_q &&
      gold.owed_tag_q == mutant.owed_tag_q &&
      gold.byte_count_q == mutant.byte_count_q &&
      gold.skip_left_q == mutant.skip_left_q &&
      gold.hdr_index_q == mutant.hdr_index_q &&
      gold.hdr_kerr_q == mutant.hdr_kerr_q &&
      gold.tag_q == mutant.tag_q &&
      gold.hdr_words_q == mutant.hdr_words_q &&
      gold.held_q == mutant.held_q &&
      gold.hdr_valid_q == mutant.hdr_valid_q &&
      gold.hdr_q == mutant.hdr_q &&
      gold.lc_valid_q == mutant.lc_valid_q &&
      gold.lc_q == mutant.lc_q &&
      gold.lcmd_drop_q == mutant.lcmd_drop_q &&
      gold.lead_pack_q == mutant.lead_pack_q &&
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
      gold.ev_tag_q == mutant.ev_tag_q;

  // every register but dph_start_q
  logic same_state;

  assign same_state = same_parser && same_events && same_strip;

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a
  // reset start equal. Their dph_start_q values part at the first restart.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
    end
  end

  // outputs and state
  // dph_start_q is read only while the parser collects a header (StHdr, encoded
  // as 1), a state that is entered only with a framing set that writes the register.
  localparam logic [2:0] HeaderState = 3'd1;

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
    assert (gold.state_q != HeaderState || gold.dph_start_q == mutant.dph_start_q);
  end

  // Counts past these bounds index bytes that do not exist, whose values the
  // solver picks freely in each copy. The bounds hold from reset and are kept as
  // invariants for the induction.
  always_comb begin
    assert (gold.u_strip.hold_count_q <= 4'd7);
    assert (!gold.ev_valid_q || gold.ev_count_q <= 3'd4);
    assert (gold.pack_count_q <= 3'd4);
  end

endmodule
