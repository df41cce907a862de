module lnh_buf_reader_ecc #(
    parameter int unsigned OWN_WIDTH = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    input  logic halt_i,
    input  logic spec_i,
    input  logic returned_i,
    input  logic keep_i,
    input  logic corr_i,
    input  logic uncorr_i,
    output logic uncorr_slot_o,
    output logic ecc_corr_o,
    output logic ecc_uncorr_o,
    output logic owed_o
);

  // Lines of an early start count their ECC events only once the framer asks for the slot, one
  // pulse per cycle, and those of an early start given up are not counted.
  logic uncorr_slot_q;
  logic ecc_corr_q;
  logic ecc_uncorr_q;
  logic spec_gone_q;
  logic [OWN_WIDTH-1:0] corr_owed_q;
  logic [OWN_WIDTH-1:0] uncorr_owed_q;
  logic counted;
  logic corr_now;
  logic uncorr_now;

  assign counted = returned_i && !spec_i && !spec_gone_q;
  assign corr_now = (counted && corr_i) || (!spec_i && corr_owed_q != '0);
  assign uncorr_now = (counted && uncorr_i) || (!spec_i && uncorr_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_slot_q <= 1'b0;
      ecc_corr_q    <= 1'b0;
      ecc_uncorr_q  <= 1'b0;
      spec_gone_q   <= 1'b0;
      corr_owed_q   <= '0;
      uncorr_owed_q <= '0;
    end else begin
      uncorr_slot_q <= keep_i && uncorr_i;
      ecc_corr_q    <= corr_now;
      ecc_uncorr_q  <= uncorr_now;

      if (spec_i && halt_i) begin
        spec_gone_q <= 1'b1;
      end else if (start_i) begin
        spec_gone_q <= 1'b0;
      end

      // Events still owed to a confirmed early start are paid out also across the start of a read taken
      // behind it, so only an early start given up clears them.
      if (spec_i && halt_i) begin
        corr_owed_q   <= '0;
        uncorr_owed_q <= '0;
      end else if (spec_i) begin
        corr_owed_q   <= corr_owed_q + OWN_WIDTH'(returned_i && corr_i);
        uncorr_owed_q <= uncorr_owed_q + OWN_WIDTH'(returned_i && uncorr_i);
      end else begin
        if (counted && corr_i) begin
          corr_owed_q <= corr_owed_q;
        end else if (corr_owed_q != '0) begin
          corr_owed_q <= corr_owed_q - 1'b1;
        end
        if (counted && uncorr_i) begin
          uncorr_owed_q <= uncorr_owed_q;
        end else if (uncorr_owed_q != '0) begin
          uncorr_owed_q <= uncorr_owed_q - 1'b1;
        end
      end
    end
  end

  assign uncorr_slot_o = uncorr_slot_q;
  assign ecc_corr_o = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;
  assign owed_o = (corr_owed_q != '0) || (uncorr_owed_q != '0);

`ifndef LNH_NO_SVA
  // no event while an early start is not confirmed
  a_event_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_corr_o || ecc_uncorr_o |-> $past(
      !spec_i
  ));
`endif

endmodule
