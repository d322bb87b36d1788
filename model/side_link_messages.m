-- =============================================================================
-- side_link_messages.m : side link frames between two gates
-- =============================================================================

const
  SEQ_MOD       : 3;
  WINDOW        : 2;
  RX_DEPTH      : 2;
  TX_DEPTH      : 2;
  CREDIT_MOD    : 3;
  EPOCH_MAX     : 3;
  ROUND_MOD     : 3;
  CHANNEL_FLITS : 2;
  SERIAL_MOD    : 2;
  LIMIT         : 2;
  QUANTUM       : 1;
  CORE_RESETS   : 1;
  LINK_DOWNS    : 0;
  FLIT_FAULTS   : 0;
  ORDERS        : 3;
  REQUESTS      : 1;

type
  chip_t     : 0..1;
  seq_t      : 0..SEQ_MOD-1;
  window_t   : 0..WINDOW;
  credit_t   : 0..CREDIT_MOD-1;
  epoch_t    : 0..EPOCH_MAX;
  round_t    : 0..ROUND_MOD-1;
  serial_t   : 0..SERIAL_MOD-1;
  reserved_t : 0..2*LIMIT;
  balance_t  : -2*LIMIT..2*LIMIT;
  level_t    : -4*LIMIT..4*LIMIT;
  amount_t   : 1..2*LIMIT;
  lent_t     : 0..2*LIMIT;

  kind_t     : enum { REQUEST, GRANT, DENY, RESTORE, VOID_DONE, INIT, NAK, IDLE };
  link_t     : enum { LINK_DOWN, LINK_INIT, LINK_UP };
  walk_t     : enum { WALK_IDLE, WALK_DRAIN, WALK_RUN, WALK_LAST, WALK_END, WALK_SEND };
  nak_t      : enum { NAK_NONE, NAK_DUE, NAK_SENT };
  entry_t    : enum { ENTRY_FREE, ENTRY_OUTSTANDING, ENTRY_HOLDOFF };
  op_kind_t  : enum { OP_DECIDE, OP_RECEIPT, OP_RESTORE, OP_VOID };

  frame_t : record
    kind       : kind_t;
    epoch      : epoch_t;
    seq        : seq_t;
    ack        : seq_t;
    credit     : credit_t;
    amount     : amount_t;
    serial     : serial_t;
    up         : boolean;
    round      : round_t;
    echo_valid : boolean;
    echo       : round_t;
  end;

  flit_t : record
    start : boolean;
    bad   : boolean;
    frame : frame_t;
  end;

  channel_t : record
    flits : array [0..CHANNEL_FLITS-1] of flit_t;
    count : 0..CHANNEL_FLITS;
  end;

  payload_t : record
    kind   : kind_t;
    amount : amount_t;
    serial : serial_t;
  end;

  rx_entry_t : record
    kind   : kind_t;
    epoch  : epoch_t;
    amount : amount_t;
    serial : serial_t;
  end;

  op_t : record
    kind   : op_kind_t;
    epoch  : epoch_t;
    amount : amount_t;
  end;

  chip_state_t : record
    -- shared entry
    reserved       : reserved_t;
    balance        : balance_t;

    -- rounds and epochs
    link           : link_t;
    epoch          : epoch_t;
    ready          : boolean;
    peer_done      : boolean;
    walk           : walk_t;
    round          : round_t;
    announce_epoch : epoch_t;
    echo_valid     : boolean;
    echo           : round_t;
    init_due       : boolean;

    -- sequence, acknowledgement and credit
    replay         : array [seq_t] of payload_t;
    tx_base        : seq_t;
    tx_count       : window_t;
    tx_sent        : window_t;
    rx_expected    : seq_t;
    nak            : nak_t;
    tx_credited    : credit_t;
    credit_limit   : credit_t;
    rx_freed       : credit_t;

    -- queues
    txq            : array [0..TX_DEPTH-1] of payload_t;
    txq_count      : 0..TX_DEPTH;
    rxq            : array [0..RX_DEPTH-1] of rx_entry_t;
    rxq_count      : 0..RX_DEPTH;

    -- frame alignment
    held           : boolean;
    held_flit      : flit_t;

    -- pipeline, one link op in flight
    op_valid       : boolean;
    op             : op_t;

    -- request table, one entry
    request        : entry_t;

    -- checks only
    grants_sent      : serial_t;
    grants_applied   : serial_t;
    restores_sent    : serial_t;
    restores_applied : serial_t;
    lent             : lent_t;
    void_done_seen   : boolean;
  end;

