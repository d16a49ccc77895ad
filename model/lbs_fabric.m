-- Message model of the fabric protocol at three nodes, slot by slot

const
  N: 3;
  T: 3;                    -- frame length in both epochs
  L: 1;                    -- launch lead (the properties do not depend on it)
  LAMBDA: 1;
  M: 1;
  H: L + N - 1 + LAMBDA + M;
  TIMEOUT: 2 * N;
  SWITCH_FRAME: 2;
  REJOIN_LEAD: 3;          -- frames from entering service to the rejoin frame
  OUTAGE: 1;               -- slots unlocked after a loss of alignment
  LAST_MATCH: 18;          -- last match slot that may serve a cell
  LAST_FAULT: 6;           -- last slot in which a node may fail
  HORIZON: 30;
  CELLS: 2;
  FAILING: 1;              -- the node that dies or loses alignment
  TABLELESS: 2;            -- the node without a table for epoch 1

type
  node_t: 0..N-1;
  slot_t: 0..HORIZON;
  cell_id_t: 1..CELLS;
  seq_t: 0..CELLS;
  epoch_t: 0..1;
  place_t: enum { UNUSED, LAUNCH, WIRE, HELD, DELIVERED, DROP_CRC, DROP_TX_FENCED, DROP_MID_FENCED,
                  DROP_STALE, DROP_NOT_IN_SERVICE, LOST_IN_DEAD_NODE };
  node_state_t: enum { UNLOCKED, SYNCING, IN_SERVICE, DEAD };
  peer_state_t: enum { UP, JOINING, DOWN };
  scenario_t: enum { NO_FAULT, CRC_LOSS, DEATH, LOCK_LOSS, LOCK_LOSS_DEATH, NO_TABLE };
  wire_t: enum { NOTHING, STATUS, DATA };

  cell_t: record
    place: place_t;
    src: node_t;
    dst: node_t;
    seq: seq_t;
    mslot: slot_t;
    epoch: epoch_t;
    holder: node_t;
  end;

  node_record_t: record
    state: node_state_t;
    count: 0..N;                      -- slots spent unlocked or syncing
    input_enabled: boolean;
    rejoin_frame: 0..HORIZON;         -- own announced rejoin frame
    announcing: boolean;
    epoch: epoch_t;
    prev_epoch: epoch_t;
    epoch_slot: slot_t;
    switch_pending: boolean;
    table_ready: array [epoch_t] of boolean;     -- table e holds the schedule of epoch e
    active: 0..2;                                -- table in use for this frame, 2 = none
    peer: array [node_t] of peer_state_t;
    last_good: array [node_t] of slot_t;
    rejoin_known: array [node_t] of boolean;
    peer_rejoin: array [node_t] of 0..HORIZON;
    heard_in_service: array [node_t] of boolean;
  end;

  transmission_t: record
    kind: wire_t;
    cell: cell_id_t;
    syncing: boolean;
  end;

var
  now: slot_t;
  scenario: scenario_t;
  fault_done: boolean;
  death_done: boolean;
  node: array [node_t] of node_record_t;
  cell: array [cell_id_t] of cell_t;
  used: 0..CELLS;
  next_seq: array [node_t] of array [node_t] of seq_t;
  expected: array [node_t] of array [node_t] of seq_t;
  lost: array [node_t] of array [node_t] of seq_t;
  delivered: array [node_t] of array [node_t] of seq_t;
  left_service: array [node_t] of slot_t;          -- slot of the node's latest loss of alignment

function modn(a: 0..255): node_t;
begin
  return a % N;
end;

-- (-a) mod N for a slot number
function negn(a: slot_t): node_t;
begin
  return (N - (a % N)) % N;
end;

function offset(k: node_t): 0..255;
begin
  return H + ((k + N * 4 - H) % N);
end;

-- Output of input i at frame position p in epoch e (two different matchings per position)
function table_out(e: epoch_t; i: node_t; p: 0..T-1): node_t;
begin
  if e = 0 then
    return modn(i + p);
  else
    return modn(p + N - i);
  end;
end;

function launch_slot(t: slot_t; i: node_t): 0..255;
begin
  return t + L + ((N - ((2 * t + i + L) % N)) % N);
end;

function is_up(q: node_t; p: node_t): boolean;
begin
  return q = p | node[q].peer[p] = UP;
end;

function epoch_at(q: node_t; t: slot_t): epoch_t;
begin
  if t >= node[q].epoch_slot then
    return node[q].epoch;
  else
    return node[q].prev_epoch;
  end;
end;

