-- message-level model of one slice, two root ports, three cpu agents and two lines

const
  NPORT: 2;
  NOPS: 2;
  NREQ: 4;
  NLINE: 2;
  NAGENT: 3;
  NVARIANT: 6;
  STORES: 1;
  AREQS: 2;
  CMAX: 6;
  QMAX: 4;
  -- elections of other requests that a read past the yield limit may see before its own
  BYPASS_MAX: 6;
  -- only older requests may be elected ahead of a read past the yield limit (switched off only
  -- to let a counterexample reach the bound above)
  BYPASS_AGE_CHECK: true;
  -- injected CLEAN answers, to the SRI of the first write of the handover program only
  FAULTS: 1;

  -- fabric rules proposed by the second review
  RULE_SNOOP_FIRST: true;
  RULE_IN_ORDER: true;
  RULE_CANCEL_WB: true;
  RULE_SAMPLE_AFTER: true;
  RULE_READ_KEEPS_SHARER: true;

  -- owned writes yield to a waiting commit head
  YIELD: true;
  -- owned writes also yield to a waiting read whose ordering point has passed and that has
  -- waited past the yield limit
  YIELD_READ: true;

  -- waiter election: reads past the yield limit rank with the commit heads
  ELECT_PAST_READS: true;
  -- elections wait for queued RELEASED answers: 0 never, 1 the released write waits for its own
  -- answer, 2 the line elects nobody while an answer to it waits to be sent
  ELECT_AFTER_ANSWER: 2;
  -- no handover while an inbound snoop to the line is open at the bridge
  HANDOVER_WAITS_INBOUND: true;
  -- a hold begins only at MISS or MODIFIED, so a failed write passes none
  HOLD_SNOOPED_ONLY: true;
  -- a write that gains a line marks only the fetched reads whose ordering point is ahead
  STALE_AHEAD_ONLY: true;

  -- a yielding write keeps the line held and passes the hold to the next election
  HOLD_SURVIVES_YIELD: true;
  -- a yielding write with a cpu line leaves its line only after the refresh's data handshake
  YIELD_AFTER_REFRESH: true;
  -- a read elected on a held line issues its memory read alone and passes the hold on
  SKIP_HELD_READ: true;
  -- only a read whose ordering point has passed skips its SR
  SKIP_PASSED_ONLY: true;
  -- no skip while an inbound snoop to the line is open at the bridge
  SKIP_WAITS_INBOUND: true;
  -- on a held line a read whose ordering point has not passed is elected only when no other
  -- request of the line is eligible
  HOLD_DEFERS_AHEAD: true;

type
  port_t: 0..NPORT-1;
  req_t: 0..NREQ-1;
  line_t: 0..NLINE-1;
  agent_t: scalarset(NAGENT);
  variant_t: 0..NVARIANT-1;
  count_t: 0..NREQ;
  cver_t: 0..CMAX;

  val_t: record
    d: count_t;
    c: cver_t;
  end;

  kind_t: enum {K_READ, K_PART, K_FULL};
  snp_t: enum {SR, SRI, SI};
  resp_t: enum {MISS, CLEAN, MODIFIED};
  inb_t: enum {IN_READ, IN_INV};
  inr_t: enum {IR_MISS, IR_RELEASED};

  trk_state_t: enum {
    T_IDLE, T_WAIT, T_SNOOP, T_MEMWAIT, T_REFRESH, T_READY,
    T_OWNED, T_COMMIT, T_WBREL, T_DONE
  };
  memrd_t: enum {MR_NONE, MR_PEND, MR_DONE};

  trk_t: record
    st: trk_state_t;
    age: count_t;
    rsp_valid: boolean;
    rsp: resp_t;
    rsp_data: val_t;
    ordered: boolean;
    mr: memrd_t;
    mr_data: val_t;
    buf_valid: boolean;
    buf: val_t;
    wval: val_t;
    strobe: boolean;
    watch: boolean;
    stale: boolean;
    lowv: boolean;
    lowp: count_t;
    lowc: cver_t;
    hold: boolean;
    past: boolean;
    bypass: 0..BYPASS_MAX;
    relwait: boolean;
  end;

  msg_kind_t: enum {M_SNOOP, M_INRSP};
  msg_t: record
    kind: msg_kind_t;
    line: line_t;
    trk: req_t;
    snp: snp_t;
    inr: inr_t;
  end;

  holder_t: enum {H_NONE, H_SHARER, H_OWNER};
  busy_state_t: enum {B_IDLE, B_WAIT_IN, B_GRANT};
  busy_t: record
    st: busy_state_t;
    agent: agent_t;
    getm: boolean;
  end;

  cst_t: enum {C_I, C_S, C_M};
  cline_t: record
    st: cst_t;
    v: val_t;
  end;
  areq_st_t: enum {A_NONE, A_GETS, A_GETM};
  areq_t: record
    st: areq_st_t;
    line: line_t;
  end;
  wb_t: record
    valid: boolean;
    v: val_t;
  end;
  inb_slot_t: record
    valid: boolean;
    k: inb_t;
  end;

