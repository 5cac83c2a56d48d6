-- The LLID pipeline of bat_disc, cycle by cycle, at two LLIDs.
--
-- A four-cycle slot rotation shares the last-seen RAM (LS) and the ONU MAC RAM
-- (MAC). Both are single-port with one cycle of read latency, and the read
-- data is undefined in the cycle after a write. Time moves in last-seen units
-- at most once per sweeper pass, as in the design, where one unit is five
-- passes. Every stored time is kept as its distance behind now (an age), so
-- a deadline ahead of now is negative; ages stop growing at AGE_MAX. The
-- last-seen and MAC words of a dead LLID are forgotten (set to zero), because
-- nothing reads them but the host, whose check does not depend on the value.

const
  LLID_N : 2;
  ONU_N : 2;
  REGQ_N : 2;                -- REGISTER descriptor FIFO
  TIMEOUT : 1;               -- ONU timeout in units
  QUARANTINE : 1;            -- release delay in units
  AGE_MAX : 4;               -- TIMEOUT + 3
  SWEEP_READ_SLOT : 3;       -- slot of the sweeper's read; its decision is one slot later
  BUILD_GUARD : true;        -- release only entries whose REGISTER is built

type
  Llid : 0..LLID_N-1;
  Onu : 0..ONU_N-1;
  Slot : 0..3;
  Age : -TIMEOUT-1..AGE_MAX;
  LlidState : enum { L_FREE, L_REGISTERING, L_REGISTERED, L_QUARANTINE };
  MsgKind : enum { M_REPORT, M_REQ, M_REQ_DEREG, M_ACK };
  RegFlag : enum { F_REGISTER, F_DEREGISTER, F_DENY };
  HostSel : enum { H_MAC, H_LAST_SEEN, H_STATE };

  Msg : record
    kind : MsgKind;
    llid : Llid;             -- window LLID, undefined for M_REQ
    mac : Onu;               -- SA, used by M_REQ
  end;

  RegDesc : record
    llid : Llid;
    flag : RegFlag;
  end;

  QuarEntry : record
    llid : Llid;
    release : Age;
  end;

var
  slot : Slot;
  moved : boolean;           -- time moved in this sweeper pass

  -- tables
  state : array[Llid] of LlidState;
  ls_mem : array[Llid] of Age;
  ls_q : Age;
  mac_mem : array[Llid] of Onu;
  mac_q : Onu;
  free_cnt : 0..LLID_N;
  free_list : array[0..LLID_N-1] of Llid;
  quar_cnt : 0..LLID_N;
  quar_built : 0..LLID_N;    -- entries from the head whose REGISTER is queued
  quar : array[0..LLID_N-1] of QuarEntry;

  -- pipeline registers
  sweep_ptr : Llid;
  sweep_llid : Llid;         -- read issued last cycle
  build_llid : Llid;         -- MAC read issued last cycle for a deregister REGISTER
  host_pend : boolean;       -- host read issued last cycle
  place_llid : Llid;         -- ACK grant placed, deadline not yet written
  ls_busy : boolean;         -- LS port used in this cycle
  mac_busy : boolean;        -- MAC port used in this cycle

  -- inputs
  msg_valid : boolean;
  msg : Msg;
  host_valid : boolean;
  host_llid : Llid;
  host_sel : HostSel;
  host_wait : 0..7;
  hdereg_valid : boolean;
  hdereg_llid : Llid;
  ack_req : array[Llid] of boolean;   -- REGISTER left, ACK grant not yet placed

  regq_cnt : 0..REGQ_N;
  regq : array[0..REGQ_N-1] of RegDesc;

  -- ghost
  owner : array[Llid] of Onu;         -- MAC recorded at registration
  dereg_owed : array[Llid] of boolean;  -- deregister REGISTER still to be queued

-- HELPERS

function live(l : Llid) : boolean;
begin
  return state[l] = L_REGISTERING | state[l] = L_REGISTERED;
end;

function older(a : Age) : Age;
begin
  if a < AGE_MAX then
    return a + 1;
  else
    return AGE_MAX;
  endif;
end;

