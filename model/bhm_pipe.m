-- cycle model of one slice: request and inbound-snoop cam ports, tracker table, waiter sets,
-- election, and the release and commit exchange with the ordering unit of each port

const
  NPORT: 2;
  NOPS: 2;
  NREQ: 4;
  NLINE: 2;
  NTRK: 3;
  NVARIANT: 3;
  INBOUNDS: 1;

  -- stage 2 of the request port sees the allocation made by the request ahead of it
  FWD_ALLOC: true;
  -- stage 2 drops stage-1 matches on trackers that left the waiter set meanwhile
  MASK_LEFT: true;
  -- stage 2 of the inbound port sees allocations and snoop issues made since stage 1
  FWD_INBOUND: true;
  -- a committed write is not freed while its release request is unanswered
  HOLD_FOR_ANSWER: true;
  -- owned writes yield to a waiting commit head
  YIELD: true;
  -- owned writes also yield to a waiting read whose ordering point has passed
  YIELD_READ: true;
  -- a write that gains a line marks only the fetched reads whose ordering point is ahead
  STALE_AHEAD_ONLY: true;
  -- a refetched read rejoins its line through the cam, not straight into the waiter set
  REJOIN_CAM: true;
  -- no handover while an inbound snoop to the line is in either cam stage, queued, or answered
  -- and not yet sent
  HANDOVER_WAITS_INBOUND: true;
  -- a yielding write keeps the line held and passes the hold to the next election
  HOLD_SURVIVES_YIELD: true;
  -- a read elected on a held line with its ordering point passed issues its memory read alone,
  -- leaves the line in the cycle after its election, and passes the hold on
  SKIP_HELD_READ: true;
  -- no skip while an inbound snoop to the line is in either cam stage, queued, or answered and not
  -- yet sent
  SKIP_WAITS_INBOUND: true;
  -- on a held line a read whose ordering point has not passed is elected only when no other
  -- request of the line waits
  HOLD_DEFERS_AHEAD: true;

type
  port_t: 0..NPORT-1;
  req_t: 0..NREQ-1;
  line_t: 0..NLINE-1;
  trk_id_t: 0..NTRK-1;
  rank_t: 0..NTRK;
  variant_t: 0..NVARIANT-1;
  kind_t: enum {K_READ, K_WRITE};

  tst_t: enum {
    T_FREE, T_WAIT, T_ACT, T_SNP, T_OWN, T_RELQ, T_CMT, T_WBX, T_REFR, T_MRD, T_RDY, T_REJ, T_REJP
  };

  trk_t: record
    st: tst_t;
    req: req_t;
    rank: rank_t;
    dirty: boolean;
    watch: boolean;
    stale: boolean;
    owned_since: boolean;
    relpend: boolean;
    hold: boolean;
    skip: boolean;
  end;

  match_t: array[trk_id_t] of boolean;

  s1_t: record
    valid: boolean;
    req: req_t;
    rejoin: boolean;
    trk: trk_id_t;
  end;
  s2_t: record
    valid: boolean;
    req: req_t;
    rejoin: boolean;
    trk: trk_id_t;
    match: match_t;
  end;

  inb_kind_t: enum {IN_READ, IN_INV};
  is1_t: record
    valid: boolean;
    line: line_t;
    k: inb_kind_t;
  end;
  is2_t: record
    valid: boolean;
    line: line_t;
    k: inb_kind_t;
    match: match_t;
  end;
  iq_t: record
    valid: boolean;
    line: line_t;
    k: inb_kind_t;
  end;

  ost_t: enum {O_NONE, O_OWNED, O_COMMITTED};
  ans_t: enum {A_NONE, A_GRANT, A_REFUSE};