var
  variant: variant_t;
  trk: array[req_t] of trk_t;
  nissued: count_t;
  q: array[0..QMAX-1] of msg_t;
  qn: 0..QMAX;
  inb: array[line_t] of inb_slot_t;
  holder: array[line_t] of holder_t;
  busy: array[line_t] of busy_t;
  cache: array[agent_t] of array[line_t] of cline_t;
  areq: array[agent_t] of areq_t;
  wb: array[agent_t] of array[line_t] of wb_t;
  mem: array[line_t] of val_t;
  stores: 0..STORES;
  areqs: 0..AREQS;
  faults: 0..FAULTS;
  lhold: array[line_t] of boolean;
  srduty: array[line_t] of boolean;
  lref: array[line_t] of wb_t;
  ans_pend: array[line_t] of boolean;
  failed: array[req_t] of boolean;

  -- reference state
  gv: array[line_t] of val_t;
  cgen: array[line_t] of cver_t;
  lpos: array[line_t] of count_t;
  pos: array[req_t] of count_t;
  seen: array[agent_t] of array[port_t] of 0..NOPS;

-- port programs

function port_of(r: req_t): port_t;
begin
  return r / NOPS;
end;

function op_of(r: req_t): 0..NOPS-1;
begin
  return r % NOPS;
end;

function kind_of(r: req_t): kind_t;
begin
  if variant = 0 then
    return K_PART;
  elsif variant = 1 then
    if r = 1 | r = 2 then return K_READ; end;
    if r = 3 then return K_FULL; end;
    return K_PART;
  elsif variant = 2 then
    if r = 1 | r = 3 then return K_READ; end;
    if r = 0 then return K_FULL; end;
    return K_PART;
  elsif variant = 4 then
    if r = 2 then return K_READ; end;
    return K_PART;
  elsif variant = 5 then
    if r = 2 then return K_READ; end;
    return K_PART;
  else
    if r = 1 | r = 3 then return K_READ; end;
    return K_PART;
  end;
end;

function line_of(r: req_t): line_t;
begin
  if variant = 0 then
    if r = 0 | r = 3 then return 0; end;
    return 1;
  elsif variant = 1 then
    if r = 3 then return 1; end;
    return 0;
  elsif variant = 2 then
    if r = 0 | r = 3 then return 0; end;
    return 1;
  elsif variant = 4 then
    if r = 1 | r = 2 then return 0; end;
    return 1;
  elsif variant = 5 then
    return 0;
  else
    if r = 2 then return 1; end;
    return 0;
  end;
end;

-- in every program but the crossed writes agents request only line A, so that the runs stay
-- inside the time limit
function agent_may_request(l: line_t): boolean;
begin
  return variant = 0 | l = 0;
end;

function faults_allowed(): boolean;
begin
  return variant = 5;
end;

-- the first four programs take every waiting read as past the yield limit at once, so that their
-- runs stay inside the time limit
function limit_at_once(): boolean;
begin
  return variant < 4;
end;

-- in the last program the read of port 0 has IDO set and a requester class of its own, so the
-- older write of its port does not order it
function other_class(r: req_t; o: req_t): boolean;
begin
  return variant = 3 & r = 1 & o = 0;
end;

function is_write(r: req_t): boolean;
begin
  return kind_of(r) != K_READ;
end;

function committed(r: req_t): boolean;
begin
  return trk[r].st = T_COMMIT | trk[r].st = T_DONE;
end;

-- every older write of the port has committed (strict mode)
function older_writes_done(r: req_t): boolean;
begin
  for o: req_t do
    if port_of(o) = port_of(r) & op_of(o) < op_of(r) & is_write(o) & !committed(o) &
       !other_class(r, o) then
      return false;
    end;
  end;
  return true;
end;

function is_head(r: req_t): boolean;
begin
  return is_write(r) & !committed(r) & older_writes_done(r);
end;

-- a read answered MISS or CLEAN leaves its line and waits for memory under its watch
function is_active(r: req_t): boolean;
begin
  return trk[r].st = T_SNOOP | trk[r].st = T_REFRESH |
         trk[r].st = T_OWNED | trk[r].st = T_COMMIT | trk[r].st = T_WBREL;
end;

function line_active(l: line_t): boolean;
begin
  for r: req_t do
    if line_of(r) = l & is_active(r) then return true; end;
  end;
  return false;
end;

-- the release test-and-clear refuses a write that has committed or commits now
function committable(r: req_t): boolean;
begin
  return trk[r].st = T_OWNED & older_writes_done(r);
end;

-- a waiting request that an owned, uncommitted write of its line yields to
function yield_cause(o: req_t): boolean;
begin
  return trk[o].st = T_WAIT &
         (is_head(o) | (YIELD_READ & !is_write(o) & older_writes_done(o) & trk[o].past));
end;

function eligible(r: req_t): boolean;
begin
  return trk[r].st = T_WAIT & !(ELECT_AFTER_ANSWER >= 1 & trk[r].relwait) &
         !(ELECT_AFTER_ANSWER >= 2 & ans_pend[line_of(r)]);