-- Only the LLID of a REGISTER is read after the push, so the rest is dropped.
procedure push_reg(l : Llid; f : RegFlag);
begin
  assert regq_cnt < REGQ_N "REGISTER FIFO overflow";
  if f = F_REGISTER then
    regq[regq_cnt].llid := l;
  else
    undefine regq[regq_cnt].llid;
  endif;
  regq[regq_cnt].flag := f;
  regq_cnt := regq_cnt + 1;
end;

procedure deregister(l : Llid);
begin
  assert live(l) "deregister of a dead LLID";
  assert quar_cnt < LLID_N "quarantine overflow";
  state[l] := L_QUARANTINE;
  quar[quar_cnt].llid := l;
  quar[quar_cnt].release := -QUARANTINE;
  quar_cnt := quar_cnt + 1;
  assert !dereg_owed[l] "second deregistration before the first REGISTER";
  dereg_owed[l] := true;
  ls_mem[l] := 0;
  ack_req[l] := false;
  undefine place_llid;
end;

procedure ls_port();
begin
  assert !ls_busy "two last-seen accesses in one cycle";
  ls_busy := true;
end;

procedure mac_port();
begin
  assert !mac_busy "two MAC accesses in one cycle";
  mac_busy := true;
end;

procedure ls_write(l : Llid; v : Age);
begin
  ls_port();
  ls_mem[l] := v;
  undefine ls_q;
end;

procedure sweep_read();
begin
  ls_port();
  ls_q := ls_mem[sweep_ptr];
  sweep_llid := sweep_ptr;
  sweep_ptr := (sweep_ptr + 1) % LLID_N;
  if sweep_ptr = 0 then
    moved := false;
  endif;
end;

-- SLOT 0: sweeper decision, deregister REGISTER push, ACK deadline write
procedure slot0();
var l : Llid;
begin
  if SWEEP_READ_SLOT = 0 then
    sweep_read();
  endif;
  if SWEEP_READ_SLOT = 3 then
    l := sweep_llid;
    if live(l) then
      assert ls_q = ls_mem[l] "sweeper decides on stale last-seen";
    endif;
    if state[l] = L_REGISTERED & ls_q > TIMEOUT then
      deregister(l);
    elsif state[l] = L_REGISTERING & ls_q > 0 then
      deregister(l);
    endif;
    undefine ls_q;
    undefine sweep_llid;
  endif;

  if !isundefined(build_llid) then
    assert mac_q = owner[build_llid] "deregister REGISTER to the wrong MAC";
    push_reg(build_llid, F_DEREGISTER);
    undefine mac_q;
    dereg_owed[build_llid] := false;
    quar_built := quar_built + 1;
    undefine build_llid;
  endif;

  if !isundefined(place_llid) then
    if state[place_llid] = L_REGISTERING then
      ls_write(place_llid, -1);
    endif;
    undefine place_llid;
  endif;
end;

-- SLOT 1: one MPCP message
procedure slot1();
var l : Llid;
begin
  if msg_valid then
    switch msg.kind
    case M_REPORT:
      if state[msg.llid] = L_REGISTERED then
        ls_write(msg.llid, 0);
      endif;
      msg_valid := false;
    case M_REQ:
      if regq_cnt < REGQ_N then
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
          ls_write(l, -TIMEOUT);
          mac_port();
          mac_mem[l] := msg.mac;
          undefine mac_q;
          owner[l] := msg.mac;
          push_reg(l, F_REGISTER);
        else
          push_reg(0, F_DENY);
        endif;
        msg_valid := false;
      endif;
    case M_REQ_DEREG:
      -- also stands for a refused REGISTER_ACK of a REGISTERING LLID
      if live(msg.llid) then
        deregister(msg.llid);
      endif;
      msg_valid := false;
    case M_ACK:
      if state[msg.llid] = L_REGISTERING then
        state[msg.llid] := L_REGISTERED;
        ls_write(msg.llid, 0);
        ack_req[msg.llid] := false;
      endif;
      msg_valid := false;
    endswitch;
    if !msg_valid then
      undefine msg;
    endif;
  endif;
  if SWEEP_READ_SLOT = 0 then
    -- a decision in the message slot, for the variant that reads in slot 0
    l := sweep_llid;
    if live(l) then
      assert ls_q = ls_mem[l] "sweeper decides on stale last-seen";
    endif;
    if state[l] = L_REGISTERED & ls_q > TIMEOUT then
      deregister(l);
    endif;
    undefine ls_q;
    undefine sweep_llid;
  endif;
