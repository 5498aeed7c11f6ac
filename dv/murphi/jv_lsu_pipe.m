const
  OPS: 3;
  ROWS: 2;
  PEND: 2;
  LOADS: 2;

type
  seq_t: 0..OPS-1;
  pos_t: 0..OPS;
  value_t: 0..OPS;
  addr_t: 0..1;
  beat_t: 0..2;
  row_t: 0..ROWS-1;
  credit_t: 0..ROWS;
  pend_t: 0..PEND;
  loads_t: 0..LOADS;

  kind_t: enum { LD, ST, LDX, STX };
  perm_t: enum { RW, RO, NOMAP };
  port_t: enum { AGEN, WRITE };

  prog_t: record
    kind: kind_t;
    addr: addr_t;
  end;

  -- vector unit side
  vt_state_t: enum { V_LIVE, V_RETIRED, V_DEAD, V_FINISHED };
  index_state_t: enum { I_UNREAD, I_SENDING, I_VOID, I_SENT };
  vt_op_t: record
    state: vt_state_t;
    beats: beat_t;
    fault: boolean;
    value: value_t;
    check: boolean;
    sent: boolean;
    index: index_state_t;
  end;

  -- load-store unit side
  ls_state_t: enum { L_QUEUED, L_PIPE, L_WALK, L_HAZARD, L_READ, L_ANSWER, L_PENDING,
                     L_WRITE_PIPE, L_WRITE_WALK, L_WRITTEN, L_DONE };
  packet_t: enum { P_NONE, P_PART, P_REAL, P_VOID };
  ls_op_t: record
    state: ls_state_t;
    kind: kind_t;
    taken: boolean;
    addr: addr_t;
    packet: packet_t;
    reserved: boolean;
    cancelled: boolean;
    walked: boolean;
    perm: perm_t;
    range: boolean;
    retired: boolean;
    data: boolean;
    value: value_t;
    beats: beat_t;
  end;

  row_entry_t: record
    used: boolean;
    owner: seq_t;
  end;

  walk_t: record
    busy: boolean;
    seq: seq_t;
    addr: addr_t;
    answered: boolean;
    perm: perm_t;
  end;

  unit_t: record
    op: array[seq_t] of ls_op_t;
    rows: array[row_t] of row_entry_t;
    walk: array[port_t] of walk_t;
    stage1: pos_t;
    stage2: pos_t;
    stage3: pos_t;
    write1: pos_t;
    write2: pos_t;
    write3: pos_t;
    pending: pend_t;
    loads: loads_t;
    other_first: boolean;
    cancel_wait: 0..2;
    cancel_limit: pos_t;
  end;

  index_beat_t: record
    valid: boolean;
    seq: seq_t;
    void: boolean;
    last: boolean;
    addr: addr_t;
  end;

  data_beat_t: record
    valid: boolean;
    seq: seq_t;
    value: value_t;
  end;

var
  written: pos_t;
  prog: array[seq_t] of prog_t;
  trap_window: boolean;
  vt: array[seq_t] of vt_op_t;
  credit: credit_t;
  sending: pos_t;

  u: unit_t;

  -- inputs sampled at the next clock edge
  in_trap: boolean;
  in_retire: boolean;
  in_index: index_beat_t;
  in_data: data_beat_t;
  in_read: boolean;
  in_write: boolean;

  table: array[addr_t] of perm_t;
  mem: array[addr_t] of value_t;
  image: array[addr_t] of value_t;
  last_write: value_t;

function is_load(k: kind_t): boolean;
begin
  return k = LD | k = LDX;
end;

function is_store(k: kind_t): boolean;
begin
  return k = ST | k = STX;
end;

function is_indexed(k: kind_t): boolean;
begin
  return k = LDX | k = STX;
end;

function live_op(s: seq_t): boolean;
begin
  return s < written & vt[s].state != V_FINISHED;
end;

-- vector unit positions

