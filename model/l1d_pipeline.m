-- fdsp_l1d C0 and M1 pipeline

-- Faulty rules, each false in the design
const
  KIND_RANKED: false;
  PORT_ORDER_BLOCKING: false;
  ORDER_IGNORES_SET: false;

const
  HELD_ENTRIES: 2;
  ACCESSES: 4;
  WB_ENTRIES: 2;
  OP_CYCLES: 1;
  WATCHDOG: 7;
  NONE: ACCESSES;

type
  port_t: 0..1;
  bank_t: 0..3;
  seq_t: 0..ACCESSES - 1;
  slot_t: 0..ACCESSES;
  value_t: 0..ACCESSES;
  wb_t: 0..WB_ENTRIES;
  op_age_t: 0..OP_CYCLES;
  watchdog_t: 0..WATCHDOG;
  held_t: 0..3;
  addr_t: enum { S0, E0, E1, F1 };
  line_t: enum { LINE_E, LINE_F };
  kind_t: enum { LOAD, STORE };
  request_t: 0..8;
  loc_t: enum { IDLE, C0, M1, REPLAY, CANCELLED, WAITING, PENDING, RUNNING, DONE };

  access_t: record
    loc: loc_t;
    port: port_t;
    kind: kind_t;
    addr: addr_t;
    value: value_t;
    expect: array [0..2] of value_t;
    lost: boolean;
  end;

var
  access: array [seq_t] of access_t;
  next_seq: slot_t;
  gnt: array [port_t] of boolean;
  op: slot_t;
  op_age: op_age_t;
  resuming: boolean;
  idle_cycles: watchdog_t;
  present: array [line_t] of boolean;
  line_seq: array [line_t] of slot_t;
  port_seq: slot_t;
  wb_used: wb_t;
  ram: array [addr_t] of value_t;
  ext: array [addr_t] of value_t;
  ref: array [addr_t] of value_t;
  ref_alt: array [addr_t] of value_t;

function external(a: addr_t): boolean;
begin
  return a = E0 | a = E1 | a = F1;
end;

-- Lines E and F lie in different sets
function line_of(a: addr_t): line_t;
begin
  return a = F1 ? LINE_F : LINE_E;
end;

function hit(a: addr_t): boolean;
begin
  return external(a) & present[line_of(a)];
end;

function same_set(a: addr_t; b: addr_t): boolean;
begin
  return external(a) & external(b) & line_of(a) = line_of(b);
end;

-- Request 0 is idle, 1 to 4 load and 5 to 8 store S0, E0, E1, F1
function request_kind(r: request_t): kind_t;
begin
  return r > 4 ? STORE : LOAD;
end;

function request_addr(r: request_t): addr_t;
var index: 0..3;
begin
  index := r = 0 ? 0 : (r - 1) % 4;
  switch index
  case 0: return S0;
  case 1: return E0;
  case 2: return E1;
  else return F1;
  end;
end;

-- Doubleword k of a line claims banks k and k + 2, as k and k XOR 4 do in the design
function claims_bank(a: addr_t; b: bank_t): boolean;
begin
  if a = S0 then return b = 0; end;
  if a = E0 then return b = 0 | b = 2; end;
  return b = 1 | b = 3;
end;

-- A store posts when it misses
function posts(s: seq_t): boolean;
begin
  return external(access[s].addr) & !hit(access[s].addr);
end;

function blocks(s: seq_t): boolean;
begin
  if access[s].kind = LOAD then
    return external(access[s].addr) & !hit(access[s].addr);
  end;
  return posts(s) & wb_used = WB_ENTRIES;
end;

-- An access in M1 that reaches the write queue or the shared-memory port
function reaches_port(s: seq_t): boolean;
begin
  return access[s].kind = STORE ? posts(s) : blocks(s);
end;

-- A held access may still reach them, unless it is a store hit waiting for its edge
function may_reach_port(s: seq_t): boolean;
begin
  return access[s].loc != WAITING | posts(s);
end;

function waits_held(s: seq_t): boolean;
begin
  return access[s].loc = REPLAY | access[s].loc = CANCELLED | access[s].loc = WAITING;
end;

-- Two external accesses that can meet on line state, the write queue or the port
function meet(older: seq_t; younger: seq_t; older_reaches: boolean): boolean;
begin
  if !external(access[older].addr) | !external(access[younger].addr) then return false; end;
  if !ORDER_IGNORES_SET & same_set(access[older].addr, access[younger].addr) then return true; end;
  return older_reaches & reaches_port(younger);
end;

