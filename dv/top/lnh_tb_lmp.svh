class lnh_tb_lmp;
  localparam int LmpSetLink = 1;
  localparam int LmpU2Timeout = 2;
  localparam int LmpVendorTest = 3;
  localparam int LmpCapability = 4;
  localparam int LmpConfiguration = 5;
  localparam int LmpResponse = 6;
  localparam int LmpPtm = 7;

  int port;
  string name;
  bit enabled;
  bit facing_hub_ds;
  lnh_tb_sb sb;

  // exchange state since the last entry to U0 from Polling
  bit cap_sent;
  bit cap_seen;
  bit cfg_sent;
  bit cfg_seen;
  bit rsp_sent;
  bit rsp_seen;
  bit configured;
  bit hub_configured;
  int unsigned configured_at;
  lnh_tb_packet rsp_packet;
  lnh_tb_packet queue[$];
  int unsigned ready_at[$];

  // payload the hub must send, dw0 bits 31:9, dw1 and dw2, per subtype
  bit [2:0][31:0] hub_payload[int];

  // faults, each acting on the next lmp of a subtype the partner sends
  int delay_cycles[int];
  bit withhold[int];
  int corrupt[int];
  int lose[int];

  // records
  lnh_tb_packet received[$];
  int hub_lmps;
  int sent;
  int order_errors;
  int early_headers;

  function new(int port_index, string link_name);
    port = port_index;
    name = link_name;
    facing_hub_ds = port_index != 0;
    hub_payload[LmpCapability] = '0;
    hub_payload[LmpConfiguration] = '0;
    hub_payload[LmpResponse] = '0;
  endfunction

  function void error(string text);
    order_errors++;
    if (sb != null) sb.error($sformatf("%s lmp: %s", name, text));
  endfunction

  static function bit is_lmp(lnh_tb_packet packet);
    return packet.kind() == TypeLmp;
  endfunction

  static function lnh_tb_packet make(int subtype, bit [2:0][31:0] payload);
    lnh_tb_packet packet;
    packet = new();
    packet.dw0 = {payload[0][31:9], 4'(subtype), TypeLmp};
    packet.dw1 = payload[1];
    packet.dw2 = payload[2];
    packet.cls = 0;
    return packet;
  endfunction

  function bit [2:0][31:0] own_payload(int subtype);
    bit [2:0][31:0] payload;
    payload[0] = {port[7:0], 8'(subtype), 16'h4c00};
    payload[1] = 32'h5a00_0000 | 32'(port);
    payload[2] = 32'hc0de_0000 | 32'(subtype);
    return payload;
  endfunction

  // exchange

  function void restart();
    cap_sent = 0;
    cap_seen = 0;
    cfg_sent = 0;
    cfg_seen = 0;
    rsp_sent = 0;
    rsp_seen = 0;
    configured = 0;
    hub_configured = 0;
    rsp_packet = null;
    queue.delete();
    ready_at.delete();
    received.delete();
  endfunction

  function void link_down();
    restart();
  endfunction

  function void trained();
    restart();
    if (!enabled) return;
    send_own(LmpCapability);
  endfunction

  function void send_own(int subtype);
    lnh_tb_packet packet;
    if (withhold.exists(subtype) && withhold[subtype]) begin
      withhold[subtype] = 0;
      return;
    end
    packet = make(subtype, own_payload(subtype));
    if (corrupt.exists(subtype) && corrupt[subtype] > 0) begin
      corrupt[subtype]--;
      packet.fault = FaultHeaderCrc;
    end else if (lose.exists(subtype) && lose[subtype] > 0) begin
      lose[subtype]--;
      packet.fault = FaultStartSet;
    end
    send(packet, delay_cycles.exists(subtype) ? delay_cycles[subtype] : 0);
    if (delay_cycles.exists(subtype)) delay_cycles.delete(subtype);
  endfunction

  function void send(lnh_tb_packet packet, int delay = 0);
    queue.push_back(packet);
    ready_at.push_back(lnh_tb_now + 32'(delay));
  endfunction

  function lnh_tb_packet next_ready();
    if (queue.size() == 0 || ready_at[0] > lnh_tb_now) return null;
    return queue[0];
  endfunction

  // the link took the head of the queue
  function void taken(lnh_tb_packet packet);
    void'(queue.pop_front());
    void'(ready_at.pop_front());
    sent++;
    case (int'(packet.dw0[8:5]))
      LmpCapability: cap_sent = 1;
      LmpConfiguration: cfg_sent = 1;
      LmpResponse: begin
        rsp_sent = 1;
        rsp_packet = packet;
        if (facing_hub_ds) hub_configured = 1;
      end
      default: ;
    endcase
  endfunction

  // the hub acknowledged a header of ours
  function void acknowledged(lnh_tb_packet packet);
    if (packet == rsp_packet && facing_hub_ds && !configured) begin
      configured = 1;
      configured_at = lnh_tb_now;
    end
  endfunction

  function bit may_send_traffic();
    return !enabled || configured;
  endfunction

  function void check_payload(lnh_tb_packet packet, int subtype);
    bit [2:0][31:0] want;
    want = hub_payload[subtype];
    if (packet.dw0[31:9] != want[0][31:9] || packet.dw1 != want[1] || packet.dw2 != want[2]) begin
      error($sformatf("subtype %0d from the hub carries %06h %08h %08h, payload registers hold %06h %08h %08h",
                      subtype, packet.dw0[31:9], packet.dw1, packet.dw2, want[0][31:9], want[1], want[2]));
    end
  endfunction

  // an lmp from the hub, already acknowledged by the link
  function void receive(lnh_tb_packet packet);
    int subtype;
    subtype = int'(packet.dw0[8:5]);
    hub_lmps++;
    received.push_back(packet);
    if (lnh_tb_debug) $display("%0d %s got lmp subtype %0d", lnh_tb_now, name, subtype);
    if (!enabled) return;
    case (subtype)
      LmpCapability: begin
        if (cap_seen) error("second Port Capability from the hub");
        cap_seen = 1;
        check_payload(packet, subtype);
        if (!facing_hub_ds && !cfg_sent) send_own(LmpConfiguration);
      end
      LmpConfiguration: begin
        if (!facing_hub_ds) error("Port Configuration from the upstream port");
        else if (!cap_seen) error("Port Configuration from the hub ahead of its Port Capability");
        else if (!cap_sent) error("Port Configuration from the hub before the partner sent Port Capability");
        else if (cfg_seen) error("second Port Configuration from the hub");
        cfg_seen = 1;
        check_payload(packet, subtype);
        if (facing_hub_ds && !rsp_sent) send_own(LmpResponse);
      end
      LmpResponse: begin
        if (facing_hub_ds) error("Port Configuration Response from a downstream port");
        else if (!cfg_sent) error("Port Configuration Response without a Port Configuration outstanding");
        else if (rsp_seen) error("second Port Configuration Response from the hub");
        rsp_seen = 1;
        check_payload(packet, subtype);
        if (!facing_hub_ds && !configured) begin
          configured = 1;
          hub_configured = 1;
          configured_at = lnh_tb_now;
        end
      end
      default: ;
    endcase
  endfunction

  // a TP, DPH or ITP from the hub
  function void traffic_seen(lnh_tb_packet packet);
    if (!enabled) return;
    if (facing_hub_ds ? !rsp_sent : !rsp_seen) begin
      early_headers++;
      if (sb != null) begin
        sb.error($sformatf("%s received header %08h from the hub before the port was configured", name,
                           packet.id()));
      end
    end
  endfunction
endclass
