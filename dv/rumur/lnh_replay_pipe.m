-- dv/rumur/rules.mk rewrites these constants for each Gen 1 and Gen 2 run
const
  SEQ_MOD : 16;
  CLASSES : 2;
  CAPACITY : 8;
  HEADERS : 3;
  FAULTS : 2;
  COMMANDS : 6;
  MAX_CREDIT : 4;
  START_PTR : 14;
  START_SEQ : SEQ_MOD - 1;

type
  ptr_t : 0..15;
  index_t : 0..7;
  seq_t : 0..SEQ_MOD - 1;
  class_t : 0..CLASSES - 1;
  letter_t : 0..3;
  header_t : 0..HEADERS - 1;
  count_t : 0..HEADERS;
  credit_t : 0..MAX_CREDIT;
  buffer_count_t : 0..3;

  state_t : enum { OFF, ADV_WAIT, ADV_DROP, NORMAL, LRTY, REPLAY };
  kind_t : enum { LGOOD, LBAD, LCRD };
  link_t : enum { LINK_U0, LINK_RECOVERY, LINK_ENTRY };
  reader_t : enum { READER_IDLE, READER_HELD, READER_PROGRESS };

  entry_t : record
    id : header_t;
    seq : seq_t;
  end;

  command_t : record
    kind : kind_t;
    n : seq_t;
    cls : class_t;
    letter : letter_t;
  end;

  header_out_t : record
    id : header_t;
    seq : seq_t;
    dl : boolean;
  end;

  replay_t : record
    ram : array [index_t] of entry_t;
    desc : array [index_t] of header_t;
    cls : array [index_t] of class_t;
    oldest : ptr_t;
    started : ptr_t;
    cursor : ptr_t;
    paid : ptr_t;
    replay_end : ptr_t;
    write : ptr_t;
    oldest_seq : seq_t;
    next_seq : seq_t;
    credit : array [class_t] of credit_t;
    letter : array [class_t] of letter_t;
    state : state_t;
    drop_end : ptr_t;
    lc_valid : boolean;
    lc : command_t;
    rd_pending : boolean;
    rd_resend : boolean;
    rd_addr : index_t;
    hdr_valid : boolean;
    hdr : header_out_t;
    rty_valid : boolean;
    ready : array [class_t] of boolean;
    recovery : boolean;
  end;

  partner_t : record
    expected : count_t;
    ignore : boolean;
    strikes : 0..2;
    occupied : array [class_t] of buffer_count_t;
    letter : array [class_t] of letter_t;
  end;

var
  q : replay_t;
  link : link_t;
  source : count_t;
  held_valid : boolean;
  held : header_out_t;
  progress : boolean;
  reader : reader_t;
  rty_held : boolean;
  commands : array [0..COMMANDS - 1] of command_t;
  command_count : 0..COMMANDS;
  partner : partner_t;
  faults : 0..FAULTS;
  corrupt_next : boolean;
  leave_request : boolean;
  released : count_t;
  dl_due : array [header_t] of boolean;
  lbad_open : boolean;

  -- scenario markers
  lbad_meets_accept : boolean;
  lgood_meets_accept : boolean;
  lbad_in_replay : boolean;
  recovery_in_replay : boolean;
  withdraw_behind_packet : boolean;
  withdraw_reader : boolean;
  withdraw_output : boolean;

-- helpers
function buffers(c : class_t) : buffer_count_t;
begin
  if CLASSES = 1 then
    return 3;
  elsif c = 0 then
    return 1;
  else
    return 2;
  endif;
end;

function class_of(k : header_t) : class_t;
begin
  return k % CLASSES;
end;

function seq_of(k : count_t) : seq_t;
begin
  return (START_SEQ + k) % SEQ_MOD;
end;

function offset(x : ptr_t; base : ptr_t) : ptr_t;
begin
  return (x + 16 - base) % 16;
end;

function slot(x : ptr_t) : index_t;
begin
  return x % 8;
end;

