// Corner cases of the controller

// Same-bank accesses of both ports in one cycle, and the three bank diagrams
task automatic test_corner_same_bank();
  longint t;
  logic [31:0] line;
  logic [31:0] posted;
  set_port_rates(100, 100);

  // Bank conflict diagram
  timing_start("bank conflict diagram");
  t = this_cycle() + 1;
  load(PORT_A, RAM_BASE + 32'h018);
  load(PORT_B, RAM_BASE + 32'h058);
  load(PORT_B, RAM_BASE + 32'h060);
  timing_stop();
  expect_grant(PORT_B, t + 2, 1'b0, RAM_BASE + 32'h060);
  directed_check(next_rvalid(PORT_A, t, t + 8) == t + 2 && next_rvalid(PORT_B, t, t + 8) == t + 3 &&
            next_rvalid(PORT_B, t + 4, t + 8) == t + 4,
        "bank conflict diagram: load data not in cycles 3, 4 and 5");

  // Store yielding diagram
  timing_start("store yielding diagram");
  t = this_cycle() + 1;
  store(PORT_A, RAM_BASE + 32'h018, rng.next64());
  store(PORT_B, RAM_BASE + 32'h058, rng.next64());
  load(PORT_A, RAM_BASE + 32'h020);
  load(PORT_B, RAM_BASE + 32'h058);
  timing_stop();
  expect_grant(PORT_B, t + 1, 1'b0, RAM_BASE + 32'h058);
  directed_check(port_trace_at(t + 2).gnt === 2'b01 && port_trace_at(t + 3).gnt === 2'b01 && port_trace_at(t + 4).gnt === 2'b11,
                 "store yielding diagram: grants not 01, 01, 11 in cycles 3 to 5");
  directed_check(next_rvalid(PORT_A, t, t + 8) == t + 3 && next_rvalid(PORT_B, t, t + 8) == t + 5,
                 "store yielding diagram: load data not in cycles 4 and 6");

  // Load hits diagram
  cache_on(SIZE_8K);
  load(PORT_A, external_addr(CACHED_REGION, 0, 1, 0));
  load(PORT_B, external_addr(CACHED_REGION, 0, 2, 1));
  drain();
  timing_start("load hits diagram");
  load(PORT_A, RAM_BASE + 32'h000);
  load(PORT_B, RAM_BASE + 32'h008);
  load(PORT_A, external_addr(CACHED_REGION, 0, 1, 0));
  load(PORT_B, external_addr(CACHED_REGION, 0, 2, 1));
  load(PORT_A, RAM_BASE + 32'h010);
  load(PORT_B, RAM_BASE + 32'h018);
  timing_stop();
  directed_check(timing_losses == 0 && timing_fast_loads == 6, "load hits diagram: a load waited");

  // Pairs of every kind in one bank, over doublewords written first, because a load that
  // takes effect before the store of its pair returns the old bytes
  $display("[%s] same-cycle pairs in one bank", test_name);
  line = external_addr(CACHED_REGION, 1, 3, 0);
  load(PORT_A, line);
  for (int index = 0; index < 42; index++) begin
    store(PORT_A, sram_addr(8 * index + 5), rng.next64());
    store(PORT_B, sram_addr(8 * index + 6), rng.next64());
  end
  store(PORT_B, sram_addr(77), rng.next64());
  drain();
  timing_start("same-bank pairs");
  for (int index = 0; index < 24; index++) begin
    logic [31:0] first;
    logic [31:0] second;
    case (index % 3)
      0: begin
        first = sram_addr(8 * rng.range(0, 40) + 5);
        second = rng.chance(50) ? first : sram_addr(8 * rng.range(0, 40) + 5);
      end
      1: begin
        first = line + 8 * rng.range(0, 7);
        second = rng.chance(50) ? first : {first[31:6], first[5:3] ^ 3'd4, 3'b0};
      end
      default: begin
        first = sram_addr(8 * rng.range(0, 40) + 6);
        second = first;
      end
    endcase
    if (index % 4 == 0) begin
      load(PORT_A, first);
      store(PORT_B, second, rng.next64(), random_be());
    end else if (index % 4 == 1) begin
      store(PORT_A, first, rng.next64(), random_be());
      load(PORT_B, second);
    end else begin
      load(PORT_A, first);
      load(PORT_B, second);
    end
    idle(3);
  end
  timing_stop();
  timing_figures("same-bank pairs");

  // Two stores to one doubleword in one cycle leave port B's bytes, so the pair is strict here
  $display("[%s] same-cycle stores to one doubleword: SRAM, cache hit, posted", test_name);
  posted = external_addr(UNCACHED_REGION, 0, 2, 3);
  wait_ports();
  model.free_pairs = 1'b0;
  store(PORT_A, sram_addr(77), rng.next64(), 8'h3C);
  store(PORT_B, sram_addr(77), rng.next64(), 8'h0F);
  idle(2);
  store(PORT_A, line + 16, rng.next64(), 8'hFF);
  store(PORT_B, line + 16, rng.next64(), 8'hF0);
  idle(2);
  store(PORT_A, posted, rng.next64(), 8'hFF);
  store(PORT_B, posted, rng.next64(), 8'h81);
  wait_ports();
  idle(2);
  model.free_pairs = !$test$plusargs("STRICT_PAIRS") ? 1'b1 : 1'b0;
  load(PORT_A, sram_addr(77));
  load(PORT_A, line + 16);
  load(PORT_A, posted);
  drain();
endtask

// A load of the doubleword that the other port stored one cycle before
task automatic load_after_store(string label, logic [31:0] byte_addr);
  longint t;
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_A, byte_addr, rng.next64(), random_be());
  load(PORT_A, sram_addr(2));
  @(negedge clk);
  load(PORT_B, byte_addr);
  store(PORT_B, byte_addr, rng.next64(), random_be());
  @(negedge clk);
  load(PORT_A, byte_addr);
  drain();
  expect_grant(PORT_A, t, 1'b1, byte_addr);
  expect_grant(PORT_B, t + 1, 1'b0, byte_addr);
  $display("[%s] %s at %h", test_name, label, byte_addr);
endtask

task automatic test_corner_load_after_store();
  set_port_rates(100, 100);
  load_after_store("SRAM part", sram_addr(44));
  load_after_store("SRAM part, bank of the other load", sram_addr(42));
  load_after_store("posted store and uncached load", external_addr(UNCACHED_REGION, 0, 1, 6));
  cache_on(SIZE_4K);
  load(PORT_A, external_addr(CACHED_REGION, 0, 4, 0));
  drain();
  load_after_store("cache hit", external_addr(CACHED_REGION, 0, 4, 2));
  load_after_store("store miss, then load miss", external_addr(CACHED_REGION, 1, 5, 6));
  set_memory(20, 8, 3);
  load_after_store("store miss and load miss, slow shared memory", external_addr(CACHED_REGION, 2, 6, 1));
endtask

// A miss and a store of the other port to its set in one cycle
task automatic miss_and_set_write(string label, int load_port, logic [31:0] missed,
                                  logic [31:0] written);
  longint t;
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  load(load_port, missed);
  store(1 - load_port, written, rng.next64(), random_be());
  drain();
  expect_grant(load_port, t, 1'b0, missed);
  expect_grant(1 - load_port, t, 1'b1, written);
  $display("[%s] %s: miss %h on %s, store %h on %s", test_name, label, missed, port_name(load_port),
           written, port_name(1 - load_port));
  load(PORT_A, written);
  load(PORT_B, missed);
  drain();
endtask

task automatic test_corner_miss_set_write();
  logic [31:0] way_lines[2];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  for (int round = 0; round < 4; round++) begin
    int set;
    int victim;
    logic [31:0] missed;

    // Both ways of one set valid, the older one dirty when the round asks
    way_lines[0] = external_addr(CACHED_REGION, 3 * round, 8 + round, 0);
    way_lines[1] = external_addr(CACHED_REGION, 3 * round + 1, 8 + round, 0);
    load(PORT_A, way_lines[0]);
    drain();
    load(PORT_A, way_lines[1]);
    drain();
    if (round >= 2) store(PORT_A, way_lines[0] + 24, rng.next64());
    load(PORT_A, way_lines[1] + 8);
    drain();
    set = line_set(way_lines[0]);
    victim = int'(model.lru[set]);
    directed_check(line_way(way_lines[0]) == victim, "set-up failed: the first line is not the LRU way");
    missed = external_addr(CACHED_REGION, 3 * round + 2, 8 + round, 3);

    // The store goes to the victim in even rounds and to the other way in odd ones, and the
    // missed load is the older access in the first two rounds
    miss_and_set_write(round % 2 == 0 ? "store to the victim" : "store to the other way",
                       round < 2 ? PORT_A : PORT_B, missed,
                       way_lines[round % 2] + 8 * (1 + round));
  end
endtask

// Misses on both ports, and a held miss meeting a new one in one M1
task automatic test_corner_both_miss();
  longint t;
  logic [31:0] held_miss;
  logic [31:0] new_miss;
  set_port_rates(100, 100);
  cache_on(SIZE_8K);
  both_miss_case("each port then loads the other's line", external_addr(CACHED_REGION, 0, 1, 6),
                 external_addr(CACHED_REGION, 0, 2, 7), external_addr(CACHED_REGION, 0, 2, 0),
                 external_addr(CACHED_REGION, 0, 1, 1), 2);

  // B's miss loses bank 2 in t and meets A's miss from t+1 in one M1, and runs first
  held_miss = external_addr(CACHED_REGION, 1, 3, 2);
  new_miss = external_addr(CACHED_REGION, 1, 4, 3);
  $display("[%s] held miss of B %h and new miss of A %h in one M1", test_name, held_miss, new_miss);
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, sram_addr(2));
  load(PORT_B, held_miss);
  @(negedge clk);
  load(PORT_A, new_miss);
  drain();
  expect_grant(PORT_B, t, 1'b0, held_miss);
  expect_grant(PORT_A, t + 1, 1'b0, new_miss);
  directed_check(first_stall(t, this_cycle() - 1, 1'b1) == t + 3,
                 $sformatf("l1d_stall rose in cycle %0d, expected %0d", first_stall(t, this_cycle() - 1, 1'b1), t + 3));
endtask

// Accesses granted right after a miss are held and run again
task automatic test_corner_replay();
  longint t;
  logic [31:0] line;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  for (int round = 0; round < 3; round++) begin
    line = external_addr(CACHED_REGION, round, 12 + round, 0);
    $display("[%s] round %0d: miss on %h with accesses behind it on both ports", test_name, round, line);
    drain();
    @(negedge clk);
    t = this_cycle() + 1;
    load(PORT_A, line + 8 * round);
    load(PORT_B, round == 0 ? line + 56 : sram_addr(9));
    store(PORT_A, line + 8 * (round + 1), rng.next64());
    store(PORT_B, round == 2 ? line + 8 * round : sram_addr(10), rng.next64(), random_be());
    load(PORT_A, line + 8 * (round + 1));
    load(PORT_B, line + 8 * round);
    drain();
    expect_grant(PORT_A, t, 1'b0, line + 8 * round);
    expect_grant(PORT_A, t + 1, 1'b1, line + 8 * (round + 1));
  end
endtask

// Write buffer full, and two stores posted at one edge with one entry free. The oldest write
// leaves its entry for the request register, so five writes fit before a store blocks.
task automatic test_corner_wbuf_full();
  longint t;
  logic [31:0] stores[7];
  set_port_rates(100, 100);
  for (int index = 0; index < 7; index++) stores[index] = external_addr(UNCACHED_REGION, 1, index, index);

  // Five posted stores fit, the sixth blocks
  $display("[%s] six posted stores with the shared memory accepting nothing", test_name);
  set_memory(0, 4, 1);
  for (int index = 0; index < WBUF_ENTRIES; index++) store(PORT_A, stores[index], rng.next64());
  wait_ports();
  idle(4);
  store(PORT_B, stores[4], rng.next64());
  wait_ports();
  idle(4);
  directed_check(stall_count(this_cycle() - 16, this_cycle() - 1) == 0,
                 "l1d_stall rose before four entries and the request register were taken");
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_A, stores[5], rng.next64());
  idle(12);
  directed_check(first_stall(t, this_cycle() - 1, 1'b1) == t + 2,
                 $sformatf("sixth posted store granted in cycle %0d: l1d_stall rose in cycle %0d, expected %0d",
                           t, first_stall(t, this_cycle() - 1, 1'b1), t + 2));
  set_memory(100, 4, 1);
  drain();

  // Four writes waiting leave one entry, then A and B post in one cycle
  $display("[%s] two stores posted at one edge with one entry free", test_name);
  set_memory(0, 4, 1);
  for (int index = 0; index < WBUF_ENTRIES; index++) store(PORT_A, stores[index], rng.next64());
  wait_ports();
  idle(4);
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_A, stores[4], rng.next64());
  store(PORT_B, stores[6], rng.next64());
  idle(12);
  expect_grant(PORT_A, t, 1'b1, stores[4]);
  expect_grant(PORT_B, t, 1'b1, stores[6]);
  directed_check(first_stall(t, this_cycle() - 1, 1'b1) == t + 2,
                 $sformatf("l1d_stall rose in cycle %0d, expected %0d for B's store",
                           first_stall(t, this_cycle() - 1, 1'b1), t + 2));
  set_memory(100, 4, 1);
  drain();
  for (int index = 0; index < 7; index++) load(index % 2, stores[index]);
  drain();
endtask

// A store miss and a load miss of the same line
task automatic test_corner_store_then_load_miss();
  logic [31:0] line;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  for (int round = 0; round < 4; round++) begin
    line = external_addr(CACHED_REGION, round, 20 + round, 0);
    set_memory(round < 2 ? 100 : 15, round < 2 ? 2 : 12, round < 2 ? 0 : 3);
    $display("[%s] round %0d: store miss and load miss of %h", test_name, round, line);
    @(negedge clk);
    store(round % 2, line + 8 * round, rng.next64(), random_be());
    @(negedge clk);
    load(round < 2 ? round % 2 : 1 - round % 2, line + 8 * round);
    drain();
  end
endtask

// Load miss with a dirty victim, as in the diagram
task automatic test_corner_dirty_victim();
  logic [31:0] victim;
  logic [31:0] missed;
  int set;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  for (int round = 0; round < 3; round++) begin
    victim = external_addr(CACHED_REGION, 2 * round, 24 + round, 0);
    missed = external_addr(CACHED_REGION, 2 * round + 1, 24 + round, 0);
    load(PORT_A, victim);
    drain();
    store(PORT_B, victim + 8 * round, rng.next64(), random_be());
    drain();
    set = line_set(victim);
    directed_check(model.dirty[line_way(victim)][set] && int'(model.lru[set]) != line_way(victim),
                   "set-up failed: the dirty line is not the one the LRU bit names");

    // Evict the other way first, so that the dirty line is the next victim
    load(PORT_A, external_addr(CACHED_REGION, 2 * round + 9, 24 + round, 0));
    drain();
    directed_check(int'(model.lru[set]) == line_way(victim), "set-up failed: the dirty line is not the next victim");
    set_memory(round == 0 ? 100 : 30, round == 0 ? 1 : 8, round == 0 ? 0 : 2);
    both_miss_case("dirty victim diagram", missed, sram_addr(1), sram_addr(2), sram_addr(3), 1);
  end
  set_memory(70, 6, 2);
endtask

// Clear the record and check that l1d_fault drops
task automatic clear_record_checked(int port);
  longint t;
  wait_ports();
  @(negedge clk);
  t = this_cycle() + 1;
  clear_faults(port);
  drain();
  directed_check(port_trace_at(t + 2).fault === 1'b0, $sformatf("l1d_fault is %b in cycle %0d after a clear granted in %0d",
                                                 port_trace_at(t + 2).fault, t + 2, t));
endtask

// Check when l1d_fault rose after a bus error
function automatic void expect_bus_fault_rise(string label, longint first);
  longint ends[$];
  longint rise;
  response_ends(first, this_cycle() - 1, ends);
  rise = -1;
  for (longint at = first; at < this_cycle(); at++)
    if (port_trace_at(at).fault === 1'b1) begin
      rise = at;
      break;
    end
  directed_check(ends.size() > 0 && rise == ends[0] + 2,
                 $sformatf("%s: l1d_fault rose in cycle %0d, the failed response ended in cycle %0d", label, rise,
                           ends.size() > 0 ? ends[0] : -1));
endfunction

// Errors on each response kind
task automatic test_corner_errors();
  longint t;
  logic [31:0] victim;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Fill
  $display("[%s] failed fill", test_name);
  set_errors(100, 0);
  t = this_cycle();
  load(PORT_B, external_addr(CACHED_REGION, 0, 1, 5));
  drain();
  expect_bus_fault_rise("failed fill", t);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);

  // Uncached load
  $display("[%s] failed uncached load", test_name);
  t = this_cycle();
  load(PORT_A, external_addr(UNCACHED_REGION, 0, 2, 3));
  drain();
  expect_bus_fault_rise("failed uncached load", t);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);
  set_errors(0, 0);

  // Posted store
  $display("[%s] failed write doubleword", test_name);
  set_errors(0, 100);
  store(PORT_B, external_addr(UNCACHED_REGION, 0, 3, 1), rng.next64(), 8'h3C);
  drain();
  set_errors(0, 0);
  idle(8);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);

  // Victim line of a miss on port B
  $display("[%s] failed victim write line", test_name);
  victim = external_addr(CACHED_REGION, 0, 6, 0);
  load(PORT_A, victim);
  drain();
  store(PORT_A, victim + 32, rng.next64());
  load(PORT_A, external_addr(CACHED_REGION, 1, 6, 0));
  drain();
  set_errors(0, 100);
  load(PORT_B, external_addr(CACHED_REGION, 2, 6, 4));
  drain();
  set_errors(0, 0);
  idle(8);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);

  // Maintenance write line from port B
  $display("[%s] failed maintenance write line", test_name);
  store(PORT_A, external_addr(CACHED_REGION, 2, 6, 1), rng.next64());
  drain();
  set_errors(0, 100);
  maintain(PORT_B, 3'd1);
  drain();
  set_errors(0, 0);
  idle(8);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);
  load(PORT_A, external_addr(CACHED_REGION, 2, 6, 1));
  drain();
endtask

// An access that must be denied or allowed, with the record read and cleared after a fault
task automatic protected_access(bit store_access, logic [31:0] byte_addr);
  int faults_before;
  faults_before = model.faults;
  if (store_access) store(PORT_A, byte_addr, rng.next64());
  else load(PORT_A, byte_addr);
  wait_ports();
  if (model.faults != faults_before) begin
    idle(4);
    read_record_checked(PORT_A);
    clear_record_checked(PORT_A);
  end
endtask

task automatic test_corner_mpu_bounds();
  logic [31:0] first_page;
  logic [31:0] last_page;
  logic [31:0] outside;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  first_page = RAM_BASE + 32'h1000;
  last_page = RAM_BASE + 32'h2000;
  outside = external_addr(UNCACHED_REGION, 0, 0, 0) + 32'h0010_0000;

  // Registers stay writable whatever the default says
  set_region(PORT_A, 7, REG_BASE, REG_BASE, 1'b1, 1'b1, 1'b1);

  // Region 1 reads only, region 0 covers its last page and writes only, region 4 is disabled
  set_region(PORT_A, 1, first_page, last_page, 1'b1, 1'b1, 1'b0);
  set_region(PORT_A, 0, last_page, last_page, 1'b1, 1'b0, 1'b1);
  set_region(PORT_A, 4, RAM_BASE, RAM_BASE + 32'h7000, 1'b0, 1'b0, 1'b0);
  set_region(PORT_A, 3, outside, outside, 1'b1, 1'b0, 1'b0);
  drain();

  // First and last page of region 1 and the doublewords around it
  $display("[%s] bounds of a read-only region in the SRAM part", test_name);
  protected_access(1'b1, first_page - 8);
  protected_access(1'b1, first_page);
  protected_access(1'b0, first_page);
  protected_access(1'b1, first_page + 32'h0FF8);
  protected_access(1'b0, last_page - 8);

  // Region 0 decides on the page that both cover
  $display("[%s] overlapping regions", test_name);
  protected_access(1'b1, last_page);
  protected_access(1'b0, last_page);
  protected_access(1'b1, last_page + 32'h0FF8);
  protected_access(1'b0, last_page + 32'h0FF8);
  protected_access(1'b1, last_page + 32'h1000);
  protected_access(1'b0, last_page + 32'h1000);

  // External page with no permission, its neighbours under the default
  $display("[%s] external page, denied loads return 0 without a stall", test_name);
  timing_start("denied external load");
  load(PORT_B, outside);
  load(PORT_B, outside + 32'h0FF8);
  timing_stop();
  protected_access(1'b1, outside);
  protected_access(1'b0, outside - 8);
  protected_access(1'b0, outside + 32'h1000);
  idle(4);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);

  // Default without write, then back
  $display("[%s] default permission", test_name);
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h2);
  protected_access(1'b1, sram_addr(300));
  protected_access(1'b0, sram_addr(300));
  protected_access(1'b1, external_addr(CACHED_REGION, 0, 1, 0));
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h4);
  protected_access(1'b0, external_addr(CACHED_REGION, 0, 1, 0));
  protected_access(1'b1, sram_addr(301));
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h6);
  for (int index = 0; index < 7; index++) set_region(PORT_A, index, '0, '0, 1'b0, 1'b0, 1'b0);
  drain();
endtask

// Faults while the record is full, clears, and faults at the edge of a clear
task automatic test_corner_fault_overflow();
  longint t;
  logic [31:0] above;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  above = RAM_BASE + 32'h7008;

  // First fault, then a second that only sets overflow
  $display("[%s] two faults, then the record read", test_name);
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, above);
  drain();
  directed_check(port_trace_at(t + 1).fault === 1'b0 && port_trace_at(t + 2).fault === 1'b1,
                 $sformatf("l1d_fault %b%b in cycles %0d and %0d after a fault granted in %0d",
                           port_trace_at(t + 1).fault, port_trace_at(t + 2).fault, t + 1, t + 2, t));
  load(PORT_A, REG_BASE + 32'h0F00);
  drain();
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);
  read_record_checked(PORT_A);

  // Faults of A and B granted in one cycle: A fills the record, B sets overflow. The model leaves
  // the record open after faults of both ports this close, so the read is checked here.
  $display("[%s] faults of both ports granted in one cycle", test_name);
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_A, above + 8, rng.next64());
  load(PORT_B, REG_BASE + 32'h0F08);
  drain();
  expect_grant(PORT_A, t, 1'b1, above + 8);
  expect_grant(PORT_B, t, 1'b0, REG_BASE + 32'h0F08);
  idle(4);
  @(negedge clk);
  t = this_cycle() + 1;
  read_faults(PORT_A);
  drain();
  expect_rdata(PORT_A, t, {20'b0, 4'd0, CAUSE_ABOVE_SRAM, 1'b1, 1'b0, 1'b1, 1'b1, above[31:3] + 29'd1, 3'b0},
               "record after faults of both ports at one edge");
  clear_record_checked(PORT_A);

  // A clear and a younger fault: the fault fills the record after the clear
  $display("[%s] clear and a fault granted in one cycle", test_name);
  load(PORT_B, above + 16);
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  clear_faults(PORT_A);
  store(PORT_B, above + 24, rng.next64());
  drain();
  directed_check(port_trace_at(t + 2).fault === 1'b0,
                 $sformatf("l1d_fault is %b in cycle %0d after the clear", port_trace_at(t + 2).fault, t + 2));
  directed_check(port_trace_at(this_cycle() - 1).fault === 1'b1, "l1d_fault is low after the younger fault");
  idle(4);
  @(negedge clk);
  t = this_cycle() + 1;
  read_faults(PORT_A);
  drain();
  expect_rdata(PORT_A, t, {20'b0, 4'd0, CAUSE_ABOVE_SRAM, 1'b1, 1'b1, 1'b0, 1'b1, above[31:3] + 29'd3, 3'b0},
               "record after a clear and a younger fault");
  clear_record_checked(PORT_A);

  // A record read behind an older fault of the other port returns the record with that fault
  $display("[%s] record read of B behind a fault of A in one cycle", test_name);
  idle(4);
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, above + 40);
  read_faults(PORT_B);
  drain();
  expect_rdata(PORT_B, t, {20'b0, 4'd0, CAUSE_ABOVE_SRAM, 1'b0, 1'b0, 1'b0, 1'b1, above[31:3] + 29'd5, 3'b0},
               "record read behind an older fault");
  clear_record_checked(PORT_A);

  // A record read and a younger fault in one cycle: the read sees the record before the fault
  $display("[%s] record read of A and a younger fault of B in one cycle", test_name);
  load(PORT_B, above + 32);
  drain();
  clear_record_checked(PORT_A);
  idle(4);
  read_faults(PORT_A);
  load(PORT_B, REG_BASE + 32'h0F10);
  drain();
  idle(4);
  read_record_checked(PORT_A);
  clear_record_checked(PORT_A);
endtask

// Lines of several sets in both ways, written so that they are dirty
task automatic dirty_lines(int first_tag, int lines);
  for (int tag_index = first_tag; tag_index < first_tag + 2; tag_index++) begin
    for (int line_index = 0; line_index < lines; line_index++)
      load(PORT_A, external_addr(CACHED_REGION, tag_index, line_index, 0));
    drain();
    for (int line_index = 0; line_index < lines; line_index++)
      if ((line_index + tag_index) % 3 != 0)
        store(line_index % 2, external_addr(CACHED_REGION, tag_index, line_index, line_index % 8),
              rng.next64(), random_be());
    drain();
  end
endtask

// Run one command and check that the stall outlasts every write line it sent
task automatic command_case(string label, int port, logic [2:0] command, logic [31:0] start, int words,
                            bit reload = 1'b1);
  longint t;
  longint lines[$];
  longint ends[$];
  longint windows_start[$];
  longint windows_end[$];
  int maintenance_before;
  maintenance_before = model.maintenance_lines;
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  maintain(port, command, start, words);
  drain();
  stall_windows(t, this_cycle() - 1, windows_start, windows_end);
  request_beats(t, this_cycle() - 1, SM_WRITE_LINE, lines);
  response_ends(t, this_cycle() - 1, ends);
  print_figure({label, ", write lines"}, $sformatf("%0d", model.maintenance_lines - maintenance_before));
  directed_check(windows_start.size() == 1, $sformatf("%s: %0d stall windows, expected one", label, windows_start.size()));
  if (windows_start.size() == 1 && ends.size() > 0)
    directed_check(windows_end[0] >= ends[$],
                   $sformatf("%s: l1d_stall fell after cycle %0d, before the last write response in cycle %0d",
                             label, windows_end[0], ends[$]));
  if (!reload) return;
  for (int tag_index = 0; tag_index < 4; tag_index++)
    for (int line_index = 0; line_index < 6; line_index++)
      load(line_index % 2, external_addr(CACHED_REGION, tag_index, line_index, (line_index + 3) % 8));
  drain();
endtask

task automatic test_corner_maint();
  logic [31:0] top_line;
  logic [31:0] word;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Global commands, each over dirty lines
  for (int command = 0; command < 4; command++) begin
    dirty_lines(0, 6);
    command_case($sformatf("global command %0d", command), command % 2, 3'(command), '0, 0);
  end
  dirty_lines(0, 6);
  command_case("command 4", PORT_A, 3'd4, '0, 0);

  // Block commands over ranges that start and end inside lines
  for (int command = 5; command < 8; command++) begin
    dirty_lines(0, 6);
    command_case($sformatf("block command %0d", command), PORT_B, 3'(command),
                 external_addr(CACHED_REGION, 0, 1, 4) + 32'h6, 40 + 8 * (command - 5));
  end
  dirty_lines(0, 6);
  command_case("block command with count 0", PORT_A, 3'd7, external_addr(CACHED_REGION, 0, 0, 0), 0);

  // Write lines behind posted stores that the shared memory has not taken yet
  $display("[%s] writeback behind posted stores", test_name);
  dirty_lines(0, 6);
  set_memory(10, 6, 2);
  for (int index = 0; index < 3; index++)
    store(PORT_B, external_addr(UNCACHED_REGION, 0, index, 1), rng.next64());
  maintain(PORT_A, 3'd3);
  drain();
  set_memory(70, 6, 2);

  // Block range wrapping past the top of the address space
  $display("[%s] block writeback-invalidate wrapping past the top", test_name);
  set_attr(PORT_A, 8'hFF, 1'b1);
  set_attr(PORT_A, 8'h00, 1'b1);
  drain();
  top_line = 32'hFFFF_FFC0;
  load(PORT_A, top_line);
  load(PORT_A, 32'h0000_0000);
  load(PORT_A, 32'h0000_0040);
  load(PORT_A, 32'h0000_0080);
  drain();
  store(PORT_A, top_line + 8, rng.next64());
  store(PORT_A, 32'h0000_0010, rng.next64());
  store(PORT_A, 32'h0000_0048, rng.next64());
  store(PORT_A, 32'h0000_0088, rng.next64());
  drain();
  command_case("block wrapping past the top", PORT_A, 3'd7, 32'hFFFF_FFC4, 32, 1'b0);
  directed_check(line_way(top_line) < 0 && line_way(32'h0000_0000) < 0 && line_way(32'h0000_0040) < 0 &&
            line_way(32'h0000_0080) >= 0, "set-up failed: the model walked other lines than the three of the range");
  load(PORT_B, top_line + 8);
  load(PORT_B, 32'h0000_0048);
  load(PORT_B, 32'h0000_0088);
  drain();
endtask

// Size changes with dirty lines and traffic on the other port
task automatic test_corner_size_change();
  logic [2:0] codes[5] = '{SIZE_4K, SIZE_4K, 3'd6, SIZE_16K, SIZE_0K};
  set_port_rates(100, 100);
  cache_on(SIZE_8K);
  for (int index = 0; index < 64; index++) store(index % 2, sram_addr(index), rng.next64());
  foreach (codes[round]) begin
    if (model.sets != 0) dirty_lines(0, 6);
    $display("[%s] size code %0d with traffic on port B", test_name, codes[round]);
    fork
      begin
        idle(2);
        set_size(PORT_A, codes[round]);
        reg_read(PORT_A, REG_SIZE);
      end
      for (int index = 0; index < 20; index++) begin
        case (rng.range(0, 3))
          0: load(PORT_B, sram_addr(rng.range(0, 63)));
          1: store(PORT_B, sram_addr(rng.range(0, 63)), rng.next64());
          2: load(PORT_B, external_addr(CACHED_REGION, rng.range(0, 2), rng.range(0, 5), rng.range(0, 7)));
          default: store(PORT_B, external_addr(CACHED_REGION, rng.range(0, 2), rng.range(0, 5),
                                               rng.range(0, 7)), rng.next64());
        endcase
      end
    join
    drain();
    for (int index = 0; index < 64; index++) load(index % 2, sram_addr(index));
    drain();
    for (int index = 0; index < 64; index++) store(index % 2, sram_addr(index), rng.next64());
    drain();
  end
endtask

// Block writeback-invalidate over a region before its bit is cleared, under traffic
task automatic test_corner_attr_clear();
  set_port_rates(100, 100);
  set_attr(PORT_A, SECOND_REGION, 1'b1);
  cache_on(SIZE_8K);
  for (int round = 0; round < 3; round++) begin
    for (int index = 0; index < 8; index++) begin
      load(PORT_A, external_addr(SECOND_REGION, index % 2, index, 0));
      load(PORT_B, external_addr(CACHED_REGION, index % 2, index, 0));
    end
    drain();
    for (int index = 0; index < 8; index++)
      store(index % 2, external_addr(SECOND_REGION, index % 2, index, index), rng.next64());
    $display("[%s] round %0d: region %h written back, invalidated and made uncacheable", test_name,
             round, SECOND_REGION);
    fork
      begin
        maintain(PORT_A, 3'd7, {SECOND_REGION, 24'b0}, 2 * 32'h8000 / 4);
        set_attr(PORT_A, SECOND_REGION, 1'b0);
      end
      for (int index = 0; index < 24; index++) begin
        if (rng.chance(50)) load(PORT_B, external_addr(CACHED_REGION, index % 2, index % 8, rng.range(0, 7)));
        else store(PORT_B, external_addr(CACHED_REGION, index % 2, index % 8, rng.range(0, 7)), rng.next64());
      end
    join
    for (int index = 0; index < 8; index++) begin
      store(PORT_B, external_addr(SECOND_REGION, index % 2, index, (index + 1) % 8), rng.next64());
      load(PORT_A, external_addr(SECOND_REGION, index % 2, index, index));
    end
    set_attr(PORT_A, SECOND_REGION, 1'b1);
    for (int index = 0; index < 8; index++)
      load(index % 2, external_addr(SECOND_REGION, index % 2, index, (index + 1) % 8));
    drain();
  end
endtask

// An older miss held at two edges and a younger store of the other port in M1 behind it
task automatic test_corner_held_miss_post();
  longint t;
  longint accepted[$];
  longint reads[$];
  logic [31:0] missed;
  logic [31:0] posted;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  missed = external_addr(CACHED_REGION, 0, 3, 6);
  posted = external_addr(CACHED_REGION, 0, 9, 7);

  // A stores to banks 2 and 6 in t-1 and t, B loads the missing line in t, A stores to another line in t+1
  $display("[%s] B's miss loses banks 2 and 6 to A's stores while A's next store reaches M1", test_name);
  drain();
  @(negedge clk);
  t = this_cycle() + 2;
  store(PORT_A, sram_addr(2), rng.next64());
  store(PORT_A, sram_addr(6), rng.next64());
  store(PORT_A, posted, rng.next64());
  @(negedge clk);
  load(PORT_B, missed);
  drain();

  // A's store is external behind a held external load, so it is cancelled in its M1 (t+2) and
  // posts only after the miss
  expect_grant(PORT_A, t - 1, 1'b1, sram_addr(2));
  expect_grant(PORT_A, t, 1'b1, sram_addr(6));
  expect_grant(PORT_B, t, 1'b0, missed);
  expect_grant(PORT_A, t + 1, 1'b1, posted);
  directed_check(port_trace_at(t + 1).gnt[PORT_B] === 1'b0 && port_trace_at(t + 2).gnt[PORT_B] === 1'b0,
                 "B's grant was not low while its load lost two edges");
  directed_check(port_trace_at(t + 3).gnt[PORT_A] === 1'b0,
                 $sformatf("A's grant is %b in cycle %0d with its store held", port_trace_at(t + 3).gnt[PORT_A], t + 3));
  directed_check(first_stall(t, this_cycle() - 1, 1'b1) == t + 4,
                 $sformatf("l1d_stall rose in cycle %0d, expected %0d", first_stall(t, this_cycle() - 1, 1'b1),
                           t + 4));
  request_beats(t, this_cycle() - 1, SM_WRITE_DWORD, accepted);
  request_beats(t, this_cycle() - 1, SM_READ_LINE, reads);
  directed_check(accepted.size() == 1 && reads.size() == 1 && reads[0] < accepted[0],
                 "the younger store's write doubleword left before the older miss's read line");
  load(PORT_A, posted);
  load(PORT_B, missed);
  drain();
endtask
