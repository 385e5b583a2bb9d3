-- -----------------------------------------------------------------------------
-- frm_table.m : Mode table writes against checks, cycle by cycle
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes and timing
-- =============================================================================

-- Cycles are counted from the compare cycle of an overhead (0). The receive
-- mode is registered at the end of cycle ModeAt, the answer, accepted mode and
-- schedule at the end of AnswerAt. The checking mask is part of PROTECT from
-- cycle CheckFrom to CheckUntil.
const
  NumModes   : 2;
  MaxRows    : 2;
  ModeAt     : 2;
  AnswerAt   : 3;
  CheckFrom  : 0;
  CheckUntil : AnswerAt;

-- =============================================================================
-- Types
-- =============================================================================

type
  Mode   : 0 .. NumModes - 1;
  Rows   : 0 .. MaxRows;
  Loaded : 1 .. MaxRows;
  Access : enum { NoAccess, TableWrite, SwitchWrite };
  Stage  : 0 .. AnswerAt;

  -- A read overhead under evaluation, with the P compared for its entries
  Check : record
    busy      : boolean;
    stage     : Stage;
    mode      : Mode;
    rows      : Loaded;
    req       : boolean;
    cd        : boolean;
    req_mode  : Mode;
    req_rows  : Loaded;
    mode_p    : Rows;
    req_p     : Rows;
  end;

  Held : record
    valid : boolean;
    mode  : Mode;
    p     : Rows;
  end;

var
  table    : array [Mode] of Rows;
  check    : Check;
  rx_mode  : Held;
  accepted : Held;
  sched    : Held;
  tx_mode  : Held;
  request  : Held;

-- =============================================================================
-- Protection
-- =============================================================================

function holds(h : Held; m : Mode) : boolean;
begin
  return h.valid & h.mode = m;
end;

function checking(m : Mode) : boolean;
begin
  return check.busy & check.stage >= CheckFrom & check.stage <= CheckUntil
       & (check.mode = m | (check.req & check.req_mode = m));
end;

function protected(m : Mode) : boolean;
begin
  return holds(tx_mode, m) | holds(request, m) | holds(rx_mode, m)
       | holds(accepted, m) | holds(sched, m) | checking(m);
end;

procedure take(var h : Held; m : Mode; p : Rows);
begin
  h.valid := true;
  h.mode := m;
  h.p := p;
end;

procedure drop(var h : Held);
begin
  h.valid := false;
  undefine h.mode;
  undefine h.p;
end;

-- =============================================================================
-- Receiver decision
-- =============================================================================

-- Rule 2 for the frame mode, the request check and the schedule check, each
-- from the P read in the compare cycle
procedure decide(stage : Stage);
begin
  if stage = ModeAt & check.mode_p = check.rows then
    take(rx_mode, check.mode, check.mode_p);
    if holds(accepted, check.mode) then
      drop(accepted);
    endif;
  endif;

  if stage = AnswerAt & check.req then
    if check.req_p = check.req_rows then
      take(accepted, check.req_mode, check.req_p);
      if check.cd & !sched.valid then
        take(sched, check.req_mode, check.req_p);
      endif;
    else
      drop(accepted);
    endif;
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  for m : Mode do
    table[m] := 0;
  endfor;
  table[0] := 1;

  undefine check;
  check.busy := false;
  drop(rx_mode);
  drop(accepted);
  drop(sched);
  take(tx_mode, 0, 1);
  drop(request);
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- One cycle: the AXI4-Lite access served in it, an overhead whose compare
-- starts in it, and the pipeline step
ruleset access : Access; m : Mode; p : Rows;
        start : boolean; mode : Mode; rows : Loaded; req : boolean;
        cd : boolean; req_mode : Mode; req_rows : Loaded do
  rule "cycle"
    (access = NoAccess -> (m = 0 & p = 0))
    & (access = SwitchWrite -> p = 0)
    & (start -> !check.busy)
    & (!start -> (mode = 0 & rows = 1 & !req & !cd & req_mode = 0 & req_rows = 1))
    & (!req -> (!cd & req_mode = 0 & req_rows = 1))
  ==>
  var next_table : array [Mode] of Rows;
      stage      : Stage;
  begin
    next_table := table;

    -- compare, reading the table of this cycle
    if start then
      check.busy := true;
      check.stage := 0;
      check.mode := mode;
      check.rows := rows;
      check.req := req;
      check.cd := cd;
      check.req_mode := req_mode;
      check.req_rows := req_rows;
      check.mode_p := table[mode];
      check.req_p := table[req_mode];
    endif;

    -- access served against PROTECT of this cycle, seen from the next
    switch access
    case TableWrite:
      if !protected(m) & p != table[m] then
        next_table[m] := p;
      endif;
    case SwitchWrite:
      if !request.valid & table[m] != 0 & m != tx_mode.mode then
        take(request, m, table[m]);
      endif;
    endswitch;

    -- decision effects of this cycle, registered at its end
    if check.busy then
      stage := check.stage;
      if stage = AnswerAt then
        check.busy := false;
      endif;
      decide(stage);
      if check.busy then
        check.stage := stage + 1;
      endif;
    endif;
    if !check.busy then
      undefine check;
      check.busy := false;
    endif;

    table := next_table;
  endrule;
endruleset;

-- =============================================================================
-- Protocol events
-- =============================================================================

rule "request ends"
  request.valid
==>
  drop(request);
endrule;

rule "switch frame sent"
  request.valid
==>
  tx_mode := request;
  drop(request);
endrule;

rule "accept released"
  accepted.valid
==>
  drop(accepted);
endrule;

rule "switch frame received"
  sched.valid
==>
  rx_mode := sched;
  drop(sched);
  if holds(accepted, rx_mode.mode) then
    drop(accepted);
  endif;
endrule;

rule "alignment lost"
  rx_mode.valid | sched.valid
==>
  drop(rx_mode);
  drop(sched);
endrule;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "entry under check rewritten"
  check.busy ->
    (table[check.mode] = check.mode_p
     & (!check.req | table[check.req_mode] = check.req_p));

invariant "receive mode P differs from the table"
  rx_mode.valid -> table[rx_mode.mode] = rx_mode.p;

invariant "accepted P differs from the table"
  accepted.valid -> table[accepted.mode] = accepted.p;

invariant "scheduled P differs from the table"
  sched.valid -> table[sched.mode] = sched.p;

invariant "transmit P differs from the table"
  table[tx_mode.mode] = tx_mode.p;

invariant "requested P differs from the table"
  request.valid -> table[request.mode] = request.p;
