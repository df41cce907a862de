module lnh_tx_pack
  import lnh_pkg::*;
#(
    parameter int unsigned LANES  = LNH_LANES,
    parameter int unsigned COUNTW = 3,
    parameter int unsigned LANEW  = 2,
    parameter type         sym_t  = lnh_tx_sym_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           advance_i,
    input  logic                           flush_i,
    input  logic         [ LANES-1:0][7:0] chunk_data_i,
    input  lnh_kind_e    [ LANES-1:0]      chunk_kind_i,
    input  logic         [COUNTW-1:0]      chunk_count_i,
    input  logic                           mark_hdr_i,
    input  logic                           mark_pm_i,
    input  logic         [ LANEW-1:0]      mark_pos_i,
    input  lnh_lc_info_t                   mark_lc_i,
    input  logic                           sym_ready_i,
    output sym_t                           sym_o,
    output logic                           out_valid_o,
    output logic                           hdr_sent_o,
    output logic                           pm_sent_o,
    output lnh_lc_info_t                   pm_sent_lc_o
);

  localparam int unsigned LeftSyms = LANES - 1;
  localparam int unsigned JoinSyms = 2 * LANES - 1;
  localparam int unsigned JoinW = $clog2(JoinSyms + 1);

  typedef struct packed {
    logic hdr;
    logic pm;
  } end_mark_t;

  logic         [LeftSyms-1:0][7:0] left_data_q;
  lnh_kind_e    [LeftSyms-1:0]      left_kind_q;
  logic         [  COUNTW-1:0]      left_count_q;
  logic         [JoinSyms-1:0][7:0] join_data;
  lnh_kind_e    [JoinSyms-1:0]      join_kind;
  logic         [   JoinW-1:0]      join_count;
  logic         [   LANES-1:0][7:0] out_data_q;
  lnh_kind_e    [   LANES-1:0]      out_kind_q;
  logic         [  COUNTW-1:0]      out_count_q;
  logic                             out_valid_q;
  logic         [   LANES-1:0][7:0] out_data_d;
  lnh_kind_e    [   LANES-1:0]      out_kind_d;
  logic         [  COUNTW-1:0]      out_count_d;
  logic                             out_valid_d;
  logic         [  COUNTW-1:0]      left_count_d;
  logic         [LeftSyms-1:0][7:0] left_data_d;
  lnh_kind_e    [LeftSyms-1:0]      left_kind_d;
  end_mark_t                        left_mark_q;
  end_mark_t                        left_mark_d;
  end_mark_t                        out_mark_q;
  end_mark_t                        out_mark_d;
  end_mark_t                        chunk_mark;
  logic                             mark_out;
  lnh_lc_info_t                     left_lc_q;
  lnh_lc_info_t                     left_lc_d;
  lnh_lc_info_t                     out_lc_q;
  lnh_lc_info_t                     out_lc_d;
  logic                             sent;

  assign chunk_mark = '{hdr: mark_hdr_i, pm: mark_pm_i};

  // leftover symbols first, then the chunk behind them
  always_comb begin
    join_count = JoinW'(left_count_q) + JoinW'(chunk_count_i);
    for (int i = 0; i < JoinSyms; i++) begin
      join_data[i] = '0;
      join_kind[i] = LNH_K_DATA;
      if (i < int'(left_count_q)) begin
        join_data[i] = left_data_q[i];
        join_kind[i] = left_kind_q[i];
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i == int'(left_count_q) + lane) begin
            join_data[i] = chunk_data_i[lane];
            join_kind[i] = chunk_kind_i[lane];
          end
        end
      end
    end
  end

  always_comb begin
    out_data_d   = out_data_q;
    out_kind_d   = out_kind_q;
    out_count_d  = out_count_q;
    out_valid_d  = out_valid_q && !sym_ready_i;
    left_count_d = left_count_q;
    left_data_d  = left_data_q;
    left_kind_d  = left_kind_q;
    out_mark_d   = out_mark_q;
    left_mark_d  = left_mark_q;
    out_lc_d     = out_lc_q;
    left_lc_d    = left_lc_q;
    mark_out     = 1'b0;

    if (advance_i) begin
      out_valid_d = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        out_data_d[lane] = join_data[lane];
        out_kind_d[lane] = join_kind[lane];
      end
      for (int i = 0; i < LeftSyms; i++) begin
        left_data_d[i] = join_data[i+LANES];
        left_kind_d[i] = join_kind[i+LANES];
      end
      if (join_count >= JoinW'(LANES)) begin
        out_valid_d  = 1'b1;
        out_count_d  = COUNTW'(LANES);
        left_count_d = COUNTW'(join_count - JoinW'(LANES));
      end else if (chunk_count_i == '0 && left_count_q != '0) begin
        // nothing follows, so the end of the last packet goes out short
        out_valid_d  = 1'b1;
        out_count_d  = COUNTW'(join_count);
        left_count_d = '0;
      end else begin
        for (int i = 0; i < LeftSyms; i++) begin
          left_data_d[i] = join_data[i];
          left_kind_d[i] = join_kind[i];
        end
        left_count_d = COUNTW'(join_count);
      end

      // a mark rides with the symbol it names, into the output word or into the symbols left over
      mark_out   = out_valid_d && (int'(left_count_q) + int'(mark_pos_i) < LANES);
      out_mark_d = '0;
      if (out_valid_d) out_mark_d = left_mark_q;
      left_mark_d = out_valid_d ? '0 : left_mark_q;
      if (mark_out) begin
        out_mark_d = out_mark_d | chunk_mark;
      end else begin
        left_mark_d = left_mark_d | chunk_mark;
      end
      if (out_valid_d && left_mark_q.pm) out_lc_d = left_lc_q;
      if (mark_pm_i && mark_out) out_lc_d = mark_lc_i;
      if (mark_pm_i && !mark_out) left_lc_d = mark_lc_i;
    end

    if (flush_i) begin
      out_valid_d  = 1'b0;
      left_count_d = '0;
      out_mark_d   = '0;
      left_mark_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      left_count_q <= '0;
      out_mark_q   <= '0;
      left_mark_q  <= '0;
    end else begin
      out_valid_q  <= out_valid_d;
      left_count_q <= left_count_d;
      out_mark_q   <= out_mark_d;
      left_mark_q  <= left_mark_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q  <= out_data_d;
    out_kind_q  <= out_kind_d;
    out_count_q <= out_count_d;
    left_data_q <= left_data_d;
    left_kind_q <= left_kind_d;
    out_lc_q    <= out_lc_d;
    left_lc_q   <= left_lc_d;
  end

  assign sent         = out_valid_q && sym_ready_i;
  assign out_valid_o  = out_valid_q;
  assign hdr_sent_o   = sent && out_mark_q.hdr;
  assign pm_sent_o    = sent && out_mark_q.pm;
  assign pm_sent_lc_o = out_lc_q;

  always_comb begin
    sym_o = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sym_o.word.data[lane] = out_data_q[lane];
      sym_o.word.kind[lane] = out_kind_q[lane];
    end
    sym_o.count = $bits(sym_o.count)'(out_count_q);
    sym_o.valid = out_valid_q;
  end

`ifndef LNH_NO_SVA
  a_left_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_count_q <= COUNTW'(LeftSyms));
  a_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> out_count_q >= COUNTW'(1) && out_count_q <= COUNTW'(LANES));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_q && !sym_ready_i |=> out_valid_q && $stable(
      out_data_q
  ) && $stable(
      out_kind_q
  ) && $stable(
      out_count_q
  ));
  a_stall_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q && !sym_ready_i |-> !advance_i);
`endif

endmodule