procedure leave_service(x: node_t; dead: boolean);
begin
  for c: cell_id_t do
    if (cell[c].place = HELD | cell[c].place = LAUNCH) & cell[c].holder = x then
      if dead then
        cell[c].place := LOST_IN_DEAD_NODE;
      elsif cell[c].place = HELD then
        cell[c].place := DROP_STALE;
      else
        cell[c].place := DROP_TX_FENCED;
      end;
    end;
  end;
  node[x].input_enabled := false;
  node[x].announcing := false;
  left_service[x] := now;
  for p: node_t do
    if p != x & node[x].peer[p] = UP then
      node[x].peer[p] := JOINING;
    end;
    node[x].rejoin_known[p] := false;
    node[x].heard_in_service[p] := false;
  end;
  node[x].count := 0;
  if dead then
    node[x].state := DEAD;
  else
    node[x].state := UNLOCKED;
  end;
end;

-- Order and exact gap counting at the output
procedure deliver(c: cell_id_t);
var s: node_t; d: node_t;
begin
  s := cell[c].src;
  d := cell[c].dst;
  assert cell[c].seq >= expected[s][d] "cell delivered twice or out of order";
  for o: cell_id_t do
    if cell[o].place != UNUSED & cell[o].src = s & cell[o].dst = d
       & cell[o].seq >= expected[s][d] & cell[o].seq < cell[c].seq then
      assert cell[o].place != LAUNCH & cell[o].place != HELD & cell[o].place != WIRE
        "gap reported for a cell still in flight";
    end;
  end;
  lost[s][d] := lost[s][d] + (cell[c].seq - expected[s][d]);
  expected[s][d] := cell[c].seq + 1;
  delivered[s][d] := delivered[s][d] + 1;
  cell[c].place := DELIVERED;
end;

procedure frame_start(f: 0..HORIZON);
begin
  for q: node_t do
    if node[q].state = IN_SERVICE then
      if node[q].switch_pending & f = SWITCH_FRAME then
        node[q].prev_epoch := node[q].epoch;
        node[q].epoch := 1;
        node[q].epoch_slot := now;
        node[q].switch_pending := false;
      end;
      if node[q].table_ready[node[q].epoch] then
        node[q].active := node[q].epoch;
      else
        node[q].active := 2;
      end;
      for p: node_t do
        if p != q & node[q].peer[p] = JOINING then
          if node[q].rejoin_known[p] then
            if node[q].peer_rejoin[p] = f then
              node[q].peer[p] := UP;
              node[q].rejoin_known[p] := false;
            end;
          elsif node[q].heard_in_service[p] then
            node[q].peer[p] := UP;
          end;
        end;
      end;
      if node[q].announcing & node[q].rejoin_frame = f then
        node[q].announcing := false;
        node[q].input_enabled := true;
      end;
    end;
  end;
end;

procedure match(arrivals: 0..7);
var k: node_t; j: node_t; c: cell_id_t;
begin
  j := negn(now);
  for i: node_t do
    if node[i].state = IN_SERVICE & node[i].input_enabled & node[i].active != 2
       & (arrivals / (1 << i)) % 2 = 1 & used < CELLS & now <= LAST_MATCH then
      k := table_out(node[i].active, i, now % T);
      if is_up(i, k) & is_up(i, j) then
        for n: node_t do
          if node[n].state = IN_SERVICE then
            assert !(node[n].peer[k] = JOINING & node[n].rejoin_known[k])
                   & !(node[n].peer[j] = JOINING & node[n].rejoin_known[j])
              "cell matched toward a node that another node has not yet brought up";
          end;
        end;
        used := used + 1;
        c := used;
        cell[c].place := LAUNCH;
        cell[c].src := i;
        cell[c].dst := k;
        cell[c].seq := next_seq[i][k];
        cell[c].mslot := now;
        cell[c].epoch := node[i].epoch;
        cell[c].holder := i;
        next_seq[i][k] := next_seq[i][k] + 1;
      end;
    end;
  end;
end;

