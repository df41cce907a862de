// A PCS that runs at the limits of the rate rules. Toward the partner tx_ready_i is set as often as the rule
// of at most ceil(n*R) in any n cycles allows, between random stalls. Toward the hub it spends the 16-symbol
// margin inside each DPP on SKP lanes and empty cycles, often in one burst, and it delivers a word in every
// cycle for random stretches. The rule inside a DPP is checked exactly on what was delivered.
class lnh_tb_pcs_limit extends lnh_tb_pcs;

  // egress pacing
  int ready_level;
  int stall_ppm;
  int stall_max = 400;
  int stall_left;
  int stalls;
  longint stall_cycles;
  int longest_stall;

  // ingress stretches at a word per cycle
  int wire_ppm;
  int wire_left;
  int wire_stretches;

  // margin inside a DPP, in symbols times den
  int burst_pct = 60;
  int gap_pct = 30;
  int reserve_symbols = 4;
  bit in_dpp;
  bit dpp_closing;
  bit dpp_done;
  int dpp_symbols;
  int dpp_left;
  int burst_at;
  bit bursting;
  longint excess;
  longint excess_peak;
  int cycle_symbols;
  int dpps;
  int dpp_skips;
  int skips_total;
  int skips_most;
  int gaps_total;
  int rule_breaks;
  int unsigned first_break_at;

  // link commands toward the hub, printed with +debug
  string name;
  int command_bytes = -1;
  bit [15:0] command;

  function new(longint unsigned seed);
    super.new(seed);
  endfunction

  // between two words the delivered symbols fall up to a word behind the rate line, so that much stays in reserve
  virtual function void set_mode(int port, bit gen2, bit x2);
    super.set_mode(port, gen2, x2);
    reserve_symbols = lanes;
  endfunction

  // the partner drops what it was sending when the link leaves U0
  virtual function void flush();
    super.flush();
    in_dpp = 0;
    bursting = 0;
    command_bytes = -1;
  endfunction

  virtual function bit tx_ready();
    bit ready;
    if (stall_left == 0 && rng.chance_ppm(stall_ppm)) begin
      stall_left = 1 + rng.below(stall_max);
      stalls++;
      if (stall_left > longest_stall) longest_stall = stall_left;
    end
    ready = stall_left == 0 && ready_level < tx_num && !(backpressure_pct > 0 && rng.below(100) < backpressure_pct);
    if (stall_left > 0) begin
      stall_left--;
      stall_cycles++;
    end
    ready_level += (ready ? den : 0) - tx_num;
    if (ready_level < 0) ready_level = 0;
    return ready;
  endfunction

  // Room for one more SKP lane or empty cycle, with left lanes of this word still to come. The margin must
  // also cover the accumulator's pacing and the last word of the DPP, which carries fewer DPP symbols when the
  // DPP ends inside it.
  function bit may_skip(int left);
    longint after;
    int symbols;
    int last;
    int tail;
    if (dpp_left <= left) begin
      symbols = cycle_symbols + dpp_left;
      tail = 0;
    end else begin
      symbols = cycle_symbols + left;
      last = (dpp_left - left) % lanes;
      tail = last == 0 ? 0 : lanes - last;
    end
    after = excess + longint'(den) * symbols - longint'(lanes) * tx_num;
    return after - excess_peak + 17 * longint'(den) > longint'(reserve_symbols + tail) * den;
  endfunction

  function void dpp_open(ref lnh_tb_sym_t source[$]);
    int index;
    index = 0;
    while (index < source.size() && !(source[index].kind inside {LNH_K_END, LNH_K_EDB})) index++;
    while (index < source.size() && source[index].kind != LNH_K_EPF) index++;
    dpp_left = index + 1;
    in_dpp = 1;
    dpp_closing = 0;
    dpp_done = 0;
    dpp_symbols = 0;
    excess = 0;
    excess_peak = 0;
    dpp_skips = 0;
    bursting = 0;
    burst_at = rng.below(100) < burst_pct ? rng.below(200) : -1;
    dpps++;
  endfunction

  // D(t) - D(s) >= floor(L (t - s) R) - 16 for every window inside the DPP, L symbols a word, which is
  // den (D(t) - D(s) + 17) > L tx_num (t - s)
  function void dpp_account();
    longint after;
    if (!in_dpp) return;
    after = excess + longint'(den) * cycle_symbols - longint'(lanes) * tx_num;
    if (after - excess_peak <= -17 * longint'(den)) begin
      if (rule_breaks == 0) first_break_at = lnh_tb_now;
      rule_breaks++;
    end
    if (after > excess_peak) excess_peak = after;
    excess = after;
    if (dpp_done) begin
      in_dpp = 0;
      if (dpp_skips > skips_most) skips_most = dpp_skips;
    end
  endfunction

  function void pop_symbol(ref lnh_tb_sym_t source[$], output lnh_tb_sym_t sym);
    sym = rx_symbol(source);
    if (lnh_tb_debug) begin
      if (sym.kind == LNH_K_SLC) command_bytes = 0;
      else if (command_bytes >= 0 && sym.kind == LNH_K_DATA) begin
        command[8*command_bytes+:8] = sym.data;
        command_bytes++;
        if (command_bytes == 2) begin
          $display("%0d %s sent command %03h", lnh_tb_now, name, command[10:0]);
          command_bytes = -1;
        end
      end
    end
    if (in_dpp && !dpp_done) begin
      cycle_symbols++;
      dpp_symbols++;
      dpp_left--;
      if (sym.kind == LNH_K_END || sym.kind == LNH_K_EDB) dpp_closing = 1;
      else if (dpp_closing && sym.kind == LNH_K_EPF) dpp_done = 1;
      if (burst_at >= 0 && dpp_symbols == burst_at + 4) bursting = 1;
    end
  endfunction

  virtual function lnh_up_rx_sym_t rx_word(ref lnh_tb_sym_t source[$]);
    lnh_up_rx_sym_t word;
    bit gap;
    word = '0;
    cycle_symbols = 0;

    if (wire_left == 0 && rng.chance_ppm(wire_ppm)) begin
      wire_left = 100 + rng.below(1400);
      wire_stretches++;
    end
    rx_num = wire_left > 0 ? den : tx_num;
    if (wire_left > 0) wire_left--;

    rx_acc += rx_num;
    if (rx_acc < den) begin
      dpp_account();
      return word;
    end
    rx_acc -= den;
    if (source.size() == 0 && !in_dpp) begin
      if (rng.chance_ppm(skp_ppm * 4)) begin
        word.valid = 1'b1;
        for (int lane = 0; lane < lanes; lane++) word.word.kind[lane] = LNH_K_SKP;
      end
      return word;
    end

    // an empty cycle spends a word of symbols of the margin at once
    if (in_dpp && !dpp_done && bursting) begin
      gap = rng.below(100) < gap_pct && may_skip(0);
      if (gap) begin
        dpp_skips += lanes;
        skips_total += lanes;
        gaps_total++;
        dpp_account();
        return word;
      end
    end

    word.valid = 1'b1;
    for (int lane = 0; lane < lanes; lane++) begin
      lnh_tb_sym_t sym;
      bit skip;
      if (source.size() != 0 && !in_dpp && source[0].kind == LNH_K_SDP) dpp_open(source);
      if (in_dpp && !dpp_done && source.size() != 0) begin
        skip = (bursting || rng.chance_ppm(skp_ppm)) && may_skip(lanes - 1 - lane);
        if (bursting && !skip) bursting = 0;
        if (skip) begin
          dpp_skips++;
          skips_total++;
        end
      end else begin
        skip = source.size() == 0 || rng.chance_ppm(skp_ppm);
      end
      if (skip) begin
        sym = '{kind: LNH_K_SKP, data: 8'h00, mark: 5'd0};
      end else begin
        pop_symbol(source, sym);
      end
      word.word.data[lane] = sym.data;
      word.word.kind[lane] = sym.kind;
    end
    dpp_account();
    return word;
  endfunction
endclass
