-- -----------------------------------------------------------------------------
-- frm_table.m : Mode table writes against checks, cycle by cycle
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes and timing
-- =============================================================================

-- Cycles are counted from the compare cycle of an overhead (0). The receive
-- mode is registered at the end of cycle ModeAt, the answer, accepted mode and
-- schedule at the end of AnswerAt, when the transmitter also reads the answer
-- that the overhead carries. The checking mask is part of PROTECT from cycle
-- CheckFrom to CheckUntil.
--
-- To stay within the time limit a run takes one reset or one clearing of
-- TX_EN, not both, so TX_EN is never cleared again after a reset, and a
-- reset takes one of the requests.
const
  NumModes   : 2;
  MaxRows    : 2;
  ModeAt     : 2;
  AnswerAt   : 3;
  CheckFrom  : 0;
  CheckUntil : AnswerAt;
  Timeout    : 1;
  Requests   : 3;
  Enables    : 1;
  Resets     : 1;

  -- Setting one false brings back the way out by TX_EN that takes a stale
  -- answer: the first ends the wait after an enable at once, the second lets
  -- a request take the kept answer that names it. Set false, the third makes
  -- reset answer the last request, so the first request after reset can take
  -- the far end's answer to the request before the reset.
  EnableWait  : true;
  StaleAnswer : true;
  ResetWait   : true;

-- =============================================================================
-- Types
-- =============================================================================

type
  Mode    : 0 .. NumModes - 1;
  Rows    : 0 .. MaxRows;
  Loaded  : 1 .. MaxRows;
  Access  : enum { NoAccess, TableWrite, SwitchWrite, SetTxEn, ClearTxEn };
  Stage   : 0 .. AnswerAt;
  Ack     : enum { AckNone, AckAccept, AckRefuse };
  TxState : enum { TxIdle, TxRequest, TxCountdown };

  -- Answer in an overhead from the far end. Live is a ghost: the far end
  -- gave the answer to the running request.
  Answer : record
    ack  : Ack;
    id   : boolean;
    mode : Mode;
    live : boolean;
  end;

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
    answer    : Answer;
    due       : boolean;
  end;

  Held : record
    valid : boolean;
    mode  : Mode;
    p     : Rows;
  end;

  -- An ended request whose frames can still reach the far end, for fewer
  -- than Timeout frames after its end
  Old : record
    valid : boolean;
    mode  : Mode;
    age   : 0 .. Timeout;
  end;

var
  table    : array [Mode] of Rows;
  check    : Check;
  rx_mode  : Held;
  accepted : Held;
  sched    : Held;
  tx_mode  : Held;
  request  : Held;

  -- transmitter
  tx_on     : boolean;
  state     : TxState;
  req_id    : boolean;
  req_sent  : boolean;
  cd        : 0 .. 1;
  sent      : 0 .. Timeout;
  answered  : boolean;
  waiting   : boolean;
  lost_id   : boolean;
  kept      : Answer;
  stale     : boolean;
  requests  : 0 .. Requests;
  enables   : 0 .. Enables;
  resets    : 0 .. Resets;

  -- far end: its answer as overheads carry it, and old frames per REQ_ID,
  -- newest the REQ_ID of the newer
  far       : Answer;
  old       : array [boolean] of Old;
  newest    : boolean;
  due       : boolean;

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

procedure no_answer(var a : Answer);
begin
  a.ack := AckNone;
  undefine a.id;
  undefine a.mode;
  undefine a.live;
end;

procedure forget(id : boolean);
begin
  old[id].valid := false;
  undefine old[id].mode;
  old[id].age := 0;
end;

function same(a : Answer; b : Answer) : boolean;
begin
  if a.ack != b.ack then
    return false;
  endif;
  return a.ack = AckNone | (a.id = b.id & a.mode = b.mode);
end;

function names(a : Answer; id : boolean; m : Mode) : boolean;
begin
  return a.ack != AckNone & a.id = id & a.mode = m;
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
-- Transmitter
-- =============================================================================

-- The frames of an ending request stay on the line for a while
procedure end_request();
begin
  if req_sent then
    old[req_id].valid := true;
    old[req_id].mode := request.mode;
    old[req_id].age := 0;
    newest := req_id;
  endif;
  state := TxIdle;
  drop(request);
  req_sent := false;
  cd := 0;
  sent := 0;
  stale := false;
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

  tx_on := true;
  state := TxIdle;
  req_id := false;
  req_sent := false;
  cd := 0;
  sent := 0;
  answered := true;
  waiting := false;
  lost_id := false;
  no_answer(kept);
  stale := false;
  requests := Requests;
  enables := Enables;
  resets := Resets;
  no_answer(far);
  for id : boolean do
    forget(id);
  endfor;
  newest := false;
  due := false;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- The AXI4-Lite access of a cycle: none, a table write (mode, P), a SWITCH