procedure receive(i: node_t; q: node_t; x: transmission_t; second: boolean);
var c: cell_id_t; f: 0..HORIZON;
begin
  if x.kind = NOTHING then
    return;
  end;
  if node[q].state = DEAD then
    if x.kind = DATA then cell[x.cell].place := LOST_IN_DEAD_NODE; end;
    return;
  end;
  if node[q].state != IN_SERVICE then
    if x.kind = DATA then
      cell[x.cell].place := DROP_NOT_IN_SERVICE;
    elsif !x.syncing & node[q].state = SYNCING & node[q].count = N then
      -- learn the timing from a node in service
      node[q].state := IN_SERVICE;
      node[q].epoch := node[i].epoch;
      node[q].prev_epoch := node[i].prev_epoch;
      node[q].epoch_slot := node[i].epoch_slot;
      node[q].switch_pending := node[i].switch_pending;
      f := now / T;
      node[q].rejoin_frame := f + REJOIN_LEAD;
      node[q].announcing := true;
      node[q].active := 2;
      for p: node_t do
        node[q].last_good[p] := now;
      end;
    end;
    return;
  end;

  -- good cell: liveness
  node[q].last_good[i] := now;
  if x.kind = STATUS then
    if x.syncing then
      if node[q].peer[i] = UP then node[q].peer[i] := JOINING; end;
      node[q].rejoin_known[i] := false;
      node[q].heard_in_service[i] := false;
    elsif node[i].announcing then
      node[q].rejoin_known[i] := true;
      node[q].peer_rejoin[i] := node[i].rejoin_frame;
    else
      node[q].heard_in_service[i] := true;
    end;
    return;
  end;

  c := x.cell;
  if !node[i].announcing & !x.syncing then
    node[q].heard_in_service[i] := true;
  end;
  assert cell[c].epoch = epoch_at(q, cell[c].mslot) "cell dropped for an epoch mismatch";
  if !second then
    assert negn(cell[c].mslot) = q "first-stage cell at the wrong intermediate";
    for o: cell_id_t do
      if cell[o].place = HELD & cell[o].holder = q & cell[o].dst = cell[c].dst
         & (cell[o].mslot / N) % 2 = (cell[c].mslot / N) % 2 then
        error "two cells for one intermediate entry";
      end;
    end;
    cell[c].place := HELD;
    cell[c].holder := q;
  else
    assert cell[c].dst = q "second-stage cell at the wrong output";
    assert now = cell[c].mslot + offset(q) "cell delivered off its fixed offset";
    deliver(c);
  end;
end;

-- One slot number. A cell is sent and received under the same slot number because the transmit
-- count runs lambda ahead, so both happen in one step.
procedure step(arrivals: 0..7; lose: 0..2*N; fail: boolean);
var
  even: array [node_t] of transmission_t;
  odd: array [node_t] of transmission_t;
  q: node_t;
  t: 0..255;
begin
  -- faults at the start of the slot
  if fail then
    if fault_done then
      leave_service(FAILING, true);
      death_done := true;
    elsif scenario = DEATH then
      fault_done := true;
      leave_service(FAILING, true);
      death_done := true;
    else
      fault_done := true;
      leave_service(FAILING, false);
    end;
  end;

  if now % T = 0 then
    frame_start(now / T);
  end;
  match(arrivals);

  -- transmit
  for i: node_t do
    q := modn(i + now);
    undefine even[i];
    undefine odd[i];
    even[i].kind := NOTHING;
    odd[i].kind := NOTHING;
    if node[i].state = SYNCING & node[i].peer[q] != DOWN then
      even[i].kind := STATUS;
      even[i].syncing := true;
      odd[i].kind := STATUS;
      odd[i].syncing := true;
    elsif node[i].state = IN_SERVICE then
      if q = i | node[i].peer[q] != DOWN then
        even[i].kind := STATUS;
        even[i].syncing := false;
        odd[i].kind := STATUS;
        odd[i].syncing := false;
      end;
      for c: cell_id_t do
        if cell[c].place = LAUNCH & cell[c].holder = i & launch_slot(cell[c].mslot, i) = now then
          if is_up(i, q) then
            even[i].kind := DATA;
            even[i].cell := c;
            cell[c].place := WIRE;
          else
            cell[c].place := DROP_TX_FENCED;
          end;
        end;
        if cell[c].place = HELD & cell[c].holder = i & cell[c].dst = q
           & cell[c].mslot + offset(q) = now then
          if is_up(i, q) then
            odd[i].kind := DATA;
            odd[i].cell := c;
            cell[c].place := WIRE;
          else
            cell[c].place := DROP_MID_FENCED;
          end;
        end;
      end;
    end;
  end;

  -- one corrupted word
  if scenario = CRC_LOSS & lose > 0 & !fault_done then
    fault_done := true;
    if lose <= N then
      if even[lose - 1].kind = DATA then cell[even[lose - 1].cell].place := DROP_CRC; end;
      even[lose - 1].kind := NOTHING;
    else
      if odd[lose - N - 1].kind = DATA then cell[odd[lose - N - 1].cell].place := DROP_CRC; end;
      odd[lose - N - 1].kind := NOTHING;
    end;
  end;

  -- receive, first stage before second stage
  for i: node_t do
    receive(i, modn(i + now), even[i], false);
  end;
  for i: node_t do
    receive(i, modn(i + now), odd[i], true);
  end;

  -- liveness
  for q2: node_t do
    if node[q2].state = IN_SERVICE then
      for p: node_t do
        if p != q2 & node[q2].peer[p] != DOWN & now >= node[q2].last_good[p] + TIMEOUT then
          assert node[p].state = DEAD "a live peer was fenced";
          node[q2].peer[p] := DOWN;
        end;
      end;
    end;
  end;

  -- node state progress
  for x: node_t do
    if node[x].state = UNLOCKED then
      if node[x].count + 1 >= OUTAGE then
        node[x].state := SYNCING;
        node[x].count := 0;
      else
        node[x].count := node[x].count + 1;
      end;
    elsif node[x].state = SYNCING & node[x].count < N then
      node[x].count := node[x].count + 1;
    end;
  end;

  -- nothing may be left behind its slot
  for c: cell_id_t do
    if cell[c].place = LAUNCH then
      assert launch_slot(cell[c].mslot, cell[c].holder) > now "cell missed its launch slot";
    end;
    if cell[c].place = HELD then
      t := cell[c].mslot + offset(cell[c].dst);
      assert t > now "held cell missed its drain slot";
    end;
  end;

  now := now + 1;