end;

function elect_first(r: req_t): boolean;
begin
  return is_head(r) | (ELECT_PAST_READS & !is_write(r) & trk[r].past);
end;

-- the bridge has an inbound snoop of the line that it has not answered, or whose answer it has
-- not yet sent
function inbound_open(l: line_t): boolean;
begin
  return inb[l].valid | ans_pend[l];
end;

-- the hold of the line can be used by the next election
function hold_usable(l: line_t): boolean;
begin
  return lhold[l] & (!SKIP_WAITS_INBOUND | !inbound_open(l));
end;

-- a read that would end a usable hold with its SR waits while another request can be elected
function deferred(r: req_t): boolean;
begin
  return HOLD_DEFERS_AHEAD & hold_usable(line_of(r)) & !is_write(r) & !older_writes_done(r);
end;

procedure clear_trk(r: req_t);
begin
  undefine trk[r].rsp;
  undefine trk[r].rsp_data;
  trk[r].rsp_valid := false;
  trk[r].ordered := false;
  trk[r].mr := MR_NONE;
  undefine trk[r].mr_data;
  trk[r].buf_valid := false;
  undefine trk[r].buf;
  undefine trk[r].wval;
  undefine trk[r].strobe;
  trk[r].lowv := false;
  undefine trk[r].lowp;
  undefine trk[r].lowc;
  trk[r].hold := false;
  trk[r].past := false;
  undefine trk[r].bypass;
end;

procedure send(m: msg_t);
begin
  assert qn < QMAX "bridge to fabric queue overflow";
  q[qn] := m;
  qn := qn + 1;
end;

procedure send_answer(l: line_t; a: inr_t);
var m: msg_t;
begin
  undefine m;
  m.kind := M_INRSP;
  m.line := l;
  m.inr := a;
  send(m);
end;

-- an answer ends the bridge's hold of the line; RELEASED waits in the answer queue behind the
-- answers to other lines for any time, MISS is sent at once
procedure answer_inbound(l: line_t; a: inr_t);
begin
  if a = IR_RELEASED then
    ans_pend[l] := true;
  else
    send_answer(l, a);
  end;
  inb[l].valid := false;
  undefine inb[l].k;
  lhold[l] := false;
  for r: req_t do
    if line_of(r) = l then
      trk[r].hold := false;
    end;
  end;
end;

-- a freed write that holds its line passes the hold to the next election of the line
procedure free_write(r: req_t);
var l: line_t;
begin
  l := line_of(r);
  lhold[l] := trk[r].hold & exists o: req_t do line_of(o) = l & trk[o].st = T_WAIT end;
  trk[r].st := T_DONE;
  clear_trk(r);
end;

-- an inbound INVALIDATE marks every watched read of the line; a write that gains the line marks
-- only the reads whose ordering point is still ahead
procedure mark_stale(l: line_t; inv: boolean);
begin
  for r: req_t do
    if line_of(r) = l & kind_of(r) = K_READ & trk[r].watch &
       (trk[r].st = T_MEMWAIT | trk[r].st = T_REFRESH | trk[r].st = T_READY) &
       (inv | !STALE_AHEAD_ONLY | !older_writes_done(r)) then
      trk[r].stale := true;
    end;
  end;
end;

-- flag-after-data: once an agent has seen a later write of a port, every earlier write of that
-- port must be visible in what it reads
procedure observe(a: agent_t; l: line_t; v: val_t);
begin
  assert v.d = gv[l].d & v.c = gv[l].c "agent reads a value that is not the line's current value";
  for r: req_t do
    if is_write(r) & !failed[r] & line_of(r) = l & op_of(r) + 1 < seen[a][port_of(r)] then
      assert pos[r] != 0 & v.d != 0 "agent misses an earlier write of a port (flag-after-data)";
      assert pos[v.d - 1] >= pos[r] "agent sees a line older than an earlier write of a port";
    end;
  end;
  if v.d != 0 then
    for r: req_t do
      if is_write(r) & line_of(r) = l & pos[r] != 0 & pos[r] <= pos[v.d - 1] &
         seen[a][port_of(r)] < op_of(r) + 1 then
        seen[a][port_of(r)] := op_of(r) + 1;
      end;
    end;
  end;
end;

-- reference for reads: line values follow each other in the order (position of the last device
-- write, cpu generation), so a read may return any value at or above the line's value at the later
-- of its ordering point and the issue of its last snoop, and at or below the current one
function posd(v: val_t): count_t;
begin
  if v.d = 0 then return 0; end;
  return pos[v.d - 1];
end;

function at_or_after(v: val_t; p: count_t; c: cver_t): boolean;
begin
  return posd(v) > p | (posd(v) = p & v.c >= c);
end;

function ver_ge(a: val_t; b: val_t): boolean;
begin
  return at_or_after(a, posd(b), b.c);
end;

function fetching(r: req_t): boolean;
begin
  return kind_of(r) = K_READ &
         (trk[r].st = T_SNOOP | trk[r].st = T_MEMWAIT | trk[r].st = T_REFRESH | trk[r].st = T_READY);
