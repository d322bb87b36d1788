-- =============================================================================
-- side_link_pipeline.m : one shared entry through the commit group
-- =============================================================================

const
  LIMIT          : 2;
  QUANTUM        : 1;
  BALANCE_MAX    : 2;
  RESERVED_MAX   : LIMIT + BALANCE_MAX;

  -- false: the state word is written at c8 in the commit cycle (account)
  -- true:  written at c9 from the last-write register (firm and trader)
  LAST_WRITE_RAM : true;

type
  kind_t     : enum { NONE, ORDER, RELEASE, DECIDE, RECEIPT, RESTORE, VOID };
  stage_t    : 4..8;
  balance_t  : -BALANCE_MAX..BALANCE_MAX;
  reserved_t : 0..RESERVED_MAX;
  checked_t  : -BALANCE_MAX..RESERVED_MAX + BALANCE_MAX;

  word_t : record
    x : checked_t;
    t : balance_t;
  end;

  op_t : record
    kind    : kind_t;
    allowed : boolean;     -- growth allowed when an order was issued
    view    : word_t;      -- from c5
    amount  : balance_t;   -- positive T of a void, taken at c5
  end;

var
  stages     : array [stage_t] of op_t;
  ram        : word_t;
  last_valid : boolean;
  last_write : word_t;

  -- side link state seen by the issue rules
  walking    : boolean;
  void_sent  : boolean;
  ready      : boolean;

  -- reference, one op at a time in issue order
  reserved   : reserved_t;
  balance    : balance_t;

-- =============================================================================
-- Issue rules
-- =============================================================================

function is_link_op(k : kind_t) : boolean;
begin
  return k = DECIDE | k = RECEIPT | k = RESTORE | k = VOID;
end;

function link_op_in_flight() : boolean;
begin
  for s : stage_t do
    if is_link_op(stages[s].kind) then
      return true;
    end;
  end;
  return false;
end;

function kind_in_flight(k : kind_t) : boolean;
begin
  for s : stage_t do
    if stages[s].kind = k then
      return true;
    end;
  end;
  return false;
end;

-- smallest and largest T once every op in flight has committed
function balance_low() : checked_t;
var t : checked_t;
begin
  t := balance;
  for s : stage_t do
    switch stages[s].kind
    case RECEIPT: t := t - 1;
    case RESTORE: t := t + 1;
    case VOID:    t := 0;
    else
    end;
  end;
  return t;
end;

function balance_high() : checked_t;
var t : checked_t;
begin
  t := balance;
  for s : stage_t do
    switch stages[s].kind
    case DECIDE:  t := t + 1;
    case RECEIPT: t := t - 1;
    case RESTORE: t := t + 1;
    case VOID:    t := 0;
    else
    end;
  end;
  return t;
end;

function releases_in_flight() : reserved_t;
var n : reserved_t;
begin
  n := 0;
  for s : stage_t do
    if stages[s].kind = RELEASE then
      n := n + 1;
    end;
  end;
  return n;
end;

function issuable(k : kind_t) : boolean;
begin
  switch k
  case NONE, ORDER:
    return true;
  case RELEASE:
    return reserved > releases_in_flight();
  case DECIDE:
    return !walking & balance_high() < BALANCE_MAX;
  case RECEIPT:
    return !walking & ready & balance_low() > -BALANCE_MAX;
  case RESTORE:
    return !walking & !ready & balance_high() < BALANCE_MAX;
  case VOID:
    return walking & !void_sent & !link_op_in_flight();
  end;
  return false;
end;

-- =============================================================================
-- Commit at c8
-- =============================================================================

procedure commit(var next : word_t; var changed : boolean);
var o    : op_t;
    w    : word_t;
    pass : boolean;
