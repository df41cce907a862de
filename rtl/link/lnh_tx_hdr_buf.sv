module lnh_tx_hdr_buf
  import lnh_pkg::*;
#(
    parameter int unsigned HDRS = LNH_TX_HDRS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            link_reset_i,
    input  logic                            gen2_i,
    input  logic                            drain_i,
    input  logic                            flush_i,
    input  logic                            write_i,
    input  logic         [$clog2(HDRS)-1:0] write_index_i,
    input  lnh_tx_pkt_t                     pkt_i,
    input  lnh_class_e                      pkt_class_i,
    input  logic         [             3:0] seq_i,
    input  logic                            read_i,
    input  logic         [$clog2(HDRS)-1:0] read_index_i,
    input  logic                            resend_i,
    input  logic                            withdraw_i,
    input  logic         [$clog2(HDRS)-1:0] oldest_index_i,
    input  logic         [             3:0] oldest_seq_i,
    input  logic         [             3:0] seq_mask_i,
    input  logic         [  $clog2(HDRS):0] used_i,
    input  lnh_corr_wr_t                    corr_wr_i,
    input  logic                            corr_wr_valid_i,
    output logic                            read_class_o,
    output logic                            read_pending_o,
    output lnh_tx_hdr_t                     hdr_o,
    output logic                            hdr_valid_o,
    output logic                            hdr_valid_next_o,
    input  logic                            hdr_ready_i,
    output logic         [  LNH_DESC_W-1:0] oldest_desc_o,
    output logic                            oldest_local_o,
    output logic                            oldest_itp_o,
    output logic                            ecc_stop_o,
    output logic                            ecc_stop_next_o,
    output logic                            ecc_corr_o,
    output logic                            ecc_uncorr_o
);

  localparam int unsigned Depth = HDRS;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned SeqW = 4;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SeqW-1:0] seq_t;

  typedef struct packed {
    lnh_hentry_t               entry;
    seq_t                      seq;
    logic                      itp;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned EntryCodeW = EntryW + lnh_secded_pkg::check_count(EntryW);
  localparam int unsigned CorrCodeW = LNH_CORR_W + lnh_secded_pkg::check_count(LNH_CORR_W);

  logic [LNH_DESC_W-1:0] desc_q[Depth];
  logic [Depth-1:0] class_q;
  logic [Depth-1:0] local_q;
  logic [Depth-1:0] itp_q;
  logic [Depth-1:0] corr_fixed_q;
  logic [CorrCodeW-1:0] corr_q[Depth];

  logic rd_pending_q;
  logic rd_resend_q;
  logic [LNH_SLOT_W-1:0] rd_slot_q;
  logic rd_fixed_q;
  logic [LNH_CORR_W-1:0] rd_corr_q;
  logic [CorrCodeW-1:0] rd_corr_code_q;
  logic [IndexW-1:0] rd_index_q;
  logic [IndexW-1:0] hdr_index_q;
  entry_t rd_entry;
  logic hdr_valid_q;
  lnh_tx_hdr_t hdr_q;
  logic hdr_valid_d;
  logic hdr_take;
  logic ecc_stop_q;
  logic ecc_stop_d;
  logic read_single;
  logic read_double;

  assign read_class_o = class_q[read_index_i];
  assign read_pending_o = rd_pending_q;
  assign hdr_take = hdr_valid_q && hdr_ready_i;

  // an LBAD withdraws the header offered and the one being read, because neither has started
  assign hdr_valid_d = !flush_i && !withdraw_i && (rd_pending_q || (hdr_valid_q && !hdr_take));
  assign hdr_valid_next_o = hdr_valid_d;

  // entry store

  entry_t wr_entry;
  logic [EntryCodeW-1:0] wr_code;
  logic [EntryCodeW-1:0] rd_code;
  logic entry_single;
  logic entry_double;

  assign wr_entry = entry_t'{entry: pkt_i.entry, seq: seq_i, itp: pkt_i.itp, stamp: pkt_i.stamp};

  lnh_secded_enc #(
      .DATA_WIDTH(EntryW)
  ) u_entry_enc (
      .data_i(wr_entry),
      .code_o(wr_code)
  );

  lnh_ram_1r1w #(
      .WIDTH(EntryCodeW),
      .DEPTH(Depth)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_i),
      .waddr_i(write_index_i),
      .wdata_i(wr_code),
      .re_i   (read_i),
      .raddr_i(read_index_i),
      .rdata_o(rd_code)
  );

  lnh_secded_dec #(
      .DATA_WIDTH(EntryW)
  ) u_entry_dec (
      .code_i  (rd_code),
      .data_o  (rd_entry),
      .single_o(entry_single),
      .double_o(entry_double)
  );

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      desc_q[write_index_i] <= pkt_i.desc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q <= '0;
      local_q <= '0;
      itp_q   <= '0;
    end else if (write_i) begin
      class_q[write_index_i] <= pkt_class_i;
      local_q[write_index_i] <= pkt_i.local_hdr;
      itp_q[write_index_i]   <= pkt_i.itp;
    end
  end

  assign oldest_desc_o  = desc_q[oldest_index_i];
  assign oldest_local_o = local_q[oldest_index_i];
  assign oldest_itp_o   = itp_q[oldest_index_i];

  // itp correction write-back, found by its sequence number within the unacknowledged window

  seq_t corr_offset;
  logic [IndexW-1:0] corr_index;
  logic corr_hit;
  logic [CorrCodeW-1:0] corr_code;

  lnh_secded_enc #(
      .DATA_WIDTH(LNH_CORR_W)
  ) u_corr_enc (
      .data_i(corr_wr_i.corr),
      .code_o(corr_code)
  );

  assign corr_offset = (corr_wr_i.seq - oldest_seq_i) & seq_mask_i;
  assign corr_index = oldest_index_i + IndexW'(corr_offset);
  assign corr_hit = corr_wr_valid_i && !drain_i && (ptr_t'(corr_offset) < used_i) &&
      !(write_i && (corr_index == write_index_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_fixed_q <= '0;
    end else begin
      if (write_i) begin
        corr_fixed_q[write_index_i] <= 1'b0;
      end
      if (corr_hit) begin
        corr_fixed_q[corr_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_hit) begin
      corr_q[corr_index] <= corr_code;
    end
  end

  // header format

  lnh_tx_hdr_t hdr_next;
  lnh_lcw_t lcw;
  logic rd_hit;
  logic hdr_fixed;
  logic [LNH_CORR_W-1:0] hdr_corr;
  logic corr_single;
  logic corr_double;

  lnh_secded_dec #(
      .DATA_WIDTH(LNH_CORR_W)
  ) u_corr_dec (
      .code_i  (rd_corr_code_q),
      .data_o  (rd_corr_q),
      .single_o(corr_single),
      .double_o(corr_double)
  );

  assign rd_hit = corr_hit && (corr_index == rd_index_q);
  assign hdr_fixed = rd_fixed_q || rd_hit;
  assign hdr_corr = rd_hit ? corr_wr_i.corr : rd_corr_q;

  always_comb begin
    lcw = '0;
    lcw.df = rd_entry.entry.df;
    lcw.dl = rd_entry.entry.dl || rd_resend_q;
    lcw.depth = rd_entry.entry.depth;
    lcw.seq = rd_entry.seq;

    hdr_next.hdr = {lcw, 16'h0000, rd_entry.entry.hdr};
    if (hdr_fixed) begin
      hdr_next.hdr[1][LNH_CORR_LSB+:LNH_CORR_W] = hdr_corr;
    end
    hdr_next.has_dpp = rd_entry.entry.has_dpp;
    hdr_next.dph_start = gen2_i && !rd_entry.entry.df &&
        (rd_entry.entry.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] == LNH_TYPE_DPH);
    hdr_next.len = rd_entry.entry.len;
    hdr_next.slot = rd_slot_q;
    hdr_next.resend = rd_resend_q;
    hdr_next.itp = rd_entry.itp;
    hdr_next.corr_fixed = hdr_fixed;
    hdr_next.stamp = rd_entry.stamp;
  end

  // read stage and output register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q   <= 1'b0;
      rd_resend_q    <= 1'b0;
      rd_slot_q      <= '0;
      rd_fixed_q     <= 1'b0;
      rd_corr_code_q <= '0;
      rd_index_q     <= '0;
      hdr_index_q    <= '0;
      hdr_valid_q    <= 1'b0;
      hdr_q          <= '0;
    end else begin
      rd_pending_q <= read_i && !flush_i;
      // A resend can be read out while the first transmission of the same itp copy is still waiting for
      // tx_ready, so a write-back also reaches a copy in the read stage or in the output register.
      if (read_i) begin
        rd_resend_q <= resend_i;
        rd_slot_q   <= desc_q[read_index_i][LNH_DESC_W-1:1];
        rd_index_q  <= read_index_i;
        if (corr_hit && (corr_index == read_index_i)) begin
          rd_fixed_q <= 1'b1;
          rd_corr_code_q <= corr_code;
        end else begin
          rd_fixed_q <= corr_fixed_q[read_index_i];
          rd_corr_code_q <= corr_q[read_index_i];
        end
      end
      hdr_valid_q <= hdr_valid_d && !read_double;
      if (rd_pending_q) begin
        hdr_q       <= hdr_next;
        hdr_index_q <= rd_index_q;
      end else if (hdr_valid_q && corr_hit && (corr_index == hdr_index_q)) begin
        hdr_q.hdr[1][LNH_CORR_LSB+:LNH_CORR_W] <= corr_wr_i.corr;
        hdr_q.corr_fixed <= 1'b1;
      end
    end
  end

  assign hdr_o = hdr_q;
  assign hdr_valid_o = hdr_valid_q;

  // An uncorrectable word or Correction withholds its header and stops all reads until the link resets,
  // because the port then takes the link down. A stored Correction is checked only when it replaces the
  // field, since the slot is not written until an ITP copy gets one.

  logic corr_checked;
  logic ecc_corr_q;
  logic ecc_uncorr_q;

  assign corr_checked = rd_fixed_q && !rd_hit;
  assign read_single  = rd_pending_q && !link_reset_i && (entry_single || (corr_checked && corr_single));
  assign read_double  = rd_pending_q && !link_reset_i && (entry_double || (corr_checked && corr_double));
  assign ecc_stop_d   = !link_reset_i && (ecc_stop_q || read_double);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_stop_q   <= 1'b0;
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      ecc_stop_q   <= ecc_stop_d;
      ecc_corr_q   <= read_single && !read_double;
      ecc_uncorr_q <= read_double;
    end
  end

  assign ecc_stop_o      = ecc_stop_q;
  assign ecc_stop_next_o = ecc_stop_d;
  assign ecc_corr_o      = ecc_corr_q;
  assign ecc_uncorr_o    = ecc_uncorr_q;

`ifndef LNH_NO_SVA
  a_hdr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_valid_o && !hdr_ready_i && !flush_i && !withdraw_i |=> hdr_valid_o && ($stable(
      hdr_o
  ) || $past(
      corr_hit
  )));
  a_corr_for_itp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_hit |-> itp_q[corr_index]);
  a_fixed_only_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_o && hdr_o.corr_fixed |-> hdr_o.resend);

  // ecc
  a_ecc_flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ecc_corr_o && ecc_uncorr_o));
  a_ecc_uncorr_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_uncorr_o |-> ecc_stop_q);
  a_ecc_stop_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_stop_q |-> !read_i && !rd_pending_q && !hdr_valid_o);
  a_ecc_stop_until_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_stop_q && !link_reset_i |=> ecc_stop_q);
`endif

endmodule