var
  variant: variant_t;
  trk: array[trk_id_t] of trk_t;
  issued: array[req_t] of boolean;
  done: array[req_t] of boolean;
  s1: s1_t;
  s2: s2_t;
  is1: is1_t;
  is2: is2_t;
  iq: array[line_t] of iq_t;
  inbounds: 0..INBOUNDS;
  answer_out: array[line_t] of boolean;

  -- ordering units and the messages between them and the slice
  ost: array[req_t] of ost_t;
  owned_msg: array[req_t] of boolean;
  commit_msg: array[req_t] of boolean;
  relreq_msg: array[req_t] of boolean;
  relans_msg: array[req_t] of ans_t;
  head_r: array[req_t] of boolean;
  passed_r: array[req_t] of boolean;

  finished: boolean;
  idle_tick: boolean;

  -- reference: a write gained the line with its snoop and no inbound answer or read snoop of the
  -- line has been decided since, so the fabric still records the bridge as the line's owner
  gained: array[line_t] of boolean;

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
  if variant = 1 & (r = 1 | r = 2) then
    return K_READ;
  end;
  if variant = 2 & r = 3 then
    return K_READ;
  end;
  return K_WRITE;
end;

function line_of(r: req_t): line_t;
begin
  if variant = 0 then
    if r = 0 | r = 3 then return 0; end;
    return 1;
  elsif variant = 1 then
    if r = 3 then return 1; end;
    return 0;
  else
    if r = 1 | r = 3 then return 0; end;
    return 1;
  end;
end;

-- head of the port as the ordering unit sees it now
function is_head_now(r: req_t): boolean;
begin
  if kind_of(r) != K_WRITE | ost[r] = O_COMMITTED then return false; end;
  for o: req_t do
    if port_of(o) = port_of(r) & op_of(o) < op_of(r) & kind_of(o) = K_WRITE & ost[o] != O_COMMITTED then
      return false;
    end;
  end;
  return true;
end;

function older_writes_committed(r: req_t): boolean;
begin
  for o: req_t do
    if port_of(o) = port_of(r) & op_of(o) < op_of(r) & kind_of(o) = K_WRITE & ost[o] != O_COMMITTED then
      return false;
    end;
  end;
  return true;
end;

-- a read answered MISS or CLEAN leaves its line and waits for memory under its watch
function in_set(t: trk_id_t): boolean;
begin
  return trk[t].st != T_FREE & trk[t].st != T_MRD & trk[t].st != T_RDY &
         trk[t].st != T_REJ & trk[t].st != T_REJP;
end;

function fetched(t: trk_id_t): boolean;
begin
  return (trk[t].st = T_MRD | trk[t].st = T_RDY) & trk[t].watch;
end;

function is_active(t: trk_id_t): boolean;
begin
  return in_set(t) & trk[t].st != T_WAIT;
end;

function tline(t: trk_id_t): line_t;
begin
  return line_of(trk[t].req);
end;

function holds(t: trk_id_t): boolean;
begin
  return trk[t].st = T_SNP | trk[t].st = T_OWN | trk[t].st = T_RELQ | trk[t].st = T_CMT |
         trk[t].st = T_WBX | trk[t].st = T_REFR;
end;

function free_count(): rank_t;
var n: rank_t;
begin
  n := 0;
  for t: trk_id_t do
    if trk[t].st = T_FREE then n := n + 1; end;
  end;
  return n;
end;

function next_req(p: port_t): req_t;
begin
  for r: req_t do
    if port_of(r) = p & !issued[r] then return r; end;
  end;
  return 0;
end;

function port_has_req(p: port_t): boolean;
begin
  for r: req_t do
    if port_of(r) = p & !issued[r] then return true; end;
  end;
  return false;
end;

-- the fabric has at most one inbound snoop of a line outstanding
function inbound_open(l: line_t): boolean;
begin
  return (is1.valid & is1.line = l) | (is2.valid & is2.line = l) | iq[l].valid;
end;

function cam(l: line_t): match_t;
var m: match_t;
begin
  for t: trk_id_t do
    m[t] := in_set(t) & tline(t) = l;
  end;
  return m;
end;