begin
  o := stages[8];
  changed := false;
  if o.kind = NONE then
    return;
  end;

  -- forwarding select, the op one ahead last
  if last_valid then
    w := last_write;
  else
    w := o.view;
  end;

  assert w.x = reserved + balance "forwarded X differs from R + T";
  assert w.t = balance "forwarded T differs";

  next := w;
  changed := true;
  switch o.kind
  case ORDER:
    pass := o.allowed & w.x + 1 <= LIMIT;
    assert pass = (o.allowed & reserved + balance + 1 <= LIMIT) "credit decision differs";
    if pass then
      next.x := w.x + 1;
      reserved := reserved + 1;
    end;
  case RELEASE:
    next.x := w.x - 1;
    reserved := reserved - 1;
  case DECIDE:
    pass := w.x + 1 + QUANTUM <= LIMIT;
    assert pass = (reserved + balance + 1 + QUANTUM <= LIMIT) "grant decision differs";
    if pass then
      next.x := w.x + 1;
      next.t := w.t + 1;
      balance := balance + 1;
    end;
  case RECEIPT:
    next.x := w.x - 1;
    next.t := w.t - 1;
    balance := balance - 1;
  case RESTORE:
    next.x := w.x + 1;
    next.t := w.t + 1;
    balance := balance + 1;
  case VOID:
    -- a release of the amount read at c5
    next.x := w.x - o.amount;
    next.t := w.t - o.amount;
    if balance > 0 then
      balance := 0;
    end;
  end;

  assert next.x = reserved + balance "written X differs from R + T";
  assert next.t = balance "written T differs";
end;

-- =============================================================================
-- One clock
-- =============================================================================

procedure clock(k : kind_t);
var next     : word_t;
    changed  : boolean;
    read     : word_t;
begin
  undefine next;
  commit(next, changed);

  -- RAM read at c4 returns the word before this cycle's write
  read := ram;
  if LAST_WRITE_RAM then
    if last_valid then
      ram := last_write;
      read := last_write;
    end;
  elsif changed then
    ram := next;
  end;

  if changed then
    last_valid := true;
    last_write := next;
  else
    last_valid := false;
    undefine last_write;
  end;

  -- advance
  stages[8] := stages[7];
  stages[7] := stages[6];
  stages[6] := stages[5];
  stages[5] := stages[4];
  if stages[5].kind != NONE then
    stages[5].view := read;
  end;

  -- merge this cycle's commit into c5 to c7
  if last_valid then
    for s : 5..7 do
      if stages[s].kind != NONE then
        stages[s].view := last_write;
      end;
    end;
  end;

  -- a void takes back only a positive T
  if stages[5].kind = VOID then
    if stages[5].view.t > 0 then
      stages[5].amount := stages[5].view.t;
    else
      stages[5].amount := 0;
    end;
  end;

  -- issue into c4
  undefine stages[4];
  stages[4].kind := k;
  if k = ORDER then
    stages[4].allowed := !walking & ready;
  end;
  if k = VOID then
    void_sent := true;
  end;
end;

ruleset k : kind_t do
  rule "clock"
    issuable(k)
  ==>
  begin
    clock(k);
  end;
end;

-- =============================================================================
-- Side link events
-- =============================================================================

rule "new epoch, walk starts"
  !walking
==>
begin
  walking := true;
  void_sent := false;
  ready := false;
end;

rule "walk ends"
  walking & void_sent & !kind_in_flight(VOID)
==>
begin
  walking := false;
  void_sent := false;
end;

rule "share-ready"
  !ready & !walking & !kind_in_flight(RESTORE)
==>
begin
  ready := true;
end;

-- =============================================================================
-- Start: a chip just out of reset, or one with its state kept
-- =============================================================================

ruleset start_fresh : boolean do
  startstate
  begin
    undefine stages;
    for s : stage_t do
      stages[s].kind := NONE;
    end;
    ram.x := 0;
    ram.t := 0;
    last_valid := false;
    undefine last_write;
    walking := false;
    void_sent := false;
    ready := !start_fresh;
    reserved := 0;
    balance := 0;
  end;
end;

invariant "RAM and the ops in flight hold X = R + T when idle"
  (forall s : stage_t do stages[s].kind = NONE end & !last_valid)
    -> (ram.x = reserved + balance & ram.t = balance);