function held(p: port_t): held_t;
var count: held_t;
begin
  count := 0;
  for s: seq_t do
    if access[s].loc != IDLE & access[s].loc != DONE then
      if access[s].port = p & (access[s].loc = REPLAY | access[s].loc = CANCELLED | access[s].loc = WAITING) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function in_flight(s: seq_t): boolean;
begin
  return access[s].loc != IDLE & access[s].loc != DONE;
end;

-- Rank 0 is a store at its write edge, 1 a held load, 2 a new load
function rank(s: seq_t): held_t;
begin
  if access[s].kind = STORE then return 0; end;
  if access[s].loc = C0 & !access[s].lost then return 2; end;
  return 1;
end;

function beats(s: seq_t; t: seq_t): boolean;
begin
  if KIND_RANKED & rank(s) != rank(t) then return rank(s) < rank(t); end;
  return s < t;
end;

function quiescent(): boolean;
begin
  return forall s: seq_t do access[s].loc = IDLE | access[s].loc = DONE endforall;
end;

function retired(): slot_t;
var count: slot_t;
begin
  count := 0;
  for s: seq_t do
    if access[s].loc = DONE then count := count + 1; end;
  end;
  return count;
end;

function architectural(a: addr_t): value_t;
begin
  if a = S0 then return ram[a]; end;
  if !hit(a) then return ext[a]; end;
  return ram[a];
end;

procedure retire(s: seq_t);
begin
  assert access[s].loc != DONE "access completed twice";
  access[s].loc := DONE;
  undefine access[s].addr;
  undefine access[s].value;
  undefine access[s].expect;
  undefine access[s].lost;
end;

-- Check that the line state of one set, and the write queue with the port, change in grant order
procedure touch_line(l: line_t; s: seq_t);
begin
  assert line_seq[l] = NONE | line_seq[l] < s "line state of one set updated out of grant order";
  line_seq[l] := s;
end;

procedure reach_port(s: seq_t);
begin
  assert port_seq = NONE | port_seq < s "write queue or shared-memory port reached out of grant order";
  port_seq := s;
end;

procedure return_load(s: seq_t; data: value_t);
begin
  -- Check order and data
  for t: seq_t do
    if t < s & access[t].port = access[s].port & access[t].kind = LOAD then
      assert access[t].loc = DONE "load data out of order on one port";
    end;
  end;
  assert data = access[s].expect[0] | data = access[s].expect[1] | data = access[s].expect[2]
    "load data differs from the last store before it in grant order";
  retire(s);
end;

procedure write_store(s: seq_t);
begin
  if posts(s) then
    assert wb_used < WB_ENTRIES "write buffer overflow";
    reach_port(s);
    ext[access[s].addr] := access[s].value;
    wb_used := wb_used + 1;
  else
    ram[access[s].addr] := access[s].value;
  end;
  retire(s);
end;

procedure grant(s: seq_t; p: port_t; k: kind_t; a: addr_t; other_store: boolean; other_addr: addr_t; other_value: value_t);
begin
  access[s].loc := C0;
  access[s].port := p;
  access[s].kind := k;
  access[s].addr := a;
  access[s].lost := false;
  if k = STORE then
    access[s].value := s + 1;
  else
    -- Allow either order of a same-cycle pair and of an earlier same-cycle store pair
    access[s].expect[0] := ref[a];
    access[s].expect[1] := isundefined(ref_alt[a]) ? ref[a] : ref_alt[a];
    access[s].expect[2] := (other_store & other_addr = a) ? other_value : ref[a];
  end;
end;

procedure clock_cycle(request_a: boolean; kind_a: kind_t; addr_a: addr_t;
                      request_b: boolean; kind_b: kind_t; addr_b: addr_t;
                      drain: boolean);
var
  new_a: slot_t;
  new_b: slot_t;
  replay: array [port_t] of slot_t;
  chosen: slot_t;
  candidate: array [port_t] of slot_t;
  held_before: array [seq_t] of boolean;
  at_c0: array [seq_t] of boolean;
  at_edge: array [seq_t] of boolean;
  claiming: array [seq_t] of boolean;
  winner: array [bank_t] of slot_t;
  wins: array [seq_t] of boolean;
  ordered: array [seq_t] of boolean;
  full: array [seq_t] of boolean;
  waits: array [seq_t] of boolean;
  touched: array [seq_t] of boolean;
  touched_line: array [seq_t] of line_t;
  free: wb_t;
  read: value_t;
  retired_before: slot_t;
