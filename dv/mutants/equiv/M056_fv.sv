module lnh_rx_deframer_fill_fv
  import lnh_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           link_reset_i,
    input logic           u0_entry_i,
    input lnh_speed_e     speed_i,
    input logic           tick_i,
    input logic           bind_valid_i,
    input logic [LNH_TAG_W-1:0] bind_tag_i,
    input logic           bind_accept_i,
    input logic           ignore_set_i,
    input lnh_rx_sym_t    sym_i,
    input lnh_up_rx_sym_t up_sym_i
);

  // every input free, at four lanes on both words and at eight lanes
  lnh_rx_deframer dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  lnh_rx_deframer #(
      .LANES(LNH_LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) dut_wide_word (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (up_sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  lnh_rx_deframer #(
      .LANES(LNH_UP_LANES),
      .sym_t(lnh_up_rx_sym_t)
  ) dut_wide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .u0_entry_i  (u0_entry_i),
      .speed_i     (speed_i),
      .sym_i       (up_sym_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .ignore_set_i (ignore_set_i),
      .hdr_o       (),
      .hdr_valid_o (),
      .lc_o        (),
      .lc_valid_o  (),
      .dpp_o       (),
      .dpp_valid_o (),
      .lcmd_drop_o (),
      .dpp_bad_o   (),
      .hdr_busy_o  ()
  );

  // the mutated scan beside each deframer, on the same inputs
  lnh_rx_scan_mutant #(
      .LANES(LNH_LANES)
  ) mutant (
      .kind_i      (dut.u_scan.kind_i),
      .count_i     (dut.u_scan.count_i),
      .hdr_i       (dut.u_scan.hdr_i),
      .replica_i   (dut.u_scan.replica_i),
      .lcmd_i      (dut.u_scan.lcmd_i),
      .skip_i      (dut.u_scan.skip_i),
      .index_i     (dut.u_scan.index_i),
      .dph_start_i (dut.u_scan.dph_start_i),
      .skip_left_i (dut.u_scan.skip_left_i),
      .owed_i      (dut.u_scan.owed_i),
      .owed_skip_i (dut.u_scan.owed_skip_i),
      .owed_len_i  (dut.u_scan.owed_len_i),
      .item_done_o (),
      .item_left_o (),
      .front_end_o (),
      .hunt_front_o(),
      .found_o     (),
      .kind_o      (),
      .from_o      (),
      .after_o     (),
      .limit_o     (),
      .first_cut_o (),
      .first_bare_o(),
      .end_o       ()
  );

  lnh_rx_scan_mutant #(
      .LANES(LNH_LANES)
  ) mutant_wide_word (
      .kind_i      (dut_wide_word.u_scan.kind_i),
      .count_i     (dut_wide_word.u_scan.count_i),
      .hdr_i       (dut_wide_word.u_scan.hdr_i),
      .replica_i   (dut_wide_word.u_scan.replica_i),
      .lcmd_i      (dut_wide_word.u_scan.lcmd_i),
      .skip_i      (dut_wide_word.u_scan.skip_i),
      .index_i     (dut_wide_word.u_scan.index_i),
      .dph_start_i (dut_wide_word.u_scan.dph_start_i),
      .skip_left_i (dut_wide_word.u_scan.skip_left_i),
      .owed_i      (dut_wide_word.u_scan.owed_i),
      .owed_skip_i (dut_wide_word.u_scan.owed_skip_i),
      .owed_len_i  (dut_wide_word.u_scan.owed_len_i),
      .item_done_o (),
      .item_left_o (),
      .front_end_o (),
      .hunt_front_o(),
      .found_o     (),
      .kind_o      (),
      .from_o      (),
      .after_o     (),
      .limit_o     (),
      .first_cut_o (),
      .first_bare_o(),
      .end_o       ()
  );

  lnh_rx_scan_mutant #(
      .LANES(LNH_UP_LANES)
  ) mutant_wide (
      .kind_i      (dut_wide.u_scan.kind_i),
      .count_i     (dut_wide.u_scan.count_i),
      .hdr_i       (dut_wide.u_scan.hdr_i),
      .replica_i   (dut_wide.u_scan.replica_i),
      .lcmd_i      (dut_wide.u_scan.lcmd_i),
      .skip_i      (dut_wide.u_scan.skip_i),
      .index_i     (dut_wide.u_scan.index_i),
      .dph_start_i (dut_wide.u_scan.dph_start_i),
      .skip_left_i (dut_wide.u_scan.skip_left_i),
      .owed_i      (dut_wide.u_scan.owed_i),
      .owed_skip_i (dut_wide.u_scan.owed_skip_i),
      .owed_len_i  (dut_wide.u_scan.owed_len_i),
      .item_done_o (),
      .item_left_o (),
      .front_end_o (),
      .hunt_front_o(),
      .found_o     (),
      .kind_o      (),
      .from_o      (),
      .after_o     (),
      .limit_o     (),
      .first_cut_o (),
      .first_bare_o(),
      .end_o       ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The branch of lnh_rx_scan for a count above LANES + 3 is never taken, because the alignment buffer
  // holds LANES + 3 symbols. The packed word is bounded too, so that the induction closes.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (int'(dut.u_scan.count_pos) <= LNH_LANES + 3);
      assert (int'(dut_wide_word.u_scan.count_pos) <= LNH_LANES + 3);
      assert (int'(dut_wide.u_scan.count_pos) <= LNH_UP_LANES + 3);
      assert (int'(dut.u_align.pack_count_q) <= LNH_LANES);
      assert (int'(dut_wide_word.u_align.pack_count_q) <= LNH_LANES);
      assert (int'(dut_wide.u_align.pack_count_q) <= LNH_UP_LANES);
      if (int'(dut.state_q) inside {1, 2, 3}) assert (int'(dut.u_scan.count_pos) <= LNH_LANES);
      if (int'(dut_wide_word.state_q) inside {1, 2, 3}) assert (int'(dut_wide_word.u_scan.count_pos) <= LNH_LANES);
      if (int'(dut_wide.state_q) inside {1, 2, 3}) assert (int'(dut_wide.u_scan.count_pos) <= LNH_UP_LANES);
      if (int'(dut.state_q) == 1) assert (int'(dut.index_q) < 16);
      if (int'(dut_wide_word.state_q) == 1) assert (int'(dut_wide_word.index_q) < 16);
      if (int'(dut_wide.state_q) == 1) assert (int'(dut_wide.index_q) < 16);
      if (int'(dut.state_q) inside {2, 3}) assert (int'(dut.index_q) < 4);
      if (int'(dut_wide_word.state_q) inside {2, 3}) assert (int'(dut_wide_word.index_q) < 4);
      if (int'(dut_wide.state_q) inside {2, 3}) assert (int'(dut_wide.index_q) < 4);
    end
  end

  // every output of the mutated scan equal to the original
  always_comb begin
    if (started_q && rst_ni) begin
      assert (mutant.item_done_o == dut.u_scan.item_done_o);
      assert (mutant.item_left_o == dut.u_scan.item_left_o);
      assert (mutant.front_end_o == dut.u_scan.front_end_o);
      assert (mutant.hunt_front_o == dut.u_scan.hunt_front_o);
      assert (mutant.found_o == dut.u_scan.found_o);
      assert (mutant.kind_o == dut.u_scan.kind_o);
      assert (mutant.from_o == dut.u_scan.from_o);
      assert (mutant.after_o == dut.u_scan.after_o);
      assert (mutant.limit_o == dut.u_scan.limit_o);
      assert (mutant.first_cut_o == dut.u_scan.first_cut_o);
      assert (mutant.first_bare_o == dut.u_scan.first_bare_o);
      assert (mutant.end_o == dut.u_scan.end_o);
      assert (mutant_wide_word.item_done_o == dut_wide_word.u_scan.item_done_o);
      assert (mutant_wide_word.item_left_o == dut_wide_word.u_scan.item_left_o);
      assert (mutant_wide_word.front_end_o == dut_wide_word.u_scan.front_end_o);
      assert (mutant_wide_word.hunt_front_o == dut_wide_word.u_scan.hunt_front_o);
      assert (mutant_wide_word.found_o == dut_wide_word.u_scan.found_o);
      assert (mutant_wide_word.kind_o == dut_wide_word.u_scan.kind_o);
      assert (mutant_wide_word.from_o == dut_wide_word.u_scan.from_o);
      assert (mutant_wide_word.after_o == dut_wide_word.u_scan.after_o);
      assert (mutant_wide_word.limit_o == dut_wide_word.u_scan.limit_o);
      assert (mutant_wide_word.first_cut_o == dut_wide_word.u_scan.first_cut_o);
      assert (mutant_wide_word.first_bare_o == dut_wide_word.u_scan.first_bare_o);
      assert (mutant_wide_word.end_o == dut_wide_word.u_scan.end_o);
      assert (mutant_wide.item_done_o == dut_wide.u_scan.item_done_o);
      assert (mutant_wide.item_left_o == dut_wide.u_scan.item_left_o);
      assert (mutant_wide.front_end_o == dut_wide.u_scan.front_end_o);
      assert (mutant_wide.hunt_front_o == dut_wide.u_scan.hunt_front_o);
      assert (mutant_wide.found_o == dut_wide.u_scan.found_o);
      assert (mutant_wide.kind_o == dut_wide.u_scan.kind_o);
      assert (mutant_wide.from_o == dut_wide.u_scan.from_o);
      assert (mutant_wide.after_o == dut_wide.u_scan.after_o);
      assert (mutant_wide.limit_o == dut_wide.u_scan.limit_o);
      assert (mutant_wide.first_cut_o == dut_wide.u_scan.first_cut_o);
      assert (mutant_wide.first_bare_o == dut_wide.u_scan.first_bare_o);
      assert (mutant_wide.end_o == dut_wide.u_scan.end_o);
    end
  end

endmodule