end;

ruleset s: scenario_t do
  startstate "configured fabric"
  begin
    now := 0;
    scenario := s;
    fault_done := false;
    death_done := false;
    used := 0;
    for c: cell_id_t do
      undefine cell[c];
      cell[c].place := UNUSED;
    end;
    for q: node_t do
      node[q].state := IN_SERVICE;
      node[q].count := 0;
      node[q].input_enabled := true;
      node[q].rejoin_frame := 0;
      node[q].announcing := false;
      node[q].epoch := 0;
      node[q].prev_epoch := 0;
      node[q].epoch_slot := 0;
      node[q].switch_pending := true;
      node[q].table_ready[0] := true;
      node[q].table_ready[1] := !(s = NO_TABLE & q = TABLELESS);
      node[q].active := 0;
      for p: node_t do
        node[q].peer[p] := UP;
        node[q].last_good[p] := 0;
        node[q].rejoin_known[p] := false;
        node[q].peer_rejoin[p] := 0;
        node[q].heard_in_service[p] := false;
        next_seq[q][p] := 0;
        left_service[q] := 0;
        expected[q][p] := 0;
        lost[q][p] := 0;
        delivered[q][p] := 0;
      end;
    end;
  end;
end;

ruleset arrivals: 0..7; lose: 0..2*N; fail: boolean do
  rule "slot"
    now < HORIZON
    & (fail -> ((!fault_done & now <= LAST_FAULT
                 & (scenario = DEATH | scenario = LOCK_LOSS | scenario = LOCK_LOSS_DEATH))
                | (scenario = LOCK_LOSS_DEATH & fault_done & !death_done
                   & now <= LAST_FAULT + TIMEOUT)))
    & (lose = 0 | (scenario = CRC_LOSS & !fault_done))
    & ((used = CELLS | now > LAST_MATCH) -> arrivals = 0)
  ==>
  begin
    step(arrivals, lose, fail);
  end;
end;

invariant "a dead peer is fenced within 2N + 2 slots of its last good cell"
  forall q: node_t do
    forall p: node_t do
      (node[q].state = IN_SERVICE & node[p].state = DEAD & now > node[q].last_good[p] + TIMEOUT + 1)
        -> node[q].peer[p] = DOWN
    end
  end;

-- Once every peer has heard the syncing cells of a node (a round after its loss), no input may match
-- a cell toward it that an intermediate then drops.
invariant "no held cell is dropped for a live output matched after its outage was known"
  forall c: cell_id_t do
    cell[c].place = DROP_MID_FENCED
      -> (node[cell[c].dst].state = DEAD | cell[c].mslot <= left_service[cell[c].dst] + OUTAGE + N)
  end;

invariant "every cell is delivered or counted at the end"
  now = HORIZON ->
    forall c: cell_id_t do
      cell[c].place != LAUNCH & cell[c].place != HELD & cell[c].place != WIRE
    end;

invariant "exact gap count at every live output"
  now = HORIZON ->
    forall s: node_t do
      forall d: node_t do
        node[d].state = DEAD | delivered[s][d] + lost[s][d] = expected[s][d]
      end
    end;
