-- -----------------------------------------------------------------------------
-- frm_switch.m : FEC-mode switch messages between two ends
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes
-- =============================================================================

-- A run takes at most one table write, three switch requests, and one loss
-- of alignment, TX_EN restart or reset of an end, to stay within the time
-- limit. Left out are RX_EN, SWITCH_CFG, the frame counter, lanes, BIP and
-- delivery, a frame with one good overhead that is not read, and host writes
-- after a reset other than the load of entry 1.
const
  NumModes  : 2;
  MaxRows   : 2;
  Depth     : 1;
  Countdown : 2;
  Timeout   : 3;
  Writes    : 1;
  Losses    : 1;
  Requests  : 3;
  Enables   : 1;
  Resets    : 1;

  -- Setting one of these false brings back a failing case. The first keeps
  -- rule 3 from deciding a frame while an accept is held and no schedule
  -- exists. The second refuses a request until an answer to the previous one
  -- has been read, so no answer of an older request with the same REQ_ID is
  -- left on the line. The third and fourth close the way out by TX_EN: the
  -- last request counts as answered only at the first read after T frames
  -- from the enable, and a request ignores the kept answer that names it
  -- until the far end's answer changes. With both false, setting TX_EN
  -- answers the last request at once. The fifth leaves the last request
  -- unanswered after reset, and no ACK_ID answers it before the wait after
  -- the enable ends. Set false, reset answers it, so the first request after
  -- reset can take the far end's answer to the request before the reset.
  -- The sixth also holds rule 3 off without a schedule from reset until an
  -- overhead with REQ = 0 is read, because the far end can still be counting
  -- down on an accept that the reset cleared.
  HoldRule3    : true;
  AnsweredOnly : true;
  EnableWait   : true;
  StaleAnswer  : true;
  ResetWait    : true;
  ResetHold    : true;

-- =============================================================================
-- Types
-- =============================================================================

type
  Side    : scalarset(2);
  Mode    : 0 .. NumModes - 1;
  Rows    : 0 .. MaxRows;
  Ack     : enum { AckNone, AckAccept, AckRefuse };
  TxState : enum { TxIdle, TxRequest, TxCountdown };
  Arrival : enum { Read, Bad };

  Frame : record
    mode      : Mode;
    rows      : Rows;
    req       : boolean;
    req_id    : boolean;
    req_mode  : Mode;
    req_rows  : Rows;
    cd        : 0 .. Countdown;
    ack       : Ack;
    ack_id    : boolean;
    ack_mode  : Mode;
    -- ghost
    live_req  : boolean;
    live_ack  : boolean;
    restart   : boolean;
  end;

  Channel : record
    count : 0 .. Depth;
    slot  : array [0 .. Depth - 1] of Frame;
  end;

  Transmitter : record
    enabled   : boolean;
    restarted : boolean;
    mode      : Mode;
    state     : TxState;
    req_id    : boolean;
    req_mode  : Mode;
    req_rows  : Rows;
    sent      : 0 .. Timeout;
    cd        : 1 .. Countdown;
    answered  : boolean;
    waiting   : boolean;
    lost_id   : boolean;
    since     : 0 .. Timeout;
    kept      : Ack;
    kept_id   : boolean;
    kept_mode : Mode;
    stale     : boolean;
  end;

  Receiver : record
    aligned    : boolean;
    known      : boolean;
    mode       : Mode;
    sched      : boolean;
    sched_mode : Mode;
    sched_left : 1 .. Countdown;
    ack        : Ack;
    ack_id     : boolean;
    ack_mode   : Mode;
    accepted   : boolean;
    acc_mode   : Mode;
    idle_reads : 0 .. 2;
    reset_hold : boolean;
    -- ghost
    live_ack   : boolean;
  end;