procedure push_command(kind : kind_t; n : seq_t; c : class_t; letter : letter_t);
var m : command_t;
begin
  assert command_count < COMMANDS "link command queue overflow";
  undefine m;
  m.kind := kind;
  if kind = LGOOD then
    m.n := n;
  elsif kind = LCRD then
    m.cls := c;
    m.letter := letter;
  endif;
  commands[command_count] := m;
  command_count := command_count + 1;
end;

procedure pop_command();
begin
  for i : 0..COMMANDS - 2 do
    if i + 1 < command_count then
      commands[i] := commands[i + 1];
    endif;
  endfor;
  undefine commands[command_count - 1];
  command_count := command_count - 1;
end;

-- partner receiver
procedure partner_strike();
begin
  if partner.strikes = 2 then
    leave_request := true;
  else
    partner.strikes := partner.strikes + 1;
    partner.ignore := true;
    push_command(LBAD, 0, 0, 0);
  endif;
end;

procedure partner_header(h : header_out_t);
var c : class_t;
begin
  assert h.seq = seq_of(h.id) "header sent with a wrong sequence number";
  assert !lbad_open "header started between the LBAD and its LRTY";

  if partner.ignore then
    return;
  endif;
  if corrupt_next then
    corrupt_next := false;
    partner_strike();
    return;
  endif;
  if h.seq != seq_of(partner.expected) then
    partner_strike();
    return;
  endif;

  c := class_of(h.id);
  assert partner.occupied[c] < buffers(c) "header sent without a credit";
  assert h.id = partner.expected "header delivered out of order or twice";
  partner.expected := partner.expected + 1;
  partner.occupied[c] := partner.occupied[c] + 1;
  partner.strikes := 0;
  push_command(LGOOD, h.seq, 0, 0);
end;

procedure partner_u0_entry();
var free : buffer_count_t;
begin
  partner.ignore := false;
  partner.strikes := 0;
  push_command(LGOOD, (START_SEQ + partner.expected + SEQ_MOD - 1) % SEQ_MOD, 0, 0);
  for c : class_t do
    free := buffers(c) - partner.occupied[c];
    for letter : letter_t do
      if letter < free then
        push_command(LCRD, 0, c, letter);
      endif;
    endfor;
    partner.letter[c] := free % 4;
  endfor;
end;

-- release of the oldest entry
procedure release(k : index_t);
begin
  assert q.desc[k] = released "descriptor released out of order or twice";
  assert partner.expected > released "descriptor released before its header was received";
  released := released + 1;
end;

function quiet() : boolean;
begin
  return command_count = 0 & !held_valid & !progress & !rty_held & !q.hdr_valid & !q.rd_pending
         & !q.lc_valid;
end;

procedure framer_clear();
begin
  held_valid := false;
  undefine held;
  progress := false;
  reader := READER_IDLE;
  rty_held := false;
end;

function pending_running() : boolean;
begin
  return link = LINK_U0
         & (q.state = ADV_WAIT | ((q.state = NORMAL | q.state = REPLAY) & q.oldest != q.started));
end;

function credit_waiting() : boolean;
var need : boolean;
begin
  if link != LINK_U0 then
    return false;
  endif;
  if q.state = NORMAL & source < HEADERS then
    return q.credit[class_of(source)] = 0;
  endif;
  need := q.cursor = q.paid & q.paid != q.write;
  return q.state = REPLAY & need & q.cursor != q.write & q.credit[q.cls[slot(q.cursor)]] = 0;
end;

startstate "idle in U0 before the sequence wrap"
begin
  undefine q;
  q.oldest := START_PTR;
  q.started := START_PTR;
  q.cursor := START_PTR;
  q.paid := START_PTR;
  q.replay_end := START_PTR;
  q.write := START_PTR;
  q.oldest_seq := START_SEQ;
  q.next_seq := START_SEQ;
  q.state := OFF;
  q.lc_valid := false;
  q.rd_pending := false;
  q.hdr_valid := false;
  q.rty_valid := false;
  q.recovery := false;
  for c : class_t do
    q.credit[c] := 0;
    q.letter[c] := 0;
    q.ready[c] := false;
  endfor;

  undefine commands;
  undefine partner;
  link := LINK_ENTRY;
  source := 0;
  framer_clear();
  command_count := 0;
  partner.expected := 0;
  partner.ignore := false;
  partner.strikes := 0;
  for c : class_t do
    partner.occupied[c] := 0;
  endfor;
  partner_u0_entry();
  faults := 0;
  corrupt_next := false;
  leave_request := false;
  released := 0;
  for k : header_t do
    dl_due[k] := false;
  endfor;
  lbad_open := false;
  lbad_meets_accept := false;
  lgood_meets_accept := false;
  lbad_in_replay := false;
  recovery_in_replay := false;
  withdraw_behind_packet := false;
  withdraw_reader := false;
  withdraw_output := false;
