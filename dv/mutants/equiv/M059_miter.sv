module lnh_rx_dpp_strip_miter
  import lnh_pkg::*;
#(
    parameter int unsigned LANES        = LNH_LANES,
    parameter bit          QUALIFY_DATA = 1'b0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      ev_valid_i,
    input logic [    LANES-1:0][7:0] ev_data_i,
    input logic [          3:0]      ev_count_i,
    input logic [    LANES-1:0]      ev_kerr_i,
    input logic                      ev_start_i,
    input logic                      ev_stop_i,
    input logic                      ev_check_i,
    input logic                      ev_quiet_i,
    input logic                      ev_drop_i,
    input logic                      ev_extra_i,
    input logic [LNH_TAG_W-1:0]      ev_tag_i,
    input logic                      bind_valid_i,
    input logic [LNH_TAG_W-1:0]      bind_tag_i,
    input logic                      bind_accept_i
);

  localparam int unsigned HoldBytes = LANES + 3;

  lnh_dpp_beat_t gold_dpp;
  logic          gold_dpp_valid;
  logic          gold_dpp_bad;

  lnh_dpp_beat_t mutant_dpp;
  logic          mutant_dpp_valid;
  logic          mutant_dpp_bad;

  lnh_rx_dpp_strip #(
      .LANES(LANES)
  ) gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid_i),
      .ev_data_i  (ev_data_i),
      .ev_count_i (ev_count_i),
      .ev_kerr_i  (ev_kerr_i),
      .ev_start_i (ev_start_i),
      .ev_stop_i  (ev_stop_i),
      .ev_check_i (ev_check_i),
      .ev_quiet_i (ev_quiet_i),
      .ev_drop_i  (ev_drop_i),
      .ev_extra_i (ev_extra_i),
      .ev_tag_i   (ev_tag_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .dpp_o      (gold_dpp),
      .dpp_valid_o(gold_dpp_valid),
      .dpp_bad_o  (gold_dpp_bad)
  );

  lnh_rx_dpp_strip_mutant #(
      .LANES(LANES)
  ) mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid_i),
      .ev_data_i  (ev_data_i),
      .ev_count_i (ev_count_i),
      .ev_kerr_i  (ev_kerr_i),
      .ev_start_i (ev_start_i),
      .ev_stop_i  (ev_stop_i),
      .ev_check_i (ev_check_i),
      .ev_quiet_i (ev_quiet_i),
      .ev_drop_i  (ev_drop_i),
      .ev_extra_i (ev_extra_i),
      .ev_tag_i   (ev_tag_i),
      .bind_valid_i (bind_valid_i),
      .bind_tag_i   (bind_tag_i),
      .bind_accept_i(bind_accept_i),
      .dpp_o      (mutant_dpp),
      .dpp_valid_o(mutant_dpp_valid),
      .dpp_bad_o  (mutant_dpp_bad)
  );

  // every register but hold_q, whose bytes past the held count are never read, and the tail beat
  logic same_state;
  logic same_held;

  assign same_state = gold.open_q == mutant.open_q &&
      gold.first_q == mutant.first_q &&
      gold.kerr_q == mutant.kerr_q &&
      gold.crc_q == mutant.crc_q &&
      gold.hold_count_q == mutant.hold_count_q &&
      gold.tag_q == mutant.tag_q &&
      gold.tail_valid_q == mutant.tail_valid_q &&
      gold.pending_q == mutant.pending_q &&
      gold.verdict_q == mutant.verdict_q &&
      gold.verdict_tag_q == mutant.verdict_tag_q &&
      gold.accept_q == mutant.accept_q;

  always_comb begin
    same_held = 1'b1;
    for (int i = 0; i < HoldBytes; i++) begin
      if (i < int'(gold.hold_count_q) && gold.hold_q[i] != mutant.hold_q[i]) same_held = 1'b0;
    end
  end

  // beats compared byte by byte below their count, and in full unless QUALIFY_DATA is set
  function automatic logic same_beat(lnh_dpp_beat_t a, lnh_dpp_beat_t b);
    logic same;
    same = a.count == b.count && a.first == b.first && a.last == b.last && a.bad == b.bad && a.tag == b.tag;
    for (int i = 0; i < LNH_BEAT_BYTES; i++) begin
      if ((!QUALIFY_DATA || i < int'(a.count)) && a.data[i] != b.data[i]) same = 1'b0;
    end
    return same;
  endfunction

  // reset in the first cycle
  // Both copies power up in the same arbitrary state, so the registers without a reset start equal.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (same_state);
      assume (gold.hold_q == mutant.hold_q);
      assume (gold.tail_q == mutant.tail_q);
      assume (gold_dpp == mutant_dpp);
    end
  end

  // parser output
  // The parser passes at most LANES DPP bytes a cycle (Link framing, Receive deframer, Datapath).
  // M059_deframer.sby proves it of lnh_rx_deframer.
  always_comb begin
    if (ev_valid_i) assume (32'(ev_count_i) <= LANES);
  end

  // outputs and state
  // The extra pass of the lane loop writes the joined byte at the held count plus LANES, which is never below
  // the held count plus the event's count, so it reaches only held bytes past the held count. At four lanes a
  // tail beat needs more than eight joined bytes, so the byte lies past the tail as well. At eight lanes it can
  // land in the tail beat, past the tail's count. Reads past the held bytes or the lanes are free values in each
  // copy (setundef -anyseq in M059.sby).
  always_comb begin
    assert (same_beat(gold_dpp, mutant_dpp));
    assert (gold_dpp_valid == mutant_dpp_valid);
    assert (gold_dpp_bad == mutant_dpp_bad);
    assert (same_state);
    assert (same_held);
    assert (!gold.tail_valid_q || same_beat(gold.tail_q, mutant.tail_q));
    assert (32'(gold.hold_count_q) <= HoldBytes);
  end

endmodule
