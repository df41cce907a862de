class lnh_tb_itp_record;
  lnh_tb_packet packet;
  int targets;
  int unsigned sent_at;
endclass

// ITP copies at the device models, checked against the reference model's targets and Correction window
class lnh_tb_itp;
  lnh_tb_sb sb;
  int num_ds;

  // exact on clean links: every target gets its copy or a counted miss, and the window uses the accepted transmission
  bit exact = 1;
  int unsigned unit = 32'h0001_0000;

  lnh_tb_itp_record records[int unsigned];
  int unsigned expected[MaxPorts][$];
  int unsigned first_start[longint];
  int first_corr[longint];
  bit first_dl[longint];
  bit delivered_ids[longint];
  int missed[MaxPorts];
  int received[MaxPorts];

  // statistics
  int sent;
  int dropped;
  int copies;
  int resent_copies;
  int saturated;
  int windows;
  int residence_least = -1;
  int residence_most;

  function new(lnh_tb_sb board);
    sb = board;
  endfunction

  function longint key(int port, int unsigned id);
    return (longint'(port) << 32) | longint'(id);
  endfunction

  function void set_unit(int unsigned value);
    unit = value;
    lnh_ref_itp_unit(value);
  endfunction

  function void host_sent(lnh_tb_packet packet);
    lnh_tb_itp_record record;
    record = new();
    record.packet = packet;
    record.targets = lnh_ref_itp_targets(0);
    record.sent_at = lnh_tb_now;
    records[packet.id()] = record;
    lnh_ref_itp_supersede(-1);
    sb.cov.itp_sent();
    for (int p = 1; p <= num_ds; p++) begin
      if (record.targets[p]) begin
        expected[p].push_back(packet.id());
        lnh_ref_expect_itp(p, packet.id());
      end
    end
    sent++;
  endfunction

  // every header start seen by a device model, before its own checks, so that a copy rejected there still
  // fixes the time and Correction of its first transmission
  function void seen(int port, bit [31:0] words[4], int unsigned start_at);
    bit [15:0] lcw;
    longint slot;
    if (words[0][4:0] != TypeItp) return;
    lcw = words[3][31:16];
    if (words[3][15:0] != 16'(lnh_ref_crc16(words[0], words[1], words[2])) || !lnh_tb_lc_ok(lcw)) return;
    slot = key(port, words[2]);
    if (first_start.exists(slot)) return;
    first_start[slot] = start_at;
    first_corr[slot] = int'(words[1][20:8]);
    first_dl[slot] = lcw[9];
  endfunction

  function void delivered(int port, lnh_tb_packet packet);
    lnh_tb_itp_record record;
    lnh_tb_packet source;
    longint slot;
    int found;
    int corr;
    int low;
    int high;
    int residence;
    int result;
    int ingress;
    int unsigned in_at;

    received[port]++;
    if (!records.exists(packet.id())) begin
      sb.error($sformatf("port %0d received ITP %08h that the host never sent", port, packet.id()));
      return;
    end
    record = records[packet.id()];
    source = record.packet;
    slot = key(port, packet.id());
    if (port == 0) begin
      sb.error($sformatf("ITP %08h came back to the host", packet.id()));
      return;
    end
    if (delivered_ids.exists(slot)) begin
      sb.error($sformatf("port %0d received ITP %08h twice", port, packet.id()));
      return;
    end
    delivered_ids[slot] = 1;
    copies++;
    sb.cov.itp_copy(port);

    // in order with the host's Type 1 headers to the port, and every ITP skipped before it is a miss
    result = lnh_ref_deliver(port, 0, packet.id(), ingress);
    case (result)
      DeliverOk: ;
      DeliverUnknown: begin
        if (exact) sb.error($sformatf("port %0d received ITP %08h, not eligible when it arrived (targets %02h)", port,
                                      packet.id(), record.targets));
      end
      DeliverReorder: sb.error($sformatf("port %0d received ITP %08h ahead of an earlier Type 1 header from the host",
                                         port, packet.id()));
      default: sb.error($sformatf("port %0d received ITP %08h after a header the host sent after it", port,
                                  packet.id()));
    endcase
    found = -1;
    foreach (expected[port][i]) if (found < 0 && expected[port][i] == packet.id()) found = i;
    if (found >= 0) begin
      missed[port] += found;
      if (found > 0) sb.cov.itp_event(lnh_tb_cov::ItpReplaced);
      repeat (found + 1) void'(expected[port].pop_front());
    end

    // fields other than Correction as received
    if (packet.dw0 != source.dw0 || (packet.dw1 & ~32'h001f_ff00) != (source.dw1 & ~32'h001f_ff00)) begin
      sb.error($sformatf("port %0d received ITP %08h with dw0 %08h dw1 %08h, sent %08h %08h", port, packet.id(),
                         packet.dw0, packet.dw1, source.dw0, source.dw1));
    end
    if (packet.df) sb.error($sformatf("port %0d received ITP %08h with DF set", port, packet.id()));

    if (!first_start.exists(slot)) begin
      sb.error($sformatf("port %0d: no transmission of ITP %08h was seen before it was accepted", port, packet.id()));
      return;
    end
    corr = int'(packet.dw1[20:8]);
    if (first_start[slot] != packet.start_at) begin
      resent_copies++;
      if (!packet.dl) sb.error($sformatf("port %0d: resent ITP %08h without DL", port, packet.id()));
      if (corr != first_corr[slot]) begin
        sb.error($sformatf("port %0d: resent ITP %08h carries Correction %04h, first transmission %04h", port,
                           packet.id(), corr, first_corr[slot]));
      end
    end
    if (exact && first_dl[slot] != source.dl) begin
      sb.error($sformatf("port %0d: first transmission of ITP %08h has DL %0d, received with DL %0d", port,
                         packet.id(), first_dl[slot], source.dl));
    end
    if (!exact && source.dl && !packet.dl) begin
      sb.error($sformatf("port %0d: ITP %08h received with DL set, copy without", port, packet.id()));
    end

    // Correction from the accepted transmission at the host on clean links, bounded from the first otherwise
    if (source.in_at.size() == 0) begin
      sb.error($sformatf("ITP %08h: its last symbol was never seen entering the hub", packet.id()));
      return;
    end
    in_at = exact ? source.in_at[$] : source.in_at[0];
    residence = int'(first_start[slot] - in_at);
    if (residence < residence_least || residence_least < 0) residence_least = residence;
    if (residence > residence_most) residence_most = residence;
    if (lnh_ref_itp_window(32'(source.dw1[20:8]), residence, low, high) != 0) begin
      sb.error($sformatf("port %0d: ITP %08h stayed %0d cycles, past the counter's range", port, packet.id(),
                         residence));
    end
    if (!exact) low = int'(source.dw1[20:8]);
    windows++;
    if (first_corr[slot] == 'h1fff) begin
      saturated++;
      sb.cov.itp_event(lnh_tb_cov::ItpSaturated);
    end
    if (first_corr[slot] < low || first_corr[slot] > high) begin
      sb.error($sformatf("port %0d: ITP %08h left with Correction %04h after %0d cycles, received %04h, allowed %04h to %04h at ITP_UNIT %06h",
                         port, packet.id(), first_corr[slot], residence, source.dw1[20:8], low, high, unit));
    end
  endfunction

  // at the end of a phase every target has its copy or a miss that the hub counted
  function int pending(int port);
    return expected[port].size();
  endfunction

  function void forget_pending();
    for (int p = 0; p < MaxPorts; p++) begin
      foreach (expected[p][i]) lnh_ref_forget(expected[p][i]);
      expected[p].delete();
    end
  endfunction
endclass
