// pool and header store errors under traffic, and errors past the end of a stored DPP

localparam int LoadSnapshot = 0;
localparam int LoadScan = 1;
localparam int LoadFlip = 2;
localparam longint LoadStoreBank = 100;

event load_go;
int load_op;
int load_done;
logic [511:0] load_shadow[longint];
logic [511:0] load_changed[longint];
longint load_flip_slot[$];
int load_flip_bit[$];
int load_flip_bits[$];

// what the flips reached, by header id
bit load_hit_header[int unsigned];
bit load_hit_dpp[int unsigned];
int load_single;
int load_double;
int load_store_double;
int load_unnamed;
int load_aborts[MaxPorts];
bit load_watch_on;
lnh_tb_packet load_watch[MaxPorts];

function automatic void load_visit(longint slot, logic [511:0] word);
  if (load_op == LoadSnapshot) load_shadow[slot] = word;
  else if (load_op == LoadScan && (!load_shadow.exists(slot) || load_shadow[slot] != word)) load_changed[slot] = word;
endfunction

`ifdef LNH_GLS
always @(load_go) begin
  fail("the RAM backdoor of the ECC load tests does not exist in the netlist");
  load_done += int'(Cfg.pool_banks) + 1;
end
`else
for (genvar b = 0; b < int'(Cfg.pool_banks); b++) begin : g_load_pool
  always @(load_go) begin
    if (load_op == LoadFlip) begin
      foreach (load_flip_slot[i]) begin
        if (load_flip_slot[i] >> 32 == longint'(b)) begin
          for (int k = 0; k < load_flip_bits[i]; k++) begin
            dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.flip_bit(int'(load_flip_slot[i][31:0]), load_flip_bit[i] + 2 * k);
          end
        end
      end
    end else begin
      for (int a = 0; a < $size(dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.g_array.mem); a++) begin
        load_visit((longint'(b) << 32) | longint'(a), 512'(dut.u_hub.u_buf.g_bank[b].u_bank.u_ram.g_array.mem[a]));
      end
    end
    load_done++;
  end
end

always @(load_go) begin
  if (load_op == LoadFlip) begin
    foreach (load_flip_slot[i]) begin
      if (load_flip_slot[i] >> 32 == LoadStoreBank) begin
        for (int k = 0; k < load_flip_bits[i]; k++) begin
          dut.u_hub.u_buf.u_hstore.u_ram.flip_bit(int'(load_flip_slot[i][31:0]), load_flip_bit[i] + 2 * k);
        end
      end
    end
  end else begin
    for (int a = 0; a < $size(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem); a++) begin
      load_visit((LoadStoreBank << 32) | longint'(a), 512'(dut.u_hub.u_buf.u_hstore.u_ram.g_array.mem[a]));
    end
  end
  load_done++;
end
`endif

task automatic load_backdoor(int op);
  load_op = op;
  if (op == LoadSnapshot) load_shadow.delete();
  if (op == LoadScan) load_changed.delete();
  load_done = 0;
  ->load_go;
  wait (load_done == int'(Cfg.pool_banks) + 1);
  if (op == LoadFlip) begin
    load_flip_slot.delete();
    load_flip_bit.delete();
    load_flip_bits.delete();
  end
endtask

// codeword w of a RAM word sits in bits 72w to 72w+71 with its data in the low 64 bits
function automatic logic [63:0] load_data(logic [511:0] word, int codeword);
  return word[72*codeword+:64];
endfunction

// the header in a header store word, found as DW0 to DW2 in a row anywhere in the padded entry
function automatic int unsigned load_header_of(logic [511:0] word);
  logic [127:0] entry;
  logic [95:0] window;
  entry = {load_data(word, 1), load_data(word, 0)};
  for (int offset = 0; offset <= 32; offset++) begin
    window = entry[offset+:96];
    if (window[95:64] != 0 && sb.sent_words.exists(window[95:64]) && sb.sent_words[window[95:64]] == window[63:0]) begin
      return window[95:64];
    end
  end
  return 0;
endfunction

function automatic int load_dpp_length(int unsigned id);
  bit [63:0] words;
  if (id == 0 || !sb.sent_words.exists(id)) return -1;
  words = sb.sent_words[id];
  if (words[4:0] != TypeDph) return -1;
  return int'(words[58:48]);
endfunction

// the bytes of line `line` of the DPP of `id`, in either byte order inside a codeword
function automatic bit load_line_matches(logic [511:0] word, int unsigned id, int line);
  int length;
  int bytes;
  bit little;
  bit big;
  length = load_dpp_length(id);
  if (length <= 32 * line) return 0;
  bytes = length - 32 * line > 32 ? 32 : length - 32 * line;
  little = 1;
  big = 1;
  for (int j = 0; j < bytes; j++) begin
    byte unsigned expected;
    expected = lnh_tb_payload(id, 32 * line + j);
    if (word[72*(j/8)+8*(j%8)+:8] != expected) little = 0;
    if (word[72*(j/8)+8*(7-j%8)+:8] != expected) big = 0;
  end
  return little || big;
endfunction

// a pool word belongs to the DPP named by its slot's header store entry, or failing that to any DP sent
// whose bytes it holds, at least eight of them so that a short tail is not taken for another DPP
function automatic int unsigned load_dpp_of(longint slot, logic [511:0] word, output int line);
  int banks;
  int pool_line;
  int buffer;
  longint entry;
  int unsigned id;
  // Address a of every bank holds lines banks*a to banks*a+banks-1 of the pool, and which bank holds which of
  // them depends on the bank that the buffer's line 0 went to, so each of them is tried.
  banks = int'(Cfg.pool_banks);
  pool_line = int'(slot[31:0]) * banks;
  buffer = pool_line / 32;
  entry = (LoadStoreBank << 32) | longint'(buffer);
  for (int offset = 0; offset < banks; offset++) begin
    line = pool_line % 32 + offset;
    if (load_changed.exists(entry) || load_shadow.exists(entry)) begin
      id = load_header_of(load_changed.exists(entry) ? load_changed[entry] : load_shadow[entry]);
      if (id != 0 && load_line_matches(word, id, line)) return id;
    end
    foreach (sb.sent_words[candidate]) begin
      if (load_dpp_length(candidate) >= 32 * line + 8 && load_line_matches(word, candidate, line)) return candidate;
    end
  end
  line = pool_line % 32;
  return 0;
endfunction

// the word's header store entry names a header that its egress partner has not yet received
function automatic bit load_waiting(longint slot);
  longint entry;
  int unsigned id;
  int egress;
  entry = slot;
  if (slot >> 32 != LoadStoreBank) begin
    entry = (LoadStoreBank << 32) | longint'((int'(slot[31:0]) * int'(Cfg.pool_banks) + int'(slot >> 32)) / 32);
  end
  if (load_changed.exists(entry)) id = load_header_of(load_changed[entry]);
  else if (load_shadow.exists(entry)) id = load_header_of(load_shadow[entry]);
  else id = 0;
  return id != 0 && lnh_ref_state(id, egress) == 0;
endfunction

function automatic void load_flip(longint slot, int codeword, int flips);
  load_flip_slot.push_back(slot);
  load_flip_bit.push_back(72 * codeword + 2);
  load_flip_bits.push_back(flips);
endfunction

// one round: words written since the last round are found, a few of them are hit, and the rest of the
// arrays is remembered so that the next round picks only words the hub has written again
task automatic load_round(lnh_tb_rng rng);
  longint pool_words[$];
  longint store_words[$];
  longint later[$];
  int picks;

  // words of packets whose headers have not yet arrived go first, because the hub may still read them
  load_backdoor(LoadScan);
  foreach (load_changed[slot]) begin
    if (!load_waiting(slot)) later.push_back(slot);
    else if (slot >> 32 == LoadStoreBank) store_words.push_back(slot);
    else pool_words.push_back(slot);
  end
  store_words.shuffle();
  pool_words.shuffle();
  later.shuffle();
  foreach (later[i]) begin
    if (later[i] >> 32 == LoadStoreBank) store_words.push_back(later[i]);
    else pool_words.push_back(later[i]);
  end

  // pool words, each hit in a codeword that holds bytes of its DPP
  picks = pool_words.size() < 3 ? pool_words.size() : 1 + rng.below(3);
  for (int i = 0; i < picks; i++) begin
    int unsigned id;
    int line;
    int codeword;
    int flips;
    id = load_dpp_of(pool_words[i], load_changed[pool_words[i]], line);
    flips = 1 + rng.below(2);
    codeword = 0;
    if (id != 0) begin
      int held;
      held = (load_dpp_length(id) - 32 * line + 7) / 8;
      codeword = rng.below(held > 4 ? 4 : held);
    end else begin
      load_unnamed++;
      flips = 1;
    end
    load_flip(pool_words[i], codeword, flips);
    if (flips == 2) begin
      load_double++;
      load_hit_dpp[id] = 1;
    end else begin
      load_single++;
    end
  end

  // one header store entry, hit twice only when it holds a known TP or DP header
  if (store_words.size() != 0) begin
    int unsigned id;
    int flips;
    longint slot;
    slot = store_words[0];
    id = load_header_of(load_changed[slot]);
    flips = 1 + rng.below(2);
    if (id == 0 || sb.sent_words[id][4:0] == TypeItp) flips = 1;
    if (id == 0) load_unnamed++;
    load_flip(slot, 0, flips);
    if (flips == 2) begin
      load_double++;
      load_store_double++;
      load_hit_header[id] = 1;
      lnh_ref_may_lose(id);
    end else begin
      load_single++;
    end
  end

  load_backdoor(LoadFlip);
  load_backdoor(LoadSnapshot);
endtask

// each DPP as it ends at a partner
always @(negedge clk) begin
  if (load_watch_on) begin
    #3ps;
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].link.dpp_owner != load_watch[p]) begin
        if (load_watch[p] != null) load_dpp_end(p, load_watch[p]);
        load_watch[p] = ports[p].link.dpp_owner;
      end
    end
  end
end

function automatic void load_dpp_end(int egress, lnh_tb_packet packet);
  case (packet.dpp_status)
    DppGood: ;
    DppAbort: begin
      load_aborts[egress]++;
      if (!load_hit_dpp.exists(packet.id())) begin
        fail($sformatf("port %0d: the DPP of %08h ended with DPPABORT, and no double-bit error hit its lines", egress,
                       packet.id()));
      end
    end
    default: fail($sformatf("port %0d: the DPP of %08h ended with outcome %0d, neither good nor DPPABORT", egress,
                            packet.id(), packet.dpp_status));
  endcase
endfunction

// until no transfer has moved for 20,000 cycles
task automatic load_quiesce(int limit, string where);
  int last;
  int stable;
  int waited;
  last = -1;
  stable = 0;
  waited = 0;
  while (stable < 20_000 && waited < limit) begin
    int open;
    cycles(100);
    waited += 100;
    open = open_transfers();
    for (int p = 0; p < NumPorts; p++) open += 1000 * ports[p].link.backlog();
    if (open == last) stable += 100;
    else begin
      stable = 0;
      last = open;
    end
  end
  if (stable < 20_000) fail($sformatf("%s: traffic still moving after %0d cycles", where, limit));
endtask

task automatic load_counters_clear();
  int values[MaxPorts];
  bit [31:0] word;
  read_counters(CntEccCorr, values);
  read_counters(CntEccUncorr, values);
  read_counters(CntTxEdb, values);
  reg_read(RegHsDrop, word);
  reg_write(RegIrqStatus, 32'h1);
endtask

task automatic test_ecc_load();
  lnh_tb_rng rng = new(64'(seed) + 53);
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int edb[MaxPorts];
  int lost[MaxPorts];
  int lost_total;
  int stuck;
  int late_before;
  int rounds;
  bit [31:0] word;
  bit stop;

  start_hub(8'hff);
  sb.clean = 0;
  reg_write(RegIrqEnable, 32'h1);
  load_counters_clear();
  expect_counter_zero(CntDppBad, "DPP_BAD", "before the errors");
  late_before = sb.late;
  load_watch_on = 1'b1;
  itp_stream_start();
  load_backdoor(LoadSnapshot);

  // DPs both ways, TPs and ITPs on every port while words are hit
  rounds = count > 0 ? count : 8;
  stop = 0;
  fork
    begin
      for (int i = 0; i < rounds; i++) begin
        for (int p = 1; p <= NumDs; p++) begin
          while (ports[0].link.backlog() + ports[p].link.backlog() > 12) cycles(10);
          host_to(p, 1, 1 + rng.below(1024));
          device_up(p, 1, 1 + rng.below(1024));
          if (rng.below(2) == 0) host_to(p, 0, 0);
          if (rng.below(2) == 0) device_up(p, 0, 0);
        end
      end
      stop = 1;
    end
    while (!stop) begin
      cycles(150 + rng.below(400));
      load_round(rng);
    end
  join
  itp_stream_stop("errors under traffic");
  load_quiesce(1_500_000, "errors under traffic");

  // headers lost to the header store, each one of the headers hit
  lost_total = 0;
  foreach (lost[p]) lost[p] = 0;
  foreach (load_hit_header[id]) begin
    int egress;
    int state;
    state = lnh_ref_state(id, egress);
    if (state == 0 || state == 2) begin
      if (egress >= 0 && egress < MaxPorts) lost[egress]++;
      lost_total++;
      lnh_ref_forget(id);
    end
  end
  for (int p = 0; p <= NumDs; p++) begin
    while (lnh_ref_pending(p) != 0) begin
      fail($sformatf("errors under traffic: header %08h never reached port %0d, and its header store entry was not hit",
                     lnh_ref_oldest(p), p));
      lnh_ref_forget(lnh_ref_oldest(p));
    end
  end

  // the transfers they broke are started again
  stuck = 0;
  for (int p = 0; p < NumPorts; p++) stuck += ports[p].agent.outstanding.size();
  if (stuck > lost_total) fail($sformatf("errors under traffic: %0d transfers stalled, with %0d headers lost", stuck,
                                         lost_total));
  for (int p = 0; p < NumPorts; p++) begin
    int keys[$];
    foreach (ports[p].agent.outstanding[key]) keys.push_back(key);
    foreach (keys[i]) ports[p].agent.again(keys[i]);
  end
  wait_idle(500_000, "after the errors");
  load_watch_on = 1'b0;

  // counters against what was hit
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  read_counters(CntTxEdb, edb);
  reg_read(RegHsDrop, word);
  $display("errors under traffic: %0d single and %0d double flips (%0d in the header store), %0d words not named, %0d headers lost, %0d transfers restarted",
           load_single, load_double, load_store_double, load_unnamed, lost_total, stuck);
  $display("errors under traffic: ECC_CORR %p, ECC_UNCORR %p, TX_EDB %p, DPPABORT at the partners %p, HS_DROP %0d",
           corr, uncorr, edb, load_aborts, word[15:0]);
  if (int'(word[15:0]) != lost_total) fail($sformatf("errors under traffic: HS_DROP reads %0d, %0d headers were lost",
                                                      word[15:0], lost_total));
  for (int p = 0; p < NumPorts; p++) begin
    if (edb[p] != load_aborts[p]) fail($sformatf("errors under traffic: TX_EDB of port %0d is %0d, its partner saw %0d DPPABORT",
                                                 p, edb[p], load_aborts[p]));
    if (uncorr[p] < load_aborts[p] || uncorr[p] < lost[p]) begin
      fail($sformatf("errors under traffic: ECC_UNCORR of port %0d is %0d, with %0d DPPs aborted and %0d headers lost there",
                     p, uncorr[p], load_aborts[p], lost[p]));
    end
  end
  if (sum_of(uncorr) > load_double) fail($sformatf("errors under traffic: ECC_UNCORR counts %0d, only %0d words had a double-bit error",
                                                   sum_of(uncorr), load_double));
  if (sum_of(corr) > load_single) fail($sformatf("errors under traffic: ECC_CORR counts %0d, only %0d words had a single-bit error",
                                                 sum_of(corr), load_single));
  ecc_irq(sum_of(uncorr) != 0, "errors under traffic");
  if (load_double == 0) fail("errors under traffic: no word was hit by a double-bit error");
  if (load_single == 0) fail("errors under traffic: no word was hit by a single-bit error");
  if (sb.late != late_before) fail($sformatf("errors under traffic: %0d headers arrived after later ones of their queue",
                                             sb.late - late_before));
  expect_counter_zero(CntDppBad, "DPP_BAD", "errors under traffic");
  check_counters_zero("errors under traffic");
  check_partners("errors under traffic");
  check_idle_credits("errors under traffic");
  reg_write(RegIrqEnable, 32'h0);
  sb.check_drained("errors under traffic");
endtask

// a DP for port 1 is stored while its link is in Recovery, and the last line of its DPP is hit in the codewords
// from `first` on
task automatic load_tail_round(int length, int first, int flips, string where, output int unsigned id);
  lnh_tb_packet packet;
  int line;
  int found;
  ecc_park(1);
  load_backdoor(LoadSnapshot);
  packet = ports[0].agent.start(1, 1, length);
  id = packet.id();
  ecc_wait_stored(where);
  load_backdoor(LoadScan);
  line = (length - 1) / 32;
  found = 0;
  foreach (load_changed[slot]) begin
    int slot_line;
    if (slot >> 32 == LoadStoreBank || found != 0) continue;
    if (load_dpp_of(slot, load_changed[slot], slot_line) == id && slot_line == line) begin
      for (int codeword = first; codeword < 4; codeword++) load_flip(slot, codeword, flips);
      found = 1;
    end
  end
  if (found == 0) fail($sformatf("%s: the last line of the DPP was not found in the pool", where));
  load_backdoor(LoadFlip);
  sb.cov.ecc(0, flips);
  ecc_release(1);
  wait_idle(100_000, where);
endtask

// an error in a codeword that holds no byte of the DPP is neither counted nor ends the DPP
task automatic load_tail_clean(int length, int first, int flips, string where);
  int corr[MaxPorts];
  int uncorr[MaxPorts];
  int edb[MaxPorts];
  int aborts_before;
  int retries_before;
  int good_before;
  int unsigned id;
  bit [31:0] word;
  aborts_before = sb.dpp_caught + sb.dpp_lost;
  retries_before = total_retries();
  good_before = sb.dpp_good;
  load_tail_round(length, first, flips, where, id);
  read_counters(CntEccCorr, corr);
  read_counters(CntEccUncorr, uncorr);
  read_counters(CntTxEdb, edb);
  reg_read(RegHsDrop, word);
  $display("%s: ECC_CORR %p, ECC_UNCORR %p, TX_EDB %p", where, corr, uncorr, edb);
  if (sb.dpp_caught + sb.dpp_lost != aborts_before) fail($sformatf("%s: the DPP of %08h did not arrive good", where, id));
  if (sb.dpp_good != good_before + 1) fail($sformatf("%s: %0d good DPPs arrived, expected 1", where,
                                                     sb.dpp_good - good_before));
  if (total_retries() != retries_before) fail($sformatf("%s: the host retried the DP", where));
  if (sum_of(corr) != 0) fail($sformatf("%s: ECC_CORR counted %p", where, corr));
  if (sum_of(uncorr) != 0) fail($sformatf("%s: ECC_UNCORR counted %p", where, uncorr));
  if (sum_of(edb) != 0) fail($sformatf("%s: TX_EDB counted %p", where, edb));
  if (word[15:0] != 0) fail($sformatf("%s: HS_DROP reads %0d", where, word[15:0]));
  ecc_irq(0, where);
endtask

task automatic test_ecc_tail();
  int uncorr[MaxPorts];
  int edb[MaxPorts];
  int aborts_before;
  int retries_before;
  int unsigned id;

  start_hub(8'hff);
  sb.clean = 0;
  reg_write(RegIrqEnable, 32'h1);
  load_counters_clear();

  // the same bits in a codeword that holds the last bytes end the DPP, which shows where they land
  aborts_before = sb.dpp_aborts;
  retries_before = total_retries();
  load_tail_round(1024, 3, 2, "double-bit error in the last bytes", id);
  read_counters(CntEccUncorr, uncorr);
  read_counters(CntTxEdb, edb);
  $display("double-bit error in the last bytes: ECC_UNCORR %p, TX_EDB %p", uncorr, edb);
  if (sb.dpp_aborts - aborts_before != 1) fail($sformatf("double-bit error in the last bytes: %0d DPPs ended with DPPABORT, expected 1",
                                                         sb.dpp_aborts - aborts_before));
  if (uncorr[1] != 1) fail($sformatf("double-bit error in the last bytes: ECC_UNCORR of port 1 is %0d, expected 1", uncorr[1]));
  if (edb[1] != 1) fail($sformatf("double-bit error in the last bytes: TX_EDB of port 1 is %0d, expected 1", edb[1]));
  if (total_retries() - retries_before != 1) fail("double-bit error in the last bytes: the host did not retry once");
  ecc_irq(1, "double-bit error in the last bytes");

  // codewords past the end of the DPP
  load_tail_clean(1000, 1, 2, "double-bit errors past 8 bytes of the last line");
  load_tail_clean(1000, 1, 1, "single-bit errors past 8 bytes of the last line");
  load_tail_clean(13, 2, 2, "double-bit errors past a DPP of 13 bytes");
  load_tail_clean(13, 2, 1, "single-bit errors past a DPP of 13 bytes");
  load_tail_clean(56, 3, 2, "double-bit error past 24 bytes of the last line");

  check_counters_zero("errors past the end");
  check_idle_credits("errors past the end");
  reg_write(RegIrqEnable, 32'h0);
  sb.check_drained("errors past the end");
endtask

initial begin
  wait (tests_go);
  case (test)
    "top_ecc_load": begin
      test_claimed = 1'b1;
      test_ecc_load();
      tests_done = 1'b1;
    end
    "top_ecc_tail": begin
      test_claimed = 1'b1;
      test_ecc_tail();
      tests_done = 1'b1;
    end
    default: ;
  endcase
end