var
  chips  : array [chip_t] of chip_state_t;
  links  : array [chip_t] of channel_t;
  phy_up : boolean;
  resets_left : 0..CORE_RESETS;
  downs_left  : 0..LINK_DOWNS;
  flits_left  : 0..FLIT_FAULTS;
  orders_left   : array [chip_t] of 0..ORDERS;
  requests_left : array [chip_t] of 0..REQUESTS;

-- =============================================================================
-- Helpers
-- =============================================================================

function peer(c : chip_t) : chip_t;
begin
  return 1 - c;
end;

function checked(c : chip_t) : level_t;
begin
  return chips[c].reserved + chips[c].balance;
end;

function growth_allowed(c : chip_t) : boolean;
begin
  return chips[c].ready;
end;

function credited(kind : kind_t) : boolean;
begin
  return kind = REQUEST | kind = GRANT | kind = RESTORE;
end;

function frame_reserved(c : chip_t) : 0..1;
begin
  if chips[c].op_valid & (chips[c].op.kind = OP_DECIDE | chips[c].op.kind = OP_VOID) then
    return 1;
  end;
  return 0;
end;

function restore_pending(c : chip_t) : boolean;
begin
  if chips[c].op_valid & chips[c].op.kind = OP_RESTORE then
    return true;
  end;
  for i : 0..RX_DEPTH-1 do
    if i < chips[c].rxq_count & chips[c].rxq[i].kind = RESTORE then
      return true;
    end;
  end;
  return false;
end;

function keepalive_useful(c : chip_t) : boolean;
begin
  return chips[peer(c)].link = LINK_UP
    & chips[peer(c)].epoch = chips[c].epoch
    & (chips[peer(c)].tx_count > 0
       | chips[peer(c)].credit_limit != (chips[c].rx_freed + RX_DEPTH) % CREDIT_MOD);
end;

function next_epoch(a : epoch_t; b : epoch_t) : epoch_t;
var n : epoch_t;
begin
  if a > b then n := a; else n := b; end;
  n := n % EPOCH_MAX + 1;
  while n = a | n = b do
    n := n % EPOCH_MAX + 1;
  end;
  return n;
end;

procedure txq_push(c : chip_t; kind : kind_t; amount : amount_t; serial : serial_t);
var p : payload_t;
begin
  assert chips[c].txq_count < TX_DEPTH "transmit queue overflow";
  undefine p;
  p.kind := kind;
  if kind = REQUEST | kind = GRANT | kind = RESTORE then
    p.amount := amount;
  end;
  if kind = GRANT | kind = RESTORE then
    p.serial := serial;
  end;
  chips[c].txq[chips[c].txq_count] := p;
  chips[c].txq_count := chips[c].txq_count + 1;
end;

procedure rxq_push(c : chip_t; f : frame_t);
var e : rx_entry_t;
begin
  assert chips[c].rxq_count < RX_DEPTH "frame received without a credit";
  undefine e;
  e.kind := f.kind;
  e.epoch := f.epoch;
  e.amount := f.amount;
  if f.kind = GRANT | f.kind = RESTORE then
    e.serial := f.serial;
  end;
  chips[c].rxq[chips[c].rxq_count] := e;
  chips[c].rxq_count := chips[c].rxq_count + 1;
end;