-- write (mode), TX_EN set with START_MODE (mode) or TX_EN cleared
type
  Host  : 0 .. 11;
  Start : 0 .. 36;

function host_access(h : Host) : Access;
begin
  if h = 0 then return NoAccess;
  elsif h <= 6 then return TableWrite;
  elsif h <= 8 then return SwitchWrite;
  elsif h <= 10 then return SetTxEn;
  else return ClearTxEn;
  endif;
end;

function host_mode(h : Host) : Mode;
begin
  if h = 0 | h = 11 then return 0;
  elsif h <= 6 then return (h - 1) / 3;
  elsif h <= 8 then return h - 7;
  else return h - 9;
  endif;
end;

function host_rows(h : Host) : Rows;
begin
  if h >= 1 & h <= 6 then return (h - 1) % 3; endif;
  return 0;
end;

-- The overhead whose compare starts in a cycle: none, one without a request
-- (mode, ROWS), or one with a request (mode, ROWS, CD, REQ_MODE, REQ_ROWS)
function start_field(c : Start; field : 0 .. 5) : 0 .. 2;
var k : 0 .. 31;
begin
  if c = 0 then
    return (field = 1 | field = 5) ? 1 : 0;
  elsif c <= 4 then
    k := c - 1;
    switch field
    case 0: return k / 2;
    case 1: return k % 2 + 1;
    case 5: return 1;
    else return 0;
    endswitch;
  endif;
  k := c - 5;
  switch field
  case 0: return k / 16;
  case 1: return (k / 8) % 2 + 1;
  case 2: return 1;
  case 3: return (k / 4) % 2;
  case 4: return (k / 2) % 2;
  else return k % 2 + 1;
  endswitch;
end;

-- One cycle: the AXI4-Lite access served in it, an overhead whose compare
-- starts in it, a row 0 transfer, and the pipeline step. Every state below
-- is registered at the end of the cycle, as in the RTL. Overheads carry a
-- far request only before this end's first request, TX_EN clearing and
-- reset, to stay within the time limit.
ruleset host : Host; chk : Start; row0 : boolean do
  rule "cycle"
    (chk != 0 -> !check.busy)
    & (chk > 4 -> (requests = Requests & enables = Enables & resets = Resets))
    & (host_access(host) = SetTxEn -> (!tx_on & table[host_mode(host)] != 0))
    & (host_access(host) = ClearTxEn -> (tx_on & enables > 0 & resets = Resets))
    & (row0 -> (tx_on & !due))
  ==>
  var next_table : array [Mode] of Rows;
      stage      : Stage;
      read       : boolean;
      answer     : Answer;
      next_kept  : Answer;
      timeout    : boolean;
      taken      : boolean;
      begin_req  : boolean;
      wait_done  : boolean;
      id_answer  : boolean;
      access     : Access;
      m          : Mode;
      p          : Rows;
      start      : boolean;
      mode       : Mode;
      rows       : Loaded;
      req        : boolean;
      cd_in      : boolean;
      req_mode   : Mode;
      req_rows   : Loaded;
  begin
    access := host_access(host);
    m := host_mode(host);
    p := host_rows(host);
    start := chk != 0;
    mode := start_field(chk, 0);
    rows := start_field(chk, 1);
    req := start_field(chk, 2) = 1;
    cd_in := start_field(chk, 3) = 1;
    req_mode := start_field(chk, 4);
    req_rows := start_field(chk, 5);
    next_table := table;

    -- overhead read in this cycle, before any state of the cycle changes
    read := check.busy & check.stage = AnswerAt;
    if read then
      answer := check.answer;
      next_kept := answer;
      if check.due then
        due := false;
      endif;
    else
      no_answer(answer);
      next_kept := kept;
    endif;
    wait_done := read & waiting & sent >= Timeout;
    id_answer := read & answer.ack != AckNone & answer.id = req_id & !lost_id;

    -- compare, reading the table and the far end's answer of this cycle
    if start then
      check.busy := true;
      check.stage := 0;
      check.mode := mode;
      check.rows := rows;
      check.req := req;
      check.cd := cd_in;
      check.req_mode := req_mode;
      check.req_rows := req_rows;
      check.mode_p := table[mode];
      check.req_p := table[req_mode];
      check.answer := far;
      check.due := due;
    endif;

    -- access served against PROTECT and the switch state of this cycle
    begin_req := false;
    switch access
    case TableWrite:
      if !protected(m) & p != table[m] then
        next_table[m] := p;
      endif;
    case SwitchWrite:
      begin_req := tx_on & state = TxIdle & table[m] != 0 & m != tx_mode.mode
                   & answered & requests > 0;
    endswitch;

    -- frames of ended requests age with every row 0, before this one ends
    if row0 then
      for id : boolean do
        if old[id].valid & old[id].age < Timeout then
          old[id].age := old[id].age + 1;
        endif;
      endfor;
    endif;

    -- transmit request, countdown and timeout
    if tx_on then
      timeout := state = TxRequest & row0 & sent + 1 >= Timeout;
      taken := read & state = TxRequest & !timeout & answer.ack != AckNone
               & answer.id = req_id & answer.mode = request.mode
               & !(stale & same(answer, kept));
      switch state
      case TxIdle:
        if begin_req then
          requests := requests - 1;
          state := TxRequest;
          req_id := !req_id;
          take(request, m, table[m]);
          sent := 0;
          stale := StaleAnswer & names(next_kept, req_id, m);

          -- ghost: no answer on its way is to the new request
          if far.ack != AckNone then
            far.live := false;
          endif;
          if check.busy & check.answer.ack != AckNone then
            check.answer.live := false;
          endif;
        elsif waiting & row0 & sent < Timeout then
          sent := sent + 1;
        endif;
      case TxRequest:
        if row0 then
          req_sent := true;
        endif;
        if timeout then
          end_request();
        else
          if row0 then
            sent := sent + 1;
          endif;
          if taken then
            assert answer.live "request took an answer that the far end gave to another";
            if answer.ack = AckAccept then
              state := TxCountdown;
              cd := 1;
            else
              end_request();
            endif;
          endif;
        endif;
      case TxCountdown:
        if row0 then
          if cd = 0 then
            tx_mode := request;
            end_request();
          else
            cd := cd - 1;
          endif;
        endif;
      endswitch;
      if !begin_req & read & !same(answer, kept) then
        stale := false;
      endif;
    endif;

    -- answered state and the wait after an enable
    if begin_req then
      answered := false;
    elsif wait_done | id_answer then
      answered := true;
      waiting := false;
      lost_id := false;
    elsif !tx_on & !answered then
      waiting := true;
    endif;
    kept := next_kept;

    -- enables, seen from the next cycle
    switch access
    case SetTxEn:
      tx_on := true;
      take(tx_mode, m, table[m]);
      sent := 0;
      if !EnableWait & !answered then
        answered := true;
        waiting := false;
        lost_id := false;
      endif;
    case ClearTxEn:
      enables := enables - 1;
      if state != TxIdle then
        end_request();
      endif;
      tx_on := false;
      drop(tx_mode);
      sent := 0;
      stale := false;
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
-- Reset
-- =============================================================================

