-- dv/rumur/rules.mk rewrites these constants for each run
const
  SEQ_MOD : 16;
  CLASSES : 2;
  HEADERS : 3;
  FAR_HEADERS : HEADERS;
  FAULTS : 2;
  SLOTS : 12;
  MAX_CREDIT : 4;
  NEAR_TYPE1 : 1;
  NEAR_TYPE2 : 2;
  FAR_TYPE1 : 1;
  FAR_TYPE2 : 2;
  GEN1_BUFFERS : 3;
  MAX_BUFFERS : 7;
  -- size limits of the window runs
  HELD_LIMIT : 2 * MAX_BUFFERS;
  COPY_HITS : true;
  FLIGHT : SLOTS;
  WINDOW : SEQ_MOD - 1;
  START_SEQ : SEQ_MOD + 1 - HEADERS;

type
  side_t : 0..1;
  seq_t : 0..SEQ_MOD - 1;
  class_t : 0..CLASSES - 1;
  letter_t : 0..MAX_CREDIT - 1;
  header_t : 0..HEADERS - 1;
  count_t : 0..HEADERS;
  credit_t : 0..MAX_CREDIT;
  buffer_count_t : 0..MAX_BUFFERS;
  fault_count_t : 0..FAULTS;
  strike_t : 0..2;

  kind_t : enum { HDR, LGOOD, LBAD, LRTY, LCRD };

  message_t : record
    kind : kind_t;
    good : boolean;
    dl : boolean;
    seq : seq_t;
    id : header_t;
    cls : class_t;
    letter : letter_t;
    copy_valid : array [0..1] of boolean;
  end;

  channel_t : record
    count : 0..SLOTS;
    slot : array [0..SLOTS - 1] of message_t;
  end;

  tx_state_t : enum { TX_ADV_WAIT, TX_NORMAL, TX_REPLAY };

  -- headers are sent in id order, so id k always carries sequence number START_SEQ + k
  tx_t : record
    state : tx_state_t;
    oldest : count_t;
    sent : count_t;
    paid : count_t;
    cursor : count_t;
    credit : array [class_t] of credit_t;
    letter : array [class_t] of letter_t;
  end;

  rx_t : record
    received : count_t;
    ignore : boolean;
    strikes : strike_t;
    occupied : array [class_t] of buffer_count_t;
    letter : array [class_t] of letter_t;
    lbad_in_session : boolean;
  end;

  link_t : enum { LINK_U0, LINK_RECOVERY };

var
  link : link_t;
  tx : array [side_t] of tx_t;
  rx : array [side_t] of rx_t;
  chan : array [side_t] of channel_t;
  faults : fault_count_t;

  -- scenario markers
  wrap_lgood_lost : boolean;
  wrap_mismatch_lbad : boolean;
  one_copy_accepted : boolean;
  replay_restarted : boolean;

-- sizes: end 0 sends HEADERS headers and end 1 FAR_HEADERS, end 1 receives into the far buffers
function buffers(s : side_t; c : class_t) : buffer_count_t;
begin
  if CLASSES = 1 then
    return GEN1_BUFFERS;
  elsif s = 0 then
    return (c = 0) ? NEAR_TYPE1 : NEAR_TYPE2;
  else
    return (c = 0) ? FAR_TYPE1 : FAR_TYPE2;
  endif;
end;

function headers_of(s : side_t) : count_t;
begin
  return (s = 0) ? HEADERS : FAR_HEADERS;
end;

function held(s : side_t) : 0..2 * MAX_BUFFERS;
begin
  return (CLASSES = 1) ? rx[s].occupied[0] : rx[s].occupied[0] + rx[s].occupied[CLASSES - 1];
end;

function class_of(k : header_t) : class_t;
begin
  return k % CLASSES;
end;

function seq_of(k : count_t) : seq_t;
begin
  return (START_SEQ + k) % SEQ_MOD;
end;

function last_good(r : rx_t) : seq_t;
begin
  return (START_SEQ + r.received + SEQ_MOD - 1) % SEQ_MOD;
end;

function copies_agree(m : message_t) : boolean;
begin
  return (m.copy_valid[0] & m.copy_valid[1]) | (m.copy_valid[0] != m.copy_valid[1]);
end;

-- channel
procedure push(var ch : channel_t; m : message_t);
begin
  assert ch.count < SLOTS "channel overflow";
  ch.slot[ch.count] := m;
  ch.count := ch.count + 1;
end;

procedure pop(var ch : channel_t);
begin
  for i : 0..SLOTS - 2 do
    if i + 1 < ch.count then
      ch.slot[i] := ch.slot[i + 1];
    endif;
  endfor;
  undefine ch.slot[ch.count - 1];
  ch.count := ch.count - 1;
end;