end;

procedure open_window(r: req_t);
var l: line_t;
begin
  l := line_of(r);
  if !trk[r].lowv & fetching(r) & older_writes_done(r) then
    trk[r].lowv := true;
    trk[r].lowp := posd(gv[l]);
    trk[r].lowc := gv[l].c;
  end;
end;

procedure data_arrives(r: req_t);
begin
  assert ver_ge(gv[line_of(r)], trk[r].buf) "read data is newer than the line";
end;

procedure issue_snoop(r: req_t);
var m: msg_t;
begin
  trk[r].st := T_SNOOP;
  undefine m;
  m.kind := M_SNOOP;
  m.line := line_of(r);
  m.trk := r;
  switch kind_of(r)
  case K_READ:
    m.snp := SR;
    trk[r].mr := MR_PEND;
    trk[r].lowv := false;
    open_window(r);
  case K_PART:
    m.snp := SRI;
  case K_FULL:
    m.snp := SI;
  end;
  send(m);
end;

-- a read elected on a held line: memory holds the current line and no agent holds it, so the
-- memory read alone fetches it and the read leaves the line at once, as after MISS
procedure skip_snoop(r: req_t);
begin
  trk[r].st := T_MEMWAIT;
  trk[r].mr := MR_PEND;
  trk[r].ordered := true;
  trk[r].lowv := false;
  open_window(r);
end;

-- the fabric orders an outbound snoop against the agents of its line
procedure fabric_snoop(m: msg_t);
var l: line_t; found: boolean; data: val_t; shared: boolean; r: resp_t;
begin
  l := m.line;
  found := false;
  shared := false;
  undefine data;
  for a: agent_t do
    if cache[a][l].st = C_M then
      found := true;
      data := cache[a][l].v;
    elsif wb[a][l].valid then
      -- a write-back not yet accepted still answers MODIFIED
      found := true;
      data := wb[a][l].v;
      if RULE_CANCEL_WB then
        wb[a][l].valid := false;
        undefine wb[a][l].v;
      end;
    end;
    if cache[a][l].st = C_S then
      shared := true;
    end;
  end;

  if m.snp = SR then
    srduty[l] := true;
    for a: agent_t do
      if cache[a][l].st = C_M then
        cache[a][l].st := C_S;
      end;
    end;
    if found then
      r := MODIFIED;
      holder[l] := H_OWNER;
    elsif shared then
      r := CLEAN;
      holder[l] := H_SHARER;
    else
      r := MISS;
      holder[l] := H_SHARER;
    end;
  else
    for a: agent_t do
      cache[a][l].st := C_I;
      undefine cache[a][l].v;
    end;
    if found then r := MODIFIED; else r := MISS; end;
    holder[l] := H_OWNER;
  end;

  assert !trk[m.trk].rsp_valid "second response for one snoop";
  trk[m.trk].ordered := true;
  trk[m.trk].rsp_valid := true;
  trk[m.trk].rsp := r;
  if r = MODIFIED then
    trk[m.trk].rsp_data := data;
  end;
end;

ruleset v: variant_t do
  startstate "program variant"
  begin
    variant := v;
    for r: req_t do
      undefine trk[r];
      trk[r].st := T_IDLE;
      trk[r].age := 0;
      trk[r].watch := false;
      trk[r].stale := false;
      trk[r].relwait := false;
      clear_trk(r);
      pos[r] := 0;
      failed[r] := false;
    end;
    faults := FAULTS;
    -- the handover program gives port 1 only its read, so that the run stays inside the time limit
    if variant = 5 then
      trk[3].st := T_DONE;
    end;
    nissued := 0;
    undefine q;
    qn := 0;
    for l: line_t do
      inb[l].valid := false;
      undefine inb[l].k;
      holder[l] := H_NONE;
      lhold[l] := false;
      srduty[l] := false;
      lref[l].valid := false;
      undefine lref[l].v;
      ans_pend[l] := false;
      busy[l].st := B_IDLE;
      undefine busy[l].agent;
      undefine busy[l].getm;
      mem[l].d := 0;
      mem[l].c := 0;
      gv[l] := mem[l];
      cgen[l] := 0;
      lpos[l] := 0;
    end;
    for a: agent_t do
      for l: line_t do
        cache[a][l].st := C_I;
        undefine cache[a][l].v;
        wb[a][l].valid := false;
        undefine wb[a][l].v;
      end;
      areq[a].st := A_NONE;
      undefine areq[a].line;
      for p: port_t do
        seen[a][p] := 0;
      end;
    end;
    stores := STORES;
    areqs := AREQS;
  end;
end;

-- root ports

ruleset r: req_t do
  rule "port sends request"
    trk[r].st = T_IDLE & (op_of(r) = 0 | trk[r - 1].st != T_IDLE)
  ==>
  begin
    nissued := nissued + 1;
    trk[r].age := nissued;
    trk[r].st := T_WAIT;
    trk[r].watch := kind_of(r) = K_READ;
    trk[r].stale := false;
    if limit_at_once() & kind_of(r) = K_READ then
      trk[r].past := true;
      trk[r].bypass := 0;
    end;
  end;