end;

-- SLOT 2: host read
procedure slot2();
begin
  if host_valid then
    switch host_sel
    case H_MAC:
      mac_port();
      mac_q := mac_mem[host_llid];
    case H_LAST_SEEN:
      ls_port();
      ls_q := ls_mem[host_llid];
    case H_STATE:
    endswitch;
    host_pend := true;
  endif;
end;

-- SLOT 3: sweeper read, MAC read for a deregister REGISTER, host deregister,
-- quarantine release
procedure slot3();
var l : Llid;
begin
  -- host read data
  if host_pend then
    switch host_sel
    case H_MAC:
      assert mac_q = mac_mem[host_llid] "host MAC read wrong";
      undefine mac_q;
    case H_LAST_SEEN:
      assert ls_q = ls_mem[host_llid] "host last-seen read wrong";
      undefine ls_q;
    case H_STATE:
    endswitch;
    host_pend := false;
    host_valid := false;
    undefine host_llid;
    undefine host_sel;
    host_wait := 0;
  endif;

  if SWEEP_READ_SLOT = 3 then
    sweep_read();
  endif;

  if quar_built < quar_cnt & regq_cnt < REGQ_N then
    build_llid := quar[quar_built].llid;
    mac_port();
    mac_q := mac_mem[build_llid];
  endif;

  if hdereg_valid then
    if live(hdereg_llid) then
      deregister(hdereg_llid);
    endif;
    hdereg_valid := false;
    undefine hdereg_llid;
  endif;

  if quar_cnt > 0 & (quar_built > 0 | !BUILD_GUARD) & quar[0].release >= 0 then
    l := quar[0].llid;
    assert state[l] = L_QUARANTINE "released LLID not in quarantine";
    state[l] := L_FREE;
    undefine owner[l];
    mac_mem[l] := 0;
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
    if quar_built > 0 then
      quar_built := quar_built - 1;
    endif;
  endif;
end;

-- START, after the table-clear sweep

startstate "sweep done"
begin
  slot := 0;
  moved := false;
  for l : Llid do
    state[l] := L_FREE;
    ls_mem[l] := 0;
    mac_mem[l] := 0;
    free_list[l] := l;
    ack_req[l] := false;
    undefine owner[l];
    dereg_owed[l] := false;
  endfor;
  undefine ls_q;
  undefine mac_q;
  free_cnt := LLID_N;
  quar_cnt := 0;
  quar_built := 0;
  undefine quar;
  sweep_ptr := 0;
  undefine sweep_llid;
  if SWEEP_READ_SLOT = 3 then
    sweep_llid := LLID_N - 1;
    ls_q := 0;
  endif;
  undefine build_llid;
  host_pend := false;
  undefine place_llid;
  ls_busy := false;
  mac_busy := false;
  msg_valid := false;
  undefine msg;
  host_valid := false;
  undefine host_llid;
  undefine host_sel;
  host_wait := 0;
  hdereg_valid := false;
  undefine hdereg_llid;
  regq_cnt := 0;
  undefine regq;
end;

-- INPUTS, offered between clock edges
-- Every input but the host read is taken in a fixed slot, so offering it in
-- slot 2 alone loses no order of effects.

ruleset k : MsgKind; l : Llid; m : Onu do
  rule "message arrives"
    !msg_valid & (k = M_REQ | m = 0) & slot = 2
  ==>
  begin
    msg_valid := true;
    msg.kind := k;
    if k = M_REQ then
      undefine msg.llid;
      msg.mac := m;
    else
      msg.llid := l;
      undefine msg.mac;
    endif;
  end;
endruleset;