-- Reset between two cycles. The frames of a running request stay on the line
-- and the far end keeps its answer.
rule "reset"
  resets > 0 & enables = Enables & requests > 0
==>
  resets := resets - 1;
  requests := requests - 1;
  if state != TxIdle then
    end_request();
  endif;

  for m : Mode do
    table[m] := 0;
  endfor;
  undefine check;
  check.busy := false;
  drop(rx_mode);
  drop(accepted);
  drop(sched);
  drop(tx_mode);

  tx_on := false;
  req_id := false;
  sent := 0;
  stale := false;
  no_answer(kept);
  if ResetWait then
    answered := false;
    lost_id := true;
  else
    answered := true;
    lost_id := false;
  endif;
  waiting := false;
endrule;

-- =============================================================================
-- Far end
-- =============================================================================

-- The far end answers the running request once one of its frames is sent.
-- Having read it, the far end can no longer read older frames.
ruleset ack : Ack do
  rule "far end answers the request"
    ack != AckNone & state != TxIdle & req_sent
  ==>
    far.ack := ack;
    far.id := req_id;
    far.mode := request.mode;
    far.live := true;
    for id : boolean do
      forget(id);
    endfor;
  endrule;
endruleset;

-- A frame of an ended request reaches the far end late, and its answer is
-- read here within Timeout frames of its row 0
ruleset ack : Ack; id : boolean do
  rule "far end answers an old request"
    ack != AckNone & old[id].valid & old[id].age < Timeout
  ==>
    far.ack := ack;
    far.id := id;
    far.mode := old[id].mode;
    far.live := false;
    due := true;
    if id = newest then
      forget(!id);
    endif;
  endrule;
endruleset;

rule "far end answer returns to none"
  far.ack != AckNone
==>
  no_answer(far);
endrule;

-- =============================================================================
-- Protocol events of the far end
-- =============================================================================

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
  tx_mode.valid -> table[tx_mode.mode] = tx_mode.p;

invariant "requested P differs from the table"
  request.valid -> table[request.mode] = request.p;