end;

-- One firing is one clock cycle. The parameters are the inputs that the environment may
-- choose freely in the cycle.
ruleset offer : boolean; take_command : boolean; frame : boolean; retry_ready : boolean;
        free_buffer : boolean; free_class : class_t do
rule "clock"
  true
==>
var d : replay_t;
var in_u0 : boolean;
var u0_entry : boolean;
var flush : boolean;
var table_enable : boolean;
var pkt_valid : boolean;
var pkt_class : class_t;
var accept : boolean;
var handshake : boolean;
var started_step : boolean;
var finish_step : boolean;
var withdraw : boolean;
var rty_sent : boolean;
var retry_handshake : boolean;
var lc_in_valid : boolean;
var lc_in : command_t;
var lgood_act : boolean;
var lbad_act : boolean;
var lcrd_act : boolean;
var lgood_ok : boolean;
var lcrd_ok : boolean;
var advert : boolean;
var advert_distance : seq_t;
var read : boolean;
var need_credit : boolean;
var drop_step : boolean;
var advance : boolean;
var retry_done : boolean;
var consume : boolean;
var gain : boolean;
var started_hdr : header_out_t;
begin
  d := q;

  -- inputs of this cycle
  in_u0 := link != LINK_RECOVERY;
  u0_entry := link = LINK_ENTRY;
  flush := !in_u0 | u0_entry;
  table_enable := in_u0 & !u0_entry;

  pkt_valid := offer & source < HEADERS;
  if pkt_valid then
    pkt_class := class_of(source);
    accept := q.ready[pkt_class];
  else
    undefine pkt_class;
    accept := false;
  endif;

  -- The framer takes LRTY as soon as it is offered and withdraws the header it holds in that
  -- cycle, in which no header begins. A DPH begins once its DPP read has started, and LRTY
  -- leaves at the first packet boundary.
  retry_handshake := q.rty_valid & !rty_held & table_enable;
  withdraw := retry_handshake & held_valid;
  handshake := q.hdr_valid & !held_valid & table_enable;
  started_step := frame & held_valid & !progress & !rty_held & reader = READER_HELD & table_enable
                  & !retry_handshake;
  finish_step := frame & progress & table_enable;
  rty_sent := retry_ready & rty_held & !progress & table_enable;

  lc_in_valid := take_command & command_count > 0 & table_enable;
  if lc_in_valid then
    lc_in := commands[0];
  else
    undefine lc_in;
  endif;

  -- link command act
  lgood_act := table_enable & q.lc_valid & q.lc.kind = LGOOD;
  lbad_act := table_enable & q.lc_valid & q.lc.kind = LBAD;
  lcrd_act := table_enable & q.lc_valid & q.lc.kind = LCRD;
  advert := lgood_act & q.state = ADV_WAIT;
  lgood_ok := lgood_act & q.state != ADV_WAIT & q.started != q.oldest & q.lc.n = q.oldest_seq;
  if lcrd_act then
    lcrd_ok := q.lc.letter = q.letter[q.lc.cls] & q.credit[q.lc.cls] != MAX_CREDIT;
  else
    lcrd_ok := false;
  endif;
  d.recovery := (lgood_act & !advert & !lgood_ok) | (lcrd_act & !lcrd_ok);

  if lbad_act & q.state != NORMAL & q.state != REPLAY then
    error "LBAD in a state that does not expect it";
  endif;

  if advert then
    advert_distance := (q.lc.n + SEQ_MOD - q.oldest_seq) % SEQ_MOD;
    assert advert_distance = SEQ_MOD - 1 | advert_distance < offset(q.write, q.oldest)
      "advertised LGOOD outside the buffered headers";
  else
    undefine advert_distance;
  endif;

  -- read issue
  need_credit := q.cursor = q.paid & q.paid != q.write;
  -- no read starts while an LBAD arrives or acts, so every header read out when it acts is offered
  read := (q.state = NORMAL | q.state = REPLAY) & table_enable & q.cursor != q.write
          & !q.rd_pending & !q.hdr_valid & !(q.lc_valid & q.lc.kind = LBAD)
          & !(lc_in_valid & lc_in.kind = LBAD);
  if read & need_credit then
    read := q.credit[q.cls[slot(q.cursor)]] > 0;
  endif;

  drop_step := q.state = ADV_DROP & table_enable;
  advance := lgood_ok | drop_step;
  retry_done := q.state = LRTY & table_enable & retry_handshake;

  -- release
  if advance then
    release(slot(q.oldest));
    undefine d.ram[slot(q.oldest)];
    undefine d.desc[slot(q.oldest)];
    undefine d.cls[slot(q.oldest)];
  endif;

  -- pipeline A write
  if accept then
    d.ram[slot(q.write)].id := source;
    d.ram[slot(q.write)].seq := q.next_seq;
    d.desc[slot(q.write)] := source;
    d.cls[slot(q.write)] := pkt_class;
  endif;

  -- pointers
  d.oldest := (q.oldest + (advance ? 1 : 0)) % 16;
  d.write := (q.write + (accept ? 1 : 0)) % 16;
  d.started := (q.started + (started_step ? 1 : 0)) % 16;
  d.cursor := (q.cursor + (read ? 1 : 0)) % 16;
  d.paid := (q.paid + (accept ? 1 : 0) + ((read & need_credit) ? 1 : 0)) % 16;
  d.oldest_seq := (q.oldest_seq + (advance ? 1 : 0)) % SEQ_MOD;
  d.next_seq := (q.next_seq + (accept ? 1 : 0)) % SEQ_MOD;
  -- the replay end follows the cursor in NORMAL, so a withdrawn header carries DL after the LRTY
  if q.state = NORMAL then
    d.replay_end := d.cursor;
  endif;

  if u0_entry then
    d.started := q.oldest;
    d.cursor := q.oldest;
    d.paid := q.oldest;
    d.replay_end := q.write;
  elsif retry_done then
    d.started := d.oldest;
    d.cursor := d.oldest;
  elsif drop_step then
    d.started := d.oldest;
    d.cursor := d.oldest;
    d.paid := d.oldest;
  endif;

  if advert then
    d.drop_end := (q.oldest + advert_distance + 1) % 16;
  endif;

  -- state
  if u0_entry then
    d.state := ADV_WAIT;
  elsif !in_u0 then
    d.state := OFF;
  else
    switch q.state
    case ADV_WAIT:
      if advert then
        if advert_distance < offset(q.write, q.oldest) then
          d.state := ADV_DROP;
        elsif q.oldest = q.write then
          d.state := NORMAL;
        else
          d.state := REPLAY;
        endif;
      endif;
    case ADV_DROP:
      if d.oldest = q.drop_end then
        d.state := (d.oldest = q.write) ? NORMAL : REPLAY;
      endif;
    case NORMAL:
      if lbad_act then
        d.state := LRTY;
      endif;
    case REPLAY:
      if lbad_act then
        d.state := LRTY;
        lbad_in_replay := true;
      elsif q.cursor = q.replay_end & q.paid = q.write then
        d.state := NORMAL;
      endif;
    case LRTY:
      if retry_done then
        d.state := (d.oldest != q.replay_end | q.paid != q.write) ? REPLAY : NORMAL;
      endif;
    endswitch;
  endif;

  -- credits and letters
  for c : class_t do
    consume := (accept & pkt_class = c) | (read & need_credit & q.cls[slot(q.cursor)] = c);
    gain := lcrd_ok & q.lc.cls = c;
    if u0_entry then
      d.credit[c] := 0;
      d.letter[c] := 0;
    else
      assert q.credit[c] + (gain ? 1 : 0) >= (consume ? 1 : 0) "remote credit below zero";
      d.credit[c] := q.credit[c] + (gain ? 1 : 0) - (consume ? 1 : 0);
      d.letter[c] := (q.letter[c] + (gain ? 1 : 0)) % 4;
    endif;
  endfor;

  -- pipeline B format
  if q.rd_pending then
    assert q.rd_resend = dl_due[q.ram[q.rd_addr].id]
      "DL not set exactly on a header offered before or buffered at U0 entry";
    dl_due[q.ram[q.rd_addr].id] := true;
    d.hdr.id := q.ram[q.rd_addr].id;
    d.hdr.seq := q.ram[q.rd_addr].seq;
    d.hdr.dl := q.rd_resend;
  endif;
  -- an LBAD withdraws the offered header
  d.hdr_valid := ((q.hdr_valid & !handshake) | q.rd_pending) & !lbad_act;
  d.rd_pending := read & !lbad_act;
  if read then
    d.rd_addr := slot(q.cursor);
    d.rd_resend := offset(q.cursor, q.oldest) < offset(q.replay_end, q.oldest);
  else
    undefine d.rd_addr;
    undefine d.rd_resend;
  endif;

  d.rty_valid := (q.rty_valid & !retry_handshake) | lbad_act;

  -- pipeline C capture
  d.lc_valid := lc_in_valid;
  if lc_in_valid then
    d.lc := lc_in;
  else
    undefine d.lc;
  endif;

  if flush then
    d.hdr_valid := false;
    d.rd_pending := false;
    undefine d.rd_addr;
    undefine d.rd_resend;
    d.rty_valid := false;
  endif;
  if !d.hdr_valid then
    undefine d.hdr;
  endif;

  for c : class_t do
    d.ready[c] := d.state = NORMAL & in_u0 & !u0_entry
                  & offset(d.write, d.oldest) < CAPACITY & d.credit[c] > 0;
  endfor;

  -- scenario markers
  if lbad_act & accept then
    lbad_meets_accept := true;
  endif;
  if lgood_ok & accept then
    lgood_meets_accept := true;
  endif;
  if lbad_act & (q.hdr_valid | q.rd_pending) then
    withdraw_output := true;
  endif;
  if withdraw & held_valid & progress then
    withdraw_behind_packet := true;
  endif;
  if withdraw & reader = READER_HELD then
    withdraw_reader := true;
  endif;

  -- every header buffered at U0 entry is resent with DL
  if u0_entry then
    for k : header_t do
      if k >= released & k < source then
        dl_due[k] := true;
      endif;
    endfor;
  endif;

  -- framer and partner
  if finish_step then
    assert reader = READER_PROGRESS "DPP sent without its pool read";
    reader := READER_IDLE;
    progress := false;
  endif;
  if withdraw & held_valid then
    if reader = READER_HELD then
      reader := READER_IDLE;
    endif;
    held_valid := false;
    undefine held;
  endif;
  if started_step then
    started_hdr := held;
    held_valid := false;
    undefine held;
    progress := true;
    reader := READER_PROGRESS;
    partner_header(started_hdr);
  endif;
  if handshake then
    held_valid := true;
    held := q.hdr;
  endif;
  if held_valid & reader = READER_IDLE then
    reader := READER_HELD;
  endif;
  if rty_sent then
    if !partner.ignore then
      error "LRTY while the partner is not waiting for one";
    endif;
    partner.ignore := false;
    rty_held := false;
    lbad_open := false;
  endif;
  if retry_handshake then
    rty_held := true;
  endif;

  -- a header that began in the cycle of the LBAD act was in progress
  if lbad_act then
    lbad_open := true;
  endif;
  if lc_in_valid then
    pop_command();
  endif;
  if free_buffer & in_u0 & !u0_entry & partner.occupied[free_class] > 0 then
    partner.occupied[free_class] := partner.occupied[free_class] - 1;
    push_command(LCRD, 0, free_class, partner.letter[free_class]);
    partner.letter[free_class] := (partner.letter[free_class] + 1) % 4;
  endif;
  if accept then
    source := source + 1;
  endif;

  q := d;

  -- link state for the next cycle
  if link = LINK_ENTRY then
    link := LINK_U0;
  elsif link = LINK_RECOVERY then
    link := LINK_ENTRY;
    undefine commands;
    command_count := 0;
    corrupt_next := false;
    partner_u0_entry();
  elsif leave_request | q.recovery then
    if q.state = REPLAY then
      recovery_in_replay := true;
    endif;
    link := LINK_RECOVERY;
    leave_request := false;
    framer_clear();
    lbad_open := false;
    undefine commands;
    command_count := 0;
  endif;