procedure pop_flit(c : chip_t);
begin
  for i : 0..CHANNEL_FLITS-2 do
    links[c].flits[i] := links[c].flits[i + 1];
  end;
  undefine links[c].flits[CHANNEL_FLITS-1];
  links[c].count := links[c].count - 1;
end;

procedure send_frame(c : chip_t; f : frame_t);
var n : 0..CHANNEL_FLITS;
begin
  n := links[c].count;
  assert n + 2 <= CHANNEL_FLITS "channel overflow";
  links[c].flits[n].start := true;
  links[c].flits[n].bad := false;
  links[c].flits[n].frame := f;
  links[c].flits[n + 1].start := false;
  links[c].flits[n + 1].bad := false;
  undefine links[c].flits[n + 1].frame;
  links[c].count := n + 2;
end;

procedure fill_header(c : chip_t; var f : frame_t);
begin
  f.epoch := chips[c].epoch;
  f.ack := chips[c].rx_expected;
  f.credit := (chips[c].rx_freed + RX_DEPTH) % CREDIT_MOD;
end;

-- =============================================================================
-- Requests
-- =============================================================================

procedure raise_need(c : chip_t);
begin
  if growth_allowed(c) & chips[c].link = LINK_UP & chips[c].request = ENTRY_FREE
     & requests_left[c] > 0 then
    requests_left[c] := requests_left[c] - 1;
    assert chips[c].txq_count + frame_reserved(c) < TX_DEPTH "no transmit entry for a REQUEST";
    chips[c].request := ENTRY_OUTSTANDING;
    txq_push(c, REQUEST, QUANTUM, 0);
  end;
end;

procedure check_headroom(c : chip_t);
begin
  if LIMIT - checked(c) < QUANTUM then
    raise_need(c);
  end;
end;

procedure check_ready(c : chip_t);
begin
  if !chips[c].ready & chips[c].epoch != 0 & chips[c].peer_done
     & chips[c].walk = WALK_IDLE & !restore_pending(c) then
    chips[c].ready := true;
  end;
end;

-- =============================================================================
-- Rounds and epochs
-- =============================================================================

-- State of a core just out of reset, with the round it keeps
procedure clear_chip(c : chip_t; round : round_t);
begin
  undefine chips[c];
  chips[c].reserved := 0;
  chips[c].balance := 0;
  chips[c].link := LINK_DOWN;
  chips[c].epoch := 0;
  chips[c].ready := false;
  chips[c].peer_done := false;
  chips[c].walk := WALK_IDLE;
  chips[c].round := round;
  chips[c].echo_valid := false;
  chips[c].init_due := false;
  chips[c].tx_base := 0;
  chips[c].tx_count := 0;
  chips[c].tx_sent := 0;
  chips[c].rx_expected := 0;
  chips[c].nak := NAK_NONE;
  chips[c].tx_credited := 0;
  chips[c].credit_limit := RX_DEPTH % CREDIT_MOD;
  chips[c].rx_freed := 0;
  chips[c].txq_count := 0;
  chips[c].rxq_count := 0;
  chips[c].held := false;
  chips[c].op_valid := false;
  chips[c].request := ENTRY_FREE;
  chips[c].grants_sent := 0;
  chips[c].grants_applied := 0;
  chips[c].restores_sent := 0;
  chips[c].restores_applied := 0;
  chips[c].lent := 0;
  chips[c].void_done_seen := false;
end;

procedure start_round(c : chip_t);
begin
  chips[c].round := (chips[c].round + 1) % ROUND_MOD;
  chips[c].announce_epoch := chips[c].epoch;
  chips[c].echo_valid := false;
  undefine chips[c].echo;
  chips[c].link := LINK_INIT;
  chips[c].init_due := true;
end;