end;

-- waiter election and snoop issue

ruleset l: line_t do
  rule "waiter set elects active tracker"
    !line_active(l) & exists r: req_t do line_of(r) = l & eligible(r) end
  ==>
  var best: count_t; pick: req_t; any: boolean;
  begin
    any := false;
    best := 0;
    undefine pick;
    for pass: 0..3 do
      if !any then
        for r: req_t do
          if line_of(r) = l & eligible(r) & (pass % 2 = 1 | elect_first(r)) &
             (pass >= 2 | !deferred(r)) & (!any | trk[r].age < best) then
            any := true;
            best := trk[r].age;
            pick := r;
          end;
        end;
      end;
    end;

    -- bounded wait of reads past the yield limit
    for o: req_t do
      if o != pick & line_of(o) = l & trk[o].st = T_WAIT & trk[o].past then
        assert !BYPASS_AGE_CHECK | trk[pick].age < trk[o].age | deferred(o)
          "younger request elected ahead of a read past the yield limit";
        assert trk[o].bypass < BYPASS_MAX "read past the yield limit passed over without bound";
        trk[o].bypass := trk[o].bypass + 1;
      end;
    end;
    trk[pick].past := false;
    undefine trk[pick].bypass;

    -- handover to a write, or a read that skips its snoop and passes the hold on
    if lhold[l] & is_write(pick) & (!HANDOVER_WAITS_INBOUND | !inbound_open(l)) then
      trk[pick].st := T_OWNED;
      trk[pick].hold := true;
      mark_stale(l, false);
      lhold[l] := false;
    elsif SKIP_HELD_READ & lhold[l] & !is_write(pick) &
          (!SKIP_PASSED_ONLY | older_writes_done(pick)) &
          (!SKIP_WAITS_INBOUND | !inbound_open(l)) then
      skip_snoop(pick);
      lhold[l] := exists o: req_t do line_of(o) = l & trk[o].st = T_WAIT end;
    else
      issue_snoop(pick);
      lhold[l] := false;
    end;
  end;

  rule "read waits past the yield limit"
    !limit_at_once() & exists r: req_t do line_of(r) = l & trk[r].st = T_WAIT & !is_write(r) & !trk[r].past end
  ==>
  begin
    for r: req_t do
      if line_of(r) = l & trk[r].st = T_WAIT & !is_write(r) & !trk[r].past then
        trk[r].past := true;
        trk[r].bypass := 0;
      end;
    end;
  end;

  rule "slice sends queued RELEASED"
    ans_pend[l] & qn < QMAX
  ==>
  begin
    send_answer(l, IR_RELEASED);
    ans_pend[l] := false;
    for r: req_t do
      if line_of(r) = l then
        trk[r].relwait := false;
      end;
    end;
  end;
end;

-- combined response at the bridge