begin
  retired_before := retired();

  -- Note what waits in held entries as the cycle begins
  for s: seq_t do
    held_before[s] := in_flight(s) & waits_held(s);
  end;

  -- Note a grant beside a cancelled access of the other port
  if (request_a & exists s: seq_t do held_before[s] & access[s].loc = CANCELLED & access[s].port = 1 endexists) |
     (request_b & exists s: seq_t do held_before[s] & access[s].loc = CANCELLED & access[s].port = 0 endexists) then
    cover "port granted while a cancelled access of the other port waits" true;
  end;

  -- Grant new requests
  new_a := NONE;
  new_b := NONE;
  if request_a then
    new_a := next_seq;
    next_seq := next_seq + 1;
    grant(new_a, 0, kind_a, addr_a, request_b & kind_b = STORE, addr_b, request_b ? next_seq + 1 : 0);
  end;
  if request_b then
    new_b := next_seq;
    next_seq := next_seq + 1;
    grant(new_b, 1, kind_b, addr_b, request_a & kind_a = STORE, addr_a, request_a ? new_b : 0);
  end;

  -- Update the reference in grant order
  if request_a & request_b & kind_a = STORE & kind_b = STORE & addr_a = addr_b then
    ref[addr_a] := access[new_b].value;
    ref_alt[addr_a] := access[new_a].value;
  else
    if request_a & kind_a = STORE then ref[addr_a] := access[new_a].value; undefine ref_alt[addr_a]; end;
    if request_b & kind_b = STORE then ref[addr_b] := access[new_b].value; undefine ref_alt[addr_b]; end;
  end;

  -- Pick each port's oldest held access for C0
  for p: port_t do
    replay[p] := NONE;
    if (p = 0 & new_a = NONE) | (p = 1 & new_b = NONE) then
      for s: seq_t do
        if replay[p] = NONE & in_flight(s) then
          if access[s].port = p & (access[s].loc = REPLAY | access[s].loc = CANCELLED) & (op = NONE | s < op) then
            replay[p] := s;
          end;
        end;
      end;
    else
      assert held(p) = 0 "grant with a held entry";
    end;
  end;

  -- Replay a held store through C0 alone. It writes one edge after its C0, so a younger load
  -- replayed beside it would read its bank first.
  if replay[0] != NONE & replay[1] != NONE then
    if replay[0] < replay[1] & access[replay[0]].kind = STORE then
      replay[1] := NONE;
    elsif replay[1] < replay[0] & access[replay[1]].kind = STORE then
      replay[0] := NONE;
    end;
  end;

  -- Collect bank claims for this edge. Loads claim at C0 and stores at the end of M1, whether
  -- they are cancelled later in the cycle or not, and every held access keeps claiming.
  for s: seq_t do
    at_c0[s] := false;
    at_edge[s] := false;
    claiming[s] := false;
    wins[s] := false;
    ordered[s] := false;
    full[s] := false;
    waits[s] := false;
    touched[s] := false;
    if in_flight(s) then
      if access[s].kind = LOAD & (access[s].loc = C0 | replay[access[s].port] = s) then
        at_c0[s] := true;
      end;
      if access[s].kind = STORE & (access[s].loc = M1 | access[s].loc = WAITING) then
        at_edge[s] := true;
      end;
      claiming[s] := at_c0[s] | at_edge[s] | held_before[s];
    end;
  end;

  -- Give each bank to its oldest claimant
  for b: bank_t do
    winner[b] := NONE;
    for s: seq_t do
      if claiming[s] then
        if claims_bank(access[s].addr, b) then
          if winner[b] = NONE then
            winner[b] := s;
          elsif beats(s, winner[b]) then
            winner[b] := s;
          end;
        end;
      end;
    end;
  end;
  for s: seq_t do
    if claiming[s] then
      wins[s] := forall b: bank_t do claims_bank(access[s].addr, b) -> winner[b] = s endforall;
    end;
  end;

  for s: seq_t do
    if at_c0[s] & wins[s] & access[s].lost then
      if exists t: seq_t do at_edge[t] & !wins[t] & t > s & access[t].port != access[s].port endexists then
        cover "held load keeps its bank from a younger store of the other port" true;
      end;
    end;
    if at_edge[s] & !wins[s] then
      cover "store yields its write edge" true;
    end;
  end;

  -- Cancel M1 accesses behind an older held access of their own port, or behind an older held
  -- or waiting access of either port that they can meet on state. Posts take write-buffer
  -- entries oldest first.
  free := WB_ENTRIES - wb_used;
  for s: seq_t do
    if in_flight(s) then
      if access[s].loc = M1 then
        for t: seq_t do
          if held_before[t] & t < s then
            if access[t].port = access[s].port & access[t].loc != WAITING then
              ordered[s] := true;
            end;
            if meet(t, s, may_reach_port(t)) then
              ordered[s] := true;
              if !same_set(access[t].addr, access[s].addr) then
                cover "held access keeps a post or miss of another set behind it" true;
              else
                cover "held access keeps an access of its set behind it" true;
              end;
            end;
          end;
          if access[t].loc = M1 & t < s & waits[t] & meet(t, s, reaches_port(t) | ordered[t]) then
            ordered[s] := true;
            cover "waiting access keeps a younger one of the same M1 behind it" true;
          end;
        end;
        if !ordered[s] & external(access[s].addr) &
           exists t: seq_t do held_before[t] & t < s & external(access[t].addr) & access[t].port != access[s].port endexists then
          cover "external access in M1 passes an older held external access" true;
        end;
      end;
      if at_edge[s] & wins[s] & !ordered[s] & posts(s) then
        if free = 0 then
          full[s] := true;
        else
          free := free - 1;
        end;
      end;
      waits[s] := ordered[s] | full[s] | (access[s].loc = M1 & access[s].kind = LOAD & blocks(s)) |
        (at_edge[s] & !wins[s]);
    end;
  end;

  for s: seq_t do
    if ordered[s] then
      access[s].loc := CANCELLED;
    end;
  end;

  -- Find the oldest blocking operation of each port in M1 and in waiting stores
  for p: port_t do
    candidate[p] := NONE;
  end;
  for s: seq_t do
    if in_flight(s) then
      if (access[s].loc = M1 & access[s].kind = LOAD & blocks(s)) | full[s] then
        assert op = NONE | access[op].loc != RUNNING "access in M1 while a blocking operation runs";
        if candidate[access[s].port] = NONE then
          candidate[access[s].port] := s;
        end;
      end;
    end;
  end;

  chosen := candidate[0];
  if candidate[1] != NONE then
    if chosen = NONE then
      chosen := candidate[1];
    elsif candidate[1] < chosen & !PORT_ORDER_BLOCKING then
      chosen := candidate[1];
    end;
  end;

  -- The order rules cancel the younger of two accesses that could both block, so neither two
  -- operations in one cycle nor an operation older than a pending one can be found
  assert candidate[0] = NONE | candidate[1] = NONE "two blocking operations found in one cycle";
  assert chosen = NONE | op = NONE | chosen > op "blocking operation found behind a younger one";

  -- Keep one blocking operation, the oldest
  if chosen != NONE then
    if op = NONE then
      op := chosen;
      op_age := 0;
      access[op].loc := PENDING;
    else
      access[chosen].loc := CANCELLED;
    end;
  end;

  -- Cancel everything younger than the blocking operation
  if op != NONE then
    resuming := true;
    for s: seq_t do
      if in_flight(s) & s != op then
        if s > op | (PORT_ORDER_BLOCKING & ((access[s].loc = M1 & access[s].kind = LOAD & blocks(s)) | full[s])) then
          if access[s].loc = C0 | access[s].loc = M1 | access[s].loc = REPLAY | access[s].loc = WAITING then
            access[s].loc := CANCELLED;
          end;
          if replay[access[s].port] = s then replay[access[s].port] := NONE; end;
        end;
      end;
    end;
  end;

  if op != NONE then
    if access[op].loc = RUNNING then
      assert forall s: seq_t do !at_c0[s] & !at_edge[s] endforall "bank claimed while a blocking operation runs";
    end;
  end;

  -- Return load data captured at the previous edge
  for s: seq_t do
    if in_flight(s) then
      if access[s].loc = M1 & access[s].kind = LOAD then
        touched[s] := hit(access[s].addr);
        touched_line[s] := line_of(access[s].addr);
        return_load(s, access[s].value);
      end;
    end;
  end;

  -- Read at C0 for winning loads, move C0 stores on to M1
  for s: seq_t do
    if in_flight(s) then
      if at_c0[s] & (access[s].loc = C0 | replay[access[s].port] = s) then
        if wins[s] then
          read := 0;
          if access[s].addr = S0 | hit(access[s].addr) then
            read := ram[access[s].addr];
          end;
          access[s].value := read;
          access[s].loc := M1;
        else
          if access[s].loc = C0 then access[s].loc := REPLAY; end;
          access[s].lost := true;
        end;
      elsif access[s].kind = STORE & (access[s].loc = C0 | replay[access[s].port] = s) then
        access[s].loc := M1;
      end;
    end;
  end;

  -- Write winning stores, hold the others with their data
  for s: seq_t do
    if at_edge[s] & (access[s].loc = M1 | access[s].loc = WAITING) then
      if wins[s] then
        touched[s] := hit(access[s].addr);
        touched_line[s] := line_of(access[s].addr);
        write_store(s);
      else
        access[s].loc := WAITING;
        access[s].lost := true;
      end;
    end;
  end;

  -- Apply the line state updates of this edge oldest first
  for s: seq_t do
    if touched[s] then
      touch_line(touched_line[s], s);
    end;
  end;

  -- Start or finish the blocking operation
  if op != NONE then
    if access[op].loc = RUNNING then
      op_age := (op_age = OP_CYCLES) ? OP_CYCLES : op_age + 1;
      -- Let the shared memory free an entry at the latest after OP_CYCLES
      if access[op].kind = STORE & op_age = OP_CYCLES & wb_used = WB_ENTRIES then
        wb_used := wb_used - 1;
      end;
      if op_age = OP_CYCLES & (access[op].kind = LOAD | wb_used < WB_ENTRIES) then
        if access[op].kind = LOAD then
          reach_port(op);
          present[line_of(access[op].addr)] := true;
          touch_line(line_of(access[op].addr), op);
          if line_of(access[op].addr) = LINE_E then
            ram[E0] := ext[E0];
            ram[E1] := ext[E1];
          else
            ram[F1] := ext[F1];
          end;
          return_load(op, ext[access[op].addr]);
        else
          write_store(op);
        end;
        op := NONE;
        op_age := 0;
      end;
    elsif PORT_ORDER_BLOCKING | forall s: seq_t do s < op -> access[s].loc = DONE endforall then
      access[op].loc := RUNNING;
    else
      cover "blocking operation waits for an older access" true;
    end;
  end;

  if drain & wb_used > 0 then
    wb_used := wb_used - 1;
  end;

  -- Forget the order of retired effects once nothing is in flight
  if quiescent() then
    line_seq[LINE_E] := NONE;
    line_seq[LINE_F] := NONE;
    port_seq := NONE;
  end;

  -- Count cycles in which nothing in flight completes
  if quiescent() | retired() != retired_before then
    idle_cycles := 0;
  else
    assert idle_cycles < WATCHDOG - 1 "no access completed for WATCHDOG cycles";
    idle_cycles := idle_cycles + 1;
  end;

  -- Check the held entries and set the grants for the next cycle
  for p: port_t do
    assert held(p) <= HELD_ENTRIES "held entries overflow, an access is lost";
    if held(p) = 2 then
      cover "two held entries on one port" true;
    end;
  end;
  for s: seq_t do
    assert access[s].loc != C0 "access left in C0";
  end;
  if !(exists s: seq_t do access[s].loc = CANCELLED endexists) then
    resuming := false;
  end;
  for p: port_t do
    gnt[p] := op = NONE & held(p) = 0 & !resuming;
  end;