function vt_head(): pos_t;
begin
  for s: seq_t do
    if live_op(s) & vt[s].state = V_LIVE then
      return s;
    end;
  end;
  return OPS;
end;

function vt_index_head(): pos_t;
begin
  for s: seq_t do
    if live_op(s) & is_indexed(prog[s].kind) & vt[s].index != I_SENT then
      return s;
    end;
  end;
  return OPS;
end;

function vt_beat_position(): pos_t;
begin
  for s: seq_t do
    if live_op(s) & is_load(prog[s].kind) & vt[s].beats < 2 then
      return s;
    end;
  end;
  return OPS;
end;

function vt_check_position(): pos_t;
begin
  for s: seq_t do
    if live_op(s) & is_store(prog[s].kind) & !vt[s].check then
      return s;
    end;
  end;
  return OPS;
end;

-- load-store unit lookups, all on the state at the start of the cycle

function first_in(o: unit_t; st: ls_state_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & o.op[s].state = st then
      return s;
    end;
  end;
  return OPS;
end;

function agen_head(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & (o.op[s].state = L_QUEUED | o.op[s].state = L_WALK | o.op[s].state = L_HAZARD) then
      return s;
    end;
  end;
  return OPS;
end;

function index_position(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & is_indexed(o.op[s].kind) & (o.op[s].packet = P_NONE | o.op[s].packet = P_PART) then
      return s;
    end;
  end;
  return OPS;
end;

function beat_head(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & is_load(o.op[s].kind) & o.op[s].state != L_DONE then
      return s;
    end;
  end;
  return OPS;
end;

function data_owner(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & o.op[s].state = L_PENDING & !o.op[s].cancelled & !o.op[s].data then
      return s;
    end;
  end;
  return OPS;
end;

function retire_owner(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & o.op[s].state = L_PENDING & !o.op[s].cancelled & !o.op[s].retired then
      return s;
    end;
  end;
  return OPS;
end;

function write_candidate(o: unit_t): pos_t;
begin
  for s: seq_t do
    if live_op(s) & o.op[s].state = L_PENDING & !o.op[s].cancelled then
      return s;
    end;
  end;
  return OPS;
end;

function hazard(o: unit_t; a: addr_t): boolean;
begin
  return exists s: seq_t do
    live_op(s) & o.op[s].range & o.op[s].addr = a
  end;
end;

-- a mapped page may still be in the TLB; a missing mapping is never cached
function cached(a: addr_t): boolean;
begin
  return !isundefined(table[a]) & table[a] != NOMAP;
end;

function dead_op(o: unit_t; s: seq_t): boolean;
begin
  return o.op[s].cancelled | (is_indexed(o.op[s].kind) & o.op[s].packet = P_VOID);
end;

-- the head op may be picked this cycle
function can_pick(o: unit_t; s: seq_t): boolean;
begin
  if is_indexed(o.op[s].kind) & o.op[s].packet != P_REAL & o.op[s].packet != P_VOID then
    return false;
  end;
  if o.op[s].state = L_QUEUED then
    if o.op[s].reserved then
      return true;
    elsif is_load(o.op[s].kind) then
      return o.loads < LOADS;
    else
      return o.pending < PEND;
    end;
  elsif o.op[s].state = L_WALK then
    return o.walk[AGEN].answered;
  else
    return !hazard(o, o.op[s].addr);
  end;
end;

-- vector unit receives answers in the cycle they are sent

procedure vt_take_check(s: seq_t; f: boolean);
var p: pos_t;
begin
  p := vt_check_position();
  if p = OPS then
    error "store check with no store owed";
  end;
  assert p = s "store check out of position";
  assert !(vt[p].state = V_LIVE & u.op[s].cancelled) "a live store is cancelled";
  vt[p].check := true;
  if vt[p].state = V_LIVE then
    vt[p].fault := f;
  end;
end;

procedure vt_take_beat(o: unit_t; s: seq_t; b: beat_t);
var p: pos_t;
    f: boolean;
begin
  f := false;
  if !dead_op(o, s) then
    f := o.op[s].perm = NOMAP;
  end;
  p := vt_beat_position();
  if p = OPS then
    error "load beat with no load owed";
  end;
  assert p = s & b = vt[p].beats "load beat out of position";
  assert !(vt[p].state = V_LIVE & o.op[s].cancelled) "a live load is answered as dead";
  if vt[p].state = V_LIVE then
    if b = 0 & !isundefined(o.op[s].value) then
      vt[p].value := o.op[s].value;
    end;
    vt[p].fault := vt[p].fault | f;
  end;
  vt[p].beats := vt[p].beats + 1;
end;

procedure free_rows(s: seq_t);
var n: credit_t;
begin
  if is_indexed(u.op[s].kind) then
    n := 0;
    for r: row_t do
      if u.rows[r].used & u.rows[r].owner = s then
        undefine u.rows[r];
        u.rows[r].used := false;
        credit := credit + 1;
        n := n + 1;
      end;
    end;
    assert (u.op[s].packet = P_REAL & n = 2) | (u.op[s].packet = P_VOID & n = 1)
      "index rows of an op do not match its packet";
  end;
end;

procedure release(s: seq_t);
begin
  if u.op[s].reserved then
    if is_load(u.op[s].kind) then
      u.loads := u.loads - 1;
    else
      u.pending := u.pending - 1;
    end;
    u.op[s].reserved := false;
  end;
end;

procedure tidy();
var done: boolean;
begin
  for s: seq_t do
    if live_op(s) then
      done := (vt[s].state = V_RETIRED | vt[s].state = V_DEAD) & u.op[s].state = L_DONE;
      if is_load(prog[s].kind) then
        done := done & vt[s].beats = 2;
      else
        done := done & vt[s].check;
      end;
      if is_indexed(prog[s].kind) then
        done := done & vt[s].index = I_SENT;
      end;
      if done then
        undefine vt[s];
        undefine u.op[s];
        undefine prog[s];
        vt[s].state := V_FINISHED;
      end;
    end;
  end;
end;

-- the vector unit, the core, the walker or memory can still act
function outside_can_move(): boolean;
var s: pos_t;
begin
  if written < OPS | trap_window then
    return true;
  end;
  s := vt_head();
  if s != OPS then
    if is_load(prog[s].kind) then
      if vt[s].beats = 2 then
        return true;
      end;
    elsif vt[s].check & (vt[s].fault | vt[s].sent) then
      return true;
    end;
  end;
  for y: seq_t do
    if live_op(y) & vt[y].state = V_LIVE & is_store(prog[y].kind) &
       vt[y].check & !vt[y].fault & !vt[y].sent &
       (forall x: seq_t do
          x < y -> (!live_op(x) | vt[x].state != V_LIVE | (is_store(prog[x].kind) & vt[x].sent))
        end) then
      return true;
    end;
  end;
  s := vt_index_head();
  if s != OPS & (sending != OPS | (vt[s].index = I_UNREAD & credit >= 2) |
                 (vt[s].index = I_VOID & credit >= 1)) then
    return true;
  end;
  return (u.walk[AGEN].busy & !u.walk[AGEN].answered) |
         (u.walk[WRITE].busy & !u.walk[WRITE].answered) |
         first_in(u, L_READ) != OPS | first_in(u, L_WRITTEN) != OPS;
end;

-- one clock edge of jv_lsu for the checked context; the other context
-- only competes for the pick, and hit says whether a mapped page is still in
-- the TLB for both lookup ports this cycle

ruleset other: boolean; hit: boolean do
  rule "clock"
    true
  ==>
  var o: unit_t;
      s: pos_t;
      t: pos_t;
      p: pos_t;
      placed: boolean;
      flush: boolean;
      kill: boolean;
      before_vt: array[seq_t] of vt_op_t;
      before_credit: credit_t;
      before_inputs: boolean;
  begin
    o := u;
    kill := o.cancel_wait = 1;
    before_vt := vt;
    before_credit := credit;
    before_inputs := in_trap | in_retire | in_index.valid | in_data.valid | in_read | in_write;

    -- trap_valid rises: the ops held now are dead two cycles later, all
    -- but the stores that have their retire pulse
    if in_trap then
      assert o.cancel_wait = 0 "second trap before the first took effect";
      u.cancel_wait := 2;
      u.cancel_limit := written;
      in_trap := false;
    elsif o.cancel_wait = 2 then
      u.cancel_wait := 1;
    elsif kill then
      u.cancel_wait := 0;
      undefine u.cancel_limit;
      for y: seq_t do
        if live_op(y) & y < o.cancel_limit & o.op[y].state != L_DONE then
          if is_load(o.op[y].kind) then
            if o.op[y].state != L_READ & o.op[y].state != L_ANSWER then
              u.op[y].cancelled := true;
            end;
          elsif !o.op[y].retired then
            assert !o.op[y].data "a store that received data is cancelled";
            u.op[y].cancelled := true;
            u.op[y].range := false;
            if o.op[y].state = L_PENDING then
              u.op[y].state := L_DONE;
              release(y);
            end;
          end;
        end;
      end;
    end;

    -- retire_store
    if in_retire then
      s := retire_owner(o);
      if s = OPS then
        error "retire_store with no pending store";
      end;
      assert vt[s].state = V_RETIRED "retire_store counts another store";
      u.op[s].retired := true;
      in_retire := false;
    end;

    -- store data into the oldest live store without data
    if in_data.valid then
      s := data_owner(o);
      if s = OPS then
        error "store data with no store waiting for it";
      end;
      assert s = in_data.seq "store data matched to another store";
      u.op[s].data := true;
      u.op[s].value := in_data.value;
      undefine in_data;
      in_data.valid := false;
    end;

    -- index beat into a free row
    if in_index.valid then
      p := index_position(o);
      if p = OPS then
        error "index packet with no LDX or STX waiting";
      end;
      assert p = in_index.seq "index packet out of position";
      if o.op[p].packet = P_NONE then
        if in_index.void then
          assert in_index.last "void beat without TLAST";
          u.op[p].packet := P_VOID;
        else
          assert o.op[p].taken "indices for a dropped or discarded op";
          assert !in_index.last "TLAST on the first index beat";
          u.op[p].packet := P_PART;
          u.op[p].addr := in_index.addr;
        end;
      else
        assert !in_index.void & in_index.last "index packet length mismatch";
        u.op[p].packet := P_REAL;
      end;
      placed := false;
      for r: row_t do
        if !placed & !o.rows[r].used then
          u.rows[r].used := true;
          u.rows[r].owner := p;
          placed := true;
        end;
      end;
      if !placed then
        error "index beat without a free row";
      end;
      undefine in_index;
      in_index.valid := false;
    end;

    -- write response frees the range
    if in_write then
      s := first_in(o, L_WRITTEN);
      assert s != OPS "write response with no write outstanding";
      u.op[s].range := false;
      u.op[s].state := L_DONE;
      release(s);
      in_write := false;
    end;

    -- write path, third stage: AW and W issue, data rows freed
    if o.write3 != OPS then
      s := o.write3;
      assert vt[s].state = V_RETIRED "a store that did not retire writes memory";
      assert o.op[s].value = s "a store writes another store's data";
      assert isundefined(last_write) | last_write < s "stores write out of program order";
      last_write := s;
      mem[o.op[s].addr] := o.op[s].value;
      undefine u.op[s].data;
      undefine u.op[s].value;
      u.op[s].state := L_WRITTEN;
      u.write3 := OPS;
    end;

    -- write path, lookup result on the second port
    flush := false;
    if o.write2 != OPS then
      s := o.write2;
      if o.op[s].walked | (hit & cached(o.op[s].addr)) then
        assert o.op[s].walked -> o.op[s].perm = RW "store write lookup faults after a clean check";
        u.write3 := s;
      else
        assert !o.walk[WRITE].busy "second walk on the write port";
        u.walk[WRITE].busy := true;
        u.walk[WRITE].seq := s;
        u.walk[WRITE].addr := o.op[s].addr;
        u.walk[WRITE].answered := false;
        u.op[s].state := L_WRITE_WALK;
        flush := true;
      end;
      u.write2 := OPS;
    end;
    if o.write1 != OPS then
      if flush then
        u.op[o.write1].state := L_PENDING;
      else
        u.write2 := o.write1;
      end;
      u.write1 := OPS;
    end;

    -- write path, start: the oldest live pending store, once retired with data
    s := write_candidate(o);
    t := first_in(o, L_WRITE_WALK);
    if !flush & t != OPS & o.walk[WRITE].answered then
      assert o.walk[WRITE].seq = t & o.walk[WRITE].addr = o.op[t].addr "walk response serves another access";
      u.op[t].walked := true;
      u.op[t].perm := o.walk[WRITE].perm;
      undefine u.walk[WRITE];
      u.walk[WRITE].busy := false;
      u.op[t].state := L_WRITE_PIPE;
      u.write1 := t;
    elsif !flush & t = OPS & s != OPS & o.op[s].retired & o.op[s].data then
      u.op[s].state := L_WRITE_PIPE;
      u.write1 := s;
    end;

    -- access generation, third stage: read address, or check and pending entry
    if o.stage3 != OPS then
      s := o.stage3;
      free_rows(s);
      if is_load(o.op[s].kind) then
        if dead_op(o, s) | o.op[s].perm = NOMAP then
          u.op[s].state := L_ANSWER;
        else
          u.op[s].value := mem[o.op[s].addr];
          u.op[s].state := L_READ;
        end;
      else
        -- a store that sends its check in the cycle its trap takes effect is
        -- cancelled with the rest, so it never leaves a pending entry behind
        if dead_op(o, s) | (kill & s < o.cancel_limit) then
          vt_take_check(s, false);
          u.op[s].cancelled := true;
          u.op[s].range := false;
          u.op[s].state := L_DONE;
          release(s);
        else
          vt_take_check(s, o.op[s].perm != RW);
          u.op[s].state := L_PENDING;
        end;
      end;
      u.stage3 := OPS;
    end;

    -- access generation, second stage: lookup result and hazard check
    flush := false;
    if o.stage2 != OPS then
      s := o.stage2;
      if dead_op(o, s) then
        u.stage3 := s;
      elsif o.op[s].walked | (hit & cached(o.op[s].addr)) then
        if !o.op[s].walked then
          u.op[s].perm := table[o.op[s].addr];
        end;
        if is_load(o.op[s].kind) & u.op[s].perm != NOMAP & hazard(o, o.op[s].addr) then
          u.op[s].state := L_HAZARD;
          flush := true;
        else
          -- the range is written here, not with the check, so that the next
          -- access compares against it in its own lookup-result cycle
          if is_store(o.op[s].kind) & !(kill & s < o.cancel_limit) then
            u.op[s].range := u.op[s].perm = RW;
          end;
          u.stage3 := s;
        end;
      else
        assert !o.walk[AGEN].busy "second walk on the access port";
        u.walk[AGEN].busy := true;
        u.walk[AGEN].seq := s;
        u.walk[AGEN].addr := o.op[s].addr;
        u.walk[AGEN].answered := false;
        u.op[s].state := L_WALK;
        flush := true;
      end;
      u.stage2 := OPS;
    end;

    -- a miss or a hazard sends the younger access back to the queue
    if o.stage1 != OPS then
      if flush then
        u.op[o.stage1].state := L_QUEUED;
      else
        u.stage2 := o.stage1;
      end;
      u.stage1 := OPS;
    end;

    -- pick, round robin against the other context
    s := agen_head(o);
    if !flush & s != OPS & o.stage1 != s & o.stage2 != s & can_pick(o, s) & !(other & o.other_first) then
      if o.op[s].state = L_WALK then
        assert o.walk[AGEN].seq = s & o.walk[AGEN].addr = o.op[s].addr "walk response serves another access";
        u.op[s].walked := true;
        u.op[s].perm := o.walk[AGEN].perm;
        undefine u.walk[AGEN];
        u.walk[AGEN].busy := false;
      elsif o.op[s].state = L_QUEUED & !o.op[s].reserved then
        u.op[s].reserved := true;
        if is_load(o.op[s].kind) then
          u.loads := u.loads + 1;
        else
          u.pending := u.pending + 1;
        end;
      end;
      u.op[s].state := L_PIPE;
      u.stage1 := s;
      u.other_first := other;
    elsif other then
      u.other_first := false;
    end;

    -- load data returns in order
    if in_read then
      s := first_in(o, L_READ);
      assert s != OPS "read data with no read outstanding";
      u.op[s].state := L_ANSWER;
      in_read := false;
    end;

    -- one load beat per cycle, in op order
    s := beat_head(o);
    if s != OPS & o.op[s].state = L_ANSWER then
      vt_take_beat(o, s, o.op[s].beats);
      u.op[s].beats := o.op[s].beats + 1;
      if o.op[s].beats = 1 then
        u.op[s].state := L_DONE;
        release(s);
      end;
    end;

    tidy();

    -- nothing moved and nothing outside can move: the unit is stuck
    if !other & !before_inputs & u = o & vt = before_vt & credit = before_credit &
       !outside_can_move() & !(forall y: seq_t do vt[y].state = V_FINISHED end) then
      error "deadlock: an op is never answered";
    end;
  end;
end;

-- core writes a memory op

-- an op is dead from the start only when it is written in the trap window;
-- drops of the vector unit's full queue are left to the message model
ruleset k: kind_t; a: addr_t do
  rule "core writes op"
    written < OPS
  ==>
  var s: seq_t;
      taken: boolean;
  begin
    s := written;
    taken := !trap_window;
    prog[s].kind := k;
    prog[s].addr := a;

    undefine vt[s];
    vt[s].state := taken ? V_LIVE : V_DEAD;
    vt[s].fault := false;
    if is_load(k) then
      vt[s].beats := 0;
    else
      vt[s].check := false;
      vt[s].sent := false;
    end;
    if is_indexed(k) then
      vt[s].index := taken ? I_UNREAD : I_VOID;
    end;

    undefine u.op[s];
    u.op[s].state := L_QUEUED;
    u.op[s].kind := k;
    u.op[s].taken := taken;
    u.op[s].cancelled := !taken;
    u.op[s].reserved := false;
    u.op[s].walked := false;
    u.op[s].range := false;
    if is_indexed(k) then
      u.op[s].packet := P_NONE;
    else
      u.op[s].addr := a;
    end;
    if is_load(k) then
      u.op[s].beats := 0;
    else
      u.op[s].retired := false;
      u.op[s].data := false;
    end;
    written := written + 1;
  end;
end;

-- vector unit: one retire or trap per cycle

rule "vector unit retires or traps"
  vt_head() != OPS & !in_retire & !in_trap
==>
var s: seq_t;
    done: boolean;
begin
  s := vt_head();
  if is_load(prog[s].kind) then
    done := vt[s].beats = 2;
  else
    done := vt[s].check & (vt[s].fault | vt[s].sent);
  end;
  if done then
    if vt[s].fault then
      for y: seq_t do
        if live_op(y) & vt[y].state = V_LIVE then
          if is_store(prog[y].kind) then
            assert !vt[y].sent "a store that sent data is squashed";
          end;
          vt[y].state := V_DEAD;
          if is_indexed(prog[y].kind) & vt[y].index = I_UNREAD then
            vt[y].index := I_VOID;
          end;
          undefine vt[y].value;
          undefine vt[y].sent;
          vt[y].fault := false;
        end;
      end;
      trap_window := true;
      in_trap := true;
    else
      if is_load(prog[s].kind) then
        assert !isundefined(vt[s].value) "a live load received a dead beat";
        assert vt[s].value = image[prog[s].addr] "load returns a stale value";
        undefine vt[s].value;
      else
        image[prog[s].addr] := s;
        in_retire := true;
      end;
      vt[s].state := V_RETIRED;
      vt[s].fault := false;
      undefine vt[s].sent;
    end;
    tidy();
  end;
end;

-- the core acknowledges at the earliest in the cycle jv_lsu samples trap_valid
rule "core acknowledges trap"
  trap_window & !in_trap
==>
begin
  trap_window := false;
end;

ruleset s: seq_t do
  rule "store sends its data"
    live_op(s) & vt[s].state = V_LIVE & is_store(prog[s].kind) &
    vt[s].check & !vt[s].fault & !vt[s].sent & !in_data.valid &
    (forall y: seq_t do
       y < s -> (!live_op(y) | vt[y].state != V_LIVE | (is_store(prog[y].kind) & vt[y].sent))
     end)
  ==>
  begin
    in_data.valid := true;
    in_data.seq := s;
    in_data.value := s;
    vt[s].sent := true;
  end;
end;

rule "index beat sent"
  !in_index.valid & vt_index_head() != OPS &
  (sending != OPS |
   (vt[vt_index_head()].index = I_UNREAD & credit >= 2) |
   (vt[vt_index_head()].index = I_VOID & credit >= 1))
==>
var s: seq_t;
begin
  s := vt_index_head();
  in_index.valid := true;
  in_index.seq := s;
  if sending != OPS then
    assert sending = s "second index packet started";
    in_index.void := false;
    in_index.last := true;
    in_index.addr := prog[s].addr;
    vt[s].index := I_SENT;
    sending := OPS;
  elsif vt[s].index = I_UNREAD then
    in_index.void := false;
    in_index.last := false;
    in_index.addr := prog[s].addr;
    vt[s].index := I_SENDING;
    credit := credit - 2;
    sending := s;
  else
    in_index.void := true;
    in_index.last := true;
    vt[s].index := I_SENT;
    credit := credit - 1;
  end;
  tidy();
end;

-- walker and memory answer at any later cycle

ruleset p: port_t; perm: perm_t do
  rule "walker responds"
    u.walk[p].busy & !u.walk[p].answered &
    (isundefined(table[u.walk[p].addr]) | table[u.walk[p].addr] = perm)
  ==>
  begin
    table[u.walk[p].addr] := perm;
    u.walk[p].answered := true;
    u.walk[p].perm := perm;
  end;
end;

rule "read data returns"
  !in_read & first_in(u, L_READ) != OPS
==>
begin
  in_read := true;
end;

rule "write response returns"
  !in_write & first_in(u, L_WRITTEN) != OPS
==>
begin
  in_write := true;
end;

startstate
begin
  written := 0;
  undefine prog;
  trap_window := false;
  undefine vt;
  credit := ROWS;
  sending := OPS;
  undefine u;
  for r: row_t do
    u.rows[r].used := false;
  end;
  for p: port_t do
    u.walk[p].busy := false;
  end;
  u.stage1 := OPS;
  u.stage2 := OPS;
  u.stage3 := OPS;
  u.write1 := OPS;
  u.write2 := OPS;
  u.write3 := OPS;
  u.pending := 0;
  u.loads := 0;
  u.other_first := false;
  u.cancel_wait := 0;
  in_trap := false;
  in_retire := false;
  undefine in_index;
  in_index.valid := false;
  undefine in_data;
  in_data.valid := false;
  in_read := false;
  in_write := false;
  undefine table;
  for a: addr_t do
    mem[a] := OPS;
    image[a] := OPS;
  end;
  undefine last_write;
end;

function rows_used(): credit_t;
var n: credit_t;
begin
  n := 0;
  for r: row_t do
    if u.rows[r].used then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "index credit conserved"
  credit + rows_used() + (sending != OPS ? 1 : 0) + (in_index.valid ? 1 : 0) = ROWS;
