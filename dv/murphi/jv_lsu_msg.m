const
  OPS: 3;
  OTHER_OPS: 1;
  ROWS: 2;
  DEPTH: 1;

type
  ctx_t: 0..1;
  addr_t: scalarset(2);
  seq_t: 0..OPS-1;
  pos_t: 0..OPS;
  value_t: 0..OPS;
  beat_t: 0..2;
  row_t: 0..ROWS-1;
  credit_t: 0..ROWS;
  slot_t: 0..DEPTH-1;
  fill_t: 0..DEPTH;

  kind_t: enum { LD, ST, LDX, STX };
  mark_t: enum { TAKEN, DROPPED, DISCARDED };
  perm_t: enum { RW, RO, NOMAP };
  port_t: enum { AGEN, WRITE };

  -- memory op as the core wrote it
  prog_t: record
    kind: kind_t;
    addr: addr_t;
  end;

  -- vector unit side of one op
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

  -- load-store unit side of one op
  ls_state_t: enum { L_QUEUED, L_WALK, L_HAZARD, L_ANSWER, L_PENDING,
                     L_WRITE_WALK, L_DONE };
  packet_t: enum { P_NONE, P_PART, P_REAL, P_VOID };
  ls_op_t: record
    state: ls_state_t;
    kind: kind_t;
    taken: boolean;
    addr: addr_t;
    packet: packet_t;
    cancelled: boolean;
    fault: boolean;
    range: boolean;
    retired: boolean;
    data: boolean;
    value: value_t;
  end;

  row_entry_t: record
    used: boolean;
    owner: seq_t;
  end;

  -- one message on a stream or channel, unused fields undefined
  msg_t: record
    ctx: ctx_t;
    seq: seq_t;
    value: value_t;
    fault: boolean;
    void: boolean;
    last: boolean;
    addr: addr_t;
  end;
  queue_t: record
    count: fill_t;
    slot: array[slot_t] of msg_t;
  end;

  walk_t: record
    busy: boolean;
    seq: seq_t;
    addr: addr_t;
  end;

var
  written: array[ctx_t] of pos_t;
  prog: array[ctx_t] of array[seq_t] of prog_t;
  trap_window: array[ctx_t] of boolean;

  vt: array[ctx_t] of array[seq_t] of vt_op_t;
  credit: array[ctx_t] of credit_t;
  sending: array[ctx_t] of pos_t;

  ls: array[ctx_t] of array[seq_t] of ls_op_t;
  rows: array[ctx_t] of array[row_t] of row_entry_t;

  index_stream: queue_t;
  beat_stream: array[ctx_t] of queue_t;
  check_stream: array[ctx_t] of queue_t;
  store_stream: array[ctx_t] of queue_t;

  walk: array[ctx_t] of array[port_t] of walk_t;
  mem: array[ctx_t] of array[addr_t] of value_t;
  image: array[ctx_t] of array[addr_t] of value_t;
  last_write: array[ctx_t] of value_t;

-- queues

function full(q: queue_t): boolean;
begin
  return q.count = DEPTH;
end;