procedure send_command(var ch : channel_t; kind : kind_t; n : seq_t; c : class_t; letter : letter_t);
var m : message_t;
begin
  undefine m;
  m.kind := kind;
  m.copy_valid[0] := true;
  m.copy_valid[1] := true;
  if kind = LGOOD then
    m.seq := n;
  elsif kind = LCRD then
    m.cls := c;
    m.letter := letter;
  endif;
  push(ch, m);
end;

procedure send_header(var ch : channel_t; k : header_t; dl : boolean);
var m : message_t;
begin
  undefine m;
  m.kind := HDR;
  m.good := true;
  m.dl := dl;
  m.seq := seq_of(k);
  m.id := k;
  m.cls := class_of(k);
  push(ch, m);
end;

-- recovery
procedure enter_recovery();
begin
  link := LINK_RECOVERY;
  for d : side_t do
    undefine chan[d];
    chan[d].count := 0;
  endfor;
end;

procedure release_oldest(s : side_t);
begin
  assert rx[1 - s].received > tx[s].oldest "acknowledged header not held by the receiver";
  tx[s].oldest := tx[s].oldest + 1;
end;

-- receive side
procedure free_buffer(s : side_t; c : class_t);
begin
  rx[s].occupied[c] := rx[s].occupied[c] - 1;
  send_command(chan[1 - s], LCRD, 0, c, rx[s].letter[c]);
  rx[s].letter[c] := (rx[s].letter[c] + 1) % MAX_CREDIT;
end;

procedure rx_header(s : side_t; m : message_t);
var c : class_t;
begin
  if rx[s].ignore then
    return;
  endif;

  if !m.good | m.seq != seq_of(rx[s].received) then
    if rx[s].strikes = 2 then
      enter_recovery();
      return;
    endif;
    if m.good & rx[s].received < headers_of(1 - s) & seq_of(rx[s].received) = 0 & m.seq = SEQ_MOD - 1 then
      wrap_mismatch_lbad := true;
    endif;
    rx[s].strikes := rx[s].strikes + 1;
    rx[s].ignore := true;
    rx[s].lbad_in_session := true;
    send_command(chan[1 - s], LBAD, 0, 0, 0);
    return;
  endif;

  c := m.cls;
  if rx[s].occupied[c] = buffers(s, c) then
    error "header arrived without a credit";
  endif;

  assert m.id = rx[s].received "header delivered out of order or twice";
  rx[s].received := rx[s].received + 1;
  rx[s].occupied[c] := rx[s].occupied[c] + 1;
  rx[s].strikes := 0;
  send_command(chan[1 - s], LGOOD, m.seq, 0, 0);

  -- past HELD_LIMIT held buffers the new one is freed at once, its LCRD_x right behind the LGOOD_n
  if held(s) > HELD_LIMIT then
    free_buffer(s, c);
  endif;
end;

procedure rx_retry(s : side_t);
begin
  if !rx[s].ignore then
    error "LRTY while not waiting for one";
  endif;
  rx[s].ignore := false;
end;

-- transmit side
procedure tx_good(s : side_t; n : seq_t);
var distance : 0..SEQ_MOD - 1;
var window : 0..SEQ_MOD - 1;
begin
  if tx[s].state = TX_ADV_WAIT then
    -- the window is measured in sequence numbers, so a full modulus of headers reads as none
    distance := (n + SEQ_MOD - seq_of(tx[s].oldest)) % SEQ_MOD;
    window := (seq_of(tx[s].sent) + SEQ_MOD - seq_of(tx[s].oldest)) % SEQ_MOD;
    if distance < window then
      for i : 0..HEADERS - 1 do
        if i <= distance then
          release_oldest(s);
        endif;
      endfor;
    elsif distance != SEQ_MOD - 1 then
      error "advertised LGOOD outside the unacknowledged window";
    endif;
    tx[s].paid := tx[s].oldest;
    if tx[s].oldest < tx[s].sent then
      tx[s].state := TX_REPLAY;
      tx[s].cursor := tx[s].oldest;
    else
      tx[s].state := TX_NORMAL;
    endif;
    return;
  endif;

  if tx[s].oldest < tx[s].sent & n = seq_of(tx[s].oldest) then
    if tx[s].state = TX_REPLAY then
      assert tx[s].cursor > tx[s].oldest "LGOOD for a header not yet resent";
    endif;
    release_oldest(s);
  else
    enter_recovery();
  endif;
end;

procedure tx_bad(s : side_t);
begin
  if tx[s].state = TX_ADV_WAIT then
    error "LBAD before the advertisement";
  endif;
  if tx[s].state = TX_REPLAY then
    replay_restarted := true;
  endif;

  send_command(chan[1 - s], LRTY, 0, 0, 0);
  if tx[s].oldest < tx[s].sent then
    tx[s].state := TX_REPLAY;
    tx[s].cursor := tx[s].oldest;
  else
    tx[s].state := TX_NORMAL;
    undefine tx[s].cursor;
  endif;
