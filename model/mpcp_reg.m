-- MPCP registration and deregistration between the OLT and two ONUs.
--
-- One tick is a stretch of time far longer than any queue or fiber delay, so
-- every queued frame leaves before the clock moves on. Timers count ticks.
-- Each ONU has one logical link. Downstream frames are lost per ONU, upstream
-- bursts are lost whole (a collision or an uncorrectable codeword).

const
  ONU_N : 2;
  LLID_N : 2;
  WIN_N : 3;                 -- windows placed and not yet past
  QUEUE_N : 3;               -- REGISTER queue and GATE queue
  HORIZON : 2;               -- furthest a placed window lies ahead
  ONU_TIMEOUT : 3;           -- the ONUs' own MPCP timeout
  MPCP_TIMEOUT : 2;          -- OLT side, on last-seen
  QUARANTINE : 3;            -- max(HORIZON, ONU_TIMEOUT)
  RESET_HOLD : 3;            -- discovery closed after the OLT reset
  GATE_FILTER : true;        -- queued GATEs of a dead LLID are not sent
  ACK_EARLY : false;         -- ask the ACK grant before the REGISTER has left
  HOST_DEREG : true;
  OLT_RESET : true;

type
  Onu : scalarset(ONU_N);
  Llid : scalarset(LLID_N);
  Win : scalarset(WIN_N);

  LlidState : enum { L_FREE, L_REGISTERING, L_REGISTERED, L_QUARANTINE };
  OnuState : enum { O_IDLE, O_WAIT_REGISTER, O_WAIT_GATE, O_REGISTERED };
  RegFlag : enum { F_REGISTER, F_DEREGISTER, F_DENY };
  WinKind : enum { W_DISC, W_ACK, W_DATA };
  RegStage : enum { R_BUILD, R_QUEUED, R_LEFT };

  RegMsg : record
    dst : Onu;
    llid : Llid;             -- undefined with F_DENY
    flag : RegFlag;
  end;

  GateMsg : record
    disc : boolean;
    llid : Llid;             -- undefined for discovery
    win : Win;
    waited : boolean;        -- already queued across one tick
  end;

  Window : record
    busy : boolean;
    kind : WinKind;
    llid : Llid;
    left : 1..HORIZON;       -- ticks until the window has passed
    known : boolean;         -- placed since the last OLT reset
    placed_for : Onu;        -- ghost: the owner when it was placed
  end;

  QuarEntry : record
    llid : Llid;
    left : 0..QUARANTINE;
  end;

var
  -- OLT
  state : array[Llid] of LlidState;
  owner : array[Llid] of Onu;
  age : array[Llid] of 0..MPCP_TIMEOUT;
  reg_stage : array[Llid] of RegStage;
  ack_asked : array[Llid] of boolean;  -- ACK grant asked for
  free_cnt : 0..LLID_N;
  free_list : array[0..LLID_N-1] of Llid;
  quar_cnt : 0..LLID_N;
  quar : array[0..LLID_N-1] of QuarEntry;
  hold : 0..RESET_HOLD;
  disc_open : boolean;
  regq_cnt : 0..QUEUE_N;
  regq : array[0..QUEUE_N-1] of RegMsg;
  gateq_cnt : 0..QUEUE_N;
  gateq : array[0..QUEUE_N-1] of GateMsg;
  win : array[Win] of Window;

  -- ONUs
  onu_state : array[Onu] of OnuState;
  onu_llid : array[Onu] of Llid;
  onu_timer : array[Onu] of 0..ONU_TIMEOUT;
  onu_grant : array[Onu] of Win;        -- GATE received, window not yet used


-- HELPERS

function holds(o : Onu) : boolean;
begin
  return onu_state[o] = O_WAIT_GATE | onu_state[o] = O_REGISTERED;
end;

function live(l : Llid) : boolean;
begin
  return state[l] = L_REGISTERING | state[l] = L_REGISTERED;
end;

function free_win() : boolean;
begin
  return exists w : Win do !win[w].busy endexists;
end;

procedure push_reg(o : Onu; l : Llid; f : RegFlag);
begin
  assert regq_cnt < QUEUE_N "REGISTER queue overflow";
  regq[regq_cnt].dst := o;
  regq[regq_cnt].llid := l;
  regq[regq_cnt].flag := f;
  regq_cnt := regq_cnt + 1;