procedure free_trk(t: trk_id_t);
begin
  for u: trk_id_t do
    if trk[u].st != T_FREE & trk[u].rank > trk[t].rank then
      trk[u].rank := trk[u].rank - 1;
    end;
  end;
  undefine trk[t];
  trk[t].st := T_FREE;
end;

-- an inbound INVALIDATE marks every fetched read of the line; a write that gains the line marks
-- the reads whose ordering point is ahead by the head the slice registered last cycle
procedure mark_stale(l: line_t; inv: boolean);
begin
  for u: trk_id_t do
    if fetched(u) & tline(u) = l & (inv | !STALE_AHEAD_ONLY | !passed_r[trk[u].req]) then
      trk[u].stale := true;
    end;
  end;
end;

-- the bridge answers an inbound snoop; nothing of the line may be held or being acquired, and
-- the answer leaves the slice in the next cycle
procedure answer_inbound(l: line_t);
begin
  for u: trk_id_t do
    if trk[u].st != T_FREE & tline(u) = l then
      assert !holds(u) "inbound snoop answered while a tracker holds or acquires the line";
      trk[u].hold := false;
    end;
  end;
  answer_out[l] := true;
  gained[l] := false;
end;

-- the decision for an inbound snoop against the live state; true when answered
function inbound_decide(l: line_t; k: inb_kind_t; seen: match_t): boolean;
var act: boolean; a: trk_id_t;
begin
  act := false;
  undefine a;
  for u: trk_id_t do
    if seen[u] & is_active(u) & tline(u) = l then
      act := true;
      a := u;
    end;
  end;
  if !act then
    if k = IN_INV then mark_stale(l, true); end;
    answer_inbound(l);
    return true;
  end;
  return false;
end;

procedure elect(l: line_t; held: boolean; quiet: boolean);
var any: boolean; best: rank_t; pick: trk_id_t; handover: boolean; skip: boolean; usable: boolean;
begin
  for u: trk_id_t do
    if is_active(u) & tline(u) = l then return; end;
  end;
  any := false;
  best := 0;
  undefine pick;
  usable := held & (quiet | !SKIP_WAITS_INBOUND);
  for pass: 0..3 do
    if !any then
      for u: trk_id_t do
        if trk[u].st = T_WAIT & tline(u) = l &
           (pass % 2 = 1 | kind_of(trk[u].req) = K_READ | head_r[trk[u].req]) &
           (pass >= 2 | !(HOLD_DEFERS_AHEAD & usable & kind_of(trk[u].req) = K_READ &
                          !passed_r[trk[u].req])) &
           (!any | trk[u].rank < best) then
          any := true;
          best := trk[u].rank;
          pick := u;
        end;
      end;
    end;
  end;
  if any then
    handover := held & (quiet | !HANDOVER_WAITS_INBOUND);
    skip := SKIP_HELD_READ & usable & passed_r[trk[pick].req];
    if handover & kind_of(trk[pick].req) = K_WRITE then
      -- the hold passes on: owned at once, without a snoop
      assert gained[l] "handover of a line that the fabric no longer records as the bridge's";
      trk[pick].st := T_OWN;
      trk[pick].hold := true;
      owned_msg[trk[pick].req] := true;
      mark_stale(l, false);
      for u: trk_id_t do
        if fetched(u) & tline(u) = l & !older_writes_committed(trk[u].req) then
          trk[u].owned_since := true;
        end;
      end;
    elsif skip & kind_of(trk[pick].req) = K_READ then
      assert gained[l] "read skips its snoop on a line that the fabric no longer records as the bridge's";
      trk[pick].st := T_ACT;
      trk[pick].skip := true;
      trk[pick].hold := true;
    else
      trk[pick].st := T_ACT;
    end;
  end;
end;

