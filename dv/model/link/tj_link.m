-- Hub-cluster link protocol of one hub port and one cluster, at message level.

const
  DEPTH: 2;                       -- beats in flight per direction
  EPOCHS: 4;
  LAUNCH_BEATS: 2;
  DIAG_BEATS: 2;                  -- UP_DIAG cut down from five beats

  -- Rules the model takes as settled. Setting one to false shows its counterexample.
  DRAIN_COVERS_ANSWERS: true;     -- LINK_DRAIN outlasts the answer to anything sent before the hub reset
  SYNC_DROPS_ANSWERS: true;       -- DN_SYNC drops unsent answers and the done of the group it aborts
  CUT_LAUNCH_ABORTED: true;       -- a cut-off DN_LAUNCH is answered with UP_DONE, every lane ABORTED
  HELLO_ENDS_CHAIN_WRITE: true;   -- UP_HELLO refuses a chain write whose bit is still out

type
  epoch_t: 0..EPOCHS-1;
  count_t: 0..DEPTH;
  beat_n_t: 0..2;
  side_t: enum { DOWN, UP };
  focus_t: enum { RUN, DIAG, CHAIN };  -- launches with aborts and result reads, launches with
                                       -- failing words, or an APB chain access

  op_t: enum {
    D_SYNC, D_LAUNCH, D_ABORT, D_RESULT, D_CHAIN, D_SHIFT,
    U_HELLO, U_READY, U_DONE, U_RESULT, U_CHAIN, U_DIAG, U_FAULT, U_BIT,
    JUNK
  };

  -- D_SHIFT and U_BIT travel on the chain stream, which is in the same pipe
  -- as the beats, so they share the queue and keep their order with them.
  beat_t: record
    first: boolean;
    op: op_t;                     -- the message's opcode, on later beats for the checks only
    arg: epoch_t;                 -- epoch, chain command (0 open, 1 update, 2 close) or refusal
    cur: boolean;                 -- sent in the hub's current session (check only)
    serial: 0..1;                 -- request or message serial (check only)
  end;

  queue_t: record
    count: count_t;
    slot: array [0..DEPTH-1] of beat_t;
  end;

  hub_state_t: enum { H_DRAIN, H_WAIT, H_READY };
  hub_chain_t: enum { HC_CLOSED, HC_OPENING, HC_OPEN, HC_SHIFTING, HC_CLOSING };
  cl_state_t: enum { C_RESET, C_WAIT, C_SYNCING, C_READY };
  group_t: enum { G_IDLE, G_RUN, G_STOPPING };

  answer_t: record
    valid: boolean;
    arg: epoch_t;
    cur: boolean;
    serial: 0..1;
  end;

  message_t: record               -- being assembled or sent
    op: op_t;
    left: beat_n_t;               -- later beats still to come, 0 when none is open
    cur: boolean;
    serial: 0..1;
  end;

  hub_t: record
    st: hub_state_t;
    epoch: epoch_t;
    sync_due: boolean;            -- a DN_SYNC of this epoch still to be sent
    launch_out: boolean;          -- power held from DN_LAUNCH until UP_DONE
    launch_serial: 0..1;
    abort_sent: boolean;
    result_out: boolean;
    result_serial: 0..1;
    chain: hub_chain_t;
    chain_serial: 0..1;
    bit_sent: boolean;
    tx: message_t;
    rx: message_t;
  end;

  cluster_t: record
    st: cl_state_t;
    epoch: epoch_t;
    sync_cur: boolean;            -- the DN_SYNC taken was sent in the hub's current session
    group: group_t;
    group_cur: boolean;
    group_serial: 0..1;
    chain_open: boolean;
    hello: boolean;
    done: answer_t;
    result: answer_t;
    chain: answer_t;
    bit: answer_t;
    fault: boolean;
    diag: boolean;
    diag_serial: 0..1;
    tx: message_t;
    rx: message_t;
  end;

var
  focus: focus_t;
  hub: hub_t;
  cl: cluster_t;
  dn: queue_t;
  up: queue_t;
  resets_on: boolean;             -- cleared once, so liveness is checked after the last reset
  injecting: boolean;             -- a run without resets that puts one stray beat on the link
  inject_on: boolean;
  reset_due: array [0..3] of boolean;  -- parts of a chip reset still to come: hub, cluster, down pipe, up pipe
  lost: boolean;                  -- the cluster was reset since the hub's session began