-- A request that arrives just after the host slot waits longest, so the
-- bound is checked on that arrival. An LLID_STATE read is answered from
-- flops and has no hazard.
ruleset l : Llid; s : HostSel do
  rule "host read"
    !host_valid & s != H_STATE & slot = 3
  ==>
  begin
    host_valid := true;
    host_llid := l;
    host_sel := s;
    host_wait := 0;
  end;
endruleset;

ruleset l : Llid do
  rule "host deregister"
    !hdereg_valid & slot = 2
  ==>
  begin
    hdereg_valid := true;
    hdereg_llid := l;
  end;
endruleset;

-- ds_mac takes a REGISTER; a REGISTER that leaves asks for the ACK grant
rule "REGISTER leaves"
  regq_cnt > 0 & slot = 2
==>
var d : RegDesc;
begin
  d := regq[0];
  for i : 0..REGQ_N-2 do
    if i + 1 < regq_cnt then
      regq[i] := regq[i+1];
    else
      undefine regq[i];
    endif;
  endfor;
  undefine regq[REGQ_N-1];
  regq_cnt := regq_cnt - 1;
  if d.flag = F_REGISTER then
    if state[d.llid] = L_REGISTERING then
      ack_req[d.llid] := true;
    endif;
  endif;
end;

ruleset l : Llid do
  rule "ACK grant placed"
    ack_req[l] & isundefined(place_llid) & slot = 2
  ==>
  begin
    ack_req[l] := false;
    place_llid := l;
  end;
endruleset;

-- CLOCK

ruleset tick : boolean do
  rule "clock edge"
    !tick | !moved
  ==>
  begin
    switch slot
    case 0: slot0();
    case 1: slot1();
    case 2: slot2();
    case 3: slot3();
    endswitch;
    if host_valid & !host_pend then
      assert host_wait < 4 "host waited past its bound";
      host_wait := host_wait + 1;
    endif;
    slot := (slot + 1) % 4;
    ls_busy := false;
    mac_busy := false;
    if tick then
      moved := true;
      for l : Llid do
        if state[l] = L_REGISTERED | (state[l] = L_REGISTERING & ls_mem[l] < 1) then
          ls_mem[l] := older(ls_mem[l]);
        endif;
      endfor;
      for i : 0..LLID_N-1 do
        if i < quar_cnt then
          if quar[i].release < 0 then
            quar[i].release := quar[i].release + 1;
          endif;
        endif;
      endfor;
      if !isundefined(ls_q) then
        if !isundefined(sweep_llid) then
          if state[sweep_llid] = L_REGISTERED
             | (state[sweep_llid] = L_REGISTERING & ls_q < 1) then
            ls_q := older(ls_q);
          endif;
        elsif host_pend & host_sel = H_LAST_SEEN then
          if state[host_llid] = L_REGISTERED
             | (state[host_llid] = L_REGISTERING & ls_q < 1) then
            ls_q := older(ls_q);
          endif;
        endif;
      endif;

    endif;
  end;
endruleset;

-- PROPERTIES

invariant "free list and states agree"
  forall l : Llid do
    (state[l] = L_FREE) =
      (exists i : 0..LLID_N-1 do i < free_cnt & free_list[i] = l endexists)
  endforall;

invariant "quarantine and states agree"
  forall l : Llid do
    (state[l] = L_QUARANTINE) =
      (exists i : 0..LLID_N-1 do i < quar_cnt & quar[i].llid = l endexists)
  endforall
  & quar_built <= quar_cnt;

invariant "no LLID on a list twice"
  forall i : 0..LLID_N-1 do forall j : 0..LLID_N-1 do
    (i < j & j < free_cnt -> free_list[i] != free_list[j])
    & (i < j & j < quar_cnt -> quar[i].llid != quar[j].llid)
  endforall endforall;

invariant "a timed-out LLID is swept within a pass"
  forall l : Llid do
    state[l] = L_REGISTERED -> ls_mem[l] <= TIMEOUT + 2
  endforall;

invariant "no LLID is released with its REGISTER owed"
  forall l : Llid do
    state[l] != L_QUARANTINE -> !dereg_owed[l]
  endforall;