var
  table         : array [Side] of array [Mode] of Rows;
  tx            : array [Side] of Transmitter;
  rx            : array [Side] of Receiver;
  link          : array [Side] of Channel;
  period_sent   : array [Side] of boolean;
  writes_left   : 0 .. Writes;
  losses_left   : 0 .. Losses;
  requests_left : 0 .. Requests;
  enables_left  : 0 .. Enables;
  resets_left   : 0 .. Resets;

-- =============================================================================
-- Helpers
-- =============================================================================

function peer(s : Side) : Side;
begin
  for t : Side do
    if t != s then return t; endif;
  endfor;
  return s;
end;

function protected(s : Side; m : Mode) : boolean;
begin
  return (tx[s].enabled & tx[s].mode = m)
       | (tx[s].state != TxIdle & tx[s].req_mode = m)
       | (rx[s].known & rx[s].mode = m)
       | (rx[s].sched & rx[s].sched_mode = m)
       | (rx[s].accepted & rx[s].acc_mode = m);
end;

function confirms(s : Side; f : Frame; m : Mode) : boolean;
begin
  return f.mode = m & table[s][m] != 0 & f.rows = table[s][m];
end;

procedure push(s : Side; f : Frame);
begin
  link[s].slot[link[s].count] := f;
  link[s].count := link[s].count + 1;
end;

procedure pop(s : Side);
begin
  for i := 0 to Depth - 1 do
    if i + 1 < Depth then
      link[s].slot[i] := link[s].slot[i + 1];
    endif;
  endfor;
  undefine link[s].slot[Depth - 1];
  link[s].count := link[s].count - 1;
end;

procedure end_request(s : Side);
begin
  tx[s].state := TxIdle;
  tx[s].stale := false;
  undefine tx[s].req_mode;
  undefine tx[s].req_rows;
  undefine tx[s].sent;
  undefine tx[s].cd;
end;

-- The kept answer names a request of this REQ_ID and mode
function kept_names(s : Side; id : boolean; m : Mode) : boolean;
begin
  return tx[s].kept != AckNone & tx[s].kept_id = id & tx[s].kept_mode = m;
end;

function same_answer(s : Side; f : Frame) : boolean;
begin
  if f.ack != tx[s].kept then
    return false;
  endif;
  return f.ack = AckNone | (f.ack_id = tx[s].kept_id & f.ack_mode = tx[s].kept_mode);
end;

procedure release(s : Side);
begin
  rx[s].accepted := false;
  undefine rx[s].acc_mode;
end;

procedure cancel_schedule(s : Side);
begin
  rx[s].sched := false;
  undefine rx[s].sched_mode;
  undefine rx[s].sched_left;
end;

-- =============================================================================
-- Transmitter
-- =============================================================================

-- A frame period ends when every enabled end has sent its frame
procedure close_period();
begin
  if forall t : Side do period_sent[t] | !tx[t].enabled endforall then
    for t : Side do period_sent[t] := false; endfor;
  endif;
end;

procedure send(s : Side);
var f : Frame;
begin
  assert table[s][tx[s].mode] != 0 "transmit mode entry empty";

  f.mode     := tx[s].mode;
  f.rows     := table[s][tx[s].mode];
  f.req      := tx[s].state != TxIdle;
  f.cd       := 0;
  f.restart  := tx[s].restarted;
  tx[s].restarted := false;
  if tx[s].waiting & tx[s].since < Timeout then
    tx[s].since := tx[s].since + 1;
  endif;
  if f.req then
    f.req_id   := tx[s].req_id;
    f.req_mode := tx[s].req_mode;
    f.req_rows := tx[s].req_rows;
    f.live_req := true;
  endif;

  f.ack := rx[s].ack;
  if f.ack != AckNone then
    f.ack_id   := rx[s].ack_id;
    f.ack_mode := rx[s].ack_mode;
    f.live_ack := rx[s].live_ack;
  endif;

  switch tx[s].state
  case TxRequest:
    tx[s].sent := tx[s].sent + 1;
    if tx[s].sent = Timeout then
      end_request(s);
    endif;
  case TxCountdown:
    f.cd := tx[s].cd;
    if tx[s].cd = 1 then
      tx[s].mode := tx[s].req_mode;
      end_request(s);
    else
      tx[s].cd := tx[s].cd - 1;
    endif;
  endswitch;

  push(s, f);
  period_sent[s] := true;
  close_period();