-- QUEUES

function queue_full(q: queue_t): boolean;
begin
  return q.count = DEPTH;
end;

procedure push(var q: queue_t; first: boolean; op: op_t; arg: epoch_t; cur: boolean; serial: 0..1);
begin
  assert q.count < DEPTH "push on a full queue";
  q.slot[q.count].first := first;
  q.slot[q.count].op := op;
  q.slot[q.count].arg := arg;
  q.slot[q.count].cur := cur;
  q.slot[q.count].serial := serial;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  for i: 0..DEPTH-2 do
    q.slot[i] := q.slot[i+1];
  endfor;
  undefine q.slot[DEPTH-1];
  q.count := q.count - 1;
end;

procedure empty_queue(var q: queue_t);
begin
  q.count := 0;
  undefine q.slot;
end;

procedure mark_stale(var q: queue_t);
begin
  for i: 0..DEPTH-1 do
    if i < q.count then
      q.slot[i].cur := false;
    endif;
  endfor;
end;

function queue_has_stale(q: queue_t): boolean;
begin
  for i: 0..DEPTH-1 do
    if i < q.count then
      if !q.slot[i].cur then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- ANSWERS AND MESSAGES

procedure clear_answer(var a: answer_t);
begin
  a.valid := false;
  undefine a.arg;
  undefine a.cur;
  undefine a.serial;
end;

procedure set_answer(var a: answer_t; arg: epoch_t; cur: boolean; serial: 0..1);
begin
  assert !a.valid "second request of a kind before the first was answered";
  a.valid := true;
  a.arg := arg;
  a.cur := cur;
  a.serial := serial;
end;

procedure stale_answer(var a: answer_t);
begin
  if a.valid then
    a.cur := false;
  endif;
end;

function is_stale(a: answer_t): boolean;
begin
  return a.valid & !a.cur;
end;

procedure clear_message(var m: message_t);
begin
  m.left := 0;
  undefine m.op;
  undefine m.cur;
  undefine m.serial;
end;

procedure open_message(var m: message_t; op: op_t; beats: beat_n_t; cur: boolean; serial: 0..1);
begin
  m.op := op;
  m.left := beats - 1;
  m.cur := cur;
  m.serial := serial;
end;

-- CHECKS DURING A CHIP RESET

-- The checks pause while a chip reset is under way, because the part still to be reset
-- will lose whatever it did meanwhile.
function settling(): boolean;
begin
  return reset_due[0] | reset_due[1] | reset_due[2] | reset_due[3];
end;

-- HUB

-- Everything in flight or pending from before a session starts is stale.
procedure hub_session_start();
begin
  mark_stale(dn);
  mark_stale(up);
  cl.sync_cur := false;
  cl.group_cur := false;
  stale_answer(cl.done);
  stale_answer(cl.result);
  stale_answer(cl.chain);
  stale_answer(cl.bit);
  if cl.tx.left > 0 then cl.tx.cur := false; endif;
  if cl.rx.left > 0 then cl.rx.cur := false; endif;
  lost := false;
end;

procedure hub_reset();
begin
  hub.st := H_DRAIN;
  hub.epoch := 0;
  hub.sync_due := false;
  hub.launch_out := false;
  hub.launch_serial := 0;
  hub.abort_sent := false;
  hub.result_out := false;
  hub.result_serial := 0;
  hub.chain := HC_CLOSED;
  hub.chain_serial := 0;
  hub.bit_sent := false;
  clear_message(hub.tx);
  clear_message(hub.rx);
  hub_session_start();
end;

-- UP_HELLO on a ready link: everything outstanding is answered as refused.
procedure hub_lost_link();
begin
  hub.launch_out := false;
  hub.result_out := false;
  if hub.chain != HC_SHIFTING | HELLO_ENDS_CHAIN_WRITE then
    hub.chain := HC_CLOSED;
    hub.bit_sent := false;
  endif;
  hub.epoch := (hub.epoch + 1) % EPOCHS;
  hub.sync_due := true;
  hub.st := H_WAIT;
  clear_message(hub.rx);
  hub_session_start();
