// egress arbitration on Gen 2 links

// The order of picks the arbitration rule gives when both classes start with the counts given and no credit
// comes back meanwhile. The wait counts Type 1 picks made while a Type 2 header is ready.
function automatic string type2_expected(int wait_count, int type1, int type2, int credits1, int credits2);
  string order;
  int run;
  order = "";
  run = 0;
  while ((type1 > 0 && credits1 > 0) || (type2 > 0 && credits2 > 0)) begin
    bit ready1;
    bit ready2;
    ready1 = type1 > 0 && credits1 > 0;
    ready2 = type2 > 0 && credits2 > 0;
    if (ready1 && (!ready2 || run < wait_count)) begin
      order = {order, "1"};
      type1--;
      credits1--;
      if (ready2) run++;
    end else begin
      order = {order, "2"};
      type2--;
      credits2--;
      run = 0;
    end
  end
  return order;
endfunction

// On a Gen 2 link each class has its own LCRD_x, and LCRD_x arrive one at a time, so withheld credits would make
// one class ready first. Instead the headers wait for the configuration of port 0 after a retrain, with every
// credit of the host already at the hub. The host holds the LGOOD_n of the Response until Type 2 DPs and then
// TPs from every downstream port and a TP from the controller are stored, so the LGOOD_n makes both classes
// ready in one cycle. The host withholds its LCRD_x from then on, so the hub has exactly one advertisement of
// each class to spend and the rule alone fixes the order until one runs out.
task automatic type2_gen2_round(int wait_count);
  string where;
  string order;
  string expected;
  int credits;
  int type1;
  int type2;
  int received;
  int recoveries;
  int waited;
  where = $sformatf("TYPE2_WAIT %0d, port 0 at Gen %s", wait_count, up_mode);
  reg_write(RegType2Wait, 32'(wait_count));
  wait_idle(100_000, where);
  recoveries = ports[0].ltssm.recoveries;

  // port 0 trains again and the host holds back its Port Configuration
  ports[0].link.lmp.withhold[lnh_tb_lmp::LmpConfiguration] = 1;
  ports[0].ltssm.hold_down = 1;
  cycles(200);
  ports[0].ltssm.hold_down = 0;
  waited = 0;
  while (!(ports[0].link.lmp.cap_seen && !ports[0].link.awaiting_entry && ports[0].link.ackq.size() == 0)) begin
    cycles(1);
    if (++waited > 20_000) begin
      fail($sformatf("%s: the host did not receive the hub's Port Capability", where));
      return;
    end
  end

  // the Response stays unacknowledged and the host gets back the buffer it took
  ports[0].link.hold_acks = 1;
  ports[0].link.lmp.send_own(lnh_tb_lmp::LmpConfiguration);
  credits = ports[0].link.capacity[0];
  waited = 0;
  while (!ports[0].link.lmp.rsp_seen || ports[0].link.lcrd_pending[0] != 0 || ports[0].link.lcrd_pending[1] != 0 ||
         ports[0].link.free_buffers[0] != credits || ports[0].link.free_buffers[1] != credits) begin
    cycles(1);
    if (++waited > 20_000) begin
      fail($sformatf("%s: the host did not receive the Response or free its buffers", where));
      ports[0].link.release_acks();
      return;
    end
  end
  ports[0].link.hold_credits = 1;
  received = ports[0].link.headers_received;

  // Type 2 first, so that arrival order alone would put every Type 2 header ahead
  type2 = 0;
  for (int p = 1; p <= NumDs; p++) begin
    for (int k = 0; k < 2; k++) begin
      ports[p].link.queue(ports[p].agent.make_to(0, TypeDph, SubData, 16, '0));
      type2++;
    end
  end
  wait_stored(5000, where);
  cycles(200);
  type1 = 0;
  for (int p = 1; p <= NumDs; p++) begin
    ports[p].link.queue(ports[p].agent.make_to(0, TypeTp, SubData, 0, '0));
    type1++;
  end
  mailbox_send(0, 0);
  type1++;
  wait_stored(5000, where);
  cycles(300);
  if (ports[0].link.headers_received != received || ports[0].link.held_acks.size() != 1 ||
      ports[0].ltssm.state != LNH_LS_U0 || ports[0].ltssm.recoveries != recoveries) begin
    fail($sformatf("%s: case not reached, %0d headers reached the host before its LGOOD_n, %0d LGOOD_n held, link in %s",
                   where, ports[0].link.headers_received - received, ports[0].link.held_acks.size(),
                   ports[0].ltssm.state.name()));
  end

  // the LGOOD_n of the Response configures port 0
  expected = type2_expected(wait_count, type1, type2, credits, credits);
  ports[0].link.rx_classes.delete();
  ports[0].link.rx_ids.delete();
  ports[0].link.record_classes = 1;
  ports[0].link.release_acks();
  waited = 0;
  while (ports[0].link.rx_classes.size() < expected.len() && waited < 5000) begin
    cycles(1);
    waited++;
  end
  cycles(500);
  order = "";
  foreach (ports[0].link.rx_classes[i]) order = {order, $sformatf("%0d", ports[0].link.rx_classes[i] + 1)};
  $display("%s: %0d Type 1 and %0d Type 2 headers waiting, %0d credits of each class, classes in order %s",
           where, type1, type2, credits, order);
  if (order != expected) begin
    fail($sformatf("%s: classes left as %s with one advertisement of credits, expected %s", where, order,
                   expected));
  end
  ports[0].link.hold_credits = 0;
  wait_idle(100_000, where);
  ports[0].link.record_classes = 0;
  if (ports[0].link.rx_classes.size() != type1 + type2) begin
    fail($sformatf("%s: host received %0d headers, expected %0d", where, ports[0].link.rx_classes.size(),
                   type1 + type2));
  end
  if (ports[0].ltssm.recoveries != recoveries) fail($sformatf("%s: port 0 went through Recovery", where));
endtask

// At a downstream egress the headers queue behind the port's own LGO_U1, which the device never receives and
// answers with LXU only once they are stored. The LXU clears the entry gate, so both classes become ready in one
// cycle with the device's whole advertisement at the hub. Port 0 has a single Type 1 buffer, so besides a TP from
// the host the Type 1 headers can be an LMP from the controller, which goes first, and an ITP copy.
task automatic type2_down_round(int port, int wait_count, bit with_lmp, bit with_itp);
  string where;
  string order;
  string expected;
  bit [2:0][31:0] words;
  bit [31:0] status;
  string kinds;
  string times;
  int unsigned released_at;
  lnh_tb_packet itp;
  lnh_tb_packet tp;
  int type1;
  int type2;
  int received;
  int recoveries;
  int lost;
  int waited;
  where = $sformatf("TYPE2_WAIT %0d, port %0d at Gen 2x1", wait_count, port);
  if (with_lmp) where = {where, ", LMP"};
  if (with_itp) where = {where, ", ITP"};
  reg_write(RegType2Wait, 32'(wait_count));
  wait_idle(100_000, where);
  if (ports[port].link.lcrd_pending[0] != 0 || ports[port].link.lcrd_pending[1] != 0 ||
      ports[port].link.free_buffers[0] != ports[port].link.capacity[0] ||
      ports[port].link.free_buffers[1] != ports[port].link.capacity[1]) begin
    fail($sformatf("%s: case not reached, device %0d has not advertised every buffer", where, port));
  end
  recoveries = ports[port].ltssm.recoveries;
  lost = ports[port].link.lpm.rx_lost;
  ports[port].link.lpm.lose_from_hub(lnh_tb_lpm::LcLgoU1);
  lpm_cfg(port, 1, 0);
  waited = 0;
  while (ports[port].link.lpm.rx_lost == lost) begin
    cycles(1);
    if (++waited > 20_000) begin
      fail($sformatf("%s: port %0d sent no LGO_U1", where, port));
      lpm_cfg(port, 0, 0);
      return;
    end
  end
  lpm_cfg(port, TimeoutAcceptOnly, TimeoutAcceptOnly);
  received = ports[port].link.headers_received;

  // Type 2 first, then the ITP, whose buffer is freed on arrival, then the TP
  type2 = lnh_ref_hub_credits(0, 1, 1);
  for (int k = 0; k < type2; k++) ports[0].link.queue(ports[0].agent.make_to(port, TypeDph, SubData, 16, '0));
  for (waited = 0; ports[0].link.backlog() != 0 && waited < 5000; waited++) cycles(1);
  cycles(100);
  type1 = 1;
  if (with_itp) begin
    itp = itp_send(16);
    type1++;
  end
  tp = ports[0].agent.make_to(port, TypeTp, SubData, 0, '0);
  ports[0].link.queue(tp);
  status = '0;
  words = lmp_pattern(40 + lnh_tb_lmp::LmpVendorTest, port);
  words[0][8:0] = {4'(lnh_tb_lmp::LmpVendorTest), TypeLmp};
  if (with_lmp) begin
    for (int i = 0; i < 3; i++) reg_write(RegLmpTx + 12'(4 * i), words[i]);
    reg_write(RegLmpTxCtrl, 32'(port));
    type1++;
    waited = 0;
    do begin
      reg_read(RegLmpTxStatus, status);
      cycles(1);
    end while (status[0] && ++waited < 1000);
  end
  for (waited = 0; ports[0].link.backlog() != 0 && waited < 5000; waited++) cycles(1);
  cycles(100);
  if (ports[port].link.headers_received != received || ports[0].link.backlog() != 0 || status[0] ||
      ports[port].ltssm.state != LNH_LS_U0 || ports[port].ltssm.recoveries != recoveries) begin
    fail($sformatf("%s: case not reached, device received %0d headers before the LXU, host has %0d unacknowledged, link in %s",
                   where, ports[port].link.headers_received - received, ports[0].link.backlog(),
                   ports[port].ltssm.state.name()));
  end

  // the LXU opens the gate
  expected = type2_expected(wait_count, type1, type2, ports[port].link.capacity[0], ports[port].link.capacity[1]);
  ports[port].link.rx_classes.delete();
  ports[port].link.rx_ids.delete();
  ports[port].link.rx_times.delete();
  ports[port].link.record_classes = 1;
  released_at = lnh_tb_now;
  ports[port].link.lpm.send(LcLxu);
  ports[port].link.lpm.lxu_sent++;
  waited = 0;
  while (ports[port].link.rx_classes.size() < expected.len() && waited < 5000) begin
    cycles(1);
    waited++;
  end
  cycles(300);
  ports[port].link.record_classes = 0;
  order = "";
  kinds = "";
  times = "";
  foreach (ports[port].link.rx_classes[i]) begin
    int unsigned id;
    order = {order, $sformatf("%0d", ports[port].link.rx_classes[i] + 1)};
    id = ports[port].link.rx_ids[i];
    kinds = {kinds, with_lmp && id == words[2] ? "L" : with_itp && id == itp.id() ? "I" : id == tp.id() ? "T" : "D"};
    times = {times, $sformatf(" %0d", ports[port].link.rx_times[i] - released_at)};
  end
  $display("%s: %0d Type 1 and %0d Type 2 headers waiting, classes in order %s (%s), start sets at%s cycles after the LXU was queued at %0d",
           where, type1, type2, order, kinds, times, released_at);
  if (order != expected) fail($sformatf("%s: classes left as %s (%s), expected %s", where, order, kinds, expected));
  lpm_cfg(port, 0, 0);
  wait_idle(100_000, where);
  if (with_itp) itp_settle(where);
  if (ports[port].ltssm.recoveries != recoveries) fail($sformatf("%s: port %0d went through Recovery", where, port));
endtask

task automatic test_type2_wait_gen2();
  if (up_mode == "") up_mode = "2x1";
  start_hub(8'hff);
  if (up_mode[0] != "2") begin
    fail($sformatf("top_type2_wait_gen2 needs port 0 at Gen 2, not %s", up_mode));
    return;
  end
  for (int wait_count = 1; wait_count <= 4; wait_count++) type2_gen2_round(wait_count);
  reg_write(RegType2Wait, 32'd4);
  sb.check_drained("type2 wait gen 2");
  check_partners("type2 wait gen 2");
  check_counters_zero("type2 wait gen 2");
endtask

task automatic test_type2_wait_down();
  start_hub(8'hff);
  for (int wait_count = 1; wait_count <= 4; wait_count++) type2_down_round(2, wait_count, 1, 1);
  type2_down_round(2, 1, 1, 0);
  type2_down_round(2, 1, 0, 1);
  reg_write(RegType2Wait, 32'd4);
  sb.check_drained("type2 wait downstream");
  check_partners("type2 wait downstream");
  check_counters_zero("type2 wait downstream");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_type2_wait_gen2": begin
      test_claimed = 1'b1;
      test_type2_wait_gen2();
      tests_done = 1'b1;
    end
    "top_type2_wait_down": begin
      test_claimed = 1'b1;
      test_type2_wait_down();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