end;

procedure answered(s : Side);
begin
  tx[s].answered := true;
  tx[s].waiting := false;
  tx[s].lost_id := false;
  undefine tx[s].since;
end;

-- Answer fields of a read frame, taken by the local transmitter
procedure take_answer(s : Side; f : Frame);
var ignore : boolean;
begin
  -- a stale answer is ignored until the far end's answer changes
  ignore := false;
  if tx[s].stale then
    if same_answer(s, f) then
      ignore := true;
    else
      tx[s].stale := false;
    endif;
  endif;
  tx[s].kept := f.ack;
  if f.ack = AckNone then
    undefine tx[s].kept_id;
    undefine tx[s].kept_mode;
  else
    tx[s].kept_id := f.ack_id;
    tx[s].kept_mode := f.ack_mode;
  endif;

  -- way out: the first read after T frames from the enable
  if tx[s].waiting then
    if tx[s].since = Timeout then
      answered(s);
    endif;
  endif;

  -- after reset no ACK_ID names the last request
  if f.ack = AckNone | f.ack_id != tx[s].req_id | tx[s].lost_id then
    return;
  endif;
  answered(s);
  if ignore then
    return;
  endif;

  if tx[s].state = TxRequest & f.ack_mode = tx[s].req_mode then
    if f.ack = AckRefuse then
      assert f.live_ack "request ended on a refuse of an earlier request";
      end_request(s);
    else
      assert f.live_ack "countdown started on an accept of an earlier request";
      tx[s].state := TxCountdown;
      tx[s].cd := Countdown;
      undefine tx[s].sent;
    endif;
  endif;
end;

-- =============================================================================
-- Receiver
-- =============================================================================

procedure decide(s : Side; f : Frame; arrival : Arrival);
var switching : boolean;
    expect    : boolean;
    expected  : Mode;
    decided   : boolean;
    mode      : Mode;
    rule3     : boolean;
begin
  switching := false;
  if rx[s].sched then
    if rx[s].sched_left = 1 then
      switching := true;
    else
      rx[s].sched_left := rx[s].sched_left - 1;
    endif;
  endif;

  expect := rx[s].known | switching;
  if switching then
    expected := rx[s].sched_mode;
  elsif rx[s].known then
    expected := rx[s].mode;
  endif;
  rule3 := rx[s].sched
           | ((!HoldRule3 | !rx[s].accepted) & !rx[s].reset_hold);

  -- rules 1 to 5
  decided := false;
  if expect & arrival != Bad & confirms(s, f, expected) then
    decided := true;  mode := expected;
  elsif arrival = Read & confirms(s, f, f.mode) then
    decided := true;  mode := f.mode;
  elsif expect & arrival = Bad & rule3 then
    decided := true;  mode := expected;
  endif;

  if switching then
    cancel_schedule(s);
  endif;

  if decided then
    assert mode = f.mode "frame parsed in a mode it was not built in";
    assert table[s][mode] = f.rows "frame parsed with a P it was not built with";
    rx[s].known := true;
    rx[s].mode := mode;
    if rx[s].accepted & rx[s].acc_mode = mode then
      release(s);
    endif;
  else
    rx[s].known := false;
    undefine rx[s].mode;
  endif;
end;

procedure clear_answer(s : Side);
begin
  rx[s].ack := AckNone;
  undefine rx[s].ack_id;
  undefine rx[s].ack_mode;
  undefine rx[s].live_ack;
  release(s);
end;

