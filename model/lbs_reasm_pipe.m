-- Reassembly context read-modify-write pipeline, cycle by cycle

const
  CONTEXTS: 2;       -- one class, two sources
  SEQ_MOD: 2;        -- sequence numbers and end counts, modulo 2 in the model
  BYPASS: true;      -- forward the write of the previous cell to a read of the same context

type
  context_t: 0..CONTEXTS-1;
  count_t: 0..SEQ_MOD-1;
  phase_t: enum { NO_BASELINE, IDLE, IN_PACKET, HUNTING };

  context_value_t: record
    phase: phase_t;
    seq: count_t;
    ends: count_t;
  end;

  cell_t: record
    context: context_t;
    seq: count_t;
    ends: count_t;
    starts: boolean;
    nends: 0..1;
    tail: boolean;     -- bytes follow the last end and continue into the next cell
  end;

  stage_t: record
    valid: boolean;
    cell: cell_t;
    expected_in: context_value_t;   -- reference state just before this cell
  end;

  write_t: record
    valid: boolean;
    context: context_t;
    value: context_value_t;
  end;

var
  odd: boolean;
  ram: array [context_t] of context_value_t;
  read_data: context_value_t;                -- RAM output for the cell in x
  forward: write_t;                          -- write seen in the cycle of the read
  purge_flag: array [context_t] of boolean;
  x: stage_t;                                -- compute stage
  w: write_t;                                -- write stage
  reference: array [context_t] of context_value_t;

-- Hunting ends at an end offset or at a cell that starts with a packet
procedure cut(var v: context_value_t; c: cell_t);
begin
  if v.phase = HUNTING & c.starts then
    v.phase := IDLE;
  end;
  if v.phase = IDLE then
    v.phase := IN_PACKET;
  end;
  if c.nends = 1 then
    if c.tail then v.phase := IN_PACKET; else v.phase := IDLE; end;
  end;
end;

procedure apply(var v: context_value_t; c: cell_t);
begin
  if v.phase = NO_BASELINE then
    if c.starts then v.phase := IDLE; else v.phase := HUNTING; end;
  elsif c.seq != v.seq then
    if c.starts then v.phase := IDLE; else v.phase := HUNTING; end;
  elsif v.phase = IDLE & !c.starts then
    v.phase := HUNTING;
  elsif v.phase = IN_PACKET & c.starts then
    v.phase := IDLE;
  end;
  cut(v, c);
  v.seq := (c.seq + 1) % SEQ_MOD;
  v.ends := (c.ends + c.nends) % SEQ_MOD;
end;

function same(a: context_value_t; b: context_value_t): boolean;
begin
  if a.phase = NO_BASELINE & b.phase = NO_BASELINE then
    return true;
  end;
  return a.phase = b.phase & a.seq = b.seq & a.ends = b.ends;
end;

procedure baseline(var v: context_value_t);
begin
  v.phase := NO_BASELINE;
  v.seq := 0;
  v.ends := 0;
end;

-- One clock edge, with a cell (odd cycle) or a purge of source 0 (even cycle) when present
procedure clock(present: boolean; c: cell_t);
var
  input: context_value_t;
  result: context_value_t;
  next_x: stage_t;
  next_w: write_t;
  next_forward: write_t;
  next_read: context_value_t;
  consumed: boolean;
begin
  consumed := false;
  undefine next_x;
  next_x.valid := false;
  undefine next_w;
  next_w.valid := false;
  undefine next_forward;
  next_forward.valid := false;
  undefine next_read;

  -- compute stage
  if x.valid then
    input := read_data;
    if forward.valid & forward.context = x.cell.context then
      input := forward.value;
    end;
    if purge_flag[x.cell.context] then
      baseline(input);
      consumed := true;
    end;
    assert same(input, x.expected_in) "context read stale state";
    result := input;
    apply(result, x.cell);
    next_w.valid := true;
    next_w.context := x.cell.context;
    next_w.value := result;
  end;

  -- read stage: the RAM returns the old word when it is written in the same cycle
  if present & odd then
    next_read := ram[c.context];
    if BYPASS & w.valid & w.context = c.context then
      next_forward := w;
    end;
    next_x.valid := true;
    next_x.cell := c;
    next_x.expected_in := reference[c.context];
    apply(reference[c.context], c);
  end;

  -- write stage
  if w.valid then
    ram[w.context] := w.value;
  end;

  -- purge flags
  if consumed then
    purge_flag[x.cell.context] := false;
  end;
  if present & !odd then
    purge_flag[0] := true;
    baseline(reference[0]);
  end;

  x := next_x;
  w := next_w;
  forward := next_forward;
  read_data := next_read;
  odd := !odd;
end;

startstate "reset"
begin
  odd := true;
  for i: context_t do
    baseline(ram[i]);
    baseline(reference[i]);
    purge_flag[i] := false;
  end;
  undefine read_data;
  undefine forward;
  forward.valid := false;
  undefine x;
  x.valid := false;
  undefine w;
  w.valid := false;
end;

rule "idle cycle"
  true
==>
var c: cell_t;
begin
  undefine c;
  clock(false, c);
end;

rule "purge of source 0"
  !odd
==>
var c: cell_t;
begin
  undefine c;
  clock(true, c);
end;

ruleset context: context_t; lost: 0..1; lost_ends: 0..1; starts: boolean; nends: 0..1;
        tail: boolean do
  rule "cell"
    odd & (nends = 1 | tail) & (lost = 1 | lost_ends = 0)
  ==>
  var c: cell_t;
  begin
    c.context := context;
    c.seq := (reference[context].seq + lost) % SEQ_MOD;
    c.ends := (reference[context].ends + lost_ends) % SEQ_MOD;
    c.starts := starts;
    c.nends := nends;
    c.tail := tail;
    clock(true, c);
  end;
end;