ruleset v: variant_t do
  startstate "program variant"
  begin
    variant := v;
    for t: trk_id_t do
      undefine trk[t];
      trk[t].st := T_FREE;
    end;
    for r: req_t do
      issued[r] := false;
      done[r] := false;
      ost[r] := O_NONE;
      owned_msg[r] := false;
      commit_msg[r] := false;
      relreq_msg[r] := false;
      relans_msg[r] := A_NONE;
      head_r[r] := false;
      passed_r[r] := false;
    end;
    undefine s1;
    s1.valid := false;
    undefine s2;
    s2.valid := false;
    undefine is1;
    is1.valid := false;
    undefine is2;
    is2.valid := false;
    for l: line_t do
      undefine iq[l];
      iq[l].valid := false;
      answer_out[l] := false;
      gained[l] := false;
    end;
    inbounds := INBOUNDS;
    finished := false;
    idle_tick := false;
  end;
end;

-- one clock cycle; the ruleset parameters are the inputs of the cycle
ruleset pin: 0..NPORT do
ruleset rsp_now: boolean do
ruleset rsp_dirty: boolean do
ruleset mem_now: boolean do
ruleset rd: 0..NTRK do
ruleset ib: 0..2*NLINE do
  rule "clock"
    !finished &
    (rd = NTRK | trk[rd].st = T_MRD | (trk[rd].st = T_SNP & kind_of(trk[rd].req) = K_READ)) &
    (pin = NPORT | port_has_req(pin)) &
    (ib = 0 | (inbounds > 0 & !inbound_open((ib - 1) / 2)))
  ==>
  var
    ost_old: array[req_t] of ost_t;
    owned_in: array[req_t] of boolean;
    commit_in: array[req_t] of boolean;
    relreq_in: array[req_t] of boolean;
    relans_in: array[req_t] of ans_t;
    committed_now: array[port_t] of boolean;
    pick: trk_id_t;
    any: boolean;
    l: line_t;
    m: match_t;
    s1_line: line_t;
    alloc_valid: boolean;
    alloc_trk: trk_id_t;
    vacated: array[line_t] of boolean;
    passes: array[line_t] of boolean;
    free_before: rank_t;
    best: rank_t;
    m_s1: match_t;
    m_is1: match_t;
    in_pipe: 0..2;
    found: boolean;
  begin
    -- messages that arrive this cycle
    for r: req_t do
      owned_in[r] := owned_msg[r];
      commit_in[r] := commit_msg[r];
      relreq_in[r] := relreq_msg[r];
      relans_in[r] := relans_msg[r];
      owned_msg[r] := false;
      commit_msg[r] := false;
      relreq_msg[r] := false;
      relans_msg[r] := A_NONE;
      ost_old[r] := ost[r];
    end;
    -- answers decided last cycle reach the fabric ahead of this cycle's snoops
    for x: line_t do
      if answer_out[x] then
        for u: trk_id_t do
          if trk[u].st != T_FREE & tline(u) = x then
            assert !holds(u) "inbound answer leaves while a tracker holds or acquires the line";
          end;
        end;
        answer_out[x] := false;
      end;
    end;

    for x: line_t do
      vacated[x] := false;
      passes[x] := false;
    end;
    free_before := free_count();

    -- stage 1 of both cam ports compares against the table as registered at the cycle start
    if s1.valid then
      m_s1 := cam(line_of(s1.req));
    else
      undefine m_s1;
    end;
    if is1.valid then
      m_is1 := cam(is1.line);
    else
      undefine m_is1;
    end;
    in_pipe := (s1.valid & !s1.rejoin ? 1 : 0) + (s2.valid & !s2.rejoin ? 1 : 0);

    -- ordering units: owned reports, one commit per port, then release test-and-clear
    for r: req_t do
      if owned_in[r] then
        assert ost[r] = O_NONE "owned report for a write the ordering unit holds";
        ost[r] := O_OWNED;
      end;
    end;
    for p: port_t do
      committed_now[p] := false;
    end;
    for r: req_t do
      if ost[r] = O_OWNED & is_head_now(r) & !committed_now[port_of(r)] then
        ost[r] := O_COMMITTED;
        commit_msg[r] := true;
        committed_now[port_of(r)] := true;
      end;
    end;
    for r: req_t do
      if relreq_in[r] then
        if ost[r] = O_OWNED then
          ost[r] := O_NONE;
          relans_msg[r] := A_GRANT;
        else
          assert ost[r] = O_COMMITTED "release request for a write that is not owned";
          relans_msg[r] := A_REFUSE;
        end;
      end;
    end;

    -- slice: messages from the ordering units
    for r: req_t do
      if commit_in[r] | relans_in[r] != A_NONE then
        found := false;
        for t: trk_id_t do
          if trk[t].st != T_FREE & trk[t].req = r then found := true; end;
        end;
        if !found then
          error "ordering message for a write without a tracker";
        end;
      end;
    end;
    for t: trk_id_t do
      if trk[t].st != T_FREE then
        if commit_in[trk[t].req] then
          if trk[t].st != T_OWN & trk[t].st != T_RELQ then
            error "commit message in a state that does not expect it";
          end;
          trk[t].st := T_CMT;
        end;
        if relans_in[trk[t].req] != A_NONE then
          trk[t].relpend := false;
        end;
        if relans_in[trk[t].req] = A_GRANT then
          if trk[t].st != T_RELQ then
            error "release grant in a state that does not expect it";
          end;
          assert ost[trk[t].req] != O_COMMITTED "write both released and committed";
          if !HOLD_SURVIVES_YIELD then
            trk[t].hold := false;
          end;
          if trk[t].dirty then
            trk[t].st := T_WBX;
          else
            trk[t].st := T_WAIT;
            vacated[tline(t)] := true;
            if iq[tline(t)].valid then
              answer_inbound(tline(t));
              undefine iq[tline(t)];
              iq[tline(t)].valid := false;
            end;
            passes[tline(t)] := trk[t].hold;
            trk[t].hold := false;
          end;
        elsif relans_in[trk[t].req] = A_REFUSE then
          if trk[t].st != T_CMT then
            error "release refusal without the commit ahead of it";
          end;
        end;
      end;
    end;

    -- slice: snoop response (oldest outstanding snoop) and memory data handshake
    if rsp_now then
      any := false;
      undefine pick;
      best := NTRK;
      for t: trk_id_t do
        if trk[t].st = T_SNP & trk[t].rank < best then
          any := true;
          pick := t;
          best := trk[t].rank;
        end;
      end;
      if any then
        l := tline(pick);
        if kind_of(trk[pick].req) = K_WRITE then
          trk[pick].st := T_OWN;
          trk[pick].hold := true;
          gained[l] := true;
          trk[pick].dirty := rsp_dirty;
          owned_msg[trk[pick].req] := true;
          mark_stale(l, false);
          for u: trk_id_t do
            if fetched(u) & tline(u) = l & !older_writes_committed(trk[u].req) then
              trk[u].owned_since := true;
            end;
          end;
        elsif rsp_dirty then
          trk[pick].st := T_REFR;
        else
          trk[pick].st := T_MRD;
          vacated[l] := true;
        end;
      end;
    end;
    if mem_now then
      any := false;
      undefine pick;
      for t: trk_id_t do
        if !any & ((trk[t].st = T_CMT & (!HOLD_FOR_ANSWER | !trk[t].relpend)) |
                   trk[t].st = T_WBX | trk[t].st = T_REFR) then
          any := true;
          pick := t;
        end;
      end;
      if any then
        l := tline(pick);
        if trk[pick].st = T_CMT then
          done[trk[pick].req] := true;
          passes[l] := trk[pick].hold;
          free_trk(pick);
          if iq[l].valid then
            answer_inbound(l);
            undefine iq[l];
            iq[l].valid := false;
          end;
          vacated[l] := true;
        elsif trk[pick].st = T_WBX then
          trk[pick].st := T_WAIT;
          trk[pick].dirty := false;
          vacated[l] := true;
          if iq[l].valid then
            answer_inbound(l);
            undefine iq[l];
            iq[l].valid := false;
          end;
          passes[l] := trk[pick].hold;
          trk[pick].hold := false;
        else
          trk[pick].st := T_RDY;
          vacated[l] := true;
        end;
      end;
    end;

    -- slice: memory read data of a read answered MISS or CLEAN, this cycle or earlier
    if rd != NTRK & trk[rd].st = T_MRD then
      trk[rd].st := T_RDY;
    end;

    -- slice: pull of ready reads at their ordering point
    for t: trk_id_t do
      if trk[t].st = T_RDY & older_writes_committed(trk[t].req) then
        if trk[t].stale then
          if REJOIN_CAM then
            trk[t].st := T_REJ;
          else
            trk[t].st := T_WAIT;
          end;
          trk[t].watch := false;
          trk[t].stale := false;
          trk[t].owned_since := false;
        else
          assert !(trk[t].watch & trk[t].owned_since) "read returned without refetch after a write gained its line ahead of its ordering point";
          done[trk[t].req] := true;
          free_trk(t);
        end;
      end;
    end;

    -- slice: release requests for owned writes (inbound snoop waiting, a waiting head, or a
    -- waiting read whose ordering point has passed)
    for t: trk_id_t do
      if trk[t].st = T_OWN &
         (iq[tline(t)].valid |
          (YIELD & exists u: trk_id_t do
             trk[u].st = T_WAIT & tline(u) = tline(t) &
             (head_r[trk[u].req] | (YIELD_READ & kind_of(trk[u].req) = K_READ & passed_r[trk[u].req]))
           end)) then
        trk[t].st := T_RELQ;
        trk[t].relpend := true;
        relreq_msg[trk[t].req] := true;
      end;
    end;

    -- slice: waiting inbound snoops are decided again against the live table
    for x: line_t do
      if iq[x].valid then
        m := cam(x);
        if inbound_decide(x, iq[x].k, m) then
          undefine iq[x];
          iq[x].valid := false;
        end;
      end;
    end;

    -- slice: snoop issue of trackers elected last cycle; a read that skips its snoop issues its
    -- memory read instead and leaves its line
    for t: trk_id_t do
      if trk[t].st = T_ACT & trk[t].skip then
        trk[t].st := T_MRD;
        trk[t].skip := false;
        vacated[tline(t)] := true;
        passes[tline(t)] := trk[t].hold;
        trk[t].hold := false;
      elsif trk[t].st = T_ACT then
        trk[t].st := T_SNP;
        if kind_of(trk[t].req) = K_READ then
          gained[tline(t)] := false;
        end;
      end;
    end;

    -- request cam stage 2: join the waiter set or become active
    alloc_valid := false;
    undefine alloc_trk;
    if s2.valid then
      any := false;
      for t: trk_id_t do
        if s2.match[t] & (!MASK_LEFT | (in_set(t) & tline(t) = line_of(s2.req))) then
          any := true;
        end;
      end;
      if s2.rejoin then
        -- a refetched read keeps its tracker and its rank
        alloc_valid := true;
        alloc_trk := s2.trk;
        assert trk[alloc_trk].st = T_REJP "rejoining read lost its tracker";
      else
        alloc_valid := false;
        for t: trk_id_t do
          if !alloc_valid & trk[t].st = T_FREE then
            alloc_valid := true;
            alloc_trk := t;
          end;
        end;
        assert alloc_valid "request reached allocation without a free tracker";
        trk[alloc_trk].req := s2.req;
        trk[alloc_trk].rank := NTRK - free_count();
        trk[alloc_trk].dirty := false;
        trk[alloc_trk].watch := kind_of(s2.req) = K_READ;
        trk[alloc_trk].stale := false;
        trk[alloc_trk].owned_since := false;
        trk[alloc_trk].relpend := false;
        trk[alloc_trk].hold := false;
        trk[alloc_trk].skip := false;
      end;
      if any then
        trk[alloc_trk].st := T_WAIT;
      else
        trk[alloc_trk].st := T_ACT;
      end;
    end;

    -- inbound cam stage 2: first decision
    if is2.valid then
      m := is2.match;
      if FWD_INBOUND then
        m := cam(is2.line);
      end;
      if !inbound_decide(is2.line, is2.k, m) then
        assert !iq[is2.line].valid "inbound queue holds two snoops of one line";
        iq[is2.line].valid := true;
        iq[is2.line].line := is2.line;
        iq[is2.line].k := is2.k;
      end;
    end;

    -- elections on lines whose active tracker left
    for x: line_t do
      if vacated[x] then
        elect(x, passes[x],
              !((is1.valid & is1.line = x) | (is2.valid & is2.line = x) | iq[x].valid | answer_out[x]));
      end;
    end;

    -- request cam stage 1, with the allocation of stage 2 forwarded
    if s1.valid then
      s1_line := line_of(s1.req);
      s2.valid := true;
      s2.req := s1.req;
      s2.rejoin := s1.rejoin;
      if s1.rejoin then
        s2.trk := s1.trk;
      else
        undefine s2.trk;
      end;
      s2.match := m_s1;
      if FWD_ALLOC & alloc_valid & line_of(trk[alloc_trk].req) = s1_line then
        s2.match[alloc_trk] := true;
      end;
    else
      undefine s2;
      s2.valid := false;
    end;

    -- inbound cam stage 1
    if is1.valid then
      is2.valid := true;
      is2.line := is1.line;
      is2.k := is1.k;
      is2.match := m_is1;
    else
      undefine is2;
      is2.valid := false;
    end;

    -- inputs: a refetched read rejoins ahead of new requests, and a new request enters stage 1
    -- only with a tracker left for it
    any := false;
    undefine pick;
    for t: trk_id_t do
      if !any & trk[t].st = T_REJ then
        any := true;
        pick := t;
      end;
    end;
    if any then
      s1.valid := true;
      s1.req := trk[pick].req;
      s1.rejoin := true;
      s1.trk := pick;
      trk[pick].st := T_REJP;
    elsif pin != NPORT & free_before > in_pipe then
      s1.valid := true;
      s1.req := next_req(pin);
      s1.rejoin := false;
      undefine s1.trk;
      issued[s1.req] := true;
    else
      undefine s1;
      s1.valid := false;
    end;
    if ib != 0 then
      inbounds := inbounds - 1;
      is1.valid := true;
      is1.line := (ib - 1) / 2;
      if (ib - 1) % 2 = 0 then is1.k := IN_READ; else is1.k := IN_INV; end;
    else
      undefine is1;
      is1.valid := false;
    end;

    -- head broadcast, registered
    for r: req_t do
      head_r[r] := is_head_now(r);
      passed_r[r] := older_writes_committed(r);
    end;

    if forall r: req_t do done[r] end then
      finished := true;
    end;
  end;
end; end; end; end; end; end;

rule "idle after the last request"
  finished
==>
begin
  idle_tick := !idle_tick;
end;

invariant "at most one active tracker per line"
  forall t: trk_id_t do forall u: trk_id_t do
    (t != u & is_active(t) & is_active(u)) -> tline(t) != tline(u)
  end end;

invariant "a line with waiters has an active tracker"
  forall t: trk_id_t do
    trk[t].st = T_WAIT -> exists u: trk_id_t do is_active(u) & tline(u) = tline(t) end
  end;

invariant "commits follow port order"
  forall r: req_t do forall o: req_t do
    (ost[r] = O_COMMITTED & kind_of(o) = K_WRITE & port_of(o) = port_of(r) & op_of(o) < op_of(r))
      -> ost[o] = O_COMMITTED
  end end;
