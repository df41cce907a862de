module lnh_tx_itp_patch_tb
  import lnh_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned PACKETS = 6000,
    parameter int unsigned LANES = LNH_LANES
);

  localparam int unsigned CountW = $clog2(LANES + 1);

  typedef struct packed {
    logic [LANES-1:0][7:0] data;
    lnh_kind_e [LANES-1:0] kind;
  } word_t;

  typedef struct packed {
    word_t             word;
    logic [CountW-1:0] count;
    logic              valid;
  } lane_sym_t;

  localparam logic [15:0] Crc16Poly = 16'h100b;
  localparam logic [15:0] Crc16Seed = 16'hffff;
  localparam int unsigned Watchdog = 400000;
  localparam logic [4:0] TypeItp = 5'b01100;
  localparam logic [4:0] TypeTp = 5'b00100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  logic flush = 1'b0;
  logic [LNH_ITP_TIME_W-1:0] time_now = '0;
  lnh_tx_hdr_t hdr = '0;
  lane_sym_t sym_in = '0;
  logic sym_ready = 1'b0;
  lane_sym_t sym_out;
  lnh_corr_wr_t corr_wr;
  logic corr_wr_valid;

  lnh_tx_itp_patch #(
      .LANES(LANES),
      .sym_t(lane_sym_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .time_i         (time_now),
      .hdr_i          (hdr),
      .sym_i          (sym_in),
      .sym_ready_i    (sym_ready),
      .sym_o          (sym_out),
      .corr_wr_o      (corr_wr),
      .corr_wr_valid_o(corr_wr_valid)
  );

  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endfunction

  // serial crc-16 reference, one bit per step, stored inverted and bit reversed

  function automatic logic [15:0] serial_field16(logic [95:0] data);
    logic [15:0] crc;
    logic [15:0] field;
    crc = Crc16Seed;
    for (int i = 0; i < 96; i++)
    crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? Crc16Poly : 16'h0000);
    for (int i = 0; i < 16; i++) field[i] = ~crc[15-i];
    return field;
  endfunction

  function automatic logic [127:0] header_bytes(logic [2:0][31:0] words, logic [15:0] lcw);
    return {lcw, serial_field16(words), words};
  endfunction

  // stream of symbols, each tagged with its header and position

  typedef struct {
    logic [7:0] data;
    lnh_kind_e kind;
    int header;
    int pos;
  } sym_t;

  typedef struct {
    lnh_tx_hdr_t hdr;
    bit apply;
    bit started;
    logic [127:0] expect_bytes;
  } header_t;

  sym_t stream[$];
  header_t headers[$];
  int headers_made = 0;
  int patched = 0;
  longint last_start = -10;
  int flushes = 0;
  int early_flushes = 0;
  int saturated = 0;
  int lane_starts[LANES];
  typedef struct {
    lnh_corr_wr_t wr;
    longint due;
  } pending_wr_t;
  pending_wr_t wr_expect[$];

  function automatic void push_set(lnh_kind_e lead, int header);
    for (int i = 0; i < 3; i++) stream.push_back('{8'h00, lead, header, i});
    stream.push_back('{8'h00, LNH_K_EPF, header, 3});
  endfunction

  function automatic void make_header();
    header_t h;
    logic [15:0] lcw;
    logic [127:0] bytes;
    int id = headers.size();
    h.hdr = '0;
    h.hdr.hdr[0] = {$urandom} & 32'hffff_ffe0 | 32'(($urandom_range(0, 3) != 0) ? TypeItp : TypeTp);
    h.hdr.hdr[1] = $urandom;
    h.hdr.hdr[2] = $urandom;
    lcw = 16'($urandom) & 16'h07ff;
    h.hdr.hdr[3] = {lcw, 16'h0000};
    h.hdr.itp = (h.hdr.hdr[0][4:0] == TypeItp) && ($urandom_range(0, 5) != 0);
    h.hdr.corr_fixed = h.hdr.itp && ($urandom_range(0, 4) == 0);
    // stamps near the current time cover sums below, at and above the limit, and the counter wrap
    case ($urandom_range(
        0, 3
    ))
      0: h.hdr.stamp = time_now - LNH_ITP_TIME_W'($urandom_range(0, 64));
      1: h.hdr.stamp = time_now - LNH_ITP_TIME_W'($urandom_range(0, 16'h2400));
      2: h.hdr.stamp = time_now - LNH_ITP_TIME_W'($urandom);
      default: h.hdr.stamp = time_now + LNH_ITP_TIME_W'($urandom_range(0, 8));
    endcase
    if ($urandom_range(0, 3) == 0) h.hdr.hdr[1][20:8] = 13'h1fff - 13'($urandom_range(0, 40));
    h.apply = h.hdr.itp && !h.hdr.corr_fixed;
    h.started = 1'b0;
    bytes = header_bytes(h.hdr.hdr[2:0], lcw);
    h.expect_bytes = bytes;
    headers.push_back(h);
    push_set(LNH_K_SHP, id);
    for (int b = 0; b < 16; b++) stream.push_back('{bytes[8*b+:8], LNH_K_DATA, id, 4 + b});
    headers_made++;
  endfunction

  function automatic void make_other();
    case ($urandom_range(
        0, 2
    ))
      0: begin
        push_set(LNH_K_SLC, -1);
        for (int b = 0; b < 4; b++) stream.push_back('{8'($urandom), LNH_K_DATA, -1, 0});
      end
      1: begin
        push_set(LNH_K_DPHP, -1);
        for (int b = 0; b < 20; b++) stream.push_back('{8'($urandom), LNH_K_DATA, -1, 0});
      end
      default: begin
        int length = $urandom_range(0, 40);
        push_set(LNH_K_SDP, -1);
        for (int b = 0; b < length + 4; b++) stream.push_back('{8'($urandom), LNH_K_DATA, -1, 0});
        push_set(($urandom_range(0, 5) == 0) ? LNH_K_EDB : LNH_K_END, -1);
      end
    endcase
  endfunction

  // the Correction rule of the specification, with the crc of the changed header from the serial form
  function automatic void start_header(int id);
    logic [LNH_ITP_TIME_W-1:0] residence;
    logic [LNH_CORR_W:0] sum;
    logic [LNH_CORR_W-1:0] corr;
    logic [2:0][31:0] words;
    headers[id].started = 1'b1;
    if (!headers[id].apply) return;
    words = headers[id].hdr.hdr[2:0];
    residence = time_now - headers[id].hdr.stamp;
    sum = (LNH_CORR_W + 1)'(words[1][20:8]) + (LNH_CORR_W + 1)'(residence);
    if (residence >= LNH_ITP_TIME_W'(13'h1fff) || sum > (LNH_CORR_W + 1)'(13'h1fff)) begin
      corr = 13'h1fff;
      saturated++;
    end else begin
      corr = sum[LNH_CORR_W-1:0];
    end
    words[1][20:8] = corr;
    headers[id].expect_bytes = header_bytes(words, headers[id].hdr.hdr[3][31:16]);
    wr_expect.push_back('{'{seq: headers[id].hdr.hdr[3][19:16], corr: corr}, cycle + 3});
    patched++;
  endfunction

  // word presented to the patch stage

  sym_t word_syms[LANES];
  int word_count = 0;
  bit word_valid = 1'b0;

  function automatic void form_word();
    int count = $urandom_range(1, LANES);
    word_count = 0;
    for (int lane = 0; lane < count && stream.size() != 0; lane++) begin
      word_syms[lane] = stream.pop_front();
      word_count++;
    end
    sym_in = '0;
    sym_in.valid = word_count != 0;
    sym_in.count = CountW'(word_count);
    for (int lane = 0; lane < LANES; lane++) begin
      sym_in.word.kind[lane] = LNH_K_DATA;
      if (lane < word_count) begin
        sym_in.word.data[lane] = word_syms[lane].data;
        sym_in.word.kind[lane] = word_syms[lane].kind;
        // the framer holds the header of the newest start set
        if (word_syms[lane].header >= 0 && word_syms[lane].pos == 0)
          hdr = headers[word_syms[lane].header].hdr;
      end
    end
    word_valid = sym_in.valid;
  endfunction

  function automatic void word_taken();
    for (int lane = 0; lane < word_count; lane++) begin
      if (word_syms[lane].header >= 0 && word_syms[lane].pos == 0) begin
        last_start = cycle;
        start_header(word_syms[lane].header);
        lane_starts[lane]++;
      end
    end
  endfunction

  function automatic void check_word();
    for (int lane = 0; lane < word_count; lane++) begin
      sym_t s = word_syms[lane];
      logic [7:0] expect_data = s.data;
      if (s.header >= 0 && s.pos >= 4) expect_data = headers[s.header].expect_bytes[8*(s.pos-4)+:8];
      if (sym_out.word.data[lane] != expect_data || sym_out.word.kind[lane] != s.kind)
        fail($sformatf(
             "cycle %0d lane %0d header %0d position %0d: %h, expected %h",
             cycle,
             lane,
             s.header,
             s.pos,
             sym_out.word.data[lane],
             expect_data
             ));
    end
    if (sym_out.count != sym_in.count || !sym_out.valid)
      fail("count or valid changed by the patch");
  endfunction

  // cycle engine: inputs change on the falling edge, and the output is checked between the edges

  int made = 0;
  bit running = 1'b0;

  always @(negedge clk) begin
    cycle++;
    if (rst_n && running) begin
      if (corr_wr_valid) begin
        if (wr_expect.size() == 0) fail($sformatf("cycle %0d: unexpected write-back", cycle));
        else begin
          if (corr_wr != wr_expect[0].wr)
            fail($sformatf(
                 "cycle %0d: write-back seq %0d corr %h, expected seq %0d corr %h",
                 cycle,
                 corr_wr.seq,
                 corr_wr.corr,
                 wr_expect[0].wr.seq,
                 wr_expect[0].wr.corr
                 ));
          void'(wr_expect.pop_front());
        end
      end
      if (wr_expect.size() != 0 && cycle > wr_expect[0].due) begin
        fail($sformatf("cycle %0d: write-back for seq %0d missing", cycle, wr_expect[0].wr.seq));
        void'(wr_expect.pop_front());
      end
      if (sym_in.valid && sym_ready) begin
        word_taken();
        word_valid = 1'b0;
      end
      // the link leaves U0, often in the two cycles after a start, and the rest of the stream is dropped
      if (flush) begin
        flush = $urandom_range(0, 1) != 0;
      end else if ((cycle - last_start <= 2 && $urandom_range(
              0, 3
          ) == 0) || $urandom_range(
              0, 300
          ) == 0) begin
        flush = 1'b1;
        flushes++;
        if (cycle - last_start <= 2) early_flushes++;
      end
      if (flush) begin
        stream.delete();
        sym_in.valid = 1'b0;
        word_valid   = 1'b0;
      end else if (!word_valid) begin
        while (stream.size() < 8 && made < PACKETS) begin
          if ($urandom_range(0, 2) != 0) make_header();
          else make_other();
          made++;
        end
        if ($urandom_range(0, 5) != 0) form_word();
        else sym_in.valid = 1'b0;
      end
    end
    if (running) time_now = time_now + LNH_ITP_TIME_W'($urandom_range(0, 3));
    sym_ready = !flush && $urandom_range(0, 3) != 0;
    #1;
    if (running && sym_in.valid) check_word();
  end

  string test_name = "tx_itp_patch";

  function automatic string lane_line();
    string line = "";
    for (int lane = 0; lane < LANES; lane++) line = $sformatf("%s %0d", line, lane_starts[lane]);
    return line;
  endfunction

  initial begin
    void'($value$plusargs("name=%s", test_name));
    void'($urandom(SEED));
    // start close to the wrap of the time counter
    time_now = LNH_ITP_TIME_W'(24'hffff00);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    running = 1'b1;
    while ((made < PACKETS || stream.size() != 0 || word_valid) && cycle < Watchdog) @(posedge clk);
    repeat (6) @(posedge clk);
    if (cycle >= Watchdog) fail("watchdog");
    if (wr_expect.size() != 0) fail("write-backs missing at the end");
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_starts[lane] == 0) fail($sformatf("no header started in lane %0d", lane));
    end
    if (early_flushes == 0) fail("no flush came right after a start");
    $display("%s: flushes %0d, %0d within two cycles of a start", test_name, flushes, early_flushes);
    if (saturated == 0 || patched == saturated)
      fail("the mix missed saturated or unsaturated Corrections");
    $display("%s: headers %0d, patched %0d, saturated %0d, starts per lane%s", test_name, headers_made,
             patched, saturated, lane_line());
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
