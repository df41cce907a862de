module lnh_buf_writer_tb;
  import lnh_pkg::*;
  import lnh_buf_pkg::*;

  localparam lnh_cfg_t Cfg = LNH_CFG_LARGE;
  localparam int unsigned NumPorts = lnh_num_ports(Cfg);
  localparam int unsigned NumReq = 2 * (NumPorts + 1);
  localparam int unsigned Banks = int'(Cfg.pool_banks);
  localparam int unsigned Lines = lnh_writer_lines(Cfg, 0);
  localparam int unsigned Slots = lnh_port_slots(Cfg, 0);

  // entries the line queue holds at once in both cases
  localparam int unsigned PeakEntries = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic beat_go = 1'b0;
  logic beat_last = 1'b0;

  // Port 0's writer of the large build in the environment of make formal-buf_writer: binds ahead of their
  // streams within the port's receive buffers, beats within the link budget, and the bank arbiters of lnh_buf
  // with every other requester asking for every bank, so that the writer is granted only in its own cycles.
  lnh_buf_writer_fv #(
      .NUM_PORTS(NumPorts),
      .BANKS    (Banks),
      .LINES    (Lines),
      .ENDPOINT (0),
      .SLOTS    (Slots),
      .GRANTS   (2)
  ) env (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .bind_go_i    (1'b1),
      .bind_accept_i(1'b1),
      .beat_go_i    (beat_go),
      .beat_last_i  (beat_last),
      .beat_count_i (4'd0),
      .grant_go_i   (1'b0),
      .others_want_i({NumReq{1'b1}})
  );

  always #5 clk = !clk;

  string name = "buf_line_queue";
  string which = "fill";

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1);
  endfunction

  // One character per cycle from the first cycle after reset: '.' offers nothing, 'M' a middle beat of eight
  // bytes, 'Z' an empty last beat, which ends the open stream or, with none open, is a stream without data.
  // In both cases a gap inside a long stream makes one of its lines ask for its bank just after the writer's
  // cycle on that bank, so it waits 14 or 15 cycles, while the stream's empty last beat, a stream without data, a
  // stream of one line with an empty last beat and two more without data queue behind it.
  function automatic string script_of(input string which);
    if (which == "fill") return ".........MMMMMMMMMMMMMMMMMMMM...MMMMMMZZMMMMZZ..Z";
    if (which == "over") return "........................MM.MMMMMMMMMMMMMMMMMMM..MMMMM.MMZZM.MMMZZ.Z";
    return "";
  endfunction

  // commits the writer owes, from the script
  typedef struct {
    int line;
    bit write;
    bit last;
    int len;
  } entry_t;

  entry_t expected[$];

  function automatic void add_stream(input int len);
    for (int line = 0; line < len / LNH_LINE_BYTES; line++) begin
      expected.push_back('{line, 1'b1, 1'b0, len});
    end
    if (len % LNH_LINE_BYTES != 0) expected.push_back('{len / LNH_LINE_BYTES, 1'b1, 1'b1, len});
    else expected.push_back('{len / LNH_LINE_BYTES, 1'b0, 1'b1, len});
  endfunction

  function automatic void plan(input string script);
    bit in_stream = 1'b0;
    int len = 0;
    for (int i = 0; i < script.len(); i++) begin
      if (script[i] == "M") begin
        if (!in_stream) len = 0;
        in_stream = 1'b1;
        len += LNH_BEAT_BYTES;
      end else if (script[i] == "Z") begin
        add_stream(in_stream ? len : 0);
        in_stream = 1'b0;
      end
    end
  endfunction

  int peak = 0;
  int commits = 0;
  int cycle = 0;

  // checks of the cycle, before the edge that ends it
  function automatic void check_cycle(input byte token);
    entry_t want;
    if (token != "." && !env.beat_valid) begin
      fail($sformatf("cycle %0d: beat held back, so the case is not as written", cycle));
    end
    if (env.u_writer.cur_valid && env.u_writer.cur_accept && !env.u_writer.line_ready) begin
      fail($sformatf("cycle %0d: the assembler waits with %0d entries queued", cycle, env.u_writer.line_count));
    end
    if (int'(env.u_writer.line_count) > peak) peak = int'(env.u_writer.line_count);
    if (env.commit_valid) begin
      commits++;
      if (expected.size() == 0) begin
        fail($sformatf("cycle %0d: commit of line %0d that no stream owes", cycle, env.commit.line));
      end else begin
        want = expected.pop_front();
        if (env.commit.write != want.write || env.commit.last != want.last || env.commit.bad) begin
          fail($sformatf(
               "cycle %0d: commit with write %0d, last %0d and bad %0d, expected %0d, %0d and 0",
               cycle,
               env.commit.write,
               env.commit.last,
               env.commit.bad,
               want.write,
               want.last
               ));
        end
        if (want.write && int'(env.commit.line) != want.line) begin
          fail($sformatf("cycle %0d: commit of line %0d, expected line %0d", cycle, env.commit.line, want.line));
        end
        if (want.last && int'(env.commit.len) != want.len) begin
          fail($sformatf("cycle %0d: stream closed at %0d bytes, expected %0d", cycle, env.commit.len, want.len));
        end
      end
    end
  endfunction

  initial begin
    string script;
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("case=%s", which));
    script = script_of(which);
    if (script == "") fail($sformatf("no case %s", which));
    plan(script);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < script.len(); i++) begin
      beat_go   = script[i] != ".";
      beat_last = script[i] == "Z";
      #1;
      check_cycle(script[i]);
      @(negedge clk);
      cycle++;
    end
    beat_go = 1'b0;

    // drain, with a cycle watchdog
    while (expected.size() > 0 && cycle < script.len() + 200) begin
      #1;
      check_cycle(".");
      @(negedge clk);
      cycle++;
    end

    if (expected.size() > 0) fail($sformatf("%0d commits missing after %0d cycles", expected.size(), cycle));
    if (peak < int'(PeakEntries)) begin
      fail($sformatf("the line queue held at most %0d entries, the case needs %0d", peak, PeakEntries));
    end
    $display("%s: case %s, line queue of %0d, at most %0d entries queued, %0d commits", name, which, Lines, peak,
             commits);
    $display("PASS %s", name);
    $finish;
  end

endmodule
