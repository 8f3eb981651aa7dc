// Second ordering review cases

// Model contents of a doubleword, which must be fully known
function automatic logic [63:0] model_dword(logic [31:0] byte_addr);
  access_t access;
  cell_t slot;
  access = '{PORT_A, 1'b0, byte_addr[31:3], 8'hFF, 64'h0, this_cycle()};
  slot = model.peek(access);
  directed_check(slot.known === 8'hFF && slot.has_alt == 0,
                 $sformatf("the model does not know the doubleword at %h", byte_addr));
  return slot.value;
endfunction

// Load data returned on a port between two cycles, oldest first
function automatic void port_returns(int port, longint first, longint last, ref longint cycles[$],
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

// Accesses of a port between two cycles: the cycle each was first requested and its grant
function automatic void port_accesses(int port, longint first, longint last, ref longint asked[$],
                                      ref longint granted[$], ref bit stores[$],
                                      ref logic [31:3] addresses[$]);
  bit waiting;
  longint since;
  asked.delete();
  granted.delete();
  stores.delete();
  addresses.delete();
  waiting = 1'b0;
  since = 0;
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.req[port] !== 1'b1) continue;
    if (!waiting) since = at;
    waiting = 1'b1;
    if (now.gnt[port] === 1'b1) begin
      asked.push_back(since);
      granted.push_back(at);
      stores.push_back(now.we[port]);
      addresses.push_back(now.addr[port]);
      waiting = 1'b0;
    end
  end
endfunction

// One port's loads in grant order after an M1 cancellation
task automatic test_review2_port_order();
  longint t;
  logic [31:0] first;
  logic [31:0] second;
  logic [63:0] first_value;
  logic [63:0] second_value;
  longint cycles[$];
  logic [63:0] values[$];
  set_port_rates(100, 100);
  first = sram_addr(0);
  second = sram_addr(1);

  // Give both doublewords distinct values
  store(PORT_A, first, rng.next64());
  store(PORT_A, second, rng.next64());
  drain();
  first_value = model_dword(first);
  second_value = model_dword(second);
  directed_check(first_value != second_value, "the two doublewords hold the same value");

  // A writes MPU_DEFAULT and B loads bank 0 in t, B loads bank 1 in t+1
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] A writes MPU_DEFAULT and B loads %h in cycle %0d, B loads %h in %0d", test_name,
           first, t, second, t + 1);
  reg_write(PORT_A, REG_MPU_DEFAULT, MPU_DEFAULT_RESET);
  load(PORT_B, first);
  load(PORT_B, second);
  drain();

  // Check the sequence and the order of B's data
  expect_grant(PORT_A, t, 1'b1, REG_BASE + {20'b0, REG_MPU_DEFAULT[11:3], 3'b0});
  expect_grant(PORT_B, t, 1'b0, first);
  expect_grant(PORT_B, t + 1, 1'b0, second);
  port_returns(PORT_B, t, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 2, $sformatf("B returned %0d doublewords, expected 2", cycles.size()));
  if (cycles.size() == 2) begin
    print_figure("B's first load, cycles after its grant", $sformatf("%0d", cycles[0] - t));
    print_figure("B's second load, cycles after its grant", $sformatf("%0d", cycles[1] - t - 1));
    directed_check(values[0] === first_value,
                   $sformatf("B's first return in cycle %0d is %h, expected %h from %h", cycles[0],
                             values[0], first_value, first));
    directed_check(values[1] === second_value,
                   $sformatf("B's second return in cycle %0d is %h, expected %h from %h", cycles[1],
                             values[1], second_value, second));
  end
endtask

// Store of B behind A's register write, then a younger access of its doubleword
task automatic cancelled_store_case(string label, int later_port, bit later_store);
  longint t;
  logic [31:0] target;
  logic [63:0] value;
  target = sram_addr(3);

  // Give the doubleword a known old value
  store(PORT_A, target, rng.next64());
  drain();

  // A writes MPU_DEFAULT and B stores N in t, the later access in t+1
  value = rng.next64();
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] %s: B stores %h to %h in cycle %0d behind A's register write", test_name, label,
           value, target, t);
  reg_write(PORT_A, REG_MPU_DEFAULT, MPU_DEFAULT_RESET);
  store(PORT_B, target, value);
  if (later_port == PORT_A) begin
    if (later_store) store(PORT_A, target, rng.next64());
    else load(PORT_A, target);
  end else begin
    @(negedge clk);
    load(PORT_B, target);
  end
  drain();
  expect_grant(PORT_B, t, 1'b1, target);
  expect_grant(later_port, t + 1, later_store, target);

  // Read back what the stores left
  load(PORT_A, target);
  load(PORT_B, target);
  drain();
endtask

// Store cancelled in M1 and a younger access of its doubleword
task automatic test_review2_cancelled_store();
  set_port_rates(100, 100);
  cancelled_store_case("A loads in t+1", PORT_A, 1'b0);
  cancelled_store_case("A stores M in t+1", PORT_A, 1'b1);
  cancelled_store_case("B loads in t+1", PORT_B, 1'b0);
endtask

// Fault and a younger record access in one M1
task automatic test_review2_fault_read();
  longint t;
  logic [31:0] above;
  logic [63:0] expected_record;
  int unchecked;
  longint cycles[$];
  logic [63:0] values[$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  above = RAM_BASE + 32'h7000;
  unchecked = model.unknown_record_reads;
  directed_check(!model.fault_valid, "the fault record is not empty before the case");

  // A loads above the SRAM part and B reads FAULT_INFO in one cycle
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] A loads %h and B reads FAULT_INFO in cycle %0d", test_name, above, t);
  load(PORT_A, above);
  reg_read(PORT_B, REG_FAULT_INFO);
  wait_until_cycle(t + 1);
  expected_record = {model.fault_info(), model.fault_addr, 3'b0};
  drain();
  expect_grant(PORT_A, t, 1'b0, above);
  expect_grant(PORT_B, t, 1'b0, REG_BASE + {20'b0, REG_FAULT_ADDR});
  directed_check(model.unknown_record_reads == unchecked, "the model left the record read unchecked");
  directed_check(expected_record[32] === 1'b1 && expected_record[39:36] == CAUSE_ABOVE_SRAM,
                 $sformatf("the model's record after the pair is %h, not A's fault", expected_record));
  port_returns(PORT_B, t, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 1 && values[0] === expected_record,
                 $sformatf("B's record read returned %h, expected %h with A's fault",
                           cycles.size() > 0 ? values[0] : 64'bx, expected_record));

  // A fault and a younger clear in one cycle leave the record empty
  clear_faults(PORT_A);
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] A loads %h and B writes FAULT_CLEAR in cycle %0d", test_name, above + 8, t);
  load(PORT_A, above + 8);
  clear_faults(PORT_B);
  drain();
  expect_grant(PORT_A, t, 1'b0, above + 8);
  expect_grant(PORT_B, t, 1'b1, REG_BASE + {20'b0, REG_FAULT_CLEAR[11:3], 3'b0});
  directed_check(!model.fault_valid, "the model holds a fault after a younger clear");
  read_record_checked(PORT_A);
  drain();
endtask

// Load held at three edges while the other port writes MPU_DEFAULT
task automatic test_review2_held_register();
  longint t;
  logic [31:0] target;
  longint cycles[$];
  logic [63:0] values[$];
  set_port_rates(100, 100);
  target = sram_addr(3);

  // Give bank 3 known contents
  store(PORT_A, target, rng.next64());
  store(PORT_A, sram_addr(11), rng.next64());
  store(PORT_A, sram_addr(19), rng.next64());
  drain();

  // A stores bank 3 in t-2 and t-1, B loads bank 3 in t-1, A denies reads in t
  @(negedge clk);
  t = this_cycle() + 3;
  $display("[%s] B loads %h in cycle %0d, A takes the read permission away in %0d", test_name,
           target, t - 1, t);
  store(PORT_A, sram_addr(11), rng.next64());
  store(PORT_A, sram_addr(19), rng.next64());
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h1 << PERM_WRITE_BIT);
  @(negedge clk);
  load(PORT_B, target);
  drain();
  expect_grant(PORT_A, t - 2, 1'b1, sram_addr(11));
  expect_grant(PORT_A, t - 1, 1'b1, sram_addr(19));
  expect_grant(PORT_B, t - 1, 1'b0, target);
  expect_grant(PORT_A, t, 1'b1, REG_BASE + {20'b0, REG_MPU_DEFAULT[11:3], 3'b0});
  directed_check(port_trace_at(t).gnt[PORT_B] === 1'b0 && port_trace_at(t + 1).gnt[PORT_B] === 1'b0,
                 $sformatf("B's grant is %b%b in cycles %0d and %0d, its load did not lose two edges",
                           port_trace_at(t).gnt[PORT_B], port_trace_at(t + 1).gnt[PORT_B], t, t + 1));
  port_returns(PORT_B, t - 1, this_cycle() - 1, cycles, values);
  if (cycles.size() > 0)
    print_figure("B's held load, cycles after its grant", $sformatf("%0d", cycles[0] - t + 1));

  // Give the read permission back, then check the record
  reg_write(PORT_A, REG_MPU_DEFAULT, MPU_DEFAULT_RESET);
  drain();
  read_record_checked(PORT_A);
  load(PORT_B, target);
  drain();
endtask

// Posting store that yields its edge, then finds the write buffer full
task automatic test_review2_wbuf_yield();
  longint t;
  longint released;
  logic [31:0] posted;
  logic [31:0] loaded;
  longint cycles[$];
  logic [63:0] values[$];
  set_port_rates(100, 100);
  posted = external_addr(UNCACHED_REGION, 0, 0, 3);
  loaded = sram_addr(0);

  // Give the SRAM doublewords known values
  store(PORT_A, loaded, rng.next64());
  store(PORT_A, sram_addr(3), rng.next64());
  drain();

  // Fill the four entries and the request register
  $display("[%s] five posted stores with the shared memory accepting nothing", test_name);
  set_memory(0, 4, 1);
  for (int index = 0; index <= WBUF_ENTRIES; index++)
    store(index % 2, external_addr(UNCACHED_REGION, 1, index, index), rng.next64());
  wait_ports();
  idle(4);
  directed_check(stall_count(this_cycle() - 14, this_cycle() - 1) == 0,
                 "l1d_stall rose while five stores were posted");

  // A stores bank 3 and B posts to banks 3 and 7 in t, A loads bank 0 in t+1
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] A stores %h and B stores %h in cycle %0d, A loads %h in %0d", test_name,
           sram_addr(3), posted, t, loaded, t + 1);
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_B, posted, rng.next64());
  @(negedge clk);
  load(PORT_A, loaded);
  idle(16);
  released = this_cycle();
  set_memory(100, 4, 1);
  drain();

  // Every access completes once the buffer drains
  expect_grant(PORT_A, t, 1'b1, sram_addr(3));
  expect_grant(PORT_B, t, 1'b1, posted);
  expect_grant(PORT_A, t + 1, 1'b0, loaded);
  directed_check(stall_count(t, released) > 0,
                 "l1d_stall never rose although B's store found the write buffer full");
  port_returns(PORT_A, t, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 1, $sformatf("A returned %0d doublewords for one load", cycles.size()));
  if (cycles.size() > 0)
    print_figure("A's load behind the blocked store, cycles after its grant",
                 $sformatf("%0d", cycles[0] - t - 1));

  // Read back what the stores left
  load(PORT_A, sram_addr(3));
  load(PORT_B, posted);
  drain();
endtask

// Store conflict and the loads granted behind it
task automatic conflict_case(string label, logic [31:0] stores[2], logic [31:0] loads_a[$],
                             logic [31:0] loads_b[$], bit timed);
  longint t;
  longint last;
  longint asked[$];
  longint granted[$];
  bit kinds[$];
  logic [31:3] addresses[$];
  longint cycles[$];
  logic [63:0] values[$];

  // Two stores to one bank in t, then loads of other banks
  if (timed) timing_start(label);
  @(negedge clk);
  t = this_cycle() + 1;
  $display("[%s] %s: A stores %h and B stores %h in cycle %0d, loads behind them", test_name,
           label, stores[0], stores[1], t);
  store(PORT_A, stores[0], rng.next64());
  store(PORT_B, stores[1], rng.next64());
  foreach (loads_a[index]) load(PORT_A, loads_a[index]);
  foreach (loads_b[index]) load(PORT_B, loads_b[index]);
  if (timed) timing_stop();
  drain();
  last = this_cycle() - 1;
  expect_grant(PORT_A, t, 1'b1, stores[0]);
  expect_grant(PORT_B, t, 1'b1, stores[1]);
  expect_grant(PORT_A, t + 1, 1'b0, loads_a[0]);
  expect_grant(PORT_B, t + 1, 1'b0, loads_b[0]);

  // Print each access's delay beyond its unstalled timing. A timed case has checked every grant
  // and every return against the claim rule, so only the younger store waits, by one cycle.
  for (int port = 0; port < PORTS; port++) begin
    int load_index;
    port_accesses(port, t, last, asked, granted, kinds, addresses);
    port_returns(port, t, last, cycles, values);
    directed_check(asked.size() == 1 + (port == PORT_A ? loads_a.size() : loads_b.size()),
                   $sformatf("%s: port %s made %0d accesses", label, port_name(port), asked.size()));
    directed_check(cycles.size() == (port == PORT_A ? loads_a.size() : loads_b.size()),
                   $sformatf("%s: port %s returned %0d doublewords", label, port_name(port), cycles.size()));
    load_index = 0;
    foreach (asked[index]) begin
      string kind;
      string name;
      if (kinds[index]) kind = "store";
      else kind = "load";
      name = $sformatf("%s, port %s %s %h", label, port_name(port), kind, {addresses[index], 3'b0});
      if (kinds[index]) begin
        print_figure({name, ", grant delay"}, $sformatf("%0d", granted[index] - asked[index]));
      end else if (load_index < cycles.size()) begin
        print_figure({name, ", grant delay"}, $sformatf("%0d", granted[index] - asked[index]));
        print_figure({name, ", return delay beyond two cycles from its request"},
                     $sformatf("%0d", cycles[load_index] - asked[index] - 2));
        load_index++;
      end
    end
  end
  if (timed) begin
    timing_figures(label);
    directed_check(timing_losses == 1,
                   $sformatf("%s: %0d bank conflicts by the claim rule, the case has one", label,
                             timing_losses));
  end
endtask

task automatic test_review2_conflict_external();
  logic [31:0] stores[2];
  logic [31:0] loads_a[$];
  logic [31:0] loads_b[$];
  set_port_rates(100, 100);

  // The same pattern in the SRAM part, where the target is stated
  for (int dword = 0; dword < 48; dword++) store(dword % 2, sram_addr(dword), rng.next64());
  drain();
  stores = '{sram_addr(3), sram_addr(11)};
  loads_a = '{sram_addr(16), sram_addr(34)};
  loads_b = '{sram_addr(25), sram_addr(45)};
  conflict_case("SRAM part", stores, loads_a, loads_b, 1'b1);

  // Every line hit, each in its own set, with the same one-cycle target
  cache_on(SIZE_32K);
  for (int line_index = 0; line_index < 6; line_index++)
    load(PORT_A, external_addr(CACHED_REGION, 0, line_index, 0));
  drain();
  stores = '{external_addr(CACHED_REGION, 0, 0, 3), external_addr(CACHED_REGION, 0, 1, 3)};
  loads_a = '{external_addr(CACHED_REGION, 0, 2, 0), external_addr(CACHED_REGION, 0, 4, 2)};
  loads_b = '{external_addr(CACHED_REGION, 0, 3, 1), external_addr(CACHED_REGION, 0, 5, 5)};
  directed_check(line_way(loads_a[0]) >= 0 && line_way(loads_a[1]) >= 0 && line_way(loads_b[0]) >= 0 &&
                 line_way(loads_b[1]) >= 0 && line_way(stores[0]) >= 0 && line_way(stores[1]) >= 0,
                 "a line of the external case is not cached");
  conflict_case("external hits", stores, loads_a, loads_b, 1'b1);
endtask

// Reset with a load in flight and a store waiting after yielding
task automatic test_review2_reset_inflight();
  longint t;
  logic [31:0] after_a;
  logic [31:0] after_b;
  longint returned[PORTS];
  set_port_rates(100, 100);
  after_a = sram_addr(50);
  after_b = sram_addr(51);

  // Give the doublewords read after reset known values
  store(PORT_A, after_a, rng.next64());
  store(PORT_B, after_b, rng.next64());
  drain();

  // Chain of bank 3 stores so that A's store of t-1 yields at the edge that ends t
  @(negedge clk);
  t = this_cycle() + 4;
  $display("[%s] B loads %h in cycle %0d, A's store of %0d waits, rst_n low at the edge ending %0d",
           test_name, sram_addr(40), t, t - 1, t + 1);
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_B, sram_addr(11), rng.next64());
  store(PORT_A, sram_addr(19), rng.next64());
  store(PORT_A, sram_addr(27), rng.next64());
  wait_until_cycle(t - 1);
  load(PORT_B, sram_addr(40));

  // Reset for the edge that ends t+1 only, then load on both ports
  wait_until_cycle(t + 1);
  reset_here(1);
  load(PORT_A, after_a);
  load(PORT_B, after_b);
  drain();

  // Check the sequence before reset
  expect_grant(PORT_A, t - 3, 1'b1, sram_addr(3));
  expect_grant(PORT_B, t - 3, 1'b1, sram_addr(11));
  expect_grant(PORT_A, t - 2, 1'b1, sram_addr(19));
  expect_grant(PORT_A, t - 1, 1'b1, sram_addr(27));
  expect_grant(PORT_B, t, 1'b0, sram_addr(40));
  directed_check(port_trace_at(t + 1).gnt[PORT_A] === 1'b0,
                 $sformatf("A's grant is %b in cycle %0d, its store of %0d is not waiting",
                           port_trace_at(t + 1).gnt[PORT_A], t + 1, t - 1));

  // No load data until the loads granted after reset return
  for (longint at = t + 2; at <= t + 4; at++)
    directed_check(port_trace_at(at).rvalid === 2'b00,
                   $sformatf("rvalid %b in cycle %0d, before any load granted after reset returned",
                             port_trace_at(at).rvalid, at));
  expect_grant(PORT_A, t + 3, 1'b0, after_a);
  expect_grant(PORT_B, t + 3, 1'b0, after_b);
  for (int port = 0; port < PORTS; port++) begin
    returned[port] = next_rvalid(port, t + 2, this_cycle() - 1);
    directed_check(returned[port] == t + 5,
                   $sformatf("port %s load granted in cycle %0d returned in cycle %0d, expected %0d",
                             port_name(port), t + 3, returned[port], t + 5));
  end
  expect_rdata(PORT_A, t + 3, model_dword(after_a), "A's first load after reset");
  expect_rdata(PORT_B, t + 3, model_dword(after_b), "B's first load after reset");
endtask

// Run a case of this file by name, and say whether the name is one of them
task automatic run_review2_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "review2_port_order": test_review2_port_order();
    "review2_cancelled_store": test_review2_cancelled_store();
    "review2_fault_read": test_review2_fault_read();
    "review2_held_register": test_review2_held_register();
    "review2_wbuf_yield": test_review2_wbuf_yield();
    "review2_conflict_external": test_review2_conflict_external();
    "review2_reset_inflight": test_review2_reset_inflight();
    default: run_conflict_test(name, known);
  endcase
endtask
