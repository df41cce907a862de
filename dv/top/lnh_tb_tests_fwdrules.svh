// forwarding, routing, release and link loss at every mode of port 0

// start threshold of every speed pair, from the Forwarding table of the specification
localparam int FwdStartBytes = 8;

// port 1 at Gen 2 and port 2 at Gen 1, port 0 in the mode given
task automatic fwd_start(bit gen2, bit x2);
  void'(ports[0].set_mode(gen2, x2));
  start_hub(8'b1111_1011);
  if (!x2_mode_is(gen2, x2)) x2_mode(gen2, x2, "start");
  if (!ports[1].ltssm.gen2 || ports[2].ltssm.gen2) fail("ports 1 and 2 did not train at Gen 2 and Gen 1");
  cycles(200);
endtask

function automatic string fwd_mode_name();
  return $sformatf("Gen %0dx%0d", ports[0].ltssm.gen2 ? 2 : 1, ports[0].ltssm.x2 ? 2 : 1);
endfunction

// symbols per 1,800 cycles at the link rate, so that the pair can be ranked as the cut-through rule asks
function automatic int fwd_symbol_rate(int port);
  return lnh_ref_rate(port, int'(ports[port].ltssm.gen2), int'(ports[port].ltssm.x2)) * lnh_ref_lanes(port);
endfunction

function automatic bit fwd_may_cut(int ingress, int egress);
  return fwd_symbol_rate(ingress) >= fwd_symbol_rate(egress);
endfunction

task automatic fwd_settle(int limit, string where);
  int waited = 0;
  while (open_transfers() != 0) begin
    cycles(1);
    if (++waited > limit) begin
      fail($sformatf("%s: %0d transfers still open after %0d cycles", where, open_transfers(), limit));
      return;
    end
  end
  cycles(300);
endtask

// 1: cut-through start and store-and-forward per speed pair

// A cut-through DPH must leave 1 to 40 cycles after its threshold byte is on rx_sym_i. Any other DPH must wait
// for its whole DPP, so its start set may not leave before the last CRC-32 byte is in.
task automatic fwd_cut_case(int ingress, int egress, int length, int lines, string where);
  int tag;
  int delay;
  int waited = 0;
  bit cut;
  string label;

  cut = fwd_may_cut(ingress, egress);
  if (cut) tag = 32 * lines > FwdStartBytes ? 32 * lines : FwdStartBytes;
  else tag = length + 4;
  label = $sformatf("%s, port %0d to port %0d, CUT_LINES %0d, %s", where, ingress, egress, lines,
                    cut ? "cut-through" : "whole DPP");
  ports[ingress].link.mark_byte = tag;
  ports[ingress].tagged_in_at = 0;
  ports[egress].first_header_out_at = 0;
  if (ingress == 0) host_to(egress, 1, length);
  else device_up(ingress, 1, length);
  while ((ports[egress].first_header_out_at == 0 || ports[ingress].tagged_in_at == 0) && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  ports[ingress].link.mark_byte = 0;
  if (waited >= 20_000) begin
    fail({label, ": DPH or tagged byte not seen"});
    return;
  end
  delay = int'(ports[egress].first_header_out_at) - int'(ports[ingress].tagged_in_at);
  $display("%s: DPH out %0d cycles after byte %0d of %0d", label, delay, tag, length + 4);
  if (delay < 1) fail($sformatf("%s: DPH left %0d cycles before byte %0d of its DPP was in", label, 1 - delay, tag));
  else if (cut && delay > 40) fail($sformatf("%s: DPH left %0d cycles after byte %0d, allowed 40", label, delay, tag));
  fwd_settle(50_000, label);
endtask

// CUT_LINES 0 leaves the start threshold in force, and 3 lines (96 bytes) lie above it
task automatic fwd_cut_mode(bit with_lines);
  string where;
  where = fwd_mode_name();
  for (int lines = 0; lines <= (with_lines ? 3 : 0); lines += 3) begin
    reg_write(RegCutLines, 32'(lines));
    fwd_cut_case(0, 1, 320, lines, where);
    fwd_cut_case(0, 2, 320, lines, where);
    fwd_cut_case(1, 0, 320, lines, where);
    fwd_cut_case(2, 0, 320, lines, where);
  end
  reg_write(RegCutLines, 32'd0);
endtask

task automatic test_fwd_cut();
  fwd_start(1, 1);
  fwd_cut_mode(1);
  x2_mode(1, 0, "Gen 2x1");
  cycles(200);
  fwd_cut_mode(0);
  x2_mode(0, 0, "Gen 1x1");
  cycles(200);
  fwd_cut_mode(1);
  sb.check_drained("cut-through per speed pair");
  check_partners("cut-through per speed pair");
  check_counters_zero("cut-through per speed pair");
endtask

// 2: bad DPPs are forwarded and ended with DPPABORT

// The transfer is retried by the agents after the DPPABORT, and the retry is clean, so each counter must read
// exactly one.
task automatic fwd_bad_case(int ingress, int egress, int length, int fault, string where);
  lnh_tb_packet packet;
  int value;
  int waited = 0;
  string label;

  label = $sformatf("%s, port %0d to port %0d, %0d bytes, %s", where, ingress, egress, length,
                    fault == FaultDppAbort ? "DPPABORT" : "bad CRC-32");
  counter(ingress, CntDppBad, value);
  counter(egress, CntTxEdb, value);
  packet = ports[ingress].agent.start(1, ingress == 0 ? egress : 0, length);
  packet.fault = fault;
  ports[egress].link.watch_id = packet.id();
  ports[egress].link.watch_headers = 0;
  ports[egress].link.watch_dpp_status = DppNone;
  while (ports[egress].link.watch_dpp_status == DppNone && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (ports[egress].link.watch_headers != 1 || ports[egress].link.watch_dpp_status != DppAbort) begin
    fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, expected DPPABORT (%0d)", label, egress,
                   ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status, DppAbort));
  end
  ports[egress].link.watch_id = 0;
  fwd_settle(50_000, label);
  expect_count(ingress, CntDppBad, 1, "DPP_BAD", label);
  expect_count(egress, CntTxEdb, 1, "TX_EDB", label);
endtask

// a DPP of more than 1,024 bytes, sent outside the agents because every retry would be as long
task automatic fwd_long_case(int egress, string where);
  lnh_tb_packet packet;
  int value;
  int waited = 0;
  string label;

  label = $sformatf("%s, host to port %0d, 1,030 bytes", where, egress);
  counter(0, CntDppBad, value);
  counter(egress, CntTxEdb, value);
  packet = ports[0].agent.make_to(egress, TypeDph, SubData, 1030, '0);
  ports[egress].link.watch_id = packet.id();
  ports[egress].link.watch_headers = 0;
  ports[egress].link.watch_dpp_status = DppNone;
  ports[0].link.queue(packet);
  while (ports[egress].link.watch_dpp_status == DppNone && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (ports[egress].link.watch_headers != 1 || ports[egress].link.watch_dpp_status != DppAbort) begin
    fail($sformatf("%s: the DPH reached port %0d %0d times, DPP outcome %0d, expected DPPABORT (%0d)", label, egress,
                   ports[egress].link.watch_headers, ports[egress].link.watch_dpp_status, DppAbort));
  end
  ports[egress].link.watch_id = 0;
  fwd_settle(50_000, label);
  expect_count(0, CntDppBad, 1, "DPP_BAD", label);
  expect_count(egress, CntTxEdb, 1, "TX_EDB", label);
endtask

// a bad DPP for the controller shows as DPP bad in MBX_RX_INFO
task automatic fwd_mailbox_case(string where);
  lnh_tb_packet packet;
  int value;
  int received;
  int bad;
  int waited = 0;

  counter(0, CntDppBad, value);
  received = mailbox_received;
  bad = mailbox_bad;
  mailbox_on = 1'b1;
  packet = ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeDph, SubData, 100, '0);
  packet.fault = FaultDppData;
  ports[0].link.queue(packet);
  while (mailbox_received == received && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  cycles(300);
  mailbox_on = 1'b0;
  if (mailbox_received != received + 1 || mailbox_bad != bad + 1) begin
    fail($sformatf("%s: the controller got %0d packets, %0d with DPP bad, after one DP with a bad CRC-32", where,
                   mailbox_received - received, mailbox_bad - bad));
  end
  expect_count(0, CntDppBad, 1, "DPP_BAD", {where, ", DP to the controller"});
endtask

// A device holds its DPP back after the DPH until its link leaves U0. After Recovery the DPP is closed bad and
// counted, after link down it is not, and in both cases the DPH reaches the host once with DPPABORT.
task automatic fwd_pause_case(bit down, string where);
  lnh_tb_packet dph;
  int value;
  int waited = 0;
  string label;

  label = {where, down ? ", DPP cut off by link down" : ", DPP cut off by Recovery"};
  counter(1, CntDppBad, value);
  counter(0, CntTxEdb, value);
  rules_answers(0);
  ports[1].link.pause_next_dpp = 1;
  dph = ports[1].agent.make_to(0, TypeDph, SubData, 1024, '0);
  ports[0].link.watch_id = dph.id();
  ports[0].link.watch_headers = 0;
  ports[0].link.watch_dpp_status = DppNone;
  ports[1].link.queue(dph);
  while ((!ports[1].link.paused || ports[1].link.unacked.size() != 0) && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (waited >= 20_000) begin
    fail({label, ": case not reached, the DPH was not acknowledged with its DPP held"});
    rules_answers(1);
    return;
  end
  cycles(500);
  if (ports[0].link.watch_headers != 0) fail({label, ": the DPH reached the host before its DPP began"});

  if (down) begin
    ports[1].ltssm.hold_down = 1;
    cycles(300);
    ports[1].ltssm.hold_down = 0;
  end else begin
    ports[1].ltssm.partner_recovery = 1;
  end
  wait_ready(1, 1, 20_000);
  waited = 0;
  while (ports[0].link.watch_dpp_status == DppNone && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  cycles(300);
  if (ports[0].link.watch_headers != 1 || ports[0].link.watch_dpp_status != DppAbort) begin
    fail($sformatf("%s: the DPH reached the host %0d times, DPP outcome %0d, expected DPPABORT (%0d)", label,
                   ports[0].link.watch_headers, ports[0].link.watch_dpp_status, DppAbort));
  end
  ports[0].link.watch_id = 0;
  rules_answers(1);
  fwd_settle(50_000, label);
  expect_count(1, CntDppBad, down ? 0 : 1, "DPP_BAD", label);
  expect_count(0, CntTxEdb, 1, "TX_EDB", label);
endtask

task automatic test_fwd_bad_dpp();
  string where;
  fwd_start(1, 1);
  sb.clean = 0;
  where = fwd_mode_name();
  fwd_bad_case(0, 1, 512, FaultDppData, where);
  fwd_bad_case(0, 2, 200, FaultDppAbort, where);
  fwd_bad_case(0, 1, 0, FaultDppData, where);
  fwd_bad_case(1, 0, 300, FaultDppData, where);
  fwd_bad_case(2, 0, 40, FaultDppAbort, where);

  // lengths that end a DPP in different lanes of port 0's eight-symbol word
  fwd_bad_case(0, 1, 1, FaultDppData, where);
  fwd_bad_case(0, 1, 33, FaultDppAbort, where);
  fwd_bad_case(0, 1, 1024, FaultDppData, where);
  fwd_bad_case(0, 2, 7, FaultDppAbort, where);
  fwd_bad_case(1, 0, 1024, FaultDppAbort, where);
  fwd_long_case(2, where);
  fwd_mailbox_case(where);
  fwd_pause_case(0, where);
  fwd_pause_case(1, where);

  x2_mode(1, 0, "Gen 2x1");
  where = fwd_mode_name();
  fwd_bad_case(0, 1, 512, FaultDppData, where);
  fwd_bad_case(1, 0, 300, FaultDppAbort, where);
  fwd_bad_case(2, 0, 40, FaultDppData, where);

  x2_mode(0, 0, "Gen 1x1");
  where = fwd_mode_name();
  fwd_bad_case(0, 1, 512, FaultDppAbort, where);
  fwd_bad_case(0, 2, 64, FaultDppData, where);
  fwd_bad_case(1, 0, 300, FaultDppData, where);

  sb.clean = 1;
  sb.check_drained("bad DPPs");
  check_counters_zero("bad DPPs");
endtask

// 3: routing at the hub's depth on either build

task automatic test_fwd_route();
  int misroutes;
  int received;
  bit [31:0] word;

  fwd_start(1, 1);
  configure(1, 1'b1);
  reg_read(RegMisroute, word);
  misroutes = sb.misroutes;
  received = mailbox_received;
  mailbox_on = 1'b1;

  // every nibble, a DPH to each port, the hub address and another address at nibble 0
  for (int nibble = 1; nibble < 16; nibble++) begin
    ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(nibble), 16 + nibble, TypeTp, SubData, 0, '0));
  end
  for (int p = 1; p <= NumDs; p++) host_to(p, 1, 13 * p + 1);
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr, TypeTp, SubData, 0, '0));
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(0), HubAddr + 2, TypeDph, SubData, 20, '0));

  // a Route String from a downstream port plays no part, and the controller's headers go upstream
  for (int p = 1; p <= NumDs; p++) begin
    ports[p].link.queue(ports[p].agent.make(ports[p].agent.route_to(p % 7 + 1), 16 + p, TypeTp, SubData, 0, '0));
  end
  mailbox_send(9, 1);
  fwd_settle(100_000, "routing");

  // depth not valid, then a depth above 4, send a header for port 1 to the controller
  configure(1, 1'b0);
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(1), 17, TypeTp, SubData, 0, '0));
  fwd_settle(20_000, "depth not valid");
  configure(5, 1'b1);
  ports[0].link.queue(ports[0].agent.make(ports[0].agent.route_to(1), 17, TypeDph, SubData, 24, '0));
  fwd_settle(20_000, "depth 5");
  cycles(2000);
  mailbox_on = 1'b0;
  configure(0, 1'b1);

  reg_read(RegMisroute, word);
  if (sb.misroutes - misroutes != 16 - NumDs) fail($sformatf("the reference model counts %0d misroutes, expected %0d",
                                                             sb.misroutes - misroutes, 16 - NumDs));
  if (int'(word[15:0]) != sb.misroutes - misroutes) begin
    fail($sformatf("MISROUTE reads %0d, expected %0d", word[15:0], sb.misroutes - misroutes));
  end
  if (mailbox_received - received != 3) begin
    fail($sformatf("the controller got %0d headers, expected 3", mailbox_received - received));
  end
  sb.check_drained("routing");
  check_partners("routing");
  check_counters_zero("routing");
endtask

// 4: a buffer and its credit are released only once the egress has acknowledged the header

task automatic fwd_release_case(int ingress, int egress, string where);
  lnh_tb_packet packet;
  int credits;
  int waited = 0;
  int held = 0;
  string label;

  label = $sformatf("%s, port %0d to port %0d", where, ingress, egress);
  credits = ports[ingress].link.remote[1];
  if (credits != lnh_ref_hub_credits(ingress, 1, 1)) begin
    fail($sformatf("%s: the partner holds %0d Type 2 credits before the DP, expected %0d", label, credits,
                   lnh_ref_hub_credits(ingress, 1, 1)));
  end
  ports[egress].link.hold_acks = 1;
  packet = ports[ingress].agent.make_to(ingress == 0 ? egress : 0, TypeDph, SubData, 64, '0);
  ports[egress].link.watch_id = packet.id();
  ports[egress].link.watch_headers = 0;
  ports[egress].link.watch_dpp_status = DppNone;
  ports[ingress].link.queue(packet);
  while (ports[egress].link.watch_dpp_status == DppNone && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (ports[egress].link.watch_dpp_status != DppGood) begin
    fail($sformatf("%s: case not reached, DPP outcome %0d at the egress", label, ports[egress].link.watch_dpp_status));
  end

  // the hub has the DPH acknowledged on its ingress, and the egress holds its LGOOD_n
  for (int i = 0; i < 1500; i++) begin
    cycles(1);
    if (ports[ingress].link.remote[1] != credits - 1) held++;
  end
  if (held != 0) begin
    fail($sformatf("%s: the ingress partner held %0d Type 2 credits, not %0d, in %0d cycles before the egress acknowledged the DPH",
                   label, ports[ingress].link.remote[1], credits - 1, held));
  end
  ports[egress].link.release_acks();
  waited = 0;
  while (ports[ingress].link.remote[1] != credits && waited < 2000) begin
    cycles(1);
    waited++;
  end
  if (ports[ingress].link.remote[1] != credits) begin
    fail($sformatf("%s: the credit did not come back within 2,000 cycles of the LGOOD_n", label));
  end
  ports[egress].link.watch_id = 0;
  fwd_settle(20_000, label);
endtask

task automatic test_fwd_release();
  fwd_start(1, 1);
  rules_answers(0);
  fwd_release_case(0, 1, fwd_mode_name());
  fwd_release_case(1, 0, fwd_mode_name());
  fwd_release_case(0, 2, fwd_mode_name());
  rules_answers(1);
  sb.check_drained("release");
  check_partners("release");
  check_counters_zero("release");
endtask

// 5: a link that goes down with headers queued for it or arriving from it

// the partner of a port fills every buffer it has and keeps them
task automatic fwd_fill(int port, string where);
  int waited = 0;
  int type2;
  type2 = ports[port].link.gen2 ? ports[port].link.capacity[1] : 0;
  rules_hold_buffers(port, 1);
  for (int i = 0; i < ports[port].link.capacity[0]; i++) begin
    if (port == 0) ports[3].link.queue(ports[3].agent.make_to(0, TypeTp, SubData, 0, '0));
    else ports[0].link.queue(ports[0].agent.make_to(port, TypeTp, SubData, 0, '0));
  end
  for (int i = 0; i < type2; i++) begin
    if (port == 0) ports[3].link.queue(ports[3].agent.make_to(0, TypeDph, SubData, 32, '0));
    else ports[0].link.queue(ports[0].agent.make_to(port, TypeDph, SubData, 32, '0));
  end
  while ((ports[port].link.free_buffers[0] != 0 || ports[port].link.free_buffers[1] != ports[port].link.capacity[1] - type2)
         && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  if (waited >= 20_000) fail($sformatf("%s: the partner of port %0d did not fill its buffers", where, port));
endtask

// headers that fill the hub's buffers of the ingress, each acknowledged by the hub before the link goes down
task automatic fwd_queue_behind(int ingress, int egress, ref lnh_tb_packet queued[$], input string where);
  int type1;
  int type2;
  int waited = 0;
  type1 = lnh_ref_hub_credits(ingress, int'(ports[ingress].link.gen2), 0);
  type2 = lnh_ref_hub_credits(ingress, int'(ports[ingress].link.gen2), 1);
  queued.delete();
  for (int i = 0; i < type1; i++) queued.push_back(ports[ingress].agent.make_to(egress, TypeTp, SubData, 0, '0));
  for (int i = 0; i < type2; i++) queued.push_back(ports[ingress].agent.make_to(egress, TypeDph, SubData, 48, '0));
  foreach (queued[i]) ports[ingress].link.queue(queued[i]);
  while (ports[ingress].link.backlog() != 0 && waited < 20_000) begin
    cycles(1);
    waited++;
  end
  cycles(300);
  if (ports[ingress].link.backlog() != 0) fail($sformatf("%s: the hub did not take and acknowledge the headers", where));
endtask

task automatic fwd_bounce(int port, bit wait_all = 1);
  ports[port].ltssm.hold_down = 1;
  cycles(300);
  ports[port].ltssm.hold_down = 0;
  if (wait_all) wait_ready(0, NumDs, 50_000);
endtask

// 0 pending, 1 delivered, 2 discarded by the reference model's flush and never delivered
task automatic fwd_expect_state(lnh_tb_packet queued[$], int want, string where);
  int egress;
  int state;
  foreach (queued[i]) begin
    state = lnh_ref_state(queued[i].id(), egress);
    if (state != want) begin
      fail($sformatf("%s: header %08h to port %0d is in state %0d, expected %0d (1 delivered, 2 discarded)", where,
                     queued[i].id(), egress, state, want));
    end
  end
endtask

task automatic fwd_down_mode();
  lnh_tb_packet queued[$];
  int received;
  int aborts;
  string where;

  // the upstream link goes down with headers from it queued for port 1
  where = {fwd_mode_name(), ", port 0 down with headers queued for port 1"};
  fwd_fill(1, where);
  received = ports[1].link.headers_received;
  fwd_queue_behind(0, 1, queued, where);
  if (ports[1].link.headers_received != received) fail({where, ": case not reached, a header passed"});
  fwd_bounce(0);
  rules_hold_buffers(1, 0);
  cycles(3000);
  if (ports[1].link.headers_received != received) begin
    fail($sformatf("%s: %0d headers reached port 1 after the upstream link went down", where,
                   ports[1].link.headers_received - received));
  end
  fwd_expect_state(queued, 2, where);
  check_idle_credits(where);

  // a downstream link goes down with headers from it queued for the host, which still get there
  where = {fwd_mode_name(), ", port 1 down with headers queued for port 0"};
  fwd_fill(0, where);
  received = ports[0].link.headers_received;
  aborts = sb.clean_aborts;
  fwd_queue_behind(1, 0, queued, where);
  if (ports[0].link.headers_received != received) fail({where, ": case not reached, a header passed"});

  // the port's buffers stay taken until the host lets its own go, so the hub has nothing to advertise before
  fwd_bounce(1, 0);
  cycles(1500);
  rules_hold_buffers(0, 0);
  wait_ready(0, NumDs, 50_000);
  cycles(3000);
  fwd_expect_state(queued, 1, where);
  if (sb.clean_aborts != aborts) fail($sformatf("%s: %0d DPPs reached the host bad", where, sb.clean_aborts - aborts));
  check_idle_credits(where);

  // a downstream link goes down with headers queued for it, whose buffers are then freed
  where = {fwd_mode_name(), ", port 1 down with headers queued for it"};
  fwd_fill(1, where);
  received = ports[1].link.headers_received;
  fwd_queue_behind(0, 1, queued, where);
  if (ports[1].link.headers_received != received) fail({where, ": case not reached, a header passed"});
  fwd_bounce(1);
  rules_hold_buffers(1, 0);
  cycles(3000);
  fwd_expect_state(queued, 2, where);
  check_idle_credits(where);
endtask

task automatic test_fwd_down_queued();
  fwd_start(1, 1);
  rules_answers(0);
  fwd_down_mode();
  x2_mode(0, 0, "Gen 1x1");
  cycles(200);
  fwd_down_mode();
  rules_answers(1);
  for (int p = 1; p <= NumDs; p++) begin
    host_to(p, 1, 100);
    device_up(p, 1, 100);
  end
  fwd_settle(100_000, "traffic after the link losses");
  sb.check_drained("link losses");
  check_partners("link losses");
  check_idle_credits("after the traffic");
endtask

// 6: DPP_BAD under random header errors

// Random TPs and DPs of 0 to 1,024 bytes between the host and every device. With faults set, one header in
// three fails its CRC-16 or its LCW CRC-5 or carries a control symbol, and one DP in six that does not has a bad
// CRC-32 or ends with DPPABORT, each on its first transmission only. After one transfer in eight the same
// partner also sends two DPs, the first with a bad CRC-16 and the second with a bad CRC-32, so that bad DPPs
// also arrive while the hub ignores, and the phase ends with one such pair from the host and from a device of
// each speed.
task automatic dpp_bad_traffic(lnh_tb_rng rng, int transfers, bit faults);
  for (int i = 0; i < transfers; i++) begin
    int port;
    bit from_host;
    bit is_dp;
    int length;
    lnh_tb_packet packet;
    while (open_transfers() > 4 * NumPorts) cycles(20);
    port = 1 + rng.below(NumDs);
    from_host = rng.below(2) == 0;
    is_dp = rng.below(4) != 0;
    length = rng.below(LNH_MAX_DPP + 1);
    if (from_host) packet = ports[0].agent.start(is_dp, port, length);
    else packet = ports[port].agent.start(is_dp, 0, length);
    if (faults) begin
      case (rng.below(12))
        0, 1: packet.fault = FaultHeaderCrc;
        2: packet.fault = FaultLcwCrc;
        3: packet.fault = FaultHeaderKind;
        4: if (is_dp) packet.fault = FaultDppData;
        5: if (is_dp) packet.fault = FaultDppAbort;
        default: ;
      endcase
      if (rng.below(8) == 0) begin
        for (int k = 0; k < 2; k++) begin
          if (from_host) packet = ports[0].agent.start(1, port, rng.below(LNH_MAX_DPP + 1));
          else packet = ports[port].agent.start(1, 0, rng.below(LNH_MAX_DPP + 1));
          packet.fault = k == 0 ? FaultHeaderCrc : FaultDppData;
        end
      end
    end
    if (rng.below(3) == 0) cycles(rng.below(300));
  end

  // one such pair from the host and from a device of each speed, each with all its credits back, so that
  // every kind of sender has a bad DPP arrive while the hub ignores
  if (faults) begin
    for (int source = 0; source < 3; source++) begin
      int device;
      lnh_tb_packet packet;
      device = 0;
      for (int p = NumDs; p >= 1; p--) begin
        if (source != 0 && ports[p].ltssm.gen2 == (source == 2)) device = p;
      end
      if (source != 0 && device == 0) continue;
      while (open_transfers() > 0) cycles(20);
      for (int k = 0; k < 2; k++) begin
        if (source == 0) packet = ports[0].agent.start(1, 1 + rng.below(NumDs), 1 + rng.below(LNH_MAX_DPP));
        else packet = ports[device].agent.start(1, 0, 1 + rng.below(LNH_MAX_DPP));
        packet.fault = k == 0 ? FaultHeaderCrc : FaultDppData;
      end
    end
  end
endtask

int dpp_bad_polled[MaxPorts];
int dpp_bad_ignored[3];

// DPP_BAD of every port against the range of its PCS model's receiver, which is then cleared with the counter
task automatic dpp_bad_check(string where, bit exact);
  int value;
  lnh_tb_dpp_track track;
  for (int p = 0; p < NumPorts; p++) begin
    track = ports[p].pcs.rx_dpp;
    counter(p, CntDppBad, value);
    value += dpp_bad_polled[p];
    dpp_bad_polled[p] = 0;
    $display("%s: port %0d at Gen %0d, %0d DPPs taken, %0d ignored (%0d of them bad), %0d headers refused, %0d bits flipped, %0d kinds changed, DPP_BAD %0d, expected %0d to %0d",
             where, p, ports[p].ltssm.gen2 ? 2 : 1, track.dpps, track.ignored_dpps, track.ignored_bad, track.refused,
             track.flips, track.kind_hits, value, track.sure, track.sure + track.unsure);
    if (value < track.sure || value > track.sure + track.unsure) begin
      fail($sformatf("%s: DPP_BAD of port %0d is %0d after %0d DPPs taken and %0d ignored, expected %0d to %0d",
                     where, p, value, track.dpps, track.ignored_dpps, track.sure, track.sure + track.unsure));
    end
    if (exact && track.unsure != 0) begin
      fail($sformatf("%s: the count of port %0d is open by %0d, where only header and data bits were hit", where, p,
                     track.unsure));
    end
    // the host, devices at Gen 1 and devices at Gen 2
    dpp_bad_ignored[p == 0 ? 0 : ports[p].ltssm.gen2 ? 2 : 1] += track.ignored_bad;
    track.clear();
  end
endtask

// +dpp_trace polls DPP_BAD every 64 cycles, so that each count can be placed against the model's trace
task automatic dpp_bad_poll();
  int value;
  forever begin
    cycles(64);
    for (int p = 0; p < NumPorts; p++) begin
      counter(p, CntDppBad, value);
      if (value != 0) $display("%0d DPP_BAD of port %0d read %0d", lnh_tb_now, p, value);
      dpp_bad_polled[p] += value;
    end
  end
endtask

// Header errors from the partners, then bits flipped at random toward the hub, with port 0 at Gen 2x1 and then
// at Gen 1x1. The partners' receive checks and the scoreboard stay on throughout.
task automatic test_dpp_bad_random();
  lnh_tb_rng rng = new(64'(seed) + 91);
  int value;
  int transfers;
  string where;

  transfers = count > 0 ? count : 120;
  start_hub(8'b1010_0101);
  sb.clean = 0;
  for (int p = 0; p < NumPorts; p++) begin
    counter(p, CntDppBad, value);
    ports[p].pcs.rx_dpp.clear();
  end
  lnh_tb_dpp_trace = $test$plusargs("dpp_trace");
  if (lnh_tb_dpp_trace) begin
    fork
      dpp_bad_poll();
    join_none
  end

  for (int round = 0; round < 2; round++) begin
    where = fwd_mode_name();
    dpp_bad_traffic(rng, transfers, 1);
    wait_idle(3_000_000, {where, ", header errors"});
    dpp_bad_check({where, ", header errors"}, 1);

    for (int p = 0; p < NumPorts; p++) begin
      ports[p].pcs.flips_only = 1;
      ports[p].pcs.corrupt_rx_ppm = 1000;
    end
    dpp_bad_traffic(rng, transfers / 2, 0);
    for (int p = 0; p < NumPorts; p++) ports[p].pcs.corrupt_rx_ppm = 0;
    wait_idle(3_000_000, {where, ", flipped bits"});
    dpp_bad_check({where, ", flipped bits"}, 0);
    for (int p = 0; p < NumPorts; p++) ports[p].pcs.flips_only = 0;

    // every link goes down, so that the next round starts from a known receive state on each
    if (round == 0) begin
      for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 1;
      cycles(100);
      if (!ports[0].set_mode(0, 0)) fail("port 0 did not take Gen 1x1 with its link down");
      for (int p = 0; p < NumPorts; p++) ports[p].ltssm.hold_down = 0;
      wait_ready(0, NumDs, 200_000);
      cycles(2000);
    end
  end
  if (dpp_bad_ignored[0] == 0 || dpp_bad_ignored[1] == 0 || dpp_bad_ignored[2] == 0) begin
    fail($sformatf("bad DPPs that the hub had to ignore: %0d from the host, %0d from devices at Gen 1, %0d at Gen 2, expected some from each",
                   dpp_bad_ignored[0], dpp_bad_ignored[1], dpp_bad_ignored[2]));
  end
  sb.check_drained("DPP_BAD under header errors");
  check_partners("DPP_BAD under header errors");
endtask

// forwarding rules group
initial begin
  wait (tests_go);
  case (test)
    "top_fwd_cut": begin
      test_claimed = 1'b1;
      test_fwd_cut();
      tests_done = 1'b1;
    end
    "top_fwd_bad_dpp": begin
      test_claimed = 1'b1;
      test_fwd_bad_dpp();
      tests_done = 1'b1;
    end
    "top_fwd_route": begin
      test_claimed = 1'b1;
      test_fwd_route();
      tests_done = 1'b1;
    end
    "top_fwd_release": begin
      test_claimed = 1'b1;
      test_fwd_release();
      tests_done = 1'b1;
    end
    "top_dpp_bad_random": begin
      test_claimed = 1'b1;
      test_dpp_bad_random();
      tests_done = 1'b1;
    end
    "top_fwd_down_queued": begin
      test_claimed = 1'b1;
      test_fwd_down_queued();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