end;

procedure push_deny(o : Onu);
begin
  assert regq_cnt < QUEUE_N "REGISTER queue overflow";
  regq[regq_cnt].dst := o;
  undefine regq[regq_cnt].llid;
  regq[regq_cnt].flag := F_DENY;
  regq_cnt := regq_cnt + 1;
end;

procedure pop_reg();
begin
  for i : 0..QUEUE_N-2 do
    if i + 1 < regq_cnt then
      regq[i] := regq[i+1];
    else
      undefine regq[i];
    endif;
  endfor;
  undefine regq[QUEUE_N-1];
  regq_cnt := regq_cnt - 1;
end;

procedure pop_gate();
begin
  for i : 0..QUEUE_N-2 do
    if i + 1 < gateq_cnt then
      gateq[i] := gateq[i+1];
    else
      undefine gateq[i];
    endif;
  endfor;
  undefine gateq[QUEUE_N-1];
  gateq_cnt := gateq_cnt - 1;
end;

-- Place a window and queue its GATE
procedure place_disc(w : Win; n : 1..HORIZON);
begin
  assert gateq_cnt < QUEUE_N "GATE queue overflow";
  win[w].busy := true;
  win[w].kind := W_DISC;
  undefine win[w].llid;
  win[w].left := n;
  win[w].known := true;
  undefine win[w].placed_for;
  gateq[gateq_cnt].disc := true;
  undefine gateq[gateq_cnt].llid;
  gateq[gateq_cnt].win := w;
  gateq[gateq_cnt].waited := false;
  gateq_cnt := gateq_cnt + 1;
end;

procedure place(w : Win; k : WinKind; l : Llid; n : 1..HORIZON);
begin
  assert gateq_cnt < QUEUE_N "GATE queue overflow";
  win[w].busy := true;
  win[w].kind := k;
  win[w].llid := l;
  win[w].left := n;
  win[w].known := true;
  win[w].placed_for := owner[l];
  gateq[gateq_cnt].disc := false;
  gateq[gateq_cnt].llid := l;
  gateq[gateq_cnt].win := w;
  gateq[gateq_cnt].waited := false;
  gateq_cnt := gateq_cnt + 1;
end;

procedure deregister(l : Llid);
begin
  assert live(l) "deregister of a dead LLID";
  assert quar_cnt < LLID_N "quarantine overflow";
  push_reg(owner[l], l, F_DEREGISTER);
  state[l] := L_QUARANTINE;
  undefine owner[l];
  undefine age[l];
  undefine reg_stage[l];
  undefine ack_asked[l];
  quar[quar_cnt].llid := l;
  quar[quar_cnt].left := QUARANTINE;
  quar_cnt := quar_cnt + 1;
end;

procedure onu_drop(o : Onu);
begin
  onu_state[o] := O_IDLE;
  undefine onu_llid[o];
  undefine onu_timer[o];
  undefine onu_grant[o];
end;

-- One ONU takes one downstream frame
procedure onu_reg(o : Onu; m : RegMsg);
begin
  if m.dst = o then
    switch onu_state[o]
    case O_IDLE:
      assert m.flag = F_DEREGISTER "REGISTER to an idle ONU";
    case O_WAIT_REGISTER:
      if m.flag = F_REGISTER then
        onu_state[o] := O_WAIT_GATE;
        onu_llid[o] := m.llid;
        onu_timer[o] := 0;
      elsif m.flag = F_DENY then
        onu_drop(o);
      endif;
    case O_WAIT_GATE, O_REGISTERED:
      assert m.flag = F_DEREGISTER "REGISTER to a registered ONU";
      if m.llid = onu_llid[o] then
        onu_drop(o);
      endif;
    endswitch;
  endif;
end;

procedure onu_gate(o : Onu; m : GateMsg);
begin
  if m.disc then
    if onu_state[o] = O_IDLE then
      onu_grant[o] := m.win;
    endif;
  elsif holds(o) & onu_llid[o] = m.llid then
    onu_timer[o] := 0;
    onu_grant[o] := m.win;
  endif;
end;

