module lnh_itp_record_lag_tb
  import lnh_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned PACKETS = 4000,
    parameter int unsigned RECORD_LAG = 3
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  logic link_reset = 1'b1;
  logic u0_entry = 1'b0;
  lnh_rx_sym_t sym = '0;
  lnh_rx_hdr_t hdr;
  logic hdr_valid;
  lnh_lc_info_t lc;
  logic lc_valid;
  lnh_dpp_beat_t dpp;
  logic dpp_valid;
  logic lcmd_drop;
  logic dpp_bad;

  lnh_rx_deframer dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_reset_i(link_reset),
      .u0_entry_i  (u0_entry),
      .speed_i     (LNH_GEN2),
      .sym_i       (sym),
      .bind_valid_i (1'b0),
      .bind_tag_i   ('0),
      .bind_accept_i(1'b0),
      .ignore_set_i(1'b0),
      .hdr_o       (hdr),
      .hdr_valid_o (hdr_valid),
      .lc_o        (lc),
      .lc_valid_o  (lc_valid),
      .dpp_o       (dpp),
      .dpp_valid_o (dpp_valid),
      .lcmd_drop_o (lcmd_drop),
      .dpp_bad_o   (dpp_bad)
  );

  typedef struct {
    logic [7:0] data;
    lnh_kind_e kind;
    bit header_end;
  } sym_t;

  sym_t stream[$];
  longint ends[$];
  longint cycle = 0;
  int errors = 0;
  int records = 0;
  string first_error = "";

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endfunction

  function automatic void push_set(lnh_kind_e lead);
    for (int i = 0; i < 3; i++) stream.push_back('{8'h00, lead, 1'b0});
    stream.push_back('{8'h00, LNH_K_EPF, 1'b0});
  endfunction

  // a good header, then sometimes a link command or a short DPP with any CRC, which the record ignores
  function automatic void make_packet();
    logic [127:0] bytes;
    bytes = {$urandom, $urandom, $urandom, $urandom};
    bytes[4:0] = ($urandom_range(0, 1) != 0) ? LNH_TYPE_ITP : LNH_TYPE_TP;
    bytes[127:112] = bytes[127:112] & 16'h07ff;
    bytes[127:123] = lnh_crc5(bytes[122:112]);
    bytes[111:96] = lnh_crc16(bytes[95:0]);
    push_set(LNH_K_SHP);
    for (int b = 0; b < 16; b++) stream.push_back('{bytes[8*b+:8], LNH_K_DATA, b == 15});
    if ($urandom_range(0, 3) == 0) begin
      push_set(LNH_K_SLC);
      for (int b = 0; b < 4; b++) stream.push_back('{8'($urandom), LNH_K_DATA, 1'b0});
    end
  endfunction

  // port 0 stamps each header with the time RECORD_LAG cycles before its record
  always @(negedge clk) begin
    cycle++;
    if (hdr_valid) begin
      records++;
      if (ends.size() == 0) fail($sformatf("cycle %0d: record with no header sent", cycle));
      else if (cycle - ends[0] != RECORD_LAG)
        fail($sformatf("cycle %0d: record %0d cycles after the last symbol", cycle, cycle - ends[0]
             ));
      if (ends.size() != 0) void'(ends.pop_front());
    end
    sym = '0;
    if (!link_reset && stream.size() != 0 && $urandom_range(0, 4) != 0) begin
      sym.valid = 1'b1;
      for (int lane = 0; lane < LNH_LANES; lane++) begin
        sym.word.kind[lane] = LNH_K_SKP;
        if (stream.size() != 0 && $urandom_range(0, 5) != 0) begin
          sym_t next;
          next = stream.pop_front();
          sym.word.data[lane] = next.data;
          sym.word.kind[lane] = next.kind;
          if (next.header_end) ends.push_back(cycle);
        end
      end
    end
  end

  initial begin
    void'($urandom(SEED));
    for (int n = 0; n < PACKETS; n++) make_packet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    link_reset = 1'b0;
    u0_entry   = 1'b1;
    @(negedge clk);
    u0_entry = 1'b0;
    while (stream.size() != 0 && cycle < 200000) @(negedge clk);
    repeat (10) @(negedge clk);
    if (records != PACKETS) fail($sformatf("%0d records for %0d headers", records, PACKETS));
    if (errors == 0) $display("PASS itp_record_lag");
    else begin
      $display("FAIL itp_record_lag: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
