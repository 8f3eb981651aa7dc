-- fdsp_l1d write queue, fills and shared-memory port

-- Faulty rule, false in the design
const
  VICTIM_OUTSIDE_QUEUE: false;

const
  ACCESSES: 4;
  WB_ENTRIES: 2;
  OUTSTANDING: 3;
  QUEUE: WB_ENTRIES + 1;

type
  port_t: 0..1;
  count_t: 0..ACCESSES;
  value_t: 0..ACCESSES;
  queue_index_t: 0..QUEUE - 1;
  queue_count_t: 0..QUEUE;
  wb_t: 0..WB_ENTRIES;
  out_index_t: 0..OUTSTANDING - 1;
  out_count_t: 0..OUTSTANDING;
  addr_t: enum { L0, L1, X0, UC };
  line_t: enum { NO_LINE, LINE_L, LINE_X };
  kind_t: enum { LOAD, STORE };
  request_kind_t: enum { READ_LINE, READ_DW, WRITE_LINE, WRITE_DW };
  op_state_t: enum { OP_IDLE, WAIT_VICTIM_BUFFER, WAIT_WRITES, WAIT_READ, WAIT_ENTRY };

  write_t: record
    victim: boolean;
    addr: addr_t;
    line: line_t;
    data: array [0..1] of value_t;
  end;

  request_t: record
    kind: request_kind_t;
    addr: addr_t;
    data: array [0..1] of value_t;
  end;

var
  granted: count_t;

  frame_line: line_t;
  frame_dirty: boolean;
  frame_data: array [0..1] of value_t;

  queue: array [queue_index_t] of write_t;
  queue_used: queue_count_t;
  wb_used: wb_t;
  victim_busy: boolean;
  own_victim: boolean;
  held_victim: write_t;

  op_state: op_state_t;
  op_port: port_t;
  op_kind: kind_t;
  op_addr: addr_t;
  op_value: value_t;
  op_expect: value_t;

  outstanding: array [out_index_t] of request_t;
  outstanding_used: out_count_t;
  writes_expected: out_count_t;

  memory: array [addr_t] of value_t;
  ref: array [addr_t] of value_t;

function line_of(a: addr_t): line_t;
begin
  if a = L0 | a = L1 then return LINE_L; end;
  if a = X0 then return LINE_X; end;
  return NO_LINE;
end;

function dw_of(a: addr_t): 0..1;
begin
  return a = L1 ? 1 : 0;
end;

function first_addr(l: line_t): addr_t;
begin
  return l = LINE_L ? L0 : X0;
end;

function quiescent(): boolean;
begin
  return op_state = OP_IDLE & queue_used = 0 & outstanding_used = 0 & !victim_busy;
end;

function architectural(a: addr_t): value_t;
begin
  if a != UC & frame_line = line_of(a) then return frame_data[dw_of(a)]; end;
  return memory[a];
end;

procedure clear_op();
begin
  op_state := OP_IDLE;
  undefine op_port;
  undefine op_kind;
  undefine op_addr;
  undefine op_value;
  undefine op_expect;
end;

procedure return_load(data: value_t);
begin
  assert data = op_expect "load data differs from the last store before it in grant order";
end;

procedure enqueue(w: write_t);
begin
  assert queue_used < QUEUE "write queue overflow";
  queue[queue_used] := w;
  queue_used := queue_used + 1;
end;

procedure post(a: addr_t; v: value_t);
var w: write_t;
begin
  undefine w;
  w.victim := false;
  w.addr := a;
  w.line := line_of(a);
  w.data[0] := v;
  enqueue(w);
  wb_used := wb_used + 1;
end;

-- Read the frame's dirty line into the victim buffer and free the frame
procedure evict();
var w: write_t;
begin
  if frame_line != NO_LINE & frame_dirty then
    undefine w;
    w.victim := true;
    w.line := frame_line;
    w.addr := first_addr(frame_line);
    w.data[0] := frame_data[0];
    if frame_line = LINE_L then w.data[1] := frame_data[1]; end;
    victim_busy := true;
    if VICTIM_OUTSIDE_QUEUE then
      held_victim := w;
    else
      enqueue(w);
    end;
    own_victim := true;
  end;
  frame_line := NO_LINE;
  frame_dirty := false;
  undefine frame_data;
end;

procedure pop_queue();
begin
  for i: queue_index_t do
    if i < queue_used - 1 then queue[i] := queue[i + 1]; end;
  end;
  queue_used := queue_used - 1;
  undefine queue[queue_used];
end;

procedure send(r: request_t);
begin
  outstanding[outstanding_used] := r;
  outstanding_used := outstanding_used + 1;
end;

-- A read may leave once every earlier write has been accepted, except the miss's own victim
function read_may_leave(): boolean;
begin
  if VICTIM_OUTSIDE_QUEUE then return queue_used = 0; end;
  return queue_used = 0 | (queue_used = 1 & own_victim & queue[0].victim);
end;

ruleset start_line: line_t; start_dirty: boolean do
  startstate "reset"
  begin
    granted := 0;
    frame_line := start_line;
    frame_dirty := start_line != NO_LINE & start_dirty;
    undefine frame_data;
    if start_line != NO_LINE then
      frame_data[0] := 0;
      if start_line = LINE_L then frame_data[1] := 0; end;
    end;
    undefine queue;
    queue_used := 0;
    wb_used := 0;
    victim_busy := false;
    own_victim := false;
    undefine held_victim;
    clear_op();
    undefine outstanding;
    outstanding_used := 0;
    writes_expected := 0;
    for a: addr_t do
      memory[a] := 0;
      ref[a] := 0;
    end;
  end;
end;