end;
endruleset;

-- faults
rule "lose link command"
  link = LINK_U0 & command_count > 0 & faults < FAULTS
==>
begin
  pop_command();
  faults := faults + 1;
end;

rule "corrupt next header"
  link = LINK_U0 & !corrupt_next & faults < FAULTS
==>
begin
  corrupt_next := true;
  faults := faults + 1;
end;

-- A timer may expire early only by spending a fault. It expires for free once the
-- link is quiet, because nothing in flight can then stop it.
rule "PENDING_HP_TIMER expires"
  pending_running() & !leave_request & (faults < FAULTS | quiet())
==>
begin
  if !quiet() then
    faults := faults + 1;
  endif;
  leave_request := true;
end;

rule "CREDIT_HP_TIMER expires"
  credit_waiting() & !leave_request
  & (faults < FAULTS | (quiet() & forall c : class_t do partner.occupied[c] = 0 endforall))
==>
begin
  if !quiet() | exists c : class_t do partner.occupied[c] > 0 endexists then
    faults := faults + 1;
  endif;
  leave_request := true;
end;

invariant "pointer order"
  offset(q.started, q.oldest) <= offset(q.cursor, q.oldest)
  & offset(q.cursor, q.oldest) <= offset(q.paid, q.oldest)
  & offset(q.paid, q.oldest) <= offset(q.write, q.oldest)
  & offset(q.write, q.oldest) <= CAPACITY
  & offset(q.started, q.oldest) <= offset(q.replay_end, q.oldest)
  & offset(q.replay_end, q.oldest) <= offset(q.write, q.oldest)
  & (q.state = REPLAY -> offset(q.cursor, q.oldest) <= offset(q.replay_end, q.oldest))
  & (q.state = NORMAL -> offset(q.replay_end, q.oldest) <= offset(q.cursor, q.oldest));