procedure new_epoch(c : chip_t; e : epoch_t);
begin
  chips[c].epoch := e;
  chips[c].ready := false;
  chips[c].peer_done := false;

  -- drop everything of the earlier epoch
  undefine chips[c].replay;
  chips[c].tx_base := 0;
  chips[c].tx_count := 0;
  chips[c].tx_sent := 0;
  chips[c].rx_expected := 0;
  chips[c].nak := NAK_NONE;
  chips[c].tx_credited := 0;
  chips[c].credit_limit := RX_DEPTH % CREDIT_MOD;
  chips[c].rx_freed := 0;
  undefine chips[c].txq;
  chips[c].txq_count := 0;
  undefine chips[c].rxq;
  chips[c].rxq_count := 0;
  chips[c].request := ENTRY_FREE;

  chips[c].grants_sent := 0;
  chips[c].grants_applied := 0;
  chips[c].restores_sent := 0;
  chips[c].restores_applied := 0;
  chips[c].lent := 0;

  chips[c].walk := WALK_DRAIN;
end;

procedure complete_round(c : chip_t; peer_epoch : epoch_t);
begin
  if chips[c].announce_epoch = peer_epoch & peer_epoch != 0 then
    chips[c].tx_sent := 0;
    chips[c].nak := NAK_NONE;
  else
    new_epoch(c, next_epoch(chips[c].announce_epoch, peer_epoch));
  end;
  chips[c].link := LINK_UP;
end;

procedure receive_init(c : chip_t; f : frame_t);
var echoes_round : boolean;
begin
  echoes_round := f.echo_valid & f.echo = chips[c].round;
  if chips[c].link = LINK_INIT then
    chips[c].echo_valid := true;
    chips[c].echo := f.round;
    if echoes_round then
      complete_round(c, f.epoch);
    end;
    chips[c].init_due := true;
  elsif chips[c].link = LINK_UP then
    if echoes_round & chips[c].echo_valid & f.round = chips[c].echo then
      if !f.up then
        chips[c].init_due := true;
      end;
    else
      start_round(c);
      chips[c].echo_valid := true;
      chips[c].echo := f.round;
    end;
  end;
end;

-- =============================================================================
-- Receive
-- =============================================================================

procedure accept_frame(c : chip_t; f : frame_t);
begin
  switch f.kind
  case REQUEST:
    assert chips[c].peer_done "REQUEST before the peer's VOID_DONE";
    rxq_push(c, f);
  case GRANT:
    assert chips[c].request = ENTRY_OUTSTANDING "GRANT without an outstanding request";
    rxq_push(c, f);
  case DENY:
    assert chips[c].request = ENTRY_OUTSTANDING "DENY without an outstanding request";
    chips[c].request := ENTRY_HOLDOFF;
  case RESTORE:
    assert !chips[c].peer_done "RESTORE after the peer's VOID_DONE";
    rxq_push(c, f);
  case VOID_DONE:
    assert !chips[c].peer_done "second VOID_DONE in an epoch";
    chips[c].peer_done := true;
    chips[c].void_done_seen := true;
    check_ready(c);
  else
    error "unexpected sequenced frame";
  end;
end;

procedure receive_frame(c : chip_t; f : frame_t; good : boolean);
var distance : 0..SEQ_MOD-1;
begin
  if !good then
    if chips[c].link = LINK_UP & chips[c].nak = NAK_NONE then
      chips[c].nak := NAK_DUE;
    end;
    return;
  end;

  if f.kind = INIT then
    receive_init(c, f);
    return;
  end;

  if chips[c].link != LINK_UP | f.epoch != chips[c].epoch then
    return;
  end;

  -- acknowledgement and credit
  distance := (f.ack + SEQ_MOD - chips[c].tx_base) % SEQ_MOD;
  assert distance <= chips[c].tx_count "acknowledgement beyond the last frame sent";
  chips[c].tx_base := (chips[c].tx_base + distance) % SEQ_MOD;
  chips[c].tx_count := chips[c].tx_count - distance;
  if chips[c].tx_sent > distance then
    chips[c].tx_sent := chips[c].tx_sent - distance;
  else
    chips[c].tx_sent := 0;
  end;
  for s : seq_t do
    if (s + SEQ_MOD - chips[c].tx_base) % SEQ_MOD >= chips[c].tx_count then
      undefine chips[c].replay[s];
    end;
  end;
  assert (f.credit + CREDIT_MOD - chips[c].tx_credited) % CREDIT_MOD <= RX_DEPTH
    "credit count beyond the receive queue";
  chips[c].credit_limit := f.credit;

  switch f.kind
  case NAK:
    chips[c].tx_sent := 0;
  case IDLE:
  else
    if f.seq = chips[c].rx_expected then
      chips[c].rx_expected := (chips[c].rx_expected + 1) % SEQ_MOD;
      chips[c].nak := NAK_NONE;
      accept_frame(c, f);
    else
      if chips[c].nak = NAK_NONE then
        chips[c].nak := NAK_DUE;
      end;
    end;
  end;