procedure answer(s : Side; f : Frame);
begin
  if f.req then
    rx[s].idle_reads := 0;
    rx[s].ack_id := f.req_id;
    rx[s].ack_mode := f.req_mode;
    rx[s].live_ack := f.live_req;
    if table[s][f.req_mode] != 0 & table[s][f.req_mode] = f.req_rows then
      rx[s].ack := AckAccept;
      rx[s].accepted := true;
      rx[s].acc_mode := f.req_mode;
    else
      rx[s].ack := AckRefuse;
      release(s);
    endif;
  elsif rx[s].idle_reads < 2 then
    rx[s].idle_reads := rx[s].idle_reads + 1;
    if rx[s].idle_reads = 2 then
      clear_answer(s);
    endif;
  endif;
end;

procedure schedule(s : Side; f : Frame);
begin
  if f.cd = 0 then
    return;
  endif;
  if rx[s].sched then
    assert rx[s].sched_left = f.cd & rx[s].sched_mode = f.req_mode
      "countdown disagrees with the schedule";
  elsif table[s][f.req_mode] != 0 & table[s][f.req_mode] = f.req_rows then
    rx[s].sched := true;
    rx[s].sched_mode := f.req_mode;
    rx[s].sched_left := f.cd;
  endif;
end;

procedure receive(s : Side; f : Frame; arrival : Arrival);
begin
  assert !f.req | f.req_rows != 0 "request without P";
  assert f.cd = 0 | f.req "countdown without request";

  decide(s, f, arrival);
  if arrival = Read then
    if !f.req then
      rx[s].reset_hold := false;
    endif;
    answer(s, f);
    schedule(s, f);
    take_answer(s, f);
  endif;
end;

-- The first frame after an enable starts at another row 0, so the far
-- receiver loses alignment on it
procedure lose_alignment(s : Side);
begin
  rx[s].aligned := false;
  rx[s].known := false;
  undefine rx[s].mode;
  cancel_schedule(s);
end;

-- =============================================================================
-- Start
-- =============================================================================

-- Entry 1 of each end starts at any value. The hosts share small budgets of
-- table writes and switch requests, and the receivers one of alignment losses.
ruleset first : Rows; second : Rows do
startstate
var one : boolean;
begin
  writes_left := Writes;
  losses_left := Losses;
  requests_left := Requests;
  enables_left := Enables;
  resets_left := Resets;
  one := true;
  for s : Side do
    period_sent[s] := false;
    table[s][0] := 1;
    table[s][1] := (one ? first : second);
    one := false;

    tx[s].enabled := true;
    tx[s].restarted := false;
    tx[s].mode := 0;
    tx[s].req_id := false;
    answered(s);
    tx[s].kept := AckNone;
    undefine tx[s].kept_id;
    undefine tx[s].kept_mode;
    end_request(s);

    rx[s].aligned := false;
    rx[s].known := false;
    undefine rx[s].mode;
    cancel_schedule(s);
    clear_answer(s);
    rx[s].idle_reads := 2;
    rx[s].reset_hold := false;

    link[s].count := 0;
    undefine link[s].slot;
  endfor;
end;
endruleset;

-- =============================================================================
-- Line
-- =============================================================================

-- Both ends run at one frame rate, so each sends one frame per frame period
ruleset s : Side do
  rule "send frame"
    tx[s].enabled & link[s].count < Depth & !period_sent[s]
  ==>
    send(s);
  endrule;
endruleset;

ruleset s : Side; arrival : Arrival do
  rule "receive frame"
    rx[s].aligned & link[peer(s)].count > 0
  ==>
  var f : Frame;
  begin
    f := link[peer(s)].slot[0];
    pop(peer(s));
    if f.restart then
      lose_alignment(s);
    else
      receive(s, f, arrival);
    endif;
  endrule;
endruleset;

ruleset s : Side do
  rule "frame lost while unaligned"
    !rx[s].aligned & link[peer(s)].count > 0
  ==>
    pop(peer(s));
  endrule;

  rule "align"
    !rx[s].aligned
  ==>
    rx[s].aligned := true;
  endrule;

  rule "lose alignment"
    rx[s].aligned & losses_left > 0 & enables_left = Enables
    & resets_left = Resets
  ==>
    losses_left := losses_left - 1;
    lose_alignment(s);
  endrule;