procedure push(var q: queue_t; m: msg_t);
begin
  assert q.count < DEPTH "push into a full channel";
  q.slot[q.count] := m;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  assert q.count > 0 "pop from an empty channel";
  for i: slot_t do
    if i + 1 < q.count then
      q.slot[i] := q.slot[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

-- op kinds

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

function written_op(c: ctx_t; s: seq_t): boolean;
begin
  return s < written[c] & vt[c][s].state != V_FINISHED;
end;

-- vector unit positions

function vt_head(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & vt[c][s].state = V_LIVE then
      return s;
    end;
  end;
  return OPS;
end;

function vt_index_head(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & is_indexed(prog[c][s].kind) & vt[c][s].index != I_SENT then
      return s;
    end;
  end;
  return OPS;
end;

function vt_beat_position(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & is_load(prog[c][s].kind) & vt[c][s].beats < 2 then
      return s;
    end;
  end;
  return OPS;
end;

function vt_check_position(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & is_store(prog[c][s].kind) & !vt[c][s].check then
      return s;
    end;
  end;
  return OPS;
end;

-- load-store unit positions

function ls_first(c: ctx_t; st: ls_state_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & ls[c][s].state = st then
      return s;
    end;
  end;
  return OPS;
end;

function ls_agen_head(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) &
       (ls[c][s].state = L_QUEUED | ls[c][s].state = L_WALK | ls[c][s].state = L_HAZARD) then
      return s;
    end;
  end;
  return OPS;
end;

function ls_index_position(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & is_indexed(ls[c][s].kind) &
       (ls[c][s].packet = P_NONE | ls[c][s].packet = P_PART) then
      return s;
    end;
  end;
  return OPS;
end;

function ls_beat_head(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & is_load(ls[c][s].kind) & ls[c][s].state != L_DONE then
      return s;
    end;
  end;
  return OPS;
end;

function ls_data_owner(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & ls[c][s].state = L_PENDING & !ls[c][s].cancelled & !ls[c][s].data then
      return s;
    end;
  end;
  return OPS;
end;

function ls_retire_owner(c: ctx_t): pos_t;
begin
  for s: seq_t do
    if written_op(c, s) & ls[c][s].state = L_PENDING & !ls[c][s].cancelled & !ls[c][s].retired then
      return s;
    end;
  end;
  return OPS;
end;

function hazard(c: ctx_t; a: addr_t): boolean;
begin
  return exists s: seq_t do
    written_op(c, s) & ls[c][s].range & ls[c][s].addr = a &
    (ls[c][s].state = L_PENDING | ls[c][s].state = L_WRITE_WALK)
  end;
end;

function rows_free(c: ctx_t): credit_t;
var n: credit_t;
begin
  n := 0;
  for r: row_t do
    if !rows[c][r].used then
      n := n + 1;
    end;
  end;
  return n;
end;

function index_beats(c: ctx_t): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: slot_t do
    if i < index_stream.count & index_stream.slot[i].ctx = c then
      n := n + 1;
    end;
  end;
  return n;
end;

-- index rows of an op leave the buffer and return their credit
procedure free_rows(c: ctx_t; s: seq_t);
var n: credit_t;
begin
  if is_indexed(ls[c][s].kind) then
    n := 0;
    for r: row_t do
      if rows[c][r].used & rows[c][r].owner = s then
        undefine rows[c][r];
        rows[c][r].used := false;
        credit[c] := credit[c] + 1;
        n := n + 1;
      end;
    end;
    assert (ls[c][s].packet = P_REAL & n = 2) | (ls[c][s].packet = P_VOID & n = 1)
      "index rows of an op do not match its packet";
  end;
end;

procedure send_check(c: ctx_t; s: seq_t; f: boolean);
var m: msg_t;
begin
  undefine m;
  m.seq := s;
  m.fault := f;
  push(check_stream[c], m);
end;

-- trap_valid rises: every op held becomes dead but a store with its retire pulse
procedure ls_trap(c: ctx_t);
begin
  for s: seq_t do
    if written_op(c, s) & is_load(ls[c][s].kind) &
       (ls[c][s].state = L_QUEUED | ls[c][s].state = L_WALK | ls[c][s].state = L_HAZARD) then
      ls[c][s].cancelled := true;
    end;
    if written_op(c, s) & is_store(ls[c][s].kind) & !ls[c][s].retired & ls[c][s].state != L_DONE then
      assert !ls[c][s].data "a store that sent data is cancelled";
      if ls[c][s].state = L_PENDING then
        ls[c][s].state := L_DONE;
        ls[c][s].range := false;
        undefine ls[c][s].data;
        undefine ls[c][s].fault;
      end;
      ls[c][s].cancelled := true;
    end;
  end;
end;

-- retire_store: the oldest live pending store is counted
procedure ls_retire_store(c: ctx_t; s: seq_t);
var o: pos_t;
begin
  o := ls_retire_owner(c);
  assert o != OPS "retire_store with no pending store";
  assert o = s "retire_store counts another store";
  ls[c][o].retired := true;
end;

-- drop records of ops that every unit has finished
procedure tidy();
var done: boolean;
begin
  for c: ctx_t do
    for s: seq_t do
      if s < written[c] & vt[c][s].state != V_FINISHED then
        done := (vt[c][s].state = V_RETIRED | vt[c][s].state = V_DEAD) & ls[c][s].state = L_DONE;
        if is_load(prog[c][s].kind) then
          done := done & vt[c][s].beats = 2;
        else
          done := done & vt[c][s].check;
        end;
        if is_indexed(prog[c][s].kind) then
          done := done & vt[c][s].index = I_SENT;
        end;
        if done then
          undefine vt[c][s];
          undefine ls[c][s];
          undefine prog[c][s];
          vt[c][s].state := V_FINISHED;
        end;
      end;
    end;
  end;
end;

-- core writes a memory op to both blocks in one cycle

-- context 1 writes a single LDX, to meet context 0 on the index stream and
-- at the walker
function budget(c: ctx_t): pos_t;
begin
  return (c = 0) ? OPS : OTHER_OPS;
end;

ruleset c: ctx_t; k: kind_t; a: addr_t; drop: boolean do
  rule "core writes op"
    written[c] < budget(c) & (c = 0 | k = LDX) & !(drop & trap_window[c])
  ==>
  var s: seq_t;
      m: mark_t;
  begin
    s := written[c];
    if trap_window[c] then
      m := DISCARDED;
    elsif drop then
      m := DROPPED;
    else
      m := TAKEN;
    end;
    prog[c][s].kind := k;
    prog[c][s].addr := a;

    undefine vt[c][s];
    vt[c][s].state := (m = TAKEN) ? V_LIVE : V_DEAD;
    if is_load(k) then
      vt[c][s].beats := 0;
      vt[c][s].fault := false;
    else
      vt[c][s].check := false;
      vt[c][s].fault := false;
      vt[c][s].sent := false;
    end;
    if is_indexed(k) then
      vt[c][s].index := (m = TAKEN) ? I_UNREAD : I_VOID;
    end;

    undefine ls[c][s];
    ls[c][s].state := L_QUEUED;
    ls[c][s].kind := k;
    ls[c][s].taken := m = TAKEN;
    ls[c][s].cancelled := m != TAKEN;
    ls[c][s].range := false;
    if is_indexed(k) then
      ls[c][s].packet := P_NONE;
    else
      ls[c][s].addr := a;
    end;
    if is_store(k) then
      ls[c][s].retired := false;
      ls[c][s].data := false;
    end;

    written[c] := written[c] + 1;
  end;
end;

-- vector unit

ruleset c: ctx_t do
  rule "core acknowledges trap"
    trap_window[c]
  ==>
  begin
    trap_window[c] := false;
  end;

  rule "index packet starts"
    sending[c] = OPS & !full(index_stream) & vt_index_head(c) != OPS &
    ((vt[c][vt_index_head(c)].index = I_UNREAD & credit[c] >= 2) |
     (vt[c][vt_index_head(c)].index = I_VOID & credit[c] >= 1))
  ==>
  var s: seq_t;
      m: msg_t;
  begin
    s := vt_index_head(c);
    undefine m;
    m.ctx := c;
    m.seq := s;
    if vt[c][s].index = I_UNREAD then
      m.void := false;
      m.last := false;
      m.addr := prog[c][s].addr;
      credit[c] := credit[c] - 2;
      vt[c][s].index := I_SENDING;
      sending[c] := s;
    else
      m.void := true;
      m.last := true;
      credit[c] := credit[c] - 1;
      vt[c][s].index := I_SENT;
    end;
    push(index_stream, m);
  end;

  rule "vector unit retires or traps"
    vt_head(c) != OPS
  ==>
  var s: seq_t;
      done: boolean;
  begin
    s := vt_head(c);
    if is_load(prog[c][s].kind) then
      done := vt[c][s].beats = 2;
    else
      done := vt[c][s].check & (vt[c][s].fault | vt[c][s].sent);
    end;
    if done then
      if vt[c][s].fault then
        -- memory fault: squash the context and cancel its stores
        for y: seq_t do
          if written_op(c, y) & vt[c][y].state = V_LIVE then
            if is_store(prog[c][y].kind) then
              assert !vt[c][y].sent "a store that sent data is squashed";
            end;
            vt[c][y].state := V_DEAD;
            if is_indexed(prog[c][y].kind) & vt[c][y].index = I_UNREAD then
              vt[c][y].index := I_VOID;
            end;
            undefine vt[c][y].value;
            undefine vt[c][y].fault;
            undefine vt[c][y].sent;
          end;
        end;
        trap_window[c] := true;
        ls_trap(c);
      else
        if is_load(prog[c][s].kind) then
          assert !isundefined(vt[c][s].value) "a live load received a dead beat";
          assert vt[c][s].value = image[c][prog[c][s].addr] "load returns a stale or foreign value";
          undefine vt[c][s].value;
        else
          image[c][prog[c][s].addr] := s;
          ls_retire_store(c, s);
        end;
        vt[c][s].state := V_RETIRED;
        undefine vt[c][s].fault;
        undefine vt[c][s].sent;
      end;
      tidy();
    end;
  end;
end;

ruleset c: ctx_t; s: seq_t do
  rule "store sends its data"
    written_op(c, s) & vt[c][s].state = V_LIVE & is_store(prog[c][s].kind) &
    vt[c][s].check & !vt[c][s].fault & !vt[c][s].sent & !full(store_stream[c]) &
    (forall y: seq_t do
       y < s -> (!written_op(c, y) | vt[c][y].state != V_LIVE |
                 (is_store(prog[c][y].kind) & vt[c][y].sent))
     end)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.seq := s;
    m.value := s;
    push(store_stream[c], m);
    vt[c][s].sent := true;
  end;
end;

-- beats of the two contexts may interleave on the index stream
ruleset c: ctx_t do
  rule "index packet completes"
    sending[c] != OPS & !full(index_stream)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.ctx := c;
    m.seq := sending[c];
    m.void := false;
    m.last := true;
    m.addr := prog[c][sending[c]].addr;
    push(index_stream, m);
    vt[c][sending[c]].index := I_SENT;
    sending[c] := OPS;
    tidy();
  end;
end;

ruleset c: ctx_t do
  rule "vector unit takes load beats"
    beat_stream[c].count > 0
  ==>
  var m: msg_t;
      p: pos_t;
  begin
    m := beat_stream[c].slot[0];
    p := vt_beat_position(c);
    if p = OPS then
      error "load beat with no load owed";
    end;
    assert m.seq = p "load beats out of position";
    if vt[c][p].state = V_LIVE then
      if !isundefined(m.value) then
        vt[c][p].value := m.value;
      end;
      vt[c][p].fault := m.fault;
    end;
    vt[c][p].beats := 2;
    pop(beat_stream[c]);
    tidy();
  end;

  rule "vector unit takes store check"
    check_stream[c].count > 0
  ==>
  var m: msg_t;
      p: pos_t;
  begin
    m := check_stream[c].slot[0];
    p := vt_check_position(c);
    if p = OPS then
      error "store check with no store owed";
    end;
    assert m.seq = p "store check out of position";
    vt[c][p].check := true;
    if vt[c][p].state = V_LIVE then
      vt[c][p].fault := m.fault;
    end;
    pop(check_stream[c]);
    tidy();
  end;
end;

-- load-store unit

rule "load-store unit takes index beat"
  index_stream.count > 0
==>
var m: msg_t;
    c: ctx_t;
    p: pos_t;
    placed: boolean;
begin
  m := index_stream.slot[0];
  c := m.ctx;
  p := ls_index_position(c);
  if p = OPS then
    error "index packet with no LDX or STX waiting";
  end;
  assert m.seq = p "index packet out of position";
  if ls[c][p].packet = P_NONE then
    if m.void then
      assert m.last "void beat without TLAST";
      ls[c][p].packet := P_VOID;
    else
      assert ls[c][p].taken "indices for a dropped or discarded op";
      assert !m.last "TLAST on the first index beat";
      ls[c][p].packet := P_PART;
      ls[c][p].addr := m.addr;
    end;
  else
    assert !m.void & m.last "index packet length mismatch";
    assert m.addr = ls[c][p].addr "index beats of different ops in one packet";
    ls[c][p].packet := P_REAL;
  end;
  placed := false;
  for r: row_t do
    if !placed & !rows[c][r].used then
      rows[c][r].used := true;
      rows[c][r].owner := p;
      placed := true;
    end;
  end;
  if !placed then
    error "index beat without a free row";
  end;
  pop(index_stream);
end;

ruleset c: ctx_t do
  rule "access generation takes head op"
    ls_agen_head(c) != OPS & ls[c][ls_agen_head(c)].state = L_QUEUED &
    (!is_indexed(ls[c][ls_agen_head(c)].kind) |
     ls[c][ls_agen_head(c)].packet = P_REAL | ls[c][ls_agen_head(c)].packet = P_VOID) &
    !full(check_stream[c])
  ==>
  var s: seq_t;
      dead: boolean;
  begin
    s := ls_agen_head(c);
    dead := ls[c][s].cancelled | (is_indexed(ls[c][s].kind) & ls[c][s].packet = P_VOID);
    if dead then
      if is_indexed(ls[c][s].kind) & ls[c][s].packet = P_VOID then
        assert ls[c][s].cancelled "void packet for an op that is still live";
      end;
      free_rows(c, s);
      if is_load(ls[c][s].kind) then
        ls[c][s].state := L_ANSWER;
        ls[c][s].fault := false;
      else
        send_check(c, s, false);
        ls[c][s].state := L_DONE;
      end;
    else
      assert !walk[c][AGEN].busy "second walk on the access port";
      walk[c][AGEN].busy := true;
      walk[c][AGEN].seq := s;
      walk[c][AGEN].addr := ls[c][s].addr;
      ls[c][s].state := L_WALK;
    end;
    tidy();
  end;

  rule "load access reads memory"
    ls_agen_head(c) != OPS & ls[c][ls_agen_head(c)].state = L_HAZARD &
    (ls[c][ls_agen_head(c)].cancelled | !hazard(c, ls[c][ls_agen_head(c)].addr))
  ==>
  var s: seq_t;
  begin
    s := ls_agen_head(c);
    free_rows(c, s);
    if !ls[c][s].cancelled then
      ls[c][s].value := mem[c][ls[c][s].addr];
    end;
    ls[c][s].state := L_ANSWER;
  end;

  rule "load beats sent"
    ls_beat_head(c) != OPS & ls[c][ls_beat_head(c)].state = L_ANSWER & !full(beat_stream[c])
  ==>
  var s: seq_t;
      m: msg_t;
  begin
    s := ls_beat_head(c);
    undefine m;
    m.seq := s;
    m.fault := ls[c][s].fault;
    if !isundefined(ls[c][s].value) then
      m.value := ls[c][s].value;
    end;
    push(beat_stream[c], m);
    ls[c][s].state := L_DONE;
    undefine ls[c][s].value;
    undefine ls[c][s].fault;
    tidy();
  end;

  rule "store data arrives"
    store_stream[c].count > 0
  ==>
  var m: msg_t;
      o: pos_t;
  begin
    m := store_stream[c].slot[0];
    o := ls_data_owner(c);
    if o = OPS then
      error "store data with no store waiting for it";
    end;
    assert o = m.seq "store data matched to another store";
    ls[c][o].data := true;
    ls[c][o].value := m.value;
    pop(store_stream[c]);
  end;

  rule "store write looks up"
    ls_first(c, L_PENDING) != OPS & ls[c][ls_first(c, L_PENDING)].retired &
    ls[c][ls_first(c, L_PENDING)].data & !walk[c][WRITE].busy
  ==>
  var s: seq_t;
  begin
    s := ls_first(c, L_PENDING);
    walk[c][WRITE].busy := true;
    walk[c][WRITE].seq := s;
    walk[c][WRITE].addr := ls[c][s].addr;
    ls[c][s].state := L_WRITE_WALK;
  end;
end;

-- page-table walker: answers any outstanding walk, in any order

ruleset c: ctx_t; p: port_t; perm: perm_t do
  rule "walker responds"
    walk[c][p].busy & (p = AGEN | perm = RW) & !full(check_stream[c])
  ==>
  var s: pos_t;
      a: addr_t;
  begin
    a := walk[c][p].addr;
    if p = AGEN then
      s := ls_first(c, L_WALK);
    else
      s := ls_first(c, L_WRITE_WALK);
    end;
    if s = OPS then
      error "walk response with no access waiting";
    end;
    assert s = walk[c][p].seq & ls[c][s].addr = a "walk response serves another access";

    if p = AGEN then
      if is_load(ls[c][s].kind) then
        if ls[c][s].cancelled then
          ls[c][s].fault := false;
          free_rows(c, s);
          ls[c][s].state := L_ANSWER;
        elsif perm = NOMAP then
          ls[c][s].fault := true;
          free_rows(c, s);
          ls[c][s].state := L_ANSWER;
        else
          ls[c][s].fault := false;
          ls[c][s].state := L_HAZARD;
        end;
      elsif ls[c][s].cancelled then
        free_rows(c, s);
        send_check(c, s, false);
        ls[c][s].state := L_DONE;
      else
        free_rows(c, s);
        ls[c][s].fault := perm != RW;
        ls[c][s].range := perm = RW;
        send_check(c, s, perm != RW);
        ls[c][s].state := L_PENDING;
      end;
    else
      assert perm = RW "store write lookup faults after a clean check";
      assert vt[c][s].state = V_RETIRED "a store that did not retire writes memory";
      assert ls[c][s].value = s "a store writes another store's data";
      assert isundefined(last_write[c]) | last_write[c] < s "stores write out of program order";
      last_write[c] := s;
      mem[c][a] := ls[c][s].value;
      ls[c][s].range := false;
      ls[c][s].state := L_DONE;
      undefine ls[c][s].data;
      undefine ls[c][s].value;
    end;
    undefine walk[c][p];
    walk[c][p].busy := false;
    tidy();
  end;
end;

-- every op answered and every channel empty: the run may stop here

rule "all ops answered"
  forall c: ctx_t do
    written[c] = budget(c) & !trap_window[c] &
    (forall s: seq_t do s < written[c] -> vt[c][s].state = V_FINISHED end) &
    beat_stream[c].count = 0 & check_stream[c].count = 0 & store_stream[c].count = 0
  end & index_stream.count = 0
==>
begin
end;

startstate
begin
  undefine prog;
  undefine vt;
  undefine ls;
  undefine rows;
  undefine walk;
  undefine last_write;
  undefine index_stream;
  undefine beat_stream;
  undefine check_stream;
  undefine store_stream;
  index_stream.count := 0;
  for c: ctx_t do
    written[c] := 0;
    sending[c] := OPS;
    trap_window[c] := false;
    credit[c] := ROWS;
    beat_stream[c].count := 0;
    check_stream[c].count := 0;
    store_stream[c].count := 0;
    for r: row_t do
      rows[c][r].used := false;
    end;
    for p: port_t do
      walk[c][p].busy := false;
    end;
    for a: addr_t do
      mem[c][a] := OPS;
      image[c][a] := OPS;
    end;
  end;
end;

-- index credit: rows held, beats in flight and the beat owed by a started packet add up

invariant "index credit conserved"
  forall c: ctx_t do
    credit[c] + (ROWS - rows_free(c)) +
    ((sending[c] != OPS) ? 1 : 0) + index_beats(c) = ROWS
  end;

-- a pending store has one owner and every row one op

invariant "rows owned by waiting indexed ops"
  forall c: ctx_t do forall r: row_t do
    rows[c][r].used ->
      (written_op(c, rows[c][r].owner) & is_indexed(ls[c][rows[c][r].owner].kind) &
       (ls[c][rows[c][r].owner].state = L_QUEUED | ls[c][rows[c][r].owner].state = L_WALK |
        ls[c][rows[c][r].owner].state = L_HAZARD))
  end end;

invariant "a range only while the store is pending"
  forall c: ctx_t do forall s: seq_t do
    (written_op(c, s) & ls[c][s].range) ->
      (is_store(ls[c][s].kind) & !ls[c][s].cancelled &
       (ls[c][s].state = L_PENDING | ls[c][s].state = L_WRITE_WALK))
  end end;