end;

-- A fault is expected only from injection or a cluster reset.
procedure hub_fault();
begin
  assert injecting | lost | settling() "link fault with no injection and no cluster reset";
end;

procedure hub_take(b: beat_t);
begin
  if hub.st = H_DRAIN then
    return;
  endif;

  if hub.st = H_WAIT then
    if b.first & b.op = U_READY & b.arg = hub.epoch then
      assert b.cur | settling() "READY from an earlier session taken";
      hub.st := H_READY;
      clear_message(hub.rx);
    endif;
    return;
  endif;

  -- chain stream
  if b.op = U_BIT then
    assert settling() | (hub.chain = HC_SHIFTING & hub.bit_sent & b.cur) "chain bit that no shift of this session sent";
    if hub.chain = HC_SHIFTING then
      hub.chain := HC_OPEN;
      hub.bit_sent := false;
    endif;
    return;
  endif;

  -- later beats
  if !b.first then
    if hub.rx.left = 0 then
      hub_fault();
    else
      assert b.op = JUNK | settling() | !hub.rx.cur | (b.op = hub.rx.op & b.serial = hub.rx.serial & b.cur)
             "beats of two messages joined";
      hub.rx.left := hub.rx.left - 1;
      if hub.rx.left = 0 then
        assert hub.rx.cur | settling() "diagnosis word from an earlier session taken";
        clear_message(hub.rx);
      endif;
    endif;
    return;
  endif;

  -- first beats
  if hub.rx.left > 0 then
    clear_message(hub.rx);
    hub_fault();
  endif;
  switch b.op
  case U_HELLO:
    hub_lost_link();
  case U_READY:
    hub_fault();
  case U_DONE:
    if hub.launch_out then
      assert settling() | (b.cur & b.serial = hub.launch_serial) "UP_DONE matched to the wrong launch";
      hub.launch_out := false;
    else
      hub_fault();
    endif;
  case U_RESULT:
    if hub.result_out then
      assert settling() | (b.cur & b.serial = hub.result_serial) "UP_RESULT matched to the wrong read";
      hub.result_out := false;
    else
      hub_fault();
    endif;
  case U_CHAIN:
    if hub.chain = HC_OPENING | hub.chain = HC_CLOSING then
      assert settling() | (b.cur & b.serial = hub.chain_serial) "UP_CHAIN matched to the wrong command";
      if hub.chain = HC_OPENING & b.arg = 0 then
        hub.chain := HC_OPEN;
      else
        hub.chain := HC_CLOSED;
      endif;
    else
      hub_fault();
    endif;
  case U_DIAG:
    open_message(hub.rx, U_DIAG, DIAG_BEATS, b.cur, b.serial);
  case U_FAULT, JUNK:
    hub_fault();
  else
    error "downstream opcode on the upstream link";
  endswitch;
end;

-- CLUSTER

procedure cluster_reset();
begin
  cl.st := C_RESET;
  cl.epoch := 0;
  cl.sync_cur := false;
  cl.group := G_IDLE;
  cl.group_cur := false;
  cl.group_serial := 0;
  cl.chain_open := false;
  cl.hello := false;
  clear_answer(cl.done);
  clear_answer(cl.result);
  clear_answer(cl.chain);
  clear_answer(cl.bit);
  cl.fault := false;
  cl.diag := false;
  cl.diag_serial := 0;
  clear_message(cl.tx);
  clear_message(cl.rx);
  lost := true;
end;

procedure cluster_message(op: op_t; arg: epoch_t; cur: boolean; serial: 0..1);
begin
  switch op
  case D_LAUNCH:
    if cl.group = G_IDLE & !cl.chain_open then
      assert settling() | !cur | (hub.launch_out & hub.launch_serial = serial) "group runs without the hub's power";
      cl.group := G_RUN;
      cl.group_cur := cur;
      cl.group_serial := serial;
    else
      cl.fault := true;
      set_answer(cl.done, 0, cur, serial);
    endif;
  case D_ABORT:
    if cl.group = G_RUN then
      cl.group := G_STOPPING;
    endif;
  case D_RESULT:
    set_answer(cl.result, 0, cur, serial);
  case D_CHAIN:
    if arg = 0 then
      if cl.group = G_IDLE then
        cl.chain_open := true;
        set_answer(cl.chain, 0, cur, serial);
      else
        set_answer(cl.chain, 1, cur, serial);
      endif;
    elsif cl.chain_open & cl.group = G_IDLE then
      cl.chain_open := false;
      set_answer(cl.chain, 0, cur, serial);
    else
      set_answer(cl.chain, 1, cur, serial);
    endif;
  endswitch;