-- OLT takes one burst; false when it is discarded
function accepted(w : Win; l : Llid) : boolean;
begin
  return win[w].busy & win[w].known & win[w].kind != W_DISC & win[w].llid = l;
end;

-- START

startstate "power up"
begin
  for l : Llid do
    state[l] := L_FREE;
    undefine owner[l];
    undefine age[l];
    undefine reg_stage[l];
    undefine ack_asked[l];
  endfor;
  free_cnt := 0;
  for l : Llid do
    free_list[free_cnt] := l;
    free_cnt := free_cnt + 1;
  endfor;
  quar_cnt := 0;
  undefine quar;
  hold := 0;
  disc_open := false;
  regq_cnt := 0;
  undefine regq;
  gateq_cnt := 0;
  undefine gateq;
  for w : Win do
    win[w].busy := false;
    undefine win[w].kind;
    undefine win[w].llid;
    undefine win[w].left;
    undefine win[w].known;
    undefine win[w].placed_for;
  endfor;
  for o : Onu do
    onu_drop(o);
  endfor;
end;

-- OLT ACTIONS

ruleset w : Win; n : 1..HORIZON do
  rule "open discovery window"
    hold = 0 & !disc_open & !win[w].busy & gateq_cnt < QUEUE_N
  ==>
  begin
    place_disc(w, n);
    disc_open := true;
  end;
endruleset;

ruleset w : Win; n : 1..HORIZON; l : Llid do
  rule "polling grant"
    state[l] = L_REGISTERED & !win[w].busy & gateq_cnt < QUEUE_N
  ==>
  begin
    place(w, W_DATA, l, n);
  end;
endruleset;

ruleset l : Llid do
  rule "host deregisters"
    HOST_DEREG & live(l) & regq_cnt < QUEUE_N
  ==>
  begin
    deregister(l);
  end;
endruleset;

rule "quarantine release"
  quar_cnt > 0 & quar[0].left = 0
==>
var l : Llid;
begin
  l := quar[0].llid;
  assert state[l] = L_QUARANTINE "released LLID not in quarantine";
  state[l] := L_FREE;
  free_list[free_cnt] := l;
  free_cnt := free_cnt + 1;
  for i : 0..LLID_N-2 do
    if i + 1 < quar_cnt then
      quar[i] := quar[i+1];
    else
      undefine quar[i];
    endif;
  endfor;
  undefine quar[LLID_N-1];
  quar_cnt := quar_cnt - 1;
end;

rule "OLT datapath reset"
  OLT_RESET
==>
begin
  for l : Llid do
    state[l] := L_FREE;
    undefine owner[l];
    undefine age[l];
    undefine reg_stage[l];
    undefine ack_asked[l];
  endfor;
  free_cnt := 0;
  for l : Llid do
    free_list[free_cnt] := l;
    free_cnt := free_cnt + 1;
  endfor;
  quar_cnt := 0;
  undefine quar;
  hold := RESET_HOLD;
  disc_open := false;
  regq_cnt := 0;
  undefine regq;
  gateq_cnt := 0;
  undefine gateq;
  -- Placed windows are still on the ONUs' clocks, but the OLT forgets them.
  for w : Win do
    if win[w].busy then
      win[w].known := false;
    endif;
  endfor;
end;

-- DOWNSTREAM, REGISTER ahead of GATE

ruleset lost : boolean do
  rule "send REGISTER"
    regq_cnt > 0
  ==>
  var m : RegMsg;
  begin
    m := regq[0];
    pop_reg();
    -- A REGISTER already queued still leaves after its LLID is deregistered,
    -- and the deregister REGISTER follows it.
    if m.flag = F_REGISTER then
      assert (state[m.llid] = L_REGISTERING & reg_stage[m.llid] = R_QUEUED)
        | state[m.llid] = L_QUARANTINE "stray REGISTER";
      if state[m.llid] = L_REGISTERING then
        reg_stage[m.llid] := R_LEFT;
      endif;
    endif;
    if !lost then
      for o : Onu do
        onu_reg(o, m);
      endfor;
    endif;
  end;
endruleset;