end;

-- =============================================================================
-- Pipeline ops
-- =============================================================================

procedure commit_op(c : chip_t);
var o : op_t;
begin
  o := chips[c].op;
  chips[c].op_valid := false;
  undefine chips[c].op;

  switch o.kind
  case OP_DECIDE:
    if checked(c) + o.amount + QUANTUM <= LIMIT then
      chips[c].balance := chips[c].balance + o.amount;
      if o.epoch = chips[c].epoch then
        txq_push(c, GRANT, o.amount, chips[c].grants_sent);
        chips[c].grants_sent := (chips[c].grants_sent + 1) % SERIAL_MOD;
        chips[c].lent := chips[c].lent + o.amount;
      end;
    else
      if o.epoch = chips[c].epoch then
        txq_push(c, DENY, 1, 0);
      end;
    end;

  case OP_RECEIPT:
    chips[c].balance := chips[c].balance - o.amount;
    if o.epoch = chips[c].epoch then
      assert chips[c].request = ENTRY_OUTSTANDING "receipt without an outstanding request";
      chips[c].request := ENTRY_FREE;
    end;
    if o.epoch = chips[peer(c)].epoch then
      chips[peer(c)].lent := chips[peer(c)].lent - o.amount;
    end;

  case OP_RESTORE:
    chips[c].balance := chips[c].balance + o.amount;

  case OP_VOID:
    if chips[c].balance > 0 then
      chips[c].balance := 0;
    elsif chips[c].balance < 0 & o.epoch = chips[c].epoch then
      txq_push(c, RESTORE, -chips[c].balance, chips[c].restores_sent);
      chips[c].restores_sent := (chips[c].restores_sent + 1) % SERIAL_MOD;
    end;
    if o.epoch = chips[c].epoch & chips[c].walk = WALK_LAST then
      chips[c].walk := WALK_END;
    end;
  end;

  check_headroom(c);
  check_ready(c);
end;

-- =============================================================================
-- Rules of each chip
-- =============================================================================

