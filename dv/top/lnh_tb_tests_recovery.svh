// Recovery and DOWN around the last symbol of a header

localparam int CutRecoveryCycles = 40;
localparam int CutFirstOffset = -3;
localparam int CutLastOffset = 3;
localparam int CutDppBytes = 128;
localparam int CutReachLimit = 20_000;
localparam int CutLmpWait = 3000;
localparam int CutTp = 0;
localparam int CutDph = 1;
localparam int CutLmp = 2;

int cut_rounds;
int cut_reached;
int cut_unreached;
int cut_resent;
string cut_missing;

function automatic string cut_kind_name(int kind);
  case (kind)
    CutTp: return "TP";
    CutDph: return "DPH";
    default: return "LMP";
  endcase
endfunction

function automatic bit [2:0][31:0] cut_lmp_payload(int port);
  bit [2:0][31:0] payload;
  payload[0] = {23'(32'h3c_0000 + 32'(cut_rounds)), 9'd0};
  payload[1] = 32'h7e00_0000 | 32'(port);
  payload[2] = 32'hc700_0000 | 32'(cut_rounds);
  return payload;
endfunction

// the other end of the target header: the host for a device, port 2 for the host
function automatic int cut_peer(int port);
  return port == 0 ? 2 : 0;
endfunction