end;

ruleset e_start: boolean; wb_start: wb_t do
  startstate "reset"
  begin
    for s: seq_t do
      access[s].loc := IDLE;
      undefine access[s].port;
      undefine access[s].kind;
      undefine access[s].addr;
      undefine access[s].value;
      undefine access[s].expect;
      undefine access[s].lost;
    end;
    next_seq := 0;
    gnt[0] := true;
    gnt[1] := true;
    op := NONE;
    op_age := 0;
    resuming := false;
    idle_cycles := 0;
    present[LINE_E] := e_start;
    present[LINE_F] := true;
    line_seq[LINE_E] := NONE;
    line_seq[LINE_F] := NONE;
    port_seq := NONE;
    wb_used := wb_start;
    undefine ram;
    undefine ext;
    undefine ref_alt;
    for a: addr_t do
      ref[a] := 0;
      ext[a] := 0;
    end;
    ram[S0] := 0;
    ram[F1] := 0;
    undefine ext[S0];
    if e_start then
      ram[E0] := 0;
      ram[E1] := 0;
    end;
  end;
end;

ruleset request_a: request_t; request_b: request_t; drain: boolean do
  rule "clock"
    (request_a != 0 -> gnt[0] & next_seq < ACCESSES) &
    (request_b != 0 -> gnt[1] & next_seq + (request_a != 0 ? 1 : 0) < ACCESSES) &
    (drain -> wb_used > 0)
  ==>
  begin
    clock_cycle(request_a != 0, request_kind(request_a), request_addr(request_a),
                request_b != 0, request_kind(request_b), request_addr(request_b), drain);
  end;
end;

invariant "memory holds the last store in grant order when idle"
  quiescent() ->
    forall a: addr_t do
      architectural(a) = ref[a] | (!isundefined(ref_alt[a]) & architectural(a) = ref_alt[a])
    endforall;
