module lnh_rx_dpp_strip
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_LANES
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               ev_valid_i,
    input  logic          [    LANES-1:0][7:0] ev_data_i,
    input  logic          [          3:0]      ev_count_i,
    input  logic          [    LANES-1:0]      ev_kerr_i,
    input  logic                               ev_start_i,
    input  logic                               ev_stop_i,
    input  logic                               ev_check_i,
    input  logic                               ev_quiet_i,
    input  logic                               ev_drop_i,
    input  logic                               ev_extra_i,
    input  logic          [LNH_TAG_W-1:0]      ev_tag_i,
    input  logic                               bind_valid_i,
    input  logic          [LNH_TAG_W-1:0]      bind_tag_i,
    input  logic                               bind_accept_i,
    output lnh_dpp_beat_t                      dpp_o,
    output logic                               dpp_valid_o,
    output logic                               dpp_bad_o
);

  localparam logic [31:0] Crc32Residual = 32'hc704dd7b;
  localparam int unsigned CrcBytes = 4;
  localparam int unsigned HoldBytes = LANES + CrcBytes - 1;
  localparam int unsigned JoinBytes = HoldBytes + LANES;
  localparam int unsigned HoldW = $clog2(JoinBytes + 1);
  localparam int unsigned BeatCountW = 4;
  localparam int unsigned PendW = 2;
  // rx_ack binds a record four cycles after the deframer issues it, and a stream ends a cycle later at the
  // earliest
  localparam int unsigned VerdictLag = 4;

  // four bytes stay behind until the end shows whether they are the crc

  logic open_q;
  logic first_q;
  logic kerr_q;
  logic [31:0] crc_q;
  logic [HoldBytes-1:0][7:0] hold_q;
  logic [HoldW-1:0] hold_count_q;
  logic [LNH_TAG_W-1:0] tag_q;
  logic tail_valid_q;
  lnh_dpp_beat_t tail_q;

  logic [31:0] crc_base;
  logic [31:0] crc_next;
  logic [HoldW-1:0] hold_base;
  logic [HoldW-1:0] total;
  logic [JoinBytes-1:0][7:0] join_bytes;
  logic first_base;
  logic kerr_any;
  logic kerr_lanes;
  logic [LNH_TAG_W-1:0] tag_base;
  logic [HoldW-1:0] release_count;
  logic stream_good;

  logic beat_valid;
  lnh_dpp_beat_t beat;
  logic tail_valid_d;
  lnh_dpp_beat_t tail_d;
  logic open_d;
  logic first_d;
  logic kerr_d;
  logic [31:0] crc_d;
  logic [HoldBytes-1:0][7:0] hold_d;
  logic [HoldW-1:0] hold_count_d;
  logic bad_event;
  logic stream_bad;
  logic drop_alone;
  logic verdict;
  logic [2**LNH_TAG_W-1:0] accept_q;
  logic [VerdictLag-1:0] verdict_q;
  logic [VerdictLag-1:0][LNH_TAG_W-1:0] verdict_tag_q;
  logic [PendW:0] pulses;
  logic [PendW-1:0] pending_q;
  logic [PendW-1:0] pending_d;

  always_comb begin
    crc_base = ev_start_i ? LNH_CRC32_SEED : crc_q;
    if (LANES > 4) crc_next = lnh_crc32_step_wide(crc_base, 64'(ev_data_i), ev_count_i);
    else crc_next = lnh_crc32_step(crc_base, 32'(ev_data_i), 3'(ev_count_i));
    hold_base = ev_start_i ? '0 : hold_count_q;
    total = hold_base + HoldW'(ev_count_i);
    first_base = ev_start_i || first_q;
    // the parser leaves the K flags of lanes past the count, to keep its count compare off their path
    kerr_lanes = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(ev_count_i) && ev_kerr_i[lane]) kerr_lanes = 1'b1;
    end
    kerr_any = kerr_lanes || (!ev_start_i && kerr_q);
    tag_base = ev_start_i ? ev_tag_i : tag_q;

    for (int i = 0; i < JoinBytes; i++) begin
      join_bytes[i] = '0;
      if (i < int'(hold_base)) begin
        join_bytes[i] = hold_q[i];
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i == int'(hold_base) + lane) join_bytes[i] = ev_data_i[lane];
        end
      end
    end

    release_count = (total >= HoldW'(CrcBytes)) ? total - HoldW'(CrcBytes) : '0;
    stream_good = ev_check_i && (total >= HoldW'(CrcBytes)) && (crc_next == Crc32Residual) && !kerr_any;

    beat_valid = 1'b0;
    beat = '0;
    beat.data[LANES-1:0] = join_bytes[LANES-1:0];
    beat.first = first_base;
    beat.tag = tag_base;
    tail_valid_d = 1'b0;
    tail_d = '0;
    tail_d.data[LANES-1:0] = join_bytes[2*LANES-1:LANES];
    tail_d.tag = tag_base;
    open_d = open_q;
    first_d = first_q;
    kerr_d = kerr_q;
    crc_d = crc_q;
    hold_d = hold_q;
    hold_count_d = hold_count_q;
    bad_event = 1'b0;

    if (ev_valid_i && ev_stop_i) begin
      beat_valid = 1'b1;
      beat.last = (release_count <= HoldW'(LANES));
      beat.bad = !stream_good;
      beat.count = beat.last ? BeatCountW'(release_count) : BeatCountW'(LANES);
      tail_valid_d = !beat.last;
      tail_d.count = BeatCountW'(release_count - HoldW'(LANES));
      tail_d.last = 1'b1;
      tail_d.bad = !stream_good;
      open_d = 1'b0;
      hold_count_d = '0;
      bad_event = !stream_good && !ev_quiet_i;
    end else if (ev_valid_i && (ev_start_i || open_q)) begin
      open_d = 1'b1;
      kerr_d = kerr_any;
      crc_d  = crc_next;
      if (total >= HoldW'(LANES + CrcBytes)) begin
        beat_valid = 1'b1;
        beat.count = BeatCountW'(LANES);
        first_d = 1'b0;
        hold_count_d = total - HoldW'(LANES);
        for (int i = 0; i < HoldBytes; i++) hold_d[i] = join_bytes[i+LANES];
      end else begin
        first_d = first_base;
        hold_count_d = total;
        for (int i = 0; i < HoldBytes; i++) hold_d[i] = join_bytes[i];
      end
    end


    // A bad stream counts only if rx_ack accepted its header, so it waits for the bind. A drop in the set
    // that ends the stream goes with the stream.
    stream_bad = bad_event || (ev_valid_i && ev_stop_i && ev_drop_i);
    drop_alone = ev_valid_i && ev_drop_i && !ev_stop_i;
    verdict = verdict_q[VerdictLag-1] && accept_q[verdict_tag_q[VerdictLag-1]];

    // a second bad stream or drop in the same cycle is reported in a later cycle
    pulses = (PendW + 1)'(verdict) + (PendW + 1)'(drop_alone) +
        (PendW + 1)'(ev_valid_i && ev_extra_i) + (PendW + 1)'(pending_q);
    if (pulses == '0) pending_d = '0;
    else if (pulses > (PendW + 1)'(2 ** PendW)) pending_d = '1;
    else pending_d = PendW'(pulses - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      verdict_q    <= '0;
      open_q       <= 1'b0;
      first_q      <= 1'b0;
      kerr_q       <= 1'b0;
      hold_count_q <= '0;
      tail_valid_q <= 1'b0;
      dpp_valid_o  <= 1'b0;
      dpp_bad_o    <= 1'b0;
    end else begin
      pending_q    <= pending_d;
      verdict_q    <= {verdict_q[VerdictLag-2:0], stream_bad};
      open_q       <= open_d;
      first_q      <= first_d;
      kerr_q       <= kerr_d;
      hold_count_q <= hold_count_d;
      tail_valid_q <= tail_valid_d;
      dpp_valid_o  <= beat_valid || tail_valid_q;
      dpp_bad_o    <= (pulses != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    crc_q  <= crc_d;
    hold_q <= hold_d;
    if (ev_valid_i && ev_start_i) tag_q <= ev_tag_i;
    verdict_tag_q <= {verdict_tag_q[VerdictLag-2:0], tag_base};
    if (bind_valid_i) accept_q[bind_tag_i] <= bind_accept_i;
    if (tail_valid_d) tail_q <= tail_d;
    if (beat_valid) begin
      dpp_o <= beat;
    end else if (tail_valid_q) begin
      dpp_o <= tail_q;
    end
  end

`ifndef LNH_NO_SVA
  a_tail_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_valid_q |-> !beat_valid);
  a_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_count_q <= HoldW'(HoldBytes));
  a_join_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_i |-> total <= HoldW'(JoinBytes));
  a_data_only_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i && ev_count_i != '0 |-> ev_start_i || open_q);
  a_start_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i && ev_start_i |-> !open_q && !tail_valid_q);
  a_stop_needs_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i && ev_stop_i |-> ev_start_i || open_q);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dpp_valid_o |-> int'(dpp_o.count) <= LANES && (dpp_o.last || int'(dpp_o.count) == LANES));
  a_stream_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid && !first_base |-> beat.tag == tag_q);
`endif

endmodule