end;

procedure tx_credit(s : side_t; c : class_t; letter : letter_t);
begin
  if letter != tx[s].letter[c] | tx[s].credit[c] = MAX_CREDIT then
    enter_recovery();
    return;
  endif;
  tx[s].credit[c] := tx[s].credit[c] + 1;
  tx[s].letter[c] := (tx[s].letter[c] + 1) % MAX_CREDIT;
end;

-- entry to U0
procedure u0_entry(s : side_t);
var free : buffer_count_t;
begin
  rx[s].ignore := false;
  rx[s].strikes := 0;
  rx[s].lbad_in_session := false;
  send_command(chan[1 - s], LGOOD, last_good(rx[s]), 0, 0);
  for c : class_t do
    free := buffers(s, c) - rx[s].occupied[c];
    for letter : letter_t do
      if letter < free then
        send_command(chan[1 - s], LCRD, 0, c, letter);
      endif;
    endfor;
    rx[s].letter[c] := free % MAX_CREDIT;
  endfor;

  tx[s].state := TX_ADV_WAIT;
  undefine tx[s].cursor;
  undefine tx[s].paid;
  for c : class_t do
    tx[s].credit[c] := 0;
    tx[s].letter[c] := 0;
  endfor;
end;

-- timers
function pending_running(s : side_t) : boolean;
begin
  return link = LINK_U0 & (tx[s].state = TX_ADV_WAIT | tx[s].oldest < tx[s].sent);
end;

function credit_running(s : side_t) : boolean;
begin
  if link != LINK_U0 then
    return false;
  elsif tx[s].state = TX_NORMAL then
    return tx[s].sent < headers_of(s) & tx[s].credit[class_of(tx[s].sent)] = 0;
  elsif tx[s].state = TX_REPLAY then
    return tx[s].cursor < tx[s].sent & tx[s].cursor >= tx[s].paid
           & tx[s].credit[class_of(tx[s].cursor)] = 0;
  else
    return false;
  endif;
end;

-- headers on their way toward end s
function in_flight(s : side_t) : 0..SLOTS;
var count : 0..SLOTS;
begin
  count := 0;
  for i : 0..SLOTS - 1 do
    if i < chan[s].count & chan[s].slot[i].kind = HDR then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function channels_empty() : boolean;
begin
  return chan[0].count = 0 & chan[1].count = 0;
end;

function finished() : boolean;
begin
  return forall s : side_t do
           rx[1 - s].received = headers_of(s) & tx[s].oldest = headers_of(s)
         endforall;
end;

startstate "after polling"
begin
  undefine tx;
  undefine rx;
  undefine chan;
  for s : side_t do
    chan[s].count := 0;
    tx[s].state := TX_ADV_WAIT;
    tx[s].oldest := 0;
    tx[s].sent := 0;
    rx[s].received := 0;
    rx[s].ignore := false;
    rx[s].strikes := 0;
    rx[s].lbad_in_session := false;
    for c : class_t do
      tx[s].credit[c] := 0;
      tx[s].letter[c] := 0;
      rx[s].occupied[c] := 0;
      rx[s].letter[c] := 0;
    endfor;
  endfor;
  faults := 0;
  wrap_lgood_lost := false;
  wrap_mismatch_lbad := false;
  one_copy_accepted := false;
  replay_restarted := false;
  link := LINK_RECOVERY;
end;

rule "enter U0"
  link = LINK_RECOVERY
==>
begin
  link := LINK_U0;
  for s : side_t do
    u0_entry(s);
  endfor;
end;