-- The REGISTER is built from the MAC RAM a few cycles after the request.
ruleset l : Llid do
  rule "queue REGISTER"
    state[l] = L_REGISTERING & reg_stage[l] = R_BUILD & regq_cnt < QUEUE_N
  ==>
  begin
    push_reg(owner[l], l, F_REGISTER);
    reg_stage[l] := R_QUEUED;
  end;
endruleset;

-- The ACK grant is asked for only once the REGISTER has left.
ruleset l : Llid; w : Win; n : 1..HORIZON do
  rule "ask ACK grant"
    state[l] = L_REGISTERING & (reg_stage[l] = R_LEFT | ACK_EARLY) & !ack_asked[l]
    & !win[w].busy
    & gateq_cnt < QUEUE_N
  ==>
  begin
    place(w, W_ACK, l, n);
    ack_asked[l] := true;
  end;
endruleset;

ruleset keep_a : boolean; keep_b : boolean do
  rule "send GATE"
    regq_cnt = 0 & gateq_cnt > 0
  ==>
  var m : GateMsg;
      first : boolean;
  begin
    m := gateq[0];
    pop_gate();
    if !m.disc then
      if state[m.llid] = L_REGISTERING then
        assert reg_stage[m.llid] = R_LEFT "ACK grant overtook its REGISTER";
      endif;
    endif;
    if m.disc | !GATE_FILTER | live(m.llid) then
      first := true;
      for o : Onu do
        if (first & keep_a) | (!first & keep_b) then
          onu_gate(o, m);
        endif;
        first := false;
      endfor;
    endif;
  end;
endruleset;

-- UPSTREAM

ruleset o : Onu; lost : boolean do
  rule "ONU sends REGISTER_REQ"
    onu_state[o] = O_IDLE & !isundefined(onu_grant[o])
  ==>
  var w : Win;
      l : Llid;
  begin
    w := onu_grant[o];
    undefine onu_grant[o];
    onu_state[o] := O_WAIT_REGISTER;
    onu_timer[o] := 0;
    if !lost & win[w].busy & win[w].known & win[w].kind = W_DISC & regq_cnt < QUEUE_N then
      if free_cnt > 0 then
        l := free_list[0];
        for i : 0..LLID_N-2 do
          if i + 1 < free_cnt then
            free_list[i] := free_list[i+1];
          else
            undefine free_list[i];
          endif;
        endfor;
        undefine free_list[LLID_N-1];
        free_cnt := free_cnt - 1;
        assert state[l] = L_FREE "free list holds a live LLID";
        state[l] := L_REGISTERING;
        owner[l] := o;
        reg_stage[l] := R_BUILD;
        ack_asked[l] := false;
      else
        push_deny(o);
      endif;
    endif;
  end;
endruleset;

ruleset o : Onu; lost : boolean do
  rule "ONU sends REGISTER_ACK"
    onu_state[o] = O_WAIT_GATE & !isundefined(onu_grant[o])
  ==>
  var w : Win;
      l : Llid;
  begin
    w := onu_grant[o];
    l := onu_llid[o];
    undefine onu_grant[o];
    onu_state[o] := O_REGISTERED;
    if !lost & accepted(w, l) then
      if live(l) then
        assert owner[l] = o "REGISTER_ACK from an ONU that does not own the LLID";
        assert state[l] = L_REGISTERING & win[w].kind = W_ACK "unexpected REGISTER_ACK";
        state[l] := L_REGISTERED;
        age[l] := 0;
        undefine reg_stage[l];
        undefine ack_asked[l];
      endif;
    endif;
  end;
endruleset;

ruleset o : Onu; lost : boolean; dereg : boolean do
  rule "ONU sends REPORT or deregister request"
    onu_state[o] = O_REGISTERED & !isundefined(onu_grant[o])
  ==>
  var w : Win;
      l : Llid;
  begin
    w := onu_grant[o];
    l := onu_llid[o];
    undefine onu_grant[o];
    if dereg then
      onu_drop(o);
    endif;
    if !lost & accepted(w, l) then
      if live(l) then
        assert owner[l] = o "burst from an ONU that does not own the LLID";
        assert state[l] = L_REGISTERED & win[w].kind = W_DATA "unexpected REPORT";
        if dereg then
          if regq_cnt < QUEUE_N then
            deregister(l);
          endif;
        else
          age[l] := 0;
        endif;
      endif;
    endif;
  end;
