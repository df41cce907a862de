class lnh_tb_sb;
  bit direct;
  int num_ds;
  int errors;
  string first_error;
  bit tolerate_deferrals;
  bit clean = 1;
  int whole_bytes = 64;
  int clean_aborts;

  bit [63:0] sent_words[int unsigned];
  int expect_lcw[longint];

  int expected;
  int misroutes;
  int to_controller;
  int deferred;
  int copies;
  int lmp_drops;
  int itp_drops;
  lnh_tb_itp itp;
  lnh_tb_cov cov;
  int delivered_headers;
  int late;
  int stray_deferrals;
  int dpp_good;
  int dpp_caught;
  int dpp_aborts;
  int dpp_lost;
  longint good_bytes;
  int unsigned first_good_at;
  int unsigned last_good_at;

  function new();
    itp = new(this);
    cov = new();
  endfunction

  function void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", lnh_tb_now, text);
  endfunction

  function longint key(int egress, int unsigned id);
    return (longint'(egress) << 32) | longint'(id);
  endfunction

  function void expect_at(int ingress, int egress, lnh_tb_packet packet, int lcw_bits);
    lnh_ref_expect(ingress, egress, packet.cls, packet.id());
    expect_lcw[key(egress, packet.id())] = lcw_bits;
    expected++;
  endfunction

  function void sent(int ingress, lnh_tb_packet packet);
    int decision;
    int egress;
    int copy;
    int lcw_bits;
    sent_words[packet.id()] = {packet.dw1, packet.dw0};
    if (direct) begin
      expect_at(ingress, ingress == 0 ? 1 : 0, packet, 0);
      return;
    end
    decision = lnh_ref_route(ingress, packet.dw0, packet.dw1, egress, copy, lcw_bits);
    case (decision)
      RouteForward: expect_at(ingress, egress, packet, 0);
      RouteController: begin
        to_controller++;
        cov.to_controller(packet);
        expect_at(ingress, ControllerPort, packet, 0);
      end
      RouteMisroute: misroutes++;
      RouteDefer: begin
        deferred++;
        cov.deferred(packet, lcw_bits);
        expect_at(ingress, 0, packet, lcw_bits);
        if (copy != 0) begin
          copies++;
          expect_at(ingress, copy, packet, lcw_bits);
        end
      end
      RouteLmpDrop: lmp_drops++;
      RouteItpDrop: itp_drops++;
      RouteItp: itp.host_sent(packet);
      default: error($sformatf("reference model returned route %0d", decision));
    endcase
  endfunction

  function void delivered(int egress, lnh_tb_packet packet);
    int result;
    int ingress;
    longint slot;
    int bits;
    if (packet.kind() == TypeItp) begin
      itp.delivered(egress, packet);
      return;
    end
    result = lnh_ref_deliver(egress, packet.cls, packet.id(), ingress);
    case (result)
      DeliverOk: begin
        delivered_headers++;
        cov.delivered(ingress, egress, packet);
      end
      DeliverLate: late++;
      DeliverUnknown: begin
        if (tolerate_deferrals && packet.df && egress == 0) stray_deferrals++;
        else error($sformatf("port %0d received header %08h that was not expected there", egress, packet.id()));
        return;
      end
      DeliverDuplicate: error($sformatf("port %0d received header %08h twice", egress, packet.id()));
      DeliverReorder: error($sformatf("port %0d received header %08h ahead of an earlier header of its class from port %0d",
                                      egress, packet.id(), ingress));
      default: error($sformatf("reference model returned delivery %0d", result));
    endcase

    if (sent_words.exists(packet.id()) && sent_words[packet.id()] != {packet.dw1, packet.dw0}) begin
      error($sformatf("port %0d received header %08h with dw0 %08h dw1 %08h changed", egress, packet.id(), packet.dw0,
                      packet.dw1));
    end
    slot = key(egress, packet.id());
    if (expect_lcw.exists(slot)) begin
      bits = expect_lcw[slot];
      if (tolerate_deferrals && packet.df && !bits[10]) begin
        stray_deferrals++;
      end else if (packet.df != bits[10]) begin
        error($sformatf("port %0d received header %08h with DF %0d, expected %0d", egress, packet.id(), packet.df,
                        bits[10]));
      end else if (egress == 0 && bits[10] && packet.depth != 3'(bits[8:6])) begin
        error($sformatf("deferred header %08h carries Hub Depth %0d, expected %0d", packet.id(), packet.depth,
                        bits[8:6]));
      end
    end
  endfunction

  function void dpp(int egress, lnh_tb_packet packet);
    int length;
    if (packet.dpp_status != DppGood) begin
      if (lnh_tb_debug) begin
        int first_diff = -1;
        foreach (packet.data[i]) if (first_diff < 0 && packet.data[i] != lnh_tb_payload(packet.id(), i)) first_diff = i;
        $display("%0d port %0d DPP of %08h status %0d, %0d bytes, header says %0d, first difference at %0d",
                 lnh_tb_now, egress, packet.id(), packet.dpp_status, packet.data.size(), packet.dw1[26:16], first_diff);
      end
      if (packet.dpp_status == DppLost) dpp_lost++;
      else dpp_caught++;
      if (packet.dpp_status == DppAbort) dpp_aborts++;
      if (clean) begin
        clean_aborts++;
        if (int'(packet.dw1[26:16]) <= whole_bytes) begin
          error($sformatf("port %0d received the DPP of %08h (%0d bytes, stored whole before its DPH may leave) with outcome %0d on clean links",
                          egress, packet.id(), packet.dw1[26:16], packet.dpp_status));
        end
      end
      return;
    end
    length = int'(packet.dw1[26:16]);
    if (packet.data.size() != length) begin
      error($sformatf("port %0d received DPP of %08h with %0d bytes and a good CRC-32, header says %0d", egress,
                      packet.id(), packet.data.size(), length));
      return;
    end
    foreach (packet.data[i]) begin
      if (packet.data[i] != lnh_tb_payload(packet.id(), i)) begin
        error($sformatf("port %0d received DPP of %08h with byte %0d changed under a good CRC-32", egress,
                        packet.id(), i));
        return;
      end
    end
    dpp_good++;
    good_bytes += longint'(length);
    if (first_good_at == 0) first_good_at = lnh_tb_now;
    last_good_at = lnh_tb_now;
  endfunction

  function void ingress_lost(int ingress, lnh_tb_packet packet);
    lnh_ref_forget(packet.id());
  endfunction

  function void egress_down(int egress);
    if (direct) return;
    lnh_ref_flush(egress);
    if (egress == 0) for (int p = 1; p <= num_ds; p++) lnh_ref_flush(p);
  endfunction

  function void flush_all();
    for (int p = 0; p <= num_ds; p++) lnh_ref_flush(p);
    lnh_ref_flush(ControllerPort);
  endfunction

  function int pending_total();
    int total;
    total = 0;
    for (int p = 0; p <= num_ds; p++) total += lnh_ref_pending(p);
    return total + lnh_ref_pending(ControllerPort);
  endfunction

  function void check_drained(string where);
    for (int p = 0; p <= num_ds; p++) begin
      if (lnh_ref_pending(p) != 0) begin
        error($sformatf("%s: %0d headers never reached port %0d, oldest %08h", where, lnh_ref_pending(p), p,
                        lnh_ref_oldest(p)));
      end
    end
    if (lnh_ref_pending(ControllerPort) != 0) begin
      error($sformatf("%s: %0d headers never reached the controller", where, lnh_ref_pending(ControllerPort)));
    end
  endfunction
endclass