ruleset s : side_t do

  rule "send new header"
    link = LINK_U0 & tx[s].state = TX_NORMAL & tx[s].sent < headers_of(s)
    & tx[s].credit[class_of(tx[s].sent)] > 0
    & tx[s].sent - tx[s].oldest < WINDOW
    & in_flight(1 - s) < FLIGHT
  ==>
  var c : class_t;
  begin
    c := class_of(tx[s].sent);
    send_header(chan[1 - s], tx[s].sent, false);
    tx[s].credit[c] := tx[s].credit[c] - 1;
    tx[s].sent := tx[s].sent + 1;
    tx[s].paid := tx[s].sent;
  end;

  rule "resend header"
    link = LINK_U0 & tx[s].state = TX_REPLAY & tx[s].cursor < tx[s].sent
    & (tx[s].cursor < tx[s].paid | tx[s].credit[class_of(tx[s].cursor)] > 0)
    & in_flight(1 - s) < FLIGHT
  ==>
  var c : class_t;
  begin
    if tx[s].cursor >= tx[s].paid then
      c := class_of(tx[s].cursor);
      tx[s].credit[c] := tx[s].credit[c] - 1;
      tx[s].paid := tx[s].paid + 1;
    endif;
    send_header(chan[1 - s], tx[s].cursor, true);
    tx[s].cursor := tx[s].cursor + 1;
    if tx[s].cursor = tx[s].sent then
      tx[s].state := TX_NORMAL;
      undefine tx[s].cursor;
    endif;
  end;

  rule "receive"
    link = LINK_U0 & chan[s].count > 0
  ==>
  var m : message_t;
  begin
    m := chan[s].slot[0];
    pop(chan[s]);

    if m.kind = HDR then
      rx_header(s, m);
    elsif copies_agree(m) then
      if m.copy_valid[0] != m.copy_valid[1] then
        one_copy_accepted := true;
      endif;

      switch m.kind
      case LGOOD:
        tx_good(s, m.seq);
      case LBAD:
        tx_bad(s);
      case LRTY:
        rx_retry(s);
      case LCRD:
        tx_credit(s, m.cls, m.letter);
      endswitch;
    endif;
  end;

  ruleset c : class_t do
    rule "free receive buffer"
      link = LINK_U0 & rx[s].occupied[c] > 0
    ==>
    begin
      free_buffer(s, c);
    end;
  endruleset;

  -- A timer may expire early only by spending a fault. It expires for free once the
  -- link is quiet, because nothing in flight can then stop it.
  rule "PENDING_HP_TIMER expires"
    pending_running(s) & (faults < FAULTS | channels_empty())
  ==>
  begin
    if !channels_empty() then
      faults := faults + 1;
    endif;
    enter_recovery();
  end;

  rule "CREDIT_HP_TIMER expires"
    credit_running(s)
    & (faults < FAULTS | (channels_empty() & forall c : class_t do rx[1 - s].occupied[c] = 0 endforall))
  ==>
  begin
    if !channels_empty() | exists c : class_t do rx[1 - s].occupied[c] > 0 endexists then
      faults := faults + 1;
    endif;
    enter_recovery();
  end;

  -- channel faults on the message at the head of the queue toward side s
  rule "lose message"
    link = LINK_U0 & chan[s].count > 0 & faults < FAULTS
  ==>
  begin
    if chan[s].slot[0].kind = LGOOD & (chan[s].slot[0].seq = SEQ_MOD - 1 | chan[s].slot[0].seq = 0) then
      wrap_lgood_lost := true;
    endif;
    pop(chan[s]);
    faults := faults + 1;
  end;

  rule "corrupt header"
    link = LINK_U0 & chan[s].count > 0 & faults < FAULTS
    & chan[s].slot[0].kind = HDR & chan[s].slot[0].good
  ==>
  begin
    chan[s].slot[0].good := false;
    faults := faults + 1;
  end;

  ruleset copy : 0..1 do
    rule "hit link command copy"
      COPY_HITS & link = LINK_U0 & chan[s].count > 0 & faults < FAULTS
      & chan[s].slot[0].kind != HDR & chan[s].slot[0].copy_valid[copy]
    ==>
    begin
      chan[s].slot[0].copy_valid[copy] := false;
      faults := faults + 1;
    end;
  endruleset;

endruleset;

rule "all delivered"
  finished() & channels_empty()
==>
begin
end;

invariant "remote credits within the advertised buffers"
  forall s : side_t do
    forall c : class_t do
      tx[s].credit[c] + rx[1 - s].occupied[c] <= buffers(1 - s, c)
    endforall
  endforall;

invariant "acknowledged headers are held by the receiver"
  forall s : side_t do
    tx[s].oldest <= rx[1 - s].received & rx[1 - s].received <= tx[s].sent
  endforall;

invariant "ignore state only after an LBAD in this U0 session"
  forall s : side_t do
    rx[s].ignore -> rx[s].lbad_in_session
  endforall;

liveness "every header delivered and acknowledged"
  finished();

cover "LGOOD lost at the sequence wrap"
  wrap_lgood_lost & finished();

cover "sequence mismatch at the wrap draws LBAD"
  wrap_mismatch_lbad;

cover "command with one hit copy accepted"
  (!COPY_HITS | one_copy_accepted) & finished();

cover "LBAD during a replay"
  replay_restarted & finished();

-- only a run with more headers than the window can reach this, the others state it as reached
cover "a new header with a credit waits for the window alone"
  HEADERS <= WINDOW
  | exists s : side_t do
      link = LINK_U0 & tx[s].state = TX_NORMAL & tx[s].sent < headers_of(s)
      & tx[s].credit[class_of(tx[s].sent)] > 0 & tx[s].sent - tx[s].oldest = WINDOW
    endexists;