ruleset r: req_t do
  rule "bridge takes combined response"
    trk[r].rsp_valid
  ==>
  var l: line_t; rsp: resp_t; data: val_t;
  begin
    l := line_of(r);
    rsp := trk[r].rsp;
    data := trk[r].rsp_data;
    trk[r].rsp_valid := false;
    undefine trk[r].rsp;
    undefine trk[r].rsp_data;
    if trk[r].st != T_SNOOP then
      error "combined response in a state that does not expect it";
    end;
    if kind_of(r) = K_READ then
      if rsp = MODIFIED then
        assert data.d = gv[l].d & data.c = gv[l].c "modified data is not the current line";
        trk[r].mr := MR_NONE;
        undefine trk[r].mr_data;
        trk[r].buf_valid := true;
        trk[r].buf := data;
        trk[r].st := T_REFRESH;
        data_arrives(r);
      elsif trk[r].mr = MR_DONE then
        trk[r].buf_valid := true;
        trk[r].buf := trk[r].mr_data;
        trk[r].mr := MR_NONE;
        undefine trk[r].mr_data;
        trk[r].st := T_READY;
        data_arrives(r);
      else
        trk[r].st := T_MEMWAIT;
      end;
    elsif rsp = CLEAN then
      -- an injected fault: the line fails unwritten and is freed
      if !faults_allowed() then
        error "CLEAN answer to SRI or SI";
      end;
      failed[r] := true;
      trk[r].hold := !HOLD_SNOOPED_ONLY;
      free_write(r);
    else
      if rsp = MODIFIED then
        trk[r].buf_valid := true;
        trk[r].buf := data;
      end;
      trk[r].st := T_OWNED;
      trk[r].hold := true;
      mark_stale(l, false);
    end;
  end;

  rule "memory returns read data"
    trk[r].mr = MR_PEND & (!RULE_SAMPLE_AFTER | trk[r].ordered)
  ==>
  var l: line_t;
  begin
    l := line_of(r);
    trk[r].mr := MR_DONE;
    trk[r].mr_data := mem[l];
    if trk[r].st = T_MEMWAIT then
      trk[r].buf_valid := true;
      trk[r].buf := mem[l];
      trk[r].mr := MR_NONE;
      undefine trk[r].mr_data;
      trk[r].st := T_READY;
      data_arrives(r);
    end;
  end;

  rule "refresh write data handshake"
    trk[r].st = T_REFRESH
  ==>
  begin
    mem[line_of(r)] := trk[r].buf;
    trk[r].st := T_READY;
  end;

  rule "read pulled at its ordering point"
    trk[r].st = T_READY & older_writes_done(r)
  ==>
  var l: line_t;
  begin
    l := line_of(r);
    if trk[r].stale then
      trk[r].st := T_WAIT;
      trk[r].watch := false;
      trk[r].stale := false;
    else
      assert trk[r].lowv & at_or_after(trk[r].buf, trk[r].lowp, trk[r].lowc)
        "device read returns a value its line did not hold after the read's ordering point";
      trk[r].st := T_DONE;
    end;
    clear_trk(r);
    if trk[r].st = T_WAIT & limit_at_once() then
      trk[r].past := true;
      trk[r].bypass := 0;
    end;
  end;

  -- commit and write-back

  rule "port commits write"
    committable(r)
  ==>
  var l: line_t;
  begin
    l := line_of(r);
    lpos[l] := lpos[l] + 1;
    pos[r] := lpos[l];
    if kind_of(r) = K_FULL then
      cgen[l] := cgen[l] + 1;
      trk[r].wval.d := r + 1;
      trk[r].wval.c := cgen[l];
      trk[r].strobe := false;
    elsif trk[r].buf_valid then
      trk[r].wval.d := r + 1;
      trk[r].wval.c := trk[r].buf.c;
      trk[r].strobe := false;
    else
      trk[r].wval.d := r + 1;
      undefine trk[r].wval.c;
      trk[r].strobe := true;
    end;
    gv[l].d := r + 1;
    if kind_of(r) = K_FULL then
      gv[l].c := cgen[l];
    end;
    trk[r].buf_valid := false;
    undefine trk[r].buf;
    trk[r].st := T_COMMIT;
    for o: req_t do
      if port_of(o) = port_of(r) then
        open_window(o);
      end;
    end;
  end;

  rule "write-back data handshake"
    trk[r].st = T_COMMIT
  ==>
  var l: line_t; keep: boolean;
  begin
    l := line_of(r);
    if trk[r].strobe then
      mem[l].d := trk[r].wval.d;
    else
      mem[l] := trk[r].wval;
    end;
    keep := trk[r].hold;
    if inb[l].valid then
      answer_inbound(l, IR_RELEASED);
    end;
    -- as first written, the hold passed on whatever inbound snoop waited on the freed write
    if !HANDOVER_WAITS_INBOUND then
      trk[r].hold := keep;
    end;
    free_write(r);
  end;

  rule "released line write-back data handshake"
    trk[r].st = T_WBREL
  ==>
  var l: line_t;
  begin
    l := line_of(r);
    mem[l] := trk[r].buf;
    trk[r].buf_valid := false;
    undefine trk[r].buf;
    trk[r].st := T_WAIT;
    lhold[l] := trk[r].hold;
    clear_trk(r);
    if inb[l].valid then
      answer_inbound(l, IR_RELEASED);
      trk[r].relwait := true;
    end;
  end;

  rule "owned write yields to commit head or passed read"
    YIELD & trk[r].st = T_OWNED & !committable(r) &
    exists o: req_t do o != r & line_of(o) = line_of(r) & yield_cause(o) end
  ==>
  var l: line_t;
  begin
    l := line_of(r);
    if !HOLD_SURVIVES_YIELD then
      trk[r].hold := false;
    end;
    if trk[r].buf_valid & YIELD_AFTER_REFRESH then
      trk[r].st := T_WBREL;
    else
      -- as a switch only: the refresh is still in flight when the write leaves
      if trk[r].buf_valid then
        lref[l].valid := true;
        lref[l].v := trk[r].buf;
      end;
      trk[r].st := T_WAIT;
      lhold[l] := trk[r].hold;
      clear_trk(r);
    end;
  end;

end;

-- inbound snoops at the bridge

ruleset l: line_t do
  rule "refresh of a left line data handshake"
    lref[l].valid
  ==>
  begin
    mem[l] := lref[l].v;
    lref[l].valid := false;
    undefine lref[l].v;
  end;

  rule "bridge answers inbound snoop"
    inb[l].valid & !exists r: req_t do line_of(r) = l &
      (trk[r].st = T_SNOOP | trk[r].st = T_REFRESH | trk[r].st = T_OWNED |
       trk[r].st = T_COMMIT | trk[r].st = T_WBREL) end
  ==>
  begin
    if inb[l].k = IN_INV then
      mark_stale(l, true);
    end;
    answer_inbound(l, IR_MISS);
  end;

  ruleset r: req_t do
    rule "bridge releases owned write"
      inb[l].valid & line_of(r) = l & trk[r].st = T_OWNED & !committable(r)
    ==>
    begin
      trk[r].hold := false;
      if trk[r].buf_valid then
        trk[r].st := T_WBREL;
      else
        trk[r].st := T_WAIT;
        clear_trk(r);
        answer_inbound(l, IR_RELEASED);
        trk[r].relwait := true;
      end;
    end;
  end;