endruleset;

-- =============================================================================
-- Host
-- =============================================================================

ruleset s : Side; m : Mode do
  rule "switch request"
    requests_left > 0 & tx[s].enabled & tx[s].state = TxIdle & table[s][m] != 0
    & m != tx[s].mode & (!AnsweredOnly | tx[s].answered)
  ==>
    requests_left := requests_left - 1;
    tx[s].state := TxRequest;
    tx[s].req_id := !tx[s].req_id;
    tx[s].req_mode := m;
    tx[s].req_rows := table[s][m];
    tx[s].sent := 0;
    tx[s].answered := false;
    tx[s].stale := StaleAnswer & kept_names(s, tx[s].req_id, m);

    -- ghost: older frames and answers no longer belong to the running request
    if rx[peer(s)].ack != AckNone then
      rx[peer(s)].live_ack := false;
    endif;
    for i := 0 to Depth - 1 do
      if i < link[s].count & link[s].slot[i].req then
        link[s].slot[i].live_req := false;
      endif;
      if i < link[peer(s)].count & link[peer(s)].slot[i].ack != AckNone then
        link[peer(s)].slot[i].live_ack := false;
      endif;
    endfor;
  endrule;
endruleset;

-- Clearing TX_EN ends a request or countdown with no event. Frames already
-- on the line stay there.
ruleset s : Side do
  rule "clear TX_EN"
    tx[s].enabled & enables_left > 0 & losses_left = Losses
    & resets_left = Resets
  ==>
    enables_left := enables_left - 1;
    tx[s].enabled := false;
    tx[s].restarted := false;
    end_request(s);
    if tx[s].waiting then
      tx[s].since := 0;
    endif;
    close_period();
  endrule;
endruleset;

-- Setting TX_EN starts in any loaded mode
ruleset s : Side; m : Mode do
  rule "set TX_EN"
    !tx[s].enabled & table[s][m] != 0
  ==>
    tx[s].enabled := true;
    tx[s].restarted := true;
    tx[s].mode := m;
    if !tx[s].answered then
      if EnableWait then
        tx[s].waiting := true;
        tx[s].since := 0;
      else
        answered(s);
      endif;
    endif;
  endrule;
endruleset;

-- Reset of one end, held while frames stay on the line both ways. The host
-- then loads entry 1 with any value, and TX_EN stays clear until set as
-- above. A reset takes one of the requests and the table write of the run.
ruleset s : Side; p : Rows do
  rule "reset"
    resets_left > 0 & losses_left = Losses & enables_left = Enables
    & requests_left > 0
  ==>
    resets_left := resets_left - 1;
    requests_left := requests_left - 1;
    writes_left := 0;
    table[s][0] := 1;
    table[s][1] := p;

    tx[s].enabled := false;
    tx[s].restarted := false;
    end_request(s);
    tx[s].req_id := false;
    tx[s].kept := AckNone;
    undefine tx[s].kept_id;
    undefine tx[s].kept_mode;
    if ResetWait then
      tx[s].answered := false;
      tx[s].waiting := false;
      tx[s].lost_id := true;
      undefine tx[s].since;
    else
      answered(s);
    endif;
    period_sent[s] := false;
    close_period();

    lose_alignment(s);
    clear_answer(s);
    rx[s].idle_reads := 2;
    rx[s].reset_hold := ResetHold;
  endrule;
endruleset;

ruleset s : Side; m : Mode; p : Rows do
  rule "table write"
    writes_left > 0 & !protected(s, m) & table[s][m] != p
  ==>
    writes_left := writes_left - 1;
    table[s][m] := p;
  endrule;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

liveness "every request ends"
  forall s : Side do tx[s].state = TxIdle endforall;