end;

procedure cluster_take(b: beat_t);
begin
  if cl.st = C_RESET then
    return;
  endif;

  -- DN_SYNC in any state
  if b.first & b.op = D_SYNC then
    clear_message(cl.rx);
    if cl.group = G_RUN then
      cl.group := G_STOPPING;
    endif;
    cl.chain_open := false;
    if SYNC_DROPS_ANSWERS then
      clear_answer(cl.done);
      clear_answer(cl.result);
      clear_answer(cl.chain);
      clear_answer(cl.bit);
      cl.fault := false;
      cl.diag := false;
    endif;
    cl.epoch := b.arg;
    cl.sync_cur := b.cur;
    cl.st := C_SYNCING;
    cl.hello := false;
    return;
  endif;

  if cl.st = C_WAIT then
    return;
  endif;

  if b.op = D_SHIFT then
    if cl.st = C_READY then
      set_answer(cl.bit, 0, b.cur, 0);
    endif;
    return;
  endif;

  if cl.st = C_SYNCING & b.op != JUNK then
    error "message other than DN_SYNC after DN_SYNC and before READY";
  endif;

  -- later beats
  if !b.first then
    if cl.rx.left = 0 then
      cl.fault := true;
    else
      assert b.op = JUNK | settling() | !cl.rx.cur | (b.op = cl.rx.op & b.serial = cl.rx.serial & b.cur)
             "beats of two messages joined";
      cl.rx.left := cl.rx.left - 1;
      if cl.rx.left = 0 then
        cluster_message(cl.rx.op, 0, cl.rx.cur, cl.rx.serial);
        clear_message(cl.rx);
      endif;
    endif;
    return;
  endif;

  -- first beats, cutting off an open message
  if cl.rx.left > 0 then
    cl.fault := true;
    if CUT_LAUNCH_ABORTED & cl.rx.op = D_LAUNCH then
      set_answer(cl.done, 0, cl.rx.cur, cl.rx.serial);
    endif;
    clear_message(cl.rx);
  endif;
  switch b.op
  case D_LAUNCH:
    open_message(cl.rx, D_LAUNCH, LAUNCH_BEATS, b.cur, b.serial);
  case D_ABORT, D_RESULT, D_CHAIN:
    cluster_message(b.op, b.arg, b.cur, b.serial);
  case JUNK:
    cl.fault := true;
  else
    error "upstream opcode on the downstream link";
  endswitch;
end;

-- START

ruleset f: focus_t; stray: boolean do
  startstate
  begin
    focus := f;
    injecting := stray;
    empty_queue(dn);
    empty_queue(up);
    cluster_reset();
    hub_reset();
    resets_on := !stray;
    inject_on := stray;
    for i: 0..3 do reset_due[i] := false; endfor;
    lost := true;
  end;
end;

-- RESETS

-- The hub drops every upstream beat while in reset and in LINK_DRAIN alike, so its
-- reset is one step.
rule "chip reset begins"
  resets_on & !settling() ==>
begin
  for i: 0..3 do reset_due[i] := true; endfor;
end;

rule "hub reset"
  resets_on | reset_due[0] ==>
begin
  reset_due[0] := false;
  hub_reset();
end;

rule "cluster enters reset"
  (cl.st != C_RESET & resets_on) | reset_due[1] ==>
begin
  reset_due[1] := false;
  cluster_reset();
end;

rule "cluster leaves reset"
  cl.st = C_RESET & !reset_due[1] ==>
begin
  cl.st := C_WAIT;
  cl.hello := true;
end;