end;

-- fabric

ruleset i: 0..QMAX-1 do
  rule "fabric takes bridge message"
    i < qn & (!RULE_IN_ORDER | i = 0) &
    (q[i].kind = M_INRSP | busy[q[i].line].st = B_IDLE |
     (RULE_SNOOP_FIRST & busy[q[i].line].st = B_WAIT_IN))
  ==>
  var m: msg_t;
  begin
    m := q[i];
    for j: 0..QMAX-2 do
      if j >= i & j + 1 < qn then
        q[j] := q[j + 1];
      end;
    end;
    qn := qn - 1;
    undefine q[qn];
    if m.kind = M_SNOOP then
      fabric_snoop(m);
    else
      if busy[m.line].st != B_WAIT_IN then
        error "inbound response the fabric does not expect";
      end;
      -- after an inbound READ the bridge may still hold a watched read of the line, but the
      -- fabric owes the INVALIDATE only for an SR since the last answered INVALIDATE (rule 3)
      if busy[m.line].getm | !RULE_READ_KEEPS_SHARER | !srduty[m.line] then
        holder[m.line] := H_NONE;
      else
        holder[m.line] := H_SHARER;
      end;
      if busy[m.line].getm then
        srduty[m.line] := false;
      end;
      busy[m.line].st := B_GRANT;
    end;
  end;

  -- an injected fault: the fabric answers an SRI with CLEAN and leaves every agent copy in place
  rule "fabric answers SRI with CLEAN"
    faults_allowed() & faults > 0 & i < qn & (!RULE_IN_ORDER | i = 0) & q[i].kind = M_SNOOP &
    q[i].snp = SRI & q[i].trk = 0 & (busy[q[i].line].st = B_IDLE | (RULE_SNOOP_FIRST & busy[q[i].line].st = B_WAIT_IN)) &
    !exists a: agent_t do cache[a][q[i].line].st = C_M | wb[a][q[i].line].valid end
  ==>
  var m: msg_t;
  begin
    m := q[i];
    for j: 0..QMAX-2 do
      if j >= i & j + 1 < qn then
        q[j] := q[j + 1];
      end;
    end;
    qn := qn - 1;
    undefine q[qn];
    faults := faults - 1;
    assert !trk[m.trk].rsp_valid "second response for one snoop";
    trk[m.trk].ordered := true;
    trk[m.trk].rsp_valid := true;
    trk[m.trk].rsp := CLEAN;
  end;
end;

ruleset a: agent_t do
  ruleset l: line_t do
    rule "agent read miss"
      areq[a].st = A_NONE & cache[a][l].st = C_I & !wb[a][l].valid & areqs > 0 & agent_may_request(l)
    ==>
    begin
      areqs := areqs - 1;
      areq[a].st := A_GETS;
      areq[a].line := l;
    end;

    rule "agent write miss"
      areq[a].st = A_NONE & cache[a][l].st != C_M & !wb[a][l].valid & stores > 0 & areqs > 0 &
      agent_may_request(l)
    ==>
    begin
      areqs := areqs - 1;
      areq[a].st := A_GETM;
      areq[a].line := l;
    end;

    rule "agent store"
      cache[a][l].st = C_M & stores > 0
    ==>
    begin
      stores := stores - 1;
      cgen[l] := cgen[l] + 1;
      cache[a][l].v.c := cgen[l];
      gv[l] := cache[a][l].v;
    end;

    rule "agent load hit"
      cache[a][l].st != C_I
    ==>
    begin
      observe(a, l, cache[a][l].v);
    end;

    rule "agent writes back dirty line"
      cache[a][l].st = C_M & !wb[a][l].valid
    ==>
    begin
      wb[a][l].valid := true;
      wb[a][l].v := cache[a][l].v;
      cache[a][l].st := C_I;
      undefine cache[a][l].v;
    end;

    rule "home accepts write-back"
      wb[a][l].valid
    ==>
    begin
      mem[l] := wb[a][l].v;
      wb[a][l].valid := false;
      undefine wb[a][l].v;
    end;

    rule "home orders agent request"
      areq[a].st != A_NONE & areq[a].line = l & busy[l].st = B_IDLE
    ==>
    var getm: boolean;
    begin
      getm := areq[a].st = A_GETM;
      busy[l].agent := a;
      busy[l].getm := getm;
      if holder[l] = H_OWNER | (holder[l] = H_SHARER & getm) then
        assert !inb[l].valid "second inbound snoop to one line";
        inb[l].valid := true;
        if getm then inb[l].k := IN_INV; else inb[l].k := IN_READ; end;
        busy[l].st := B_WAIT_IN;
      else
        busy[l].st := B_GRANT;
      end;
    end;
  end;
end;