invariant "framer holds the entry at S"
  held_valid -> (link = LINK_U0 & held.id = q.desc[slot(q.started)]
                 & held.seq = q.ram[slot(q.started)].seq);

invariant "headers between S and C are read out, held or in flight"
  (link = LINK_U0 & (q.state = NORMAL | q.state = REPLAY))
  -> offset(q.cursor, q.started)
     = (q.rd_pending ? 1 : 0) + (q.hdr_valid ? 1 : 0) + (held_valid ? 1 : 0);

invariant "pool read only for a DPH held or in progress"
  (reader = READER_HELD -> held_valid) & (reader = READER_PROGRESS -> progress);

invariant "remote credits within the advertised buffers"
  forall c : class_t do
    q.credit[c] + partner.occupied[c] <= buffers(c)
  endforall;

liveness "every header delivered and released"
  released = HEADERS & partner.expected = HEADERS;

cover "LBAD acts with a new header accepted"
  lbad_meets_accept;

cover "LGOOD acts with a new header accepted"
  lgood_meets_accept;

cover "LBAD during a replay"
  lbad_in_replay & released = HEADERS;

cover "Recovery during a replay"
  recovery_in_replay & released = HEADERS;

cover "header withdrawn behind a packet in progress"
  withdraw_behind_packet & released = HEADERS;

cover "DPH withdrawn after its pool read began"
  withdraw_reader & released = HEADERS;

cover "header withdrawn from the read stage or the output register"
  withdraw_output & released = HEADERS;