-- Accesses in grant order
ruleset p: port_t; k: kind_t; a: addr_t do
  rule "grant"
    op_state = OP_IDLE & granted < ACCESSES
  ==>
  var v: value_t;
  begin
    granted := granted + 1;
    v := granted;

    if k = LOAD then
      if a != UC & frame_line = line_of(a) then
        assert frame_data[dw_of(a)] = ref[a] "load hit differs from the last store before it in grant order";
      else
        op_port := p;
        op_kind := LOAD;
        op_addr := a;
        op_expect := ref[a];
        if exists i: queue_index_t do i < queue_used & !queue[i].victim & line_of(queue[i].addr) = line_of(a) endexists then
          cover "load miss behind a posted store to its line" true;
        end;
        if a = UC then
          op_state := WAIT_WRITES;
        elsif victim_busy & frame_line != NO_LINE & frame_dirty then
          cover "miss waits for the victim buffer" true;
          op_state := WAIT_VICTIM_BUFFER;
        else
          evict();
          op_state := WAIT_WRITES;
        end;
      end;
    else
      ref[a] := v;
      if a != UC & frame_line = line_of(a) then
        frame_data[dw_of(a)] := v;
        frame_dirty := true;
      elsif wb_used < WB_ENTRIES then
        if exists i: queue_index_t do i < queue_used & queue[i].victim & queue[i].line = line_of(a) endexists then
          cover "store to an evicted line posts behind its victim" true;
        end;
        post(a, v);
      else
        op_port := p;
        op_kind := STORE;
        op_addr := a;
        op_value := v;
        op_state := WAIT_ENTRY;
        cover "store waits for a write-buffer entry" true;
      end;
    end;
  end;
end;

rule "victim buffer frees for a waiting miss"
  op_state = WAIT_VICTIM_BUFFER & !victim_busy
==>
begin
  evict();
  op_state := WAIT_WRITES;
end;

rule "store waiting for an entry posts"
  op_state = WAIT_ENTRY & wb_used < WB_ENTRIES
==>
begin
  post(op_addr, op_value);
  clear_op();
end;

-- Requests, accepted by the shared memory in the order they leave
rule "read leaves"
  op_state = WAIT_WRITES & read_may_leave() & outstanding_used < OUTSTANDING
==>
var r: request_t;
begin
  undefine r;
  r.addr := op_addr;
  if op_addr = UC then
    r.kind := READ_DW;
    r.data[0] := memory[UC];
  else
    r.kind := READ_LINE;
    r.data[0] := memory[first_addr(line_of(op_addr))];
    if line_of(op_addr) = LINE_L then r.data[1] := memory[L1]; end;
  end;
  if own_victim then
    cover "fill leaves ahead of its own victim" true;
  end;
  send(r);
  own_victim := false;
  op_state := WAIT_READ;
end;

rule "write leaves"
  queue_used > 0 & outstanding_used < OUTSTANDING &
  !(own_victim & queue[0].victim & op_state != OP_IDLE)
==>
var r: request_t;
begin
  if op_state = WAIT_WRITES then
    cover "read waits for an earlier write" true;
  end;
  undefine r;
  r.addr := queue[0].addr;
  if queue[0].victim then
    r.kind := WRITE_LINE;
    memory[queue[0].addr] := queue[0].data[0];
    if queue[0].line = LINE_L then memory[L1] := queue[0].data[1]; end;
    victim_busy := false;
  else
    r.kind := WRITE_DW;
    memory[queue[0].addr] := queue[0].data[0];
    wb_used := wb_used - 1;
  end;
  send(r);
  writes_expected := writes_expected + 1;
  pop_queue();
end;

rule "victim leaves outside the queue"
  VICTIM_OUTSIDE_QUEUE & victim_busy & queue_used = 0 & op_state != WAIT_WRITES &
  outstanding_used < OUTSTANDING
==>
var r: request_t;
begin
  undefine r;
  r.kind := WRITE_LINE;
  r.addr := held_victim.addr;
  memory[held_victim.addr] := held_victim.data[0];
  if held_victim.line = LINE_L then memory[L1] := held_victim.data[1]; end;
  send(r);
  writes_expected := writes_expected + 1;
  victim_busy := false;
  own_victim := false;
  undefine held_victim;
end;

-- Responses, in request order
rule "response"
  outstanding_used > 0
==>
var r: request_t;
begin
  if outstanding_used = OUTSTANDING then
    cover "requests reach the outstanding limit" true;
  end;
  r := outstanding[0];
  for i: out_index_t do
    if i < outstanding_used - 1 then outstanding[i] := outstanding[i + 1]; end;
  end;
  outstanding_used := outstanding_used - 1;
  undefine outstanding[outstanding_used];

  switch r.kind
  case READ_LINE:
    assert op_state = WAIT_READ & op_addr != UC & line_of(r.addr) = line_of(op_addr)
      "unexpected fill response";
    frame_line := line_of(r.addr);
    frame_dirty := false;
    frame_data := r.data;
    return_load(r.data[dw_of(op_addr)]);
    clear_op();
  case READ_DW:
    assert op_state = WAIT_READ & op_addr = UC & r.addr = UC "unexpected read doubleword response";
    return_load(r.data[0]);
    clear_op();
  else
    assert writes_expected > 0 "unexpected write response";
    writes_expected := writes_expected - 1;
  end;
end;

rule "idle"
  quiescent()
==>
begin
end;

invariant "memory holds the last store in grant order when idle"
  quiescent() -> forall a: addr_t do architectural(a) = ref[a] endforall;

invariant "a write-buffer entry for every posted store"
  wb_used = (queue_used - ((!VICTIM_OUTSIDE_QUEUE & victim_busy) ? 1 : 0));

liveness "every granted access completes"
  quiescent();