-- A pipe in reset loses every beat in it or sent into it, however long the pulse.
ruleset side: side_t do
  rule "pipe in reset loses its beats"
    (side = DOWN & reset_due[2] & dn.count > 0) | (side = UP & reset_due[3] & up.count > 0) ==>
  begin
    if side = DOWN then empty_queue(dn); else empty_queue(up); endif;
  end;

  rule "pipe leaves reset"
    (side = DOWN & reset_due[2]) | (side = UP & reset_due[3]) ==>
  begin
    if side = DOWN then reset_due[2] := false; else reset_due[3] := false; endif;
  end;
end;

rule "resets stop"
  resets_on ==>
begin
  resets_on := false;
end;

-- LINK

-- A pipe that leaves reset before both ends have entered theirs can join the first beat of
-- one message to a later beat of another.
rule "cluster takes a beat"
  dn.count > 0 ==>
var b: beat_t;
begin
  b := dn.slot[0];
  pop(dn);
  cluster_take(b);
end;

rule "hub takes a beat"
  up.count > 0 ==>
var b: beat_t;
begin
  b := up.slot[0];
  pop(up);
  hub_take(b);
end;

ruleset side: side_t do
  ruleset first: boolean do
    rule "stray beat injected"
      inject_on & ((side = DOWN & !queue_full(dn)) | (side = UP & !queue_full(up))) ==>
    begin
      inject_on := false;
      if side = DOWN then
        push(dn, first, JUNK, 0, true, 0);
      else
        push(up, first, JUNK, 0, true, 0);
      endif;
    end;
  end;
end;

rule "injection stops"
  inject_on ==>
begin
  inject_on := false;
end;

-- HUB PORT

-- LINK_DRAIN outlasts the skew of a chip reset, so every part of it has come.
rule "hub drain ends"
  hub.st = H_DRAIN & !settling() &
  (!DRAIN_COVERS_ANSWERS |
   (!queue_has_stale(dn) & !queue_has_stale(up) & !(cl.st = C_SYNCING & !cl.sync_cur) &
    !is_stale(cl.result) & !is_stale(cl.chain) & !is_stale(cl.bit) & !(cl.tx.left > 0 & !cl.tx.cur))) ==>
begin
  hub.st := H_WAIT;
  hub.sync_due := true;
end;

function queue_holds(q: queue_t; op: op_t): boolean;
begin
  for i: 0..DEPTH-1 do
    if i < q.count then
      if q.slot[i].op = op & q.slot[i].first then return true; endif;
    endif;
  endfor;
  return false;
end;

-- The real epoch has 256 values and a beat spends at most four cycles in a pipe, so a
-- retry never reuses an epoch still in flight. The model's four values need the guard.
function epoch_in_flight(e: epoch_t): boolean;
begin
  for i: 0..DEPTH-1 do
    if i < dn.count then
      if dn.slot[i].op = D_SYNC & dn.slot[i].arg = e then return true; endif;
    endif;
    if i < up.count then
      if up.slot[i].op = U_READY & up.slot[i].arg = e then return true; endif;
    endif;
  endfor;
  return cl.st = C_SYNCING & cl.epoch = e;
end;

-- LINK_RETRY and LINK_HELLO are longer than a pipe, so the last DN_SYNC or UP_HELLO has
-- left it before the next is sent.
rule "hub retries SYNC"
  hub.st = H_WAIT & !hub.sync_due & !queue_holds(dn, D_SYNC) & !epoch_in_flight((hub.epoch + 1) % EPOCHS) ==>
begin
  hub.epoch := (hub.epoch + 1) % EPOCHS;
  hub.sync_due := true;
end;

rule "hub sends SYNC"
  hub.st = H_WAIT & hub.sync_due & hub.tx.left = 0 & !queue_full(dn) ==>
begin
  push(dn, true, D_SYNC, hub.epoch, true, 0);
  hub.sync_due := false;
end;

rule "hub sends the next beat"
  hub.tx.left > 0 & !queue_full(dn) ==>
begin
  push(dn, false, hub.tx.op, 0, hub.tx.cur, hub.tx.serial);
  hub.tx.left := hub.tx.left - 1;
  if hub.tx.left = 0 then
    clear_message(hub.tx);
  endif;
end;

rule "hub sends a launch"
  focus != CHAIN & hub.st = H_READY & !hub.launch_out & hub.tx.left = 0 & !queue_full(dn) ==>
