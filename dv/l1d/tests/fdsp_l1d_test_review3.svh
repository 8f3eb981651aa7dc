// Third review cases

// Model contents of a doubleword, which must be fully known
function automatic logic [63:0] known_dword(logic [31:0] byte_addr);
  access_t access;
  cell_t slot;
  access = '{PORT_A, 1'b0, byte_addr[31:3], 8'hFF, 64'h0, this_cycle()};
  slot = model.peek(access);
  directed_check(slot.known === 8'hFF && slot.has_alt == 0,
                 $sformatf("the model does not know the doubleword at %h", byte_addr));
  return slot.value;
endfunction

// Load data returned on a port between two cycles, oldest first
function automatic void load_returns(int port, longint first, longint last, ref longint cycles[$],
                                     ref logic [63:0] values[$]);
  cycles.delete();
  values.delete();
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.rvalid[port] === 1'b1) begin
      cycles.push_back(at);
      values.push_back(now.rdata[port]);
    end
  end
endfunction

// Load of one port and store of the other to one doubleword, both granted in one cycle
task automatic pair_case(string label, int load_port, logic [31:0] target, logic [7:0] store_be);
  longint t;
  int store_port;
  logic [63:0] old_value;
  logic [63:0] new_value;
  logic [63:0] data;
  longint cycles[$];
  logic [63:0] values[$];
  store_port = 1 - load_port;
  old_value = known_dword(target);

  // Change a byte in each half, so that a torn doubleword differs from both outcomes
  data = ~old_value;
  new_value = (old_value & ~byte_mask(store_be)) | (data & byte_mask(store_be));

  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] %s: port %s loads and port %s stores bytes %b of %h in cycle %0d", test_name,
           label, port_name(load_port), port_name(store_port), store_be, target, t);
  if (load_port == PORT_A) begin
    load(PORT_A, target);
    store(PORT_B, target, data, store_be);
  end else begin
    store(PORT_A, target, data, store_be);
    load(PORT_B, target);
  end
  drain();
  expect_grant(PORT_A, t, load_port != PORT_A, target);
  expect_grant(PORT_B, t, load_port != PORT_B, target);

  // The load sees the store entirely or not at all
  load_returns(load_port, t, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 1, $sformatf("%s: port %s returned %0d doublewords for one load",
                                               label, port_name(load_port), cycles.size()));
  if (cycles.size() == 1) begin
    directed_check(values[0] === old_value || values[0] === new_value,
                   $sformatf("%s: port %s returned %h in cycle %0d, expected the old %h or the new %h",
                             label, port_name(load_port), values[0], cycles[0], old_value, new_value));
    print_figure({label, ", port ", port_name(load_port), " load saw"},
                 values[0] === old_value ? "old doubleword" :
                 values[0] === new_value ? "new doubleword" : "neither");
  end

  // Both ports read the stored doubleword back
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, target);
  load(PORT_B, target);
  drain();
  expect_rdata(PORT_A, t, new_value, {label, ", A's read back"});
  expect_rdata(PORT_B, t, new_value, {label, ", B's read back"});
endtask

// Each port assignment with whole, straddling and two-byte stores
task automatic pair_cases(string label, logic [31:0] targets[$]);
  logic [7:0] enables[3] = '{8'hFF, 8'h3C, 8'h81};
  foreach (targets[index]) begin
    pair_case({label, ", A loads"}, PORT_A, targets[index], enables[index % 3]);
    pair_case({label, ", B loads"}, PORT_B, targets[index], enables[(index + 1) % 3]);
  end
endtask

task automatic test_review3_pair_sram();
  logic [31:0] targets[$];
  set_port_rates(100, 100);

  // Doublewords in banks 0, 3 and 7, written first
  targets = '{sram_addr(8), sram_addr(19), sram_addr(47)};
  foreach (targets[index]) store(PORT_A, targets[index], rng.next64());
  drain();
  pair_cases("SRAM part", targets);
endtask