// The partner of port sends the target header (to_hub) or the hub sends it to the partner, and the link reports
// Recovery or DOWN offset cycles after the cycle of the header's last symbol. With replay the header is first
// damaged, so that the cut falls on its resend after LBAD and LRTY. Whatever the offset, a header that the hub
// or the partner acknowledged is delivered once, one that was not is resent, and every credit stays within the
// buffers of its class.
task automatic cut_round(int port, bit to_hub, int kind, bit down, bit replay, int offset);
  lnh_tb_packet target;
  lnh_tb_link partner;
  lnh_tb_link egress;
  lnh_tb_port model;
  lmp_entry_t entries[$];
  string where;
  int rx_num;
  int skp_ppm;
  int resends;
  int lbads;
  int earlier;
  int value;
  int seen;
  int waited;
  int dpp_bad;
  bit [2:0][31:0] payload;
  bit acked;
  int unsigned since;

  model = ports[port];
  partner = model.link;
  cut_rounds++;
  where = $sformatf("port %0d at Gen %0dx%0d, %s %s the hub, %s %0d cycles after its last symbol", port,
                    partner.gen2 ? 2 : 1, partner.x2 ? 2 : 1, cut_kind_name(kind), to_hub ? "to" : "from",
                    down ? "DOWN" : "Recovery", offset);
  if (replay) where = {where, ", on its resend"};
  if (lnh_tb_debug) $display("%0d round: %s", lnh_tb_now, where);
  edge_settle(100_000, where);
  lmp_rx_drain(entries);
  entries.delete();
  counter(port, CntNoCredit, value);
  counter(port, CntDppBad, value);
  earlier = model.ltssm.hub_recoveries;
  resends = partner.resends;
  lbads = partner.lbad_sent;

  // the target header
  egress = null;
  if (kind == CutLmp) begin
    payload = cut_lmp_payload(port);
    target = lnh_tb_lmp::make(lnh_tb_lmp::LmpVendorTest, payload);
  end else begin
    target = ports[to_hub ? port : cut_peer(port)].agent.make_to(to_hub ? cut_peer(port) : port,
                                                                  kind == CutDph ? TypeDph : TypeTp, SubData,
                                                                  kind == CutDph ? CutDppBytes : 0, '0);
    egress = to_hub ? ports[cut_peer(port)].link : partner;
    egress.watch_id = target.id();
    egress.watch_headers = 0;
    egress.watch_dpp_status = 0;
  end
  if (replay && to_hub) target.fault = FaultHeaderCrc;
  if (replay && !to_hub) partner.rx_corrupt_headers = 1;

  // a PCS word in every cycle without SKP, so that the cycle of the last symbol is known ahead
  rx_num = model.pcs.rx_num;
  skp_ppm = model.pcs.skp_ppm;
  model.pcs.word_per_cycle();
  model.pcs.skp_ppm = 0;
  model.ltssm.recovery_cycles = CutRecoveryCycles;
  model.cut_to_hub = to_hub;
  model.cut_down = down;
  model.cut_after_lbad = replay;
  model.cut_events = partner.lbad_received + partner.lrty_received;
  model.cut_offset = offset;
  model.cut_id = (!to_hub && offset <= 0) ? 0 : target.id();
  model.cut_missed = 0;
  model.cut_at = 0;
  model.cut_last_at = 0;
  model.cut_countdown = -1;
  model.cut_filled = 0;
  model.cut_armed = 1;

  if (to_hub && !replay) model.cut_fill();
  if (to_hub && kind == CutLmp) partner.lmp.send(target);
  else if (to_hub) partner.queue(target);
  else if (kind == CutLmp) begin
    reg_write(RegLmpTx, target.dw0);
    reg_write(RegLmpTx + 12'd4, target.dw1);
    reg_write(RegLmpTx + 12'd8, target.dw2);
    reg_write(RegLmpTxCtrl, 32'(port));
  end else begin
    ports[cut_peer(port)].link.queue(target);
  end

  for (waited = 0; model.cut_armed && waited < CutReachLimit; waited++) cycles(1);
  if (model.cut_armed || model.cut_missed) begin
    model.cut_armed = 0;
    model.cut_countdown = -1;
    model.pcs.rx_num = rx_num;
    model.pcs.skp_ppm = skp_ppm;
    model.ltssm.recovery_cycles = 1350;
    partner.rx_corrupt_headers = 0;
    // the hub's words toward the partner are as long as it makes them, so some offsets from the hub fall
    // between two words
    if (!to_hub && offset <= 0) begin
      cut_unreached++;
      cut_missing = {cut_missing, $sformatf(" %0d/%s/%0d%s", port, cut_kind_name(kind), offset, replay ? "r" : "")};
    end else begin
      fail($sformatf("%s: case not reached, %s", where, model.cut_missed ? "the cycle had passed when the header was seen" :
                     "the header was not seen"));
    end
    edge_settle(100_000, where);
    return;
  end
  cut_reached++;
  if (to_hub && model.cut_at != model.cut_last_at + 32'(offset)) begin
    fail($sformatf("%s: case not reached, the state was reported at %0d with the last symbol at %0d", where,
                   model.cut_at, model.cut_last_at));
  end
  if (replay && !to_hub && partner.lbad_sent == lbads) fail($sformatf("%s: case not reached, no LBAD", where));

  // back in U0, then every transfer done and every credit home
  for (waited = 0; !(model.ltssm.state == LNH_LS_U0 && partner.up) && waited < 10_000; waited++) cycles(1);
  model.pcs.rx_num = rx_num;
  model.pcs.skp_ppm = skp_ppm;
  model.ltssm.recovery_cycles = 1350;
  partner.rx_corrupt_headers = 0;
  edge_settle(100_000, where);
  acked = partner.resends == resends + int'(replay && to_hub);
  if (!acked && to_hub) cut_resent++;

  // the header once, and its DPP whole when it was sent whole after the cut. An LMP is not in the scoreboard, so
  // its resend is awaited here, and a second copy is given as long again to arrive.
  if (kind == CutLmp) begin
    since = lnh_tb_now;
    while (lnh_tb_now < since + 2 * CutLmpWait) begin
      seen = 0;
      if (to_hub) begin
        lmp_rx_drain(entries);
        foreach (entries[i]) if (entries[i].port == port && entries[i].dw[2] == target.dw2) seen++;
      end else begin
        foreach (partner.lmp.received[i]) if (partner.lmp.received[i].dw2 == target.dw2) seen++;
      end
      if (seen > 1 || (seen == 0 && lnh_tb_now >= since + CutLmpWait)) break;
      cycles(1);
    end
  end else begin
    seen = egress.watch_headers;
  end
  if (seen > 1 || (seen == 0 && !down)) begin
    fail($sformatf("%s: the %s reached its egress %0d times", where, cut_kind_name(kind), seen));
  end
  if (kind == CutDph && seen == 1 && to_hub) begin
    if (!acked && egress.watch_dpp_status != DppGood) begin
      fail($sformatf("%s: the DPH was resent with its DPP after the cut, and the DPP reached the egress with outcome %0d",
                     where, egress.watch_dpp_status));
    end
    if (acked && !down && offset > 0 && egress.watch_dpp_status != DppAbort) begin
      fail($sformatf("%s: the DPP cut off behind its acknowledged DPH reached the egress with outcome %0d, expected DPPABORT",
                     where, egress.watch_dpp_status));
    end
  end
  // a DPP cut off behind an accepted DPH counts once at the next entry to U0, and not when the link went down
  counter(port, CntDppBad, dpp_bad);
  if (kind == CutDph && to_hub && !replay) begin
    if ((down || offset <= 0) && dpp_bad != 0) begin
      fail($sformatf("%s: DPP_BAD of port %0d is %0d with no DPP cut off by a Recovery", where, port, dpp_bad));
    end else if (!down && acked && offset > 0 && dpp_bad != 1) begin
      fail($sformatf("%s: DPP_BAD of port %0d is %0d for the DPP cut off behind its accepted DPH, expected 1", where,
                     port, dpp_bad));
    end
  end
  counter(port, CntNoCredit, value);
  if (value != 0) fail($sformatf("%s: NO_CREDIT of port %0d is %0d", where, port, value));
  if (model.ltssm.hub_recoveries != earlier) begin
    fail($sformatf("%s: port %0d requested Recovery %0d times after the cut", where, port,
                   model.ltssm.hub_recoveries - earlier));
  end
  if (partner.lgood_errors != 0 || partner.lcrd_errors != 0 || partner.credit_overruns != 0) begin
    fail($sformatf("%s: the partner saw %0d LGOOD_n out of order, %0d bad LCRD_x and %0d headers without a credit",
                   where, partner.lgood_errors, partner.lcrd_errors, partner.credit_overruns));
  end
  if (egress != null) egress.watch_id = 0;
endtask

// Cut 0 is Recovery, 1 is DOWN and 2 is Recovery on the resend. With rotate each kind, direction and offset gets
// one cut, which steps with the offset, the kind, the direction and the port, so that a port still sees every cut
// at every offset and in each direction, and ports 0, 1 and 2 together run every round of the full sweep.
task automatic cut_sweep(int port, bit rotate);
  int chosen;
  for (int kind = CutTp; kind <= CutLmp; kind++) begin
    for (int to_hub = 1; to_hub >= 0; to_hub--) begin
      for (int offset = CutFirstOffset; offset <= CutLastOffset; offset++) begin
        chosen = (offset - CutFirstOffset + kind + to_hub + port) % 3;
        for (int cut = 0; cut < 3; cut++) begin
          if (!rotate || cut == chosen) cut_round(port, 1'(to_hub), kind, cut == 1, cut == 2, offset);
        end
      end
    end
  end
endtask

// port 1 at Gen 1x1, port 2 at Gen 2x1 and port 0 in the mode of +up_mode, each chosen by +cut_ports, with
// every round or with +cut_rotate one in three
task automatic test_recovery_edges();
  bit [7:0] chosen = 8'b0000_0111;
  bit rotate;
  void'($value$plusargs("cut_ports=%h", chosen));
  rotate = $test$plusargs("cut_rotate");
  start_hub(8'b1111_1101);
  rules_answers(0);
  sb.clean = 0;
  cut_rounds = 0;
  cut_reached = 0;
  cut_unreached = 0;
  cut_resent = 0;
  cut_missing = "";
  for (int port = 1; port <= 2; port++) if (chosen[port]) cut_sweep(port, rotate);
  if (chosen[0]) cut_sweep(0, rotate);
  rules_answers(1);
  for (int port = 1; port <= 2; port++) begin
    host_to(port, 1, 64);
    device_up(port, 1, 64);
  end
  wait_idle(100_000, "traffic after the rounds");
  sb.check_drained("recovery edges");
  $display("recovery edges: %0d rounds, %0d reached, %0d resent after the cut, offsets from the hub between words:%s",
           cut_rounds, cut_reached, cut_resent, cut_missing);
  for (int port = 0; port <= 2; port++) begin
    $display("port %0d: %0d credit checks, %0d advertisements checked, most credits given and spent %0d and %0d",
             port, ports[port].link.given_checks, ports[port].link.advertisements, ports[port].link.given_peak[0],
             ports[port].link.given_peak[1]);
  end
  if (cut_reached == 0) fail("no round reached its case");
endtask

// recovery edge group
initial begin
  wait (tests_go);
  case (test)
    "top_recovery_edges": begin
      test_claimed = 1'b1;
      test_recovery_edges();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
