class lnh_tb_port;
  int index;
  lnh_tb_ltssm ltssm;
  lnh_tb_pcs pcs;
  lnh_tb_link link;
  lnh_tb_agent agent;
  lnh_tb_sb sb;
  bit hub_side;
  int sent_outside_u0;
  int unsigned last_header_in_at;
  int unsigned first_header_out_at;
  int unsigned tagged_in_at;
  bit ref_configured;

  function new(int port_index, bit is_host, lnh_tb_sb board, longint unsigned seed, bit behind_hub);
    index = port_index;
    sb = board;
    hub_side = behind_hub;
    ltssm = new();
    pcs = new(seed);
    link = new(port_index, is_host ? "host" : $sformatf("device %0d", port_index));
    link.sb = board;
    if (board != null) board.cov.links[port_index] = link;
    link.ltssm = ltssm;
    link.lmp.sb = board;
    link.lpm.sb = board;
    link.lpm.ltssm = ltssm;
    ltssm.pm = link.lpm;
    agent = new(port_index, is_host, link, board);
    link.agent = agent;
  endfunction

  function void set_speed(bit gen2);
    ltssm.gen2 = gen2;
    link.gen2 = gen2;
    pcs.set_speed(gen2);
  endfunction

  function void notify(lnh_link_state_e old, lnh_link_state_e state);
    if (sb != null) sb.cov.link_state(index, old, state);
    if (old == LNH_LS_U0) pcs.flush();
    link.link_state(old, state);
    if (hub_side) begin
      lnh_ref_port(index, int'(state), int'(ltssm.gen2));
      if (link.lmp.enabled) lnh_ref_configured(index, int'(link.lmp.hub_configured));
      ref_configured = link.lmp.hub_configured;
      if (state == LNH_LS_DOWN || state == LNH_LS_POLLING) sb.egress_down(index);
    end
  endfunction

  function void advance(lnh_link_req_e request);
    lnh_link_state_e old;
    link.lpm.cycle(request);
    if (ltssm.step(request, old)) notify(old, ltssm.state);
    link.cycle();
    if (hub_side && link.lmp.enabled && link.lmp.hub_configured != ref_configured) begin
      ref_configured = link.lmp.hub_configured;
      lnh_ref_configured(index, int'(ref_configured));
    end
  endfunction

  function lnh_rx_sym_t rx_word();
    lnh_rx_sym_t word;
    if (ltssm.state != LNH_LS_U0) return '0;
    word = pcs.rx_word(link.txq);
    while (pcs.marks.size() != 0) begin
      bit [4:0] mark;
      mark = pcs.marks.pop_front();
      if (mark == MarkTagged) begin
        tagged_in_at = lnh_tb_now;
        continue;
      end
      last_header_in_at = lnh_tb_now;
      link.header_in(int'(mark) - 1, link.receiving());
    end
    return word;
  endfunction

  function lnh_link_status_t status();
    lnh_link_status_t value;
    value.state = ltssm.state;
    value.speed = ltssm.gen2 ? LNH_GEN2 : LNH_GEN1;
    return value;
  endfunction

  function void take(lnh_sym_word_t word, int count);
    if (ltssm.state != LNH_LS_U0) begin
      sent_outside_u0++;
      if (sent_outside_u0 == 1) begin
        sb.error($sformatf("hub sent a word to port %0d in link state %s", index, ltssm.state.name()));
      end
      return;
    end
    for (int lane = 0; lane < count && lane < LNH_LANES; lane++) begin
      if (word.kind[lane] == LNH_K_SKP) begin
        sb.error($sformatf("hub sent SKP to port %0d", index));
        continue;
      end
      if (first_header_out_at == 0 && (word.kind[lane] == LNH_K_SHP || word.kind[lane] == LNH_K_DPHP)) begin
        first_header_out_at = lnh_tb_now;
      end
      link.rx_sym(pcs.tx_symbol('{kind: word.kind[lane], data: word.data[lane], mark: 5'd0}));
    end
  endfunction
endclass