begin
  hub.launch_serial := 1 - hub.launch_serial;
  hub.launch_out := true;
  hub.abort_sent := false;
  push(dn, true, D_LAUNCH, 0, true, hub.launch_serial);
  open_message(hub.tx, D_LAUNCH, LAUNCH_BEATS, true, hub.launch_serial);
end;

rule "hub sends an abort"
  focus = RUN & hub.st = H_READY & hub.launch_out & !hub.abort_sent & hub.tx.left = 0 & !queue_full(dn) ==>
begin
  hub.abort_sent := true;
  push(dn, true, D_ABORT, 0, true, 0);
end;

rule "hub sends a result read"
  focus = RUN & hub.st = H_READY & !hub.result_out & hub.tx.left = 0 & !queue_full(dn) ==>
begin
  hub.result_serial := 1 - hub.result_serial;
  hub.result_out := true;
  push(dn, true, D_RESULT, 0, true, hub.result_serial);
end;

ruleset cmd: 0..2 do
  rule "hub sends a chain command"
    focus = CHAIN & hub.st = H_READY & hub.tx.left = 0 & !queue_full(dn) &
    ((cmd = 0 & hub.chain = HC_CLOSED) | (cmd != 0 & hub.chain = HC_OPEN)) ==>
  begin
    hub.chain_serial := 1 - hub.chain_serial;
    if cmd = 0 then
      hub.chain := HC_OPENING;
    else
      hub.chain := HC_CLOSING;
    endif;
    push(dn, true, D_CHAIN, cmd, true, hub.chain_serial);
  end;
end;

-- one shift stands for a CHAIN_DATA write, which completes when its bits are back
rule "hub shifts"
  focus = CHAIN & hub.st = H_READY & hub.chain = HC_OPEN & !queue_full(dn) ==>
begin
  hub.chain := HC_SHIFTING;
  hub.bit_sent := true;
  push(dn, false, D_SHIFT, 0, true, 0);
end;

-- An answer owed for LINK_TIMEOUT takes the link down as UP_HELLO does. A live cluster
-- answers within LINK_WAIT_MAX, so the time-out is taken only while the cluster is in reset.
rule "hub answer time-out"
  hub.st = H_READY & cl.st = C_RESET &
  (hub.result_out | hub.chain = HC_OPENING | hub.chain = HC_CLOSING | hub.chain = HC_SHIFTING |
   (hub.launch_out & hub.abort_sent)) ==>
begin
  hub_lost_link();
end;

-- CLUSTER PORT

rule "cluster HELLO timer"
  cl.st = C_WAIT & !cl.hello & !queue_holds(up, U_HELLO) ==>
begin
  cl.hello := true;
end;

rule "cluster group ends"
  cl.group != G_IDLE ==>
begin
  if cl.st = C_READY | !SYNC_DROPS_ANSWERS then
    set_answer(cl.done, 0, cl.group_cur, cl.group_serial);
  endif;
  cl.group := G_IDLE;
end;

rule "cluster logs a failing word"
  focus = DIAG & cl.group = G_RUN & cl.st = C_READY & !cl.diag ==>
begin
  cl.diag := true;
  cl.diag_serial := 1 - cl.diag_serial;
end;

rule "cluster sends the next beat"
  cl.tx.left > 0 & !queue_full(up) ==>
begin
  push(up, false, cl.tx.op, 0, cl.tx.cur, cl.tx.serial);
  cl.tx.left := cl.tx.left - 1;
  if cl.tx.left = 0 then
    clear_message(cl.tx);
  endif;
end;

rule "cluster sends HELLO"
  cl.st = C_WAIT & cl.hello & cl.tx.left = 0 & !queue_full(up) ==>
begin
  push(up, true, U_HELLO, 0, true, 0);
  cl.hello := false;
end;

rule "cluster answers SYNC"
  cl.st = C_SYNCING & cl.group = G_IDLE & cl.tx.left = 0 & !queue_full(up) ==>
begin
  push(up, true, U_READY, cl.epoch, cl.sync_cur, 0);
  cl.st := C_READY;
end;