endruleset;

-- TIME

-- The REGISTER queue drains within a tick. A GATE can wait across one tick
-- boundary, but leaves before its window starts.
rule "tick"
  regq_cnt = 0
  & forall i : 0..QUEUE_N-1 do
      i < gateq_cnt -> (!gateq[i].waited & win[gateq[i].win].left > 1)
    endforall
  & forall l : Llid do
      state[l] = L_REGISTERING ->
        (reg_stage[l] != R_BUILD & (!ack_asked[l] -> !free_win()))
    endforall
==>
begin
  for i : 0..QUEUE_N-1 do
    if i < gateq_cnt then
      gateq[i].waited := true;
    endif;
  endfor;

  -- windows pass
  for w : Win do
    if win[w].busy then
      if win[w].left = 1 then
        if win[w].known & win[w].kind = W_DISC then
          disc_open := false;
        endif;
        -- missing REGISTER_ACK
        if win[w].known & win[w].kind = W_ACK then
          if state[win[w].llid] = L_REGISTERING then
            deregister(win[w].llid);
          endif;
        endif;
        for o : Onu do
          if !isundefined(onu_grant[o]) then
            if onu_grant[o] = w then
              undefine onu_grant[o];
            endif;
          endif;
        endfor;
        win[w].busy := false;
        undefine win[w].kind;
        undefine win[w].llid;
        undefine win[w].left;
        undefine win[w].known;
        undefine win[w].placed_for;
      else
        win[w].left := win[w].left - 1;
      endif;
    endif;
  endfor;

  -- ONU timeouts
  for o : Onu do
    if onu_state[o] != O_IDLE then
      if onu_timer[o] + 1 >= ONU_TIMEOUT then
        onu_drop(o);
      else
        onu_timer[o] := onu_timer[o] + 1;
      endif;
    endif;
  endfor;

  -- OLT MPCP timeout
  for l : Llid do
    if state[l] = L_REGISTERED then
      if age[l] + 1 >= MPCP_TIMEOUT then
        deregister(l);
      else
        age[l] := age[l] + 1;
      endif;
    endif;
  endfor;

  -- quarantine and reset hold
  for i : 0..LLID_N-1 do
    if i < quar_cnt then
      if quar[i].left > 0 then
        quar[i].left := quar[i].left - 1;
      endif;
    endif;
  endfor;
  if hold > 0 then
    hold := hold - 1;
  endif;
end;

-- PROPERTIES

invariant "an LLID is never held by two ONUs"
  forall a : Onu do forall b : Onu do
    (a != b & holds(a) & holds(b)) -> onu_llid[a] != onu_llid[b]
  endforall endforall;

invariant "an ONU never holds an LLID given to another"
  forall o : Onu do
    holds(o) -> !(live(onu_llid[o]) & owner[onu_llid[o]] != o)
  endforall;

invariant "free list and states agree"
  forall l : Llid do
    (state[l] = L_FREE) =
      (exists i : 0..LLID_N-1 do i < free_cnt & free_list[i] = l endexists)
  endforall
  & forall i : 0..LLID_N-1 do forall j : 0..LLID_N-1 do
      (i < j & j < free_cnt) -> free_list[i] != free_list[j]
    endforall endforall;

invariant "quarantine and states agree"
  forall l : Llid do
    (state[l] = L_QUARANTINE) =
      (exists i : 0..LLID_N-1 do i < quar_cnt & quar[i].llid = l endexists)
  endforall
  & forall i : 0..LLID_N-1 do forall j : 0..LLID_N-1 do
      (i < j & j < quar_cnt) -> (quar[i].llid != quar[j].llid & quar[i].left <= quar[j].left)
    endforall endforall;

invariant "no window of an earlier owner is pending"
  forall w : Win do
    (win[w].busy & win[w].known & win[w].kind != W_DISC) ->
      (live(win[w].llid) -> win[w].placed_for = owner[win[w].llid])
  endforall;

invariant "no LLID is handed out during the reset hold"
  hold > 0 -> forall l : Llid do !live(l) endforall;

liveness "both ONUs can register"
  forall o : Onu do onu_state[o] = O_REGISTERED & state[onu_llid[o]] = L_REGISTERED endforall;