ruleset c : chip_t do

  -- orders
  rule "order"
    orders_left[c] > 0
  ==>
  begin
    orders_left[c] := orders_left[c] - 1;
    if growth_allowed(c) & checked(c) + 1 <= LIMIT then
      assert chips[c].void_done_seen "growth approved after a reset before VOID_DONE";
      chips[c].reserved := chips[c].reserved + 1;
      check_headroom(c);
    else
      raise_need(c);
    end;
  end;

  -- transmit
  rule "send INIT"
    chips[c].link != LINK_DOWN
    & links[c].count + 2 <= CHANNEL_FLITS
    & (chips[c].init_due | (chips[c].link = LINK_INIT & links[c].count = 0))
  ==>
  var f : frame_t;
  begin
    undefine f;
    f.kind := INIT;
    f.epoch := chips[c].announce_epoch;
    f.up := chips[c].link = LINK_UP;
    f.round := chips[c].round;
    f.echo_valid := chips[c].echo_valid;
    if chips[c].echo_valid then
      f.echo := chips[c].echo;
    end;
    chips[c].init_due := false;
    send_frame(c, f);
  end;

  rule "send NAK"
    chips[c].link = LINK_UP & chips[c].nak = NAK_DUE & links[c].count + 2 <= CHANNEL_FLITS
  ==>
  var f : frame_t;
  begin
    undefine f;
    f.kind := NAK;
    fill_header(c, f);
    chips[c].nak := NAK_SENT;
    send_frame(c, f);
  end;

  rule "send sequenced frame"
    chips[c].link = LINK_UP
    & links[c].count + 2 <= CHANNEL_FLITS
    & (chips[c].tx_sent < chips[c].tx_count
       | (chips[c].tx_count < WINDOW & chips[c].txq_count > 0
          & (!credited(chips[c].txq[0].kind) | chips[c].tx_credited != chips[c].credit_limit)))
  ==>
  var f : frame_t;
      p : payload_t;
      s : seq_t;
  begin
    s := (chips[c].tx_base + chips[c].tx_sent) % SEQ_MOD;
    if chips[c].tx_sent < chips[c].tx_count then
      p := chips[c].replay[s];
    else
      p := chips[c].txq[0];
      for i : 0..TX_DEPTH-2 do
        chips[c].txq[i] := chips[c].txq[i + 1];
      end;
      undefine chips[c].txq[TX_DEPTH-1];
      chips[c].txq_count := chips[c].txq_count - 1;
      chips[c].replay[s] := p;
      chips[c].tx_count := chips[c].tx_count + 1;
      if credited(p.kind) then
        chips[c].tx_credited := (chips[c].tx_credited + 1) % CREDIT_MOD;
      end;
      -- The walk ends when VOID_DONE leaves the transmit queue, so that
      -- VOID_DONE never holds an entry that a REQUEST or a reply needs.
      if p.kind = VOID_DONE then
        assert chips[c].walk = WALK_SEND "VOID_DONE sent outside a walk";
        chips[c].walk := WALK_IDLE;
        check_ready(c);
      end;
    end;
    chips[c].tx_sent := chips[c].tx_sent + 1;
    undefine f;
    f.kind := p.kind;
    f.seq := s;
    if !isundefined(p.amount) then
      f.amount := p.amount;
    end;
    if !isundefined(p.serial) then
      f.serial := p.serial;
    end;
    fill_header(c, f);
    send_frame(c, f);
  end;

  -- Acknowledgements and credits go back with the next frame, or with an
  -- IDLE once the link is quiet and the peer waits for them. That stands for
  -- the keep-alive timer.
  rule "send IDLE"
    chips[c].link = LINK_UP
    & links[c].count + 2 <= CHANNEL_FLITS
    & links[c].count = 0 & links[peer(c)].count = 0
    & keepalive_useful(c)
  ==>
  var f : frame_t;
  begin
    undefine f;
    f.kind := IDLE;
    fill_header(c, f);
    send_frame(c, f);
  end;

  -- The timeout is taken only once the link is quiet and the peer has not
  -- received the oldest frame, which stands for a replay timer longer than
  -- the round trip and the keep-alive interval.
  rule "replay timeout"
    chips[c].link = LINK_UP
    & chips[c].tx_count > 0
    & chips[c].tx_sent = chips[c].tx_count
    & links[c].count = 0
    & links[peer(c)].count = 0
    & !(chips[peer(c)].link = LINK_UP & chips[peer(c)].epoch = chips[c].epoch
        & chips[peer(c)].rx_expected != chips[c].tx_base)
  ==>
  begin
    chips[c].tx_sent := 0;
  end;

  -- receive one flit from the peer
  rule "receive flit"
    links[peer(c)].count > 0
  ==>
  var f : flit_t;
      frame : frame_t;
      good : boolean;
  begin
    -- Both flits of a whole frame are taken in one step, to keep the states
    -- few. Flit faults and link-downs still leave single flits.
    if !chips[c].held & links[peer(c)].count >= 2
       & links[peer(c)].flits[0].start & !links[peer(c)].flits[1].start then
      f := links[peer(c)].flits[0];
      pop_flit(peer(c));
      if chips[c].link != LINK_DOWN then
        chips[c].held := true;
        chips[c].held_flit := f;
      end;
    end;

    f := links[peer(c)].flits[0];
    pop_flit(peer(c));

    if chips[c].link = LINK_DOWN then
      -- dropped
    elsif f.start then
      chips[c].held := true;
      chips[c].held_flit := f;
    elsif chips[c].held then
      frame := chips[c].held_flit.frame;
      good := !chips[c].held_flit.bad & !f.bad;
      chips[c].held := false;
      undefine chips[c].held_flit;
      receive_frame(c, frame, good);
    end;
  end;

  -- link ops from the receive queue
  rule "issue link op"
    !chips[c].op_valid
    & chips[c].walk = WALK_IDLE
    & chips[c].rxq_count > 0
    & (chips[c].rxq[0].kind != REQUEST | chips[c].txq_count < TX_DEPTH)
  ==>
  var e : rx_entry_t;
  begin
    e := chips[c].rxq[0];
    for i : 0..RX_DEPTH-2 do
      chips[c].rxq[i] := chips[c].rxq[i + 1];
    end;
    undefine chips[c].rxq[RX_DEPTH-1];
    chips[c].rxq_count := chips[c].rxq_count - 1;
    chips[c].rx_freed := (chips[c].rx_freed + 1) % CREDIT_MOD;

    assert e.epoch = chips[c].epoch "link op of an earlier epoch issued";
    chips[c].op_valid := true;
    chips[c].op.epoch := e.epoch;
    chips[c].op.amount := e.amount;
    switch e.kind
    case REQUEST:
      chips[c].op.kind := OP_DECIDE;
    case GRANT:
      assert e.serial = chips[c].grants_applied "GRANT applied twice or skipped";
      chips[c].grants_applied := (chips[c].grants_applied + 1) % SERIAL_MOD;
      chips[c].op.kind := OP_RECEIPT;
    case RESTORE:
      assert e.serial = chips[c].restores_applied "RESTORE applied twice or skipped";
      chips[c].restores_applied := (chips[c].restores_applied + 1) % SERIAL_MOD;
      chips[c].op.kind := OP_RESTORE;
    else
      error "unexpected receive queue entry";
    end;
  end;

  -- void walk
  rule "walk drained"
    chips[c].walk = WALK_DRAIN
    & !(chips[c].op_valid & chips[c].op.epoch != chips[c].epoch)
  ==>
  begin
    chips[c].walk := WALK_RUN;
  end;

  rule "issue void"
    chips[c].walk = WALK_RUN & !chips[c].op_valid & chips[c].txq_count < TX_DEPTH
  ==>
  begin
    chips[c].op_valid := true;
    chips[c].op.kind := OP_VOID;
    chips[c].op.epoch := chips[c].epoch;
    undefine chips[c].op.amount;
    chips[c].walk := WALK_LAST;
  end;

  rule "send VOID_DONE"
    chips[c].walk = WALK_END & chips[c].txq_count < TX_DEPTH
  ==>
  begin
    txq_push(c, VOID_DONE, 1, 0);
    chips[c].walk := WALK_SEND;
  end;

  rule "commit link op"
    chips[c].op_valid
  ==>
  begin
    commit_op(c);
  end;

  rule "hold-off ends"
    chips[c].request = ENTRY_HOLDOFF
  ==>
  begin
    chips[c].request := ENTRY_FREE;
  end;

  -- link and core events
  rule "link seen up"
    phy_up & chips[c].link = LINK_DOWN
  ==>
  begin
    start_round(c);
  end;

  -- The round number survives a core reset, so that an INIT echoing a round
  -- of the chip before its reset cannot complete a round after it. Inbound
  -- flits are dropped, and flits already sent still reach the peer.
  rule "core reset"
    resets_left > 0
  ==>
  var round : round_t;
  begin
    resets_left := resets_left - 1;
    round := chips[c].round;
    clear_chip(c, round);
    undefine links[peer(c)];
    links[peer(c)].count := 0;
    if phy_up then
      start_round(c);
    end;
  end;

  -- single flit faults at the head of the chip's outbound channel
  rule "lose flit"
    flits_left > 0 & links[c].count > 0
  ==>
  begin
    flits_left := flits_left - 1;
    for i : 0..CHANNEL_FLITS-2 do
      links[c].flits[i] := links[c].flits[i + 1];
    end;
    undefine links[c].flits[CHANNEL_FLITS-1];
    links[c].count := links[c].count - 1;
  end;

  rule "corrupt flit"
    flits_left > 0 & links[c].count > 0
  ==>
  begin
    flits_left := flits_left - 1;
    links[c].flits[0].bad := true;
  end;

  rule "corrupt frame-start bit"
    flits_left > 0 & links[c].count > 0
  ==>
  begin
    flits_left := flits_left - 1;
    links[c].flits[0].bad := true;
    links[c].flits[0].start := !links[c].flits[0].start;
    if !links[c].flits[0].start then
      undefine links[c].flits[0].frame;
    end;
  end;

