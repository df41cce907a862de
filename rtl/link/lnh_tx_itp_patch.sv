module lnh_tx_itp_patch
  import lnh_pkg::*;
#(
    parameter int unsigned LANES = LNH_LANES,
    parameter type         sym_t = lnh_tx_sym_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic         [LNH_ITP_TIME_W-1:0] time_i,
    // only the header words and the itp fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnh_tx_hdr_t                       hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_t                              sym_i,
    input  logic                              sym_ready_i,
    output sym_t                              sym_o,
    output lnh_corr_wr_t                      corr_wr_o,
    output logic                              corr_wr_valid_o
);

  localparam int unsigned PosW = 5;
  localparam int unsigned HdrSyms = 20;
  localparam int unsigned SetSyms = 4;
  localparam int unsigned CorrLowPos = SetSyms + 5;
  localparam int unsigned CorrHighPos = SetSyms + 6;
  localparam int unsigned CrcLowPos = SetSyms + 12;
  localparam int unsigned CrcHighPos = SetSyms + 13;
  localparam int unsigned CorrBit = 32 + LNH_CORR_LSB;
  localparam int unsigned SeqW = 4;
  localparam int unsigned LaneW = $clog2(LANES);

  typedef logic [PosW-1:0] pos_t;

  // crc-16 is affine, so the change of the field is the crc of the changed bits alone without the seed
  function automatic logic [15:0] crc_fix(logic [LNH_CORR_W-1:0] delta);
    logic [95:0] bits;
    bits = 96'(delta) << CorrBit;
    return lnh_crc16(bits) ^ lnh_crc16('0);
  endfunction

  // header tracking

  logic take;
  logic track_q;
  pos_t pos_q;
  logic [LANES-1:0] lane_free;
  logic [LANES-1:0] lane_shp;
  logic start_found;
  logic [LaneW-1:0] start_lane;
  pos_t end_pos;
  logic track_d;
  pos_t pos_d;

  assign take = sym_i.valid && sym_ready_i;
  assign end_pos = pos_q + pos_t'(sym_i.count);

  // a lane is free when the header in progress, if any, has ended before it
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_free[lane] = !track_q || (pos_q + pos_t'(lane) >= pos_t'(HdrSyms));
      lane_shp[lane]  = lane_free[lane] && (lane < int'(sym_i.count)) && (sym_i.word.kind[lane] == LNH_K_SHP);
    end
    start_found = 1'b0;
    start_lane  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_shp[lane]) begin
        start_found = 1'b1;
        start_lane  = LaneW'(lane);
      end
    end
  end

  always_comb begin
    track_d = track_q;
    pos_d   = pos_q;
    if (take) begin
      if (start_found) begin
        track_d = 1'b1;
        pos_d   = pos_t'(sym_i.count) - pos_t'(start_lane);
      end else if (track_q) begin
        track_d = (end_pos < pos_t'(HdrSyms));
        pos_d   = end_pos;
      end
    end
    if (flush_i) begin
      track_d = 1'b0;
      pos_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      pos_q   <= '0;
    end else begin
      track_q <= track_d;
      pos_q   <= pos_d;
    end
  end

  // correction pipeline: saturating sum at the start, crc change, write-back

  // At eight lanes the Correction bytes can leave in the word after the start and the CRC-16 bytes in the one
  // after that, so the sum is made in the cycle of the start and the crc change in the next.
  logic start_take;
  logic s1_q;
  logic s2_q;
  logic apply_q;
  logic [LNH_CORR_W-1:0] corr_in_q;
  logic [SeqW-1:0] seq_q;
  logic [LNH_CORR_W-1:0] corr_new_q;
  logic [15:0] crc_fix_q;
  logic [LNH_ITP_TIME_W-1:0] residence;
  logic [LNH_CORR_W-1:0] corr_in;
  logic [LNH_CORR_W:0] corr_sum;
  logic corr_sat;

  assign start_take = take && start_found && !flush_i;
  assign residence  = time_i - hdr_i.stamp;
  assign corr_in    = hdr_i.hdr[1][LNH_CORR_LSB+:LNH_CORR_W];
  assign corr_sum   = {1'b0, corr_in} + {1'b0, residence[LNH_CORR_W-1:0]};
  assign corr_sat   = (residence[LNH_ITP_TIME_W-1:LNH_CORR_W] != '0) || corr_sum[LNH_CORR_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q    <= 1'b0;
      s2_q    <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      s1_q <= start_take;
      s2_q <= s1_q;
      if (start_take) begin
        apply_q <= hdr_i.itp && !hdr_i.corr_fixed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_take) begin
      corr_new_q <= corr_sat ? LNH_CORR_MAX : corr_sum[LNH_CORR_W-1:0];
      corr_in_q  <= corr_in;
      seq_q      <= hdr_i.hdr[3][16+:SeqW];
    end
    if (s1_q) begin
      crc_fix_q <= crc_fix(corr_new_q ^ corr_in_q);
    end
  end

  // the write-back is due two cycles after the start, before the framer can take a resend of this header
  assign corr_wr_o.seq   = seq_q;
  assign corr_wr_o.corr  = corr_new_q;
  assign corr_wr_valid_o = s2_q && apply_q;

  // patched lanes

  pos_t [LANES-1:0] lane_pos;

  always_comb begin
    sym_o = sym_i;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_pos[lane] = pos_q + pos_t'(lane);
      if (track_q && apply_q) begin
        unique case (lane_pos[lane])
          pos_t'(CorrLowPos): sym_o.word.data[lane] = corr_new_q[7:0];
          pos_t'(CorrHighPos):
          sym_o.word.data[lane] = {sym_i.word.data[lane][7:5], corr_new_q[LNH_CORR_W-1:8]};
          pos_t'(CrcLowPos): sym_o.word.data[lane] = sym_i.word.data[lane] ^ crc_fix_q[7:0];
          pos_t'(CrcHighPos): sym_o.word.data[lane] = sym_i.word.data[lane] ^ crc_fix_q[15:8];
          default: ;
        endcase
      end
    end
  end

`ifndef LNH_NO_SVA
  // cycles since the last start less one, to show each patched byte is ready in time
  logic [1:0] age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (start_take) begin
      age_q <= '0;
    end else if (age_q != 2'd3) begin
      age_q <= age_q + 1'b1;
    end
  end

  logic crc_lane;
  always_comb begin
    crc_lane = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(sym_i.count) && (lane_pos[lane] == pos_t'(CrcLowPos) ||
          lane_pos[lane] == pos_t'(CrcHighPos)))
        crc_lane = 1'b1;
    end
  end

  a_crc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_i.valid && track_q && apply_q && crc_lane |-> age_q >= 2'd1);
  a_start_is_itp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_take && hdr_i.itp |-> hdr_i.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_ITP);
  a_header_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_i.valid && track_q |-> sym_i.word.kind[0] == LNH_K_DATA || pos_q >= pos_t'(HdrSyms) ||
      pos_q < pos_t'(SetSyms));
  // the framer keeps the header of a start set it offers until the set is taken
  a_hdr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      sym_i.valid && start_found && !sym_ready_i |=> $stable(
      hdr_i
  ));
  a_output_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      sym_o.valid && !sym_ready_i |=> sym_o.word == $past(
      sym_o.word
  ));
`endif

endmodule