task automatic test_review3_pair_hit();
  logic [31:0] targets[$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Two lines of one set, so that the pairs hit in way 0 and in way 1
  load(PORT_A, external_addr(CACHED_REGION, 0, 5, 0));
  drain();
  load(PORT_A, external_addr(CACHED_REGION, 1, 5, 0));
  drain();
  targets = '{external_addr(CACHED_REGION, 0, 5, 2), external_addr(CACHED_REGION, 1, 5, 6),
              external_addr(CACHED_REGION, 0, 5, 7)};
  directed_check(line_way(targets[0]) == 0 && line_way(targets[1]) == 1,
                 $sformatf("set-up failed: the lines are in ways %0d and %0d, not 0 and 1",
                           line_way(targets[0]), line_way(targets[1])));
  pair_cases("cache hit", targets);
endtask

task automatic test_review3_pair_posted();
  logic [31:0] uncached_targets[$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Never cacheable: the store is posted and the load is uncached
  uncached_targets = '{external_addr(UNCACHED_REGION, 0, 9, 1), external_addr(UNCACHED_REGION, 1, 9, 4),
                       external_addr(UNCACHED_REGION, 0, 10, 6)};
  pair_cases("posted store, uncached load", uncached_targets);

  // Cacheable lines not in the cache: the store misses and is posted, and the load misses
  for (int index = 0; index < 6; index++) begin
    logic [31:0] target;
    target = external_addr(CACHED_REGION, 2, 12 + index, index);
    directed_check(line_way(target) < 0, $sformatf("set-up failed: the line of %h is cached", target));
    if (index % 2 == 0) pair_case("posted store, missed load, A loads", PORT_A, target, 8'hFF);
    else pair_case("posted store, missed load, B loads", PORT_B, target, 8'h3C);
  end
endtask

// Random pairs of a load and a store of one doubleword on the two ports, in step when the
// ports are free
task automatic test_review3_pair_random();
  int first_count;
  set_port_rates(100, 100);
  cache_on(SIZE_8K);
  for (int line_index = 0; line_index < 4; line_index++)
    load(PORT_A, external_addr(CACHED_REGION, 0, line_index, 0));
  drain();
  first_count = model.pair_loads;
  for (int phase = 0; phase < 3; phase++) begin
    $display("[%s] phase %0d: %s", test_name, phase,
             phase == 0 ? "SRAM part" : phase == 1 ? "cache hits" : "posted stores and uncached loads");
    for (int step = 0; step < 200; step++) begin
      logic [31:0] target;
      int load_port;
      case (phase)
        0: target = sram_addr(rng.range(0, 31));
        1: target = external_addr(CACHED_REGION, 0, rng.range(0, 3), rng.range(0, 7));
        default: target = external_addr(UNCACHED_REGION, 0, rng.range(0, 3), rng.range(0, 7));
      endcase

      // Start each pair with both ports free, so that most are granted in one cycle
      if (step % 4 == 0) wait_ports();
      load_port = rng.range(0, 1);
      load(load_port, target, random_be());
      store(1 - load_port, target, rng.next64(), random_be());
    end
    drain();
  end
  print_figure("loads beside a same-cycle store of their doubleword",
               $sformatf("%0d", model.pair_loads - first_count));
  directed_check(model.pair_loads - first_count >= 100,
                 $sformatf("only %0d loads met a store of their doubleword in one cycle",
                           model.pair_loads - first_count));
endtask

// Write error and protection faults recorded at one edge. The write's response is held back and
// let go in the cycle before the faulting accesses are granted, so that its last beat is accepted
// in their grant cycle and the error is recorded at the end of their M1.
task automatic fault_edge_case(string label, int index, int store_port, bit fault_a, bit fault_b,
                               bit fault_stores);
  longint t;
  longint start;
  logic [31:0] posted;
  logic [31:0] denied[PORTS];
  logic [63:0] expected_record;
  longint ends[$];
  posted = external_addr(UNCACHED_REGION, 1, index, index % 8);
  denied[PORT_A] = sram_addr(2 * index);
  denied[PORT_B] = sram_addr(2 * index + 1);

  // Start from an empty record
  clear_faults(PORT_A);
  drain();
  idle(8);
  directed_check(!model.fault_valid && !model.record_unknown && l1d_fault === 1'b0,
                 $sformatf("%s: the record is not empty before the case", label));

  // Post the failing write and keep its response back
  $display("[%s] %s: port %s posts %h, its write fails", test_name, label, port_name(store_port), posted);
  u_shm.hold_responses = 1'b1;
  change_errors(0, 100);
  store(store_port, posted, rng.next64());
  wait_ports();
  start = this_cycle();
  while (u_shm.responses.size() == 0 && this_cycle() - start < 100) @(negedge clk);
  directed_check(u_shm.responses.size() == 1,
                 $sformatf("%s: %0d responses waiting, expected the write's", label, u_shm.responses.size()));
  change_errors(0, 0);
  idle(4);

  // Let the response go and grant the faulting accesses in its cycle
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] %s: response%s%s%s%s in cycle %0d", test_name, label, fault_a || fault_b ? " and " : " alone",
           fault_a ? "A's denied access" : "", fault_a && fault_b ? " and " : "",
           fault_b ? "B's denied access" : "", fault_a || fault_b ? " granted" : "", t);
  for (int port = 0; port < PORTS; port++) begin
    if (port == PORT_A ? !fault_a : !fault_b) continue;
    if (fault_stores) store(port, denied[port], rng.next64());
    else load(port, denied[port]);
  end
  u_shm.hold_responses = 1'b0;
  drain();

  // The sequence must be the intended one
  response_ends(t - 1, t + 1, ends);
  directed_check(ends.size() == 1 && ends[0] == t,
                 $sformatf("sequence not reached: %s: the write's response ended in cycle %0d, expected %0d",
                           label, ends.size() > 0 ? ends[0] : -1, t));
  if (fault_a) expect_grant(PORT_A, t, fault_stores, denied[PORT_A]);
  if (fault_b) expect_grant(PORT_B, t, fault_stores, denied[PORT_B]);

  // l1d_fault rises in the cycle after the edge that ends the faults' M1
  directed_check(port_trace_at(t + 1).fault === 1'b0 && port_trace_at(t + 2).fault === 1'b1,
                 $sformatf("%s: l1d_fault %b%b in cycles %0d and %0d, expected 01", label,
                           port_trace_at(t + 1).fault, port_trace_at(t + 2).fault, t + 1, t + 2));

  // The bus error is taken first and fills the record, and the port faults set overflow
  expected_record = {20'b0, 4'd0, CAUSE_WRITE_ERROR, 1'b1, 1'(store_port), 1'(fault_a || fault_b), 1'b1,
                     posted[31:3], 3'b0};
  @(negedge clk);
  t = this_cycle() + 1;
  read_faults(PORT_A);
  drain();
  expect_rdata(PORT_A, t, expected_record, {label, ", record"});
  clear_record_checked(PORT_A);
endtask

task automatic test_review3_fault_edge();
  int index;
  set_port_rates(100, 100);
  set_memory(100, 1, 0);

  // Region 3 denies every access to the first 4 KB of the SRAM part
  set_region(PORT_A, 3, RAM_BASE, RAM_BASE, 1'b1, 1'b0, 1'b0);
  drain();

  // The write error alone, then with each port's fault and with both
  index = 0;
  for (int store_port = 0; store_port < PORTS; store_port++) begin
    for (int faults = 0; faults < 4; faults++) begin
      string label;
      label = $sformatf("write of %s with %s", port_name(store_port),
                        faults == 0 ? "no port fault" : faults == 1 ? "A's fault" :
                        faults == 2 ? "B's fault" : "faults of A and B");
      fault_edge_case(label, index, store_port, faults[0], faults[1], index % 2 == 1);
      index++;
    end
  end
  set_memory(70, 6, 2);
endtask

// Claim edges of the accesses granted between two cycles, replayed from the port trace under the
// claim rule. Gives each conflict's edge and the losing port, and for each cycle the ports whose
// grant the rule holds low.
typedef struct {
  longint claim_edge;
  int     loser;
} conflict_t;

function automatic void replay_claims(longint first, longint last, ref conflict_t conflicts[$],
                                      ref logic [1:0] rule_low[longint]);
  claim_t queue[$];
  conflicts.delete();
  rule_low.delete();
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    int order[$];
    logic [7:0] taken;
    now = port_trace_at(at);

    // Grants of this cycle
    for (int port = 0; port < PORTS; port++) begin
      if (now.req[port] && now.gnt[port] === 1'b1) begin
        claim_t entry;
        entry.port = port;
        entry.we = now.we[port];
        entry.addr = now.addr[port];
        entry.banks = claim_banks(now.addr[port]);
        entry.granted = at;
        entry.claim_cycle = now.we[port] ? at + 1 : at;
        entry.losses = 0;
        queue.push_back(entry);
      end
    end

    // Settle the edge that ends this cycle, oldest first
    for (int index = 0; index < queue.size(); index++) if (queue[index].claim_cycle == at) order.push_back(index);
    order.sort() with (queue[item].granted * 2 + queue[item].port);
    taken = '0;
    foreach (order[position]) begin
      if ((queue[order[position]].banks & taken) == 0) begin
        queue[order[position]].claim_cycle = -1;
      end else begin
        queue[order[position]].claim_cycle = at + 1;
        queue[order[position]].losses++;
        conflicts.push_back('{at, queue[order[position]].port});
      end
      taken |= queue[order[position]].banks;
    end
    for (int index = queue.size() - 1; index >= 0; index--) if (queue[index].claim_cycle < 0) queue.delete(index);
    foreach (queue[index]) begin
      if (queue[index].losses == 0) continue;
      if (!rule_low.exists(at + 1)) rule_low[at+1] = 2'b00;
      rule_low[at+1][queue[index].port] = 1'b1;
    end
  end
endfunction

// Low-grant cycles of each port after each conflict, up to the next conflict edge
function automatic void conflict_figures(string label, longint first, longint last);
  conflict_t conflicts[$];
  logic [1:0] rule_low[longint];
  int shapes[string];
  int matched;
  int groups;
  int outside[PORTS];
  bit counted[longint];
  replay_claims(first, last, conflicts, rule_low);
  matched = 0;
  groups = 0;
  outside = '{0, 0};
  for (int index = 0; index < conflicts.size(); index++) begin
    longint claim_edge;
    longint window_end;
    int seen_low[PORTS];
    int rule_count[PORTS];
    string shape;
    claim_edge = conflicts[index].claim_edge;
    if (index > 0 && conflicts[index-1].claim_edge == claim_edge) continue;

    // Window from the cycle after the edge to the next conflict edge, at most eight cycles
    window_end = claim_edge + 8;
    for (int next = index + 1; next < conflicts.size(); next++)
      if (conflicts[next].claim_edge != claim_edge) begin
        if (conflicts[next].claim_edge < window_end) window_end = conflicts[next].claim_edge;
        break;
      end
    if (window_end > last) window_end = last;
    seen_low = '{0, 0};
    rule_count = '{0, 0};
    for (longint at = claim_edge + 1; at <= window_end; at++) begin
      counted[at] = 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        if (port_trace_at(at).gnt[port] !== 1'b1) seen_low[port]++;
        if (rule_low.exists(at) && rule_low[at][port]) rule_count[port]++;
      end
    end
    groups++;
    if (seen_low[PORT_A] == rule_count[PORT_A] && seen_low[PORT_B] == rule_count[PORT_B]) matched++;
    shape = $sformatf("A %0d, B %0d", seen_low[PORT_A], seen_low[PORT_B]);
    if (shapes.exists(shape)) shapes[shape]++;
    else shapes[shape] = 1;
  end

  // Low grants that follow no conflict
  for (longint at = first; at <= last; at++) begin
    if (counted.exists(at)) continue;
    for (int port = 0; port < PORTS; port++) if (port_trace_at(at).gnt[port] !== 1'b1) outside[port]++;
  end

  print_figure({label, ", conflict edges"}, $sformatf("%0d with %0d losing claims", groups, conflicts.size()));
  foreach (shapes[shape])
    print_figure({label, ", low-grant cycles after a conflict, ", shape}, $sformatf("%0d conflicts", shapes[shape]));
  print_figure({label, ", conflicts whose low-grant cycles match the claim rule"},
               $sformatf("%0d of %0d", matched, groups));
  print_figure({label, ", low-grant cycles after no conflict"},
               $sformatf("A %0d, B %0d", outside[PORT_A], outside[PORT_B]));
  directed_check(groups > 0, $sformatf("%s: the ports met on no bank", label));
  directed_check(matched == groups,
                 $sformatf("%s: %0d of %0d conflicts delayed more than the younger access by one cycle",
                           label, groups - matched, groups));
  directed_check(outside[PORT_A] == 0 && outside[PORT_B] == 0,
                 $sformatf("%s: grants low in %0d cycles on A and %0d on B after no conflict", label,
                           outside[PORT_A], outside[PORT_B]));
endfunction

// Lines of the conflict draws: lines 0 to 3 of tags 0 and 1, one set each, both ways. The SRAM
// draw maps them to doublewords in the same banks.
localparam int HIT_LINES = 4;

function automatic logic [31:0] hit_addr(bit sram_part, int tag_index, int line_index, int dword);
  if (sram_part) return sram_addr(64 * tag_index + 8 * line_index + dword);
  return external_addr(CACHED_REGION, tag_index, line_index, dword);
endfunction

// Both ports drawn to meet on bank pairs and sets, under the claim rule
task automatic conflict_draw(string name, bit sram_part);
  int misses;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Make every line valid, or give the SRAM doublewords known values
  for (int tag_index = 0; tag_index < 2; tag_index++)
    for (int line_index = 0; line_index < HIT_LINES; line_index++) begin
      if (sram_part)
        for (int dword = 0; dword < 8; dword++)
          store(PORT_A, hit_addr(sram_part, tag_index, line_index, dword), rng.next64());
      else load(PORT_A, hit_addr(sram_part, tag_index, line_index, 0));
      drain();
    end
  if (!sram_part)
    for (int tag_index = 0; tag_index < 2; tag_index++)
      for (int line_index = 0; line_index < HIT_LINES; line_index++)
        directed_check(line_way(hit_addr(sram_part, tag_index, line_index, 0)) >= 0,
                       $sformatf("set-up failed: line %h is not cached",
                                 hit_addr(sram_part, tag_index, line_index, 0)));
  misses = model.misses;

  for (int phase = 0; phase < 4; phase++) begin
    string label;
    longint first;
    int store_percent;
    store_percent = phase == 3 ? 70 : 40;
    case (phase)
      0: set_port_rates(100, 100);
      1: set_port_rates(100, 70);
      2: set_port_rates(70, 100);
      default: set_port_rates(100, 100);
    endcase
    label = $sformatf("%s, phase %0d", name, phase);
    $display("[%s] %s: rates %0d%% and %0d%%, %0d%% stores", test_name, label, u_port_a.rate_percent,
             u_port_b.rate_percent, store_percent);
    timing_start(label);
    first = this_cycle();
    for (int step = 0; step < 300; step++) begin
      int line_a;
      int line_b;
      int dword_a;
      int dword_b;
      line_a = rng.range(0, HIT_LINES - 1);
      dword_a = rng.range(0, 7);

      // Half of B's accesses in A's set, and most in A's bank pair
      line_b = rng.chance(50) ? line_a : rng.range(0, HIT_LINES - 1);
      dword_b = rng.chance(60) ? (dword_a ^ (4 * rng.range(0, 1))) : rng.range(0, 7);
      if (rng.chance(store_percent))
        store(PORT_A, hit_addr(sram_part, rng.range(0, 1), line_a, dword_a), rng.next64(), random_be());
      else load(PORT_A, hit_addr(sram_part, rng.range(0, 1), line_a, dword_a), random_be());
      if (rng.chance(store_percent))
        store(PORT_B, hit_addr(sram_part, rng.range(0, 1), line_b, dword_b), rng.next64(), random_be());
      else load(PORT_B, hit_addr(sram_part, rng.range(0, 1), line_b, dword_b), random_be());
    end
    timing_stop();
    timing_figures(label);
    conflict_figures(label, first, this_cycle() - 1);
    drain();
    directed_check(model.misses == misses,
                   $sformatf("%s: %0d misses, the draw must only hit", label, model.misses - misses));
  end

  // Read every doubleword back
  set_port_rates(100, 100);
  for (int tag_index = 0; tag_index < 2; tag_index++)
    for (int line_index = 0; line_index < HIT_LINES; line_index++)
      for (int dword = 0; dword < 8; dword++) load(dword % 2, hit_addr(sram_part, tag_index, line_index, dword));
  drain();
endtask

task automatic test_review3_hit_conflict();
  conflict_draw("hit conflicts", 1'b0);
endtask

// The same draw in the SRAM part, where the claim rule is met
task automatic test_review3_sram_conflict();
  conflict_draw("SRAM conflicts", 1'b1);
endtask

// Denied accesses of both ports granted in one cycle. Port B's access is cancelled in M1 and runs
// again, so only port B may lose grant cycles, and its fault sets the overflow bit.
task automatic fault_pair_case(string label, int index, bit stores);
  longint t;
  logic [31:0] denied[PORTS];
  logic [63:0] expected_record;
  denied[PORT_A] = sram_addr(2 * index);
  denied[PORT_B] = sram_addr(2 * index + 1);
  clear_faults(PORT_A);
  drain();
  idle(8);

  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] %s: denied %ss of A and B granted in cycle %0d", test_name, label,
           stores ? "store" : "load", t);
  for (int port = 0; port < PORTS; port++) begin
    if (stores) store(port, denied[port], rng.next64());
    else load(port, denied[port]);
  end
  drain();
  expect_grant(PORT_A, t, stores, denied[PORT_A]);
  expect_grant(PORT_B, t, stores, denied[PORT_B]);

  // Port A holds nothing, so its grant stays high
  for (longint at = t; at <= t + 6; at++)
    directed_check(port_trace_at(at).gnt[PORT_A] === 1'b1,
                   $sformatf("%s: port A grant is %b in cycle %0d with no access of A held", label,
                             port_trace_at(at).gnt[PORT_A], at));
  directed_check(port_trace_at(t + 1).fault === 1'b0 && port_trace_at(t + 2).fault === 1'b1,
                 $sformatf("%s: l1d_fault %b%b in cycles %0d and %0d, expected 01", label,
                           port_trace_at(t + 1).fault, port_trace_at(t + 2).fault, t + 1, t + 2));

  // A's fault fills the record and B's sets overflow
  expected_record = {20'b0, 4'd3, stores ? CAUSE_WRITE_DENIED : CAUSE_READ_DENIED, stores, 1'b0, 1'b1, 1'b1,
                     denied[PORT_A][31:3], 3'b0};
  @(negedge clk);
  t = this_cycle() + 1;
  read_faults(PORT_A);
  drain();
  expect_rdata(PORT_A, t, expected_record, {label, ", record"});
  clear_record_checked(PORT_A);
endtask

task automatic test_review3_fault_pair();
  set_port_rates(100, 100);

  // Region 3 denies every access to the first 4 KB of the SRAM part
  set_region(PORT_A, 3, RAM_BASE, RAM_BASE, 1'b1, 1'b0, 1'b0);
  drain();
  fault_pair_case("loads", 0, 1'b0);
  fault_pair_case("stores", 1, 1'b1);
endtask

// Fault record read granted at an offset from the cycle in which a failed write's response ends.
// The error is recorded at the end of the cycle after that, and a register read samples the
// record in its M1, so only a read granted after the response's cycle sees the error.
task automatic record_read_case(int index, int offset, inout logic [63:0] fields);
  longint response_cycle;
  longint read_cycle;
  longint start;
  logic [31:0] posted;
  logic [63:0] expected_record;
  logic [63:0] error_record;
  longint ends[$];
  posted = external_addr(UNCACHED_REGION, 1, 20 + index, index % 8);
  error_record = {20'b0, 4'd0, CAUSE_WRITE_ERROR, 1'b1, 1'b1, 1'b0, 1'b1, posted[31:3], 3'b0};

  // Start from an empty record
  clear_faults(PORT_A);
  drain();
  idle(8);

  // Post the failing write and keep its response back
  u_shm.hold_responses = 1'b1;
  change_errors(0, 100);
  store(PORT_B, posted, rng.next64());
  wait_ports();
  start = this_cycle();
  while (u_shm.responses.size() == 0 && this_cycle() - start < 100) @(negedge clk);
  directed_check(u_shm.responses.size() == 1,
                 $sformatf("read %0d cycles from the response: %0d responses waiting, expected the write's",
                           offset, u_shm.responses.size()));
  change_errors(0, 0);
  idle(4);

  // Let the response go and request the read, each in the cycle before its own
  @(negedge clk);
  response_cycle = this_cycle() + 3;
  read_cycle = response_cycle + offset;
  $display("[%s] response ends in cycle %0d, record read granted in %0d", test_name, response_cycle,
           read_cycle);
  for (longint at = response_cycle - 2; at <= response_cycle + 3; at++) begin
    wait_until_cycle(at - 1);
    if (at == response_cycle) u_shm.hold_responses = 1'b0;
    if (at == read_cycle) read_faults(PORT_A);
  end
  drain();

  // The sequence must be the intended one
  response_ends(response_cycle - 1, response_cycle + 1, ends);
  directed_check(ends.size() == 1 && ends[0] == response_cycle,
                 $sformatf("sequence not reached: the write's response ended in cycle %0d, expected %0d",
                           ends.size() > 0 ? ends[0] : -1, response_cycle));
  expect_grant(PORT_A, read_cycle, 1'b0, REG_BASE + {20'b0, REG_FAULT_ADDR});

  // An empty record keeps the fields of the last fault
  expected_record = offset >= 1 ? error_record : (fields & ~64'h0000_0003_0000_0000);
  expect_rdata(PORT_A, read_cycle, expected_record,
               $sformatf("record read %0d cycles from the response", offset));
  directed_check(port_trace_at(response_cycle + 1).fault === 1'b0 &&
                 port_trace_at(response_cycle + 2).fault === 1'b1,
                 $sformatf("l1d_fault %b%b in cycles %0d and %0d after the response in %0d, expected 01",
                           port_trace_at(response_cycle + 1).fault, port_trace_at(response_cycle + 2).fault,
                           response_cycle + 1, response_cycle + 2, response_cycle));
  fields = error_record;
  clear_record_checked(PORT_A);
endtask

task automatic test_review3_record_read();
  logic [63:0] fields;
  set_port_rates(100, 100);
  set_memory(100, 1, 0);
  fields = '0;
  for (int offset = -1; offset <= 2; offset++) record_read_case(offset + 1, offset, fields);
  set_memory(70, 6, 2);
endtask

// SRAM store granted a few cycles before the first edge with rst_n low. A store granted at that
// edge counts on neither side, one whose M1 ends there may or may not write, and one whose M1
// ended before it has written.
task automatic reset_store_case(int distance);
  longint granted;
  logic [31:0] target;
  logic [63:0] old_value;
  logic [63:0] new_value;
  longint cycles[$];
  logic [63:0] values[$];
  target = sram_addr(100 + distance);
  old_value = rng.next64();
  new_value = ~old_value;
  store(PORT_A, target, old_value);
  drain();

  @(negedge clk);
  granted = this_cycle() + 1;
  store(PORT_A, target, new_value);
  wait_until_cycle(granted + distance);
  $display("[%s] store granted in cycle %0d, rst_n low from the edge that ends %0d", test_name,
           granted, granted + distance);
  reset_here(2);
  load(PORT_A, target);
  drain();
  load_returns(PORT_A, granted + distance + 1, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 1, $sformatf("store %0d cycles before reset: %0d loads returned",
                                               distance, cycles.size()));
  if (cycles.size() != 1) return;
  print_figure($sformatf("store granted %0d cycles before reset, doubleword read after it", distance),
               values[0] === new_value ? "stored" : values[0] === old_value ? "old" : "neither");
  case (distance)
    0: directed_check(values[0] === old_value,
                      $sformatf("store granted at the reset edge: read %h, expected the old %h",
                                values[0], old_value));
    1: directed_check(values[0] === old_value || values[0] === new_value,
                      $sformatf("store whose M1 ends at the reset edge: read %h, expected the old %h or the stored %h",
                                values[0], old_value, new_value));
    default: directed_check(values[0] === new_value,
                            $sformatf("store %0d cycles before reset: read %h, expected the stored %h",
                                      distance, values[0], new_value));
  endcase
endtask

task automatic test_review3_reset_store();
  set_port_rates(100, 100);
  for (int distance = 0; distance <= 4; distance++) reset_store_case(distance);
endtask

// Cache rows read in the first cycles after a reset, which keep the bytes of their lines
task automatic test_review3_reset_rows();
  int set_index;
  logic [31:0] rows[$];
  logic [63:0] expected_values[$];
  longint first;
  longint cycles[$];
  logic [63:0] values[$];
  longint port_cycles[PORTS][$];
  logic [63:0] port_values[PORTS][$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  set_index = 3;

  // Both ways of one set, one of them dirty
  load(PORT_A, external_addr(CACHED_REGION, 0, set_index, 0));
  drain();
  load(PORT_A, external_addr(CACHED_REGION, 1, set_index, 0));
  drain();
  for (int dword = 0; dword < 8; dword += 3) store(PORT_B, external_addr(CACHED_REGION, 1, set_index, dword), rng.next64());
  drain();

  // Row of each line doubleword in the SRAM part after reset, with the model's line contents
  for (int way = 0; way < WAYS; way++) begin
    int row;
    row = ROWS - 2 * model.sets + way * model.sets + set_index;
    directed_check(model.valid[way][set_index], $sformatf("set-up failed: way %0d of set %0d is not valid", way, set_index));
    for (int dword = 0; dword < LINE_DWORDS; dword++) begin
      int bank;
      bank = way == 0 ? dword : dword ^ 4;
      directed_check(model.line[way][set_index][dword].known === 8'hFF,
                     $sformatf("the model does not know doubleword %0d of way %0d", dword, way));
      rows.push_back(RAM_BASE + 32'(row * 64 + bank * 8));
      expected_values.push_back(model.line[way][set_index][dword].value);
    end
  end

  // Reset with nothing in flight, then read the rows from the first cycle with both grants high
  reset_here(2);
  first = this_cycle() + 1;
  foreach (rows[index]) load(index % 2, rows[index]);
  drain();
  expect_grant(PORT_A, first, 1'b0, rows[0]);
  expect_grant(PORT_B, first, 1'b0, rows[1]);
  for (int port = 0; port < PORTS; port++) begin
    load_returns(port, first, this_cycle() - 1, cycles, values);
    port_cycles[port] = cycles;
    port_values[port] = values;
  end
  foreach (rows[index]) begin
    int port;
    int position;
    port = index % 2;
    position = index / 2;
    if (position >= port_values[port].size()) begin
      directed_check(1'b0, $sformatf("no data for the load of %h", rows[index]));
      continue;
    end
    directed_check(port_values[port][position] === expected_values[index],
                   $sformatf("row read %h in cycle %0d returned %h, the line held %h", rows[index],
                             port_cycles[port][position], port_values[port][position], expected_values[index]));
  end
endtask

// Run a case of this file by name, and say whether the name is one of them
task automatic run_review3_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "review3_pair_sram": test_review3_pair_sram();
    "review3_pair_hit": test_review3_pair_hit();
    "review3_pair_posted": test_review3_pair_posted();
    "review3_pair_random": test_review3_pair_random();
    "review3_fault_edge": test_review3_fault_edge();
    "review3_fault_pair": test_review3_fault_pair();
    "review3_hit_conflict": test_review3_hit_conflict();
    "review3_sram_conflict": test_review3_sram_conflict();
    "review3_record_read": test_review3_record_read();
    "review3_reset_store": test_review3_reset_store();
    "review3_reset_rows": test_review3_reset_rows();
    default: known = 1'b0;
  endcase
endtask