end;

-- =============================================================================
-- PHY
-- =============================================================================

rule "link down"
  phy_up & downs_left > 0
==>
begin
  downs_left := downs_left - 1;
  phy_up := false;
  for c : chip_t do
    undefine links[c];
    links[c].count := 0;
    chips[c].link := LINK_DOWN;
    chips[c].held := false;
    undefine chips[c].held_flit;
    chips[c].init_due := false;
  end;
end;

rule "link up"
  !phy_up
==>
begin
  phy_up := true;
end;

-- =============================================================================
-- Start: both cores just out of reset with the link up
-- =============================================================================

startstate
begin
  undefine chips;
  undefine links;
  phy_up := true;
  resets_left := CORE_RESETS;
  downs_left := LINK_DOWNS;
  flits_left := FLIT_FAULTS;
  for c : chip_t do
    clear_chip(c, 0);
    links[c].count := 0;
    orders_left[c] := ORDERS;
    requests_left[c] := REQUESTS;
    start_round(c);
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function settled_chip(c : chip_t) : boolean;
begin
  return chips[c].link = LINK_UP
    & chips[c].ready
    & chips[c].walk = WALK_IDLE
    & chips[c].request = ENTRY_FREE
    & chips[c].txq_count = 0
    & chips[c].tx_count = 0
    & chips[c].rxq_count = 0
    & !chips[c].op_valid;
end;

function synchronized() : boolean;
begin
  return chips[0].link = LINK_UP & chips[1].link = LINK_UP
    & chips[0].epoch = chips[1].epoch
    & growth_allowed(0) & growth_allowed(1);
end;

function settled() : boolean;
begin
  return settled_chip(0) & settled_chip(1) & synchronized()
    & links[0].count = 0 & links[1].count = 0;
end;

invariant "joint reserved within the joint limit"
  chips[0].reserved + chips[1].reserved <= 2 * LIMIT;

invariant "checked state within the limit"
  forall c : chip_t do checked(c) <= LIMIT end;

invariant "transfer balances equal the grants in flight"
  synchronized() -> chips[0].balance + chips[1].balance = chips[0].lent + chips[1].lent;

invariant "every grant and restore applied once when settled"
  settled() ->
    (chips[0].grants_sent = chips[1].grants_applied
     & chips[1].grants_sent = chips[0].grants_applied
     & chips[0].restores_sent = chips[1].restores_applied
     & chips[1].restores_sent = chips[0].restores_applied
     & chips[0].balance + chips[1].balance = 0);

liveness "both chips settle"
  settled();