ruleset l: line_t do
  rule "home grants agent request"
    busy[l].st = B_GRANT & !exists a: agent_t do wb[a][l].valid end
  ==>
  var a: agent_t; v: val_t; getm: boolean;
  begin
    a := busy[l].agent;
    getm := busy[l].getm;
    v := mem[l];
    for b: agent_t do
      if b != a & cache[b][l].st = C_M then
        v := cache[b][l].v;
        if !getm then
          mem[l] := v;
        end;
      end;
      if b != a & (getm | cache[b][l].st = C_M) then
        if getm then
          cache[b][l].st := C_I;
          undefine cache[b][l].v;
        else
          cache[b][l].st := C_S;
        end;
      end;
    end;
    if cache[a][l].st = C_S then
      v := cache[a][l].v;
    end;
    if getm then cache[a][l].st := C_M; else cache[a][l].st := C_S; end;
    cache[a][l].v := v;
    observe(a, l, v);
    areq[a].st := A_NONE;
    undefine areq[a].line;
    busy[l].st := B_IDLE;
    undefine busy[l].agent;
    undefine busy[l].getm;
  end;
end;

-- invariants

invariant "at most one writable owner per line"
  forall l: line_t do
    (exists a: agent_t do cache[a][l].st = C_M end ->
       !exists r: req_t do line_of(r) = l &
         (trk[r].st = T_OWNED | trk[r].st = T_COMMIT | trk[r].st = T_WBREL) end) &
    forall a: agent_t do forall b: agent_t do
      (a != b & cache[a][l].st = C_M) -> cache[b][l].st = C_I end end
  end;

invariant "every cached copy holds the current line"
  forall l: line_t do forall a: agent_t do
    cache[a][l].st != C_I -> (cache[a][l].v.d = gv[l].d & cache[a][l].v.c = gv[l].c)
  end end;

invariant "memory holds the current line when nobody holds it dirty"
  forall l: line_t do
    (!exists a: agent_t do cache[a][l].st = C_M | wb[a][l].valid end &
     !exists r: req_t do line_of(r) = l &
       (trk[r].rsp_valid | trk[r].st = T_REFRESH | trk[r].st = T_COMMIT | trk[r].st = T_WBREL |
        (trk[r].st = T_OWNED & trk[r].buf_valid)) end & !lref[l].valid)
    -> (mem[l].d = gv[l].d & mem[l].c = gv[l].c)
  end;

invariant "a held line is current in memory and cached by no agent"
  forall l: line_t do
    lhold[l] ->
      (mem[l].d = gv[l].d & mem[l].c = gv[l].c & !lref[l].valid &
       forall a: agent_t do cache[a][l].st = C_I & !wb[a][l].valid end)
  end;

-- progress: a state that is not finished always has a move that does not depend on an agent
-- starting new work, and no such move can repeat without agent work, so no state is stuck

function bridge_can_move(): boolean;
begin
  for r: req_t do
    if trk[r].st = T_IDLE & (op_of(r) = 0 | trk[r - 1].st != T_IDLE) then return true; end;
    if trk[r].rsp_valid then return true; end;
    if trk[r].mr = MR_PEND & (!RULE_SAMPLE_AFTER | trk[r].ordered) then return true; end;
    if trk[r].st = T_REFRESH | trk[r].st = T_COMMIT | trk[r].st = T_WBREL then return true; end;
    if trk[r].st = T_READY & older_writes_done(r) then return true; end;
    if committable(r) then return true; end;
    if trk[r].st = T_OWNED & inb[line_of(r)].valid then return true; end;
    if YIELD & trk[r].st = T_OWNED &
       exists o: req_t do o != r & line_of(o) = line_of(r) & yield_cause(o) end then
      return true;
    end;
  end;
  for l: line_t do
    if !line_active(l) & exists r: req_t do line_of(r) = l & eligible(r) end then
      return true;
    end;
    if ans_pend[l] & qn < QMAX then return true; end;
    if inb[l].valid & !exists r: req_t do line_of(r) = l &
      (trk[r].st = T_SNOOP | trk[r].st = T_REFRESH | trk[r].st = T_OWNED |
       trk[r].st = T_COMMIT | trk[r].st = T_WBREL) end then
      return true;
    end;
    if busy[l].st = B_GRANT & !exists a: agent_t do wb[a][l].valid end then return true; end;
    if lref[l].valid then return true; end;
  end;
  for i: 0..QMAX-1 do
    if i < qn & (!RULE_IN_ORDER | i = 0) &
       (q[i].kind = M_INRSP | busy[q[i].line].st = B_IDLE |
        (RULE_SNOOP_FIRST & busy[q[i].line].st = B_WAIT_IN)) then
      return true;
    end;
  end;
  for a: agent_t do
    if areq[a].st != A_NONE & busy[areq[a].line].st = B_IDLE then return true; end;
    for l: line_t do
      if wb[a][l].valid then return true; end;
    end;
  end;
  return false;
end;

invariant "no stuck state before every device request completes"
  (forall r: req_t do trk[r].st = T_DONE end) | bridge_can_move();