ruleset kind: 0..2 do
  rule "cluster sends an answer"
    (cl.st = C_SYNCING | cl.st = C_READY) & cl.tx.left = 0 & !queue_full(up) &
    ((kind = 0 & cl.done.valid) | (kind = 1 & cl.result.valid) | (kind = 2 & cl.chain.valid)) ==>
  begin
    if kind = 0 then
      push(up, true, U_DONE, 0, cl.done.cur, cl.done.serial);
      clear_answer(cl.done);
    elsif kind = 1 then
      push(up, true, U_RESULT, 0, cl.result.cur, cl.result.serial);
      clear_answer(cl.result);
    else
      push(up, true, U_CHAIN, cl.chain.arg, cl.chain.cur, cl.chain.serial);
      clear_answer(cl.chain);
    endif;
  end;
end;

-- Chain bits ride beside the beats on the real link, so they need no free sender.
rule "cluster returns a chain bit"
  (cl.st = C_SYNCING | cl.st = C_READY) & cl.bit.valid & !queue_full(up) ==>
begin
  push(up, false, U_BIT, 0, cl.bit.cur, 0);
  clear_answer(cl.bit);
end;

rule "cluster sends UP_FAULT"
  (cl.st = C_SYNCING | cl.st = C_READY) & cl.fault & cl.tx.left = 0 & !queue_full(up) ==>
begin
  push(up, true, U_FAULT, 0, true, 0);
  cl.fault := false;
end;

rule "cluster sends UP_DIAG"
  cl.st = C_READY & cl.diag & cl.tx.left = 0 & !queue_full(up) ==>
begin
  push(up, true, U_DIAG, 0, cl.group_cur, cl.diag_serial);
  open_message(cl.tx, U_DIAG, DIAG_BEATS, cl.group_cur, cl.diag_serial);
  cl.diag := false;
end;

-- CHECKS

invariant "ready link means a synchronized cluster"
  (hub.st = H_READY & !lost & !settling()) -> (cl.st = C_READY & cl.sync_cur & cl.epoch = hub.epoch);

invariant "no group of the current session without power"
  (cl.group != G_IDLE & cl.group_cur & !settling()) -> (hub.launch_out & hub.launch_serial = cl.group_serial);

invariant "no group of an earlier session on a ready link"
  (hub.st = H_READY & !lost & !settling()) -> !(cl.group != G_IDLE & !cl.group_cur);

invariant "power only on a ready link"
  hub.launch_out -> hub.st = H_READY;

liveness "link comes up after the last reset"
  !resets_on & !inject_on & hub.st = H_READY & cl.st = C_READY;

liveness "power is released"
  !resets_on & !inject_on & !hub.launch_out;

liveness "result read is answered"
  !resets_on & !inject_on & !hub.result_out;

liveness "chain access ends"
  !resets_on & !inject_on & hub.chain = HC_CLOSED;

cover "abort crosses UP_DONE" cl.group = G_IDLE & dn.count > 0 & dn.slot[0].op = D_ABORT & dn.slot[0].first;
cover "cluster reset with power held" cl.st = C_RESET & hub.launch_out;
cover "hub reset while a group runs" hub.st = H_DRAIN & cl.group = G_RUN;
cover "launch cut off by SYNC" cl.rx.left > 0 & dn.count > 0 & dn.slot[0].first & dn.slot[0].op = D_SYNC;
cover "diagnosis word cut off" hub.rx.left > 0 & up.count > 0 & up.slot[0].first;
cover "stale READY dropped" hub.st = H_WAIT & up.count > 0 & up.slot[0].op = U_READY & up.slot[0].arg != hub.epoch;
cover "answer time-out with a chain write out" hub.st = H_READY & cl.st = C_RESET & hub.chain = HC_SHIFTING;
cover "answer time-out with an aborted group" hub.st = H_READY & cl.st = C_RESET & hub.launch_out & hub.abort_sent;
cover "chain write across a cluster reset" hub.chain = HC_SHIFTING & cl.st = C_RESET;
cover "answers of two kinds in flight" up.count = 2 & up.slot[0].op != up.slot[1].op & up.slot[0].first & up.slot[1].first &
  up.slot[0].op != U_HELLO & up.slot[1].op != U_HELLO;
