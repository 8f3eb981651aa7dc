// External accesses held behind a bank conflict

// Check that a port returned one load and give its cycle
function automatic longint single_return(int port, longint first, string label);
  longint cycles[$];
  logic [63:0] values[$];
  port_returns(port, first, this_cycle() - 1, cycles, values);
  directed_check(cycles.size() == 1,
                 $sformatf("%s: port %s returned %0d doublewords for one load", label, port_name(port),
                           cycles.size()));
  return cycles.size() > 0 ? cycles[0] : -1;
endfunction

// Fill both ways of a set and leave both lines dirty, the second one used last
task automatic dirty_set(logic [31:0] first, logic [31:0] second);
  load(PORT_A, first);
  drain();
  load(PORT_A, second);
  drain();
  store(PORT_A, first, rng.next64());
  store(PORT_A, second, rng.next64());
  drain();
  directed_check(line_way(first) >= 0 && line_way(second) >= 0 && line_way(first) != line_way(second),
                 $sformatf("lines %h and %h do not fill both ways of their set", first, second));
endtask

// A load held by a bank conflict and a younger load of its set on the other port
task automatic same_set_case(string label, logic [31:0] held, logic [31:0] younger);
  longint t;
  longint returned[PORTS];

  // B stores bank 0 in t-1, A loads doubleword 0 and B doubleword 1 of the set in t
  @(negedge clk);
  t = this_cycle() + 2;
  $display("[%s] %s: B stores %h in cycle %0d, A loads %h and B loads %h in %0d", test_name, label,
           sram_addr(0), t - 1, held, younger, t);
  store(PORT_B, sram_addr(0), rng.next64());
  load(PORT_B, younger);
  @(negedge clk);
  load(PORT_A, held);
  drain();
  expect_grant(PORT_B, t - 1, 1'b1, sram_addr(0));
  expect_grant(PORT_A, t, 1'b0, held);
  expect_grant(PORT_B, t, 1'b0, younger);

  // B's load waits for A's, so their line state updates follow grant order
  returned[PORT_A] = single_return(PORT_A, t, {label, ", held load"});
  returned[PORT_B] = single_return(PORT_B, t, {label, ", younger load"});
  print_figure({label, ", A's held load, cycles after its grant"},
               $sformatf("%0d", returned[PORT_A] - t));
  print_figure({label, ", B's load of the same set, cycles after its grant"},
               $sformatf("%0d", returned[PORT_B] - t));
  directed_check(returned[PORT_A] == t + 3,
                 $sformatf("%s: A's load lost one edge and returned in cycle %0d, expected %0d", label,
                           returned[PORT_A], t + 3));
  directed_check(returned[PORT_B] > returned[PORT_A],
                 $sformatf("%s: B's load of A's set returned in cycle %0d, not after A's in cycle %0d",
                           label, returned[PORT_B], returned[PORT_A]));
endtask

task automatic test_conflict_same_set();
  logic [31:0] held;
  logic [31:0] younger;
  logic [31:0] third;
  longint t;
  longint writes[$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  store(PORT_A, sram_addr(0), rng.next64());
  drain();

  // The model's case, two doublewords of one line
  held = external_addr(CACHED_REGION, 0, 4, 0);
  load(PORT_A, held);
  drain();
  same_set_case("one line", held, held + 8);

  // Two lines of the set, both dirty, where the order of the updates picks the next victim
  held = external_addr(CACHED_REGION, 0, 5, 0);
  younger = external_addr(CACHED_REGION, 1, 5, 1);
  third = external_addr(CACHED_REGION, 2, 5, 0);
  dirty_set(held, younger);
  same_set_case("two lines", held, younger);

  // A miss in the set must now write back A's line, which grant order left least recently used
  $display("[%s] A loads %h, which misses in the set", test_name, third);
  t = this_cycle();
  load(PORT_A, third);
  drain();
  request_beats(t, this_cycle() - 1, SM_WRITE_LINE, writes);
  directed_check(writes.size() == 4, $sformatf("the miss wrote %0d victim beats, expected 4", writes.size()));
  directed_check(line_way(held) < 0 && line_way(younger) >= 0,
                 "the model did not replace the line that the held load used");
endtask

// A load held by a bank conflict that misses, and a younger uncached store on the other port
task automatic test_conflict_port_order();
  longint t;
  logic [31:0] held;
  logic [31:0] posted;
  longint reads[$];
  longint writes[$];
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  held = external_addr(CACHED_REGION, 3, 6, 0);
  posted = external_addr(UNCACHED_REGION, 0, 9, 2);
  store(PORT_A, sram_addr(0), rng.next64());
  drain();
  directed_check(line_way(held) < 0, $sformatf("line %h is cached before the case", held));

  // A stores bank 0 in t-1 and loads a missing line in t, B stores an uncached doubleword in t
  @(negedge clk);
  t = this_cycle() + 2;
  $display("[%s] A stores %h in cycle %0d, A loads %h and B stores %h uncached in %0d", test_name,
           sram_addr(0), t - 1, held, posted, t);
  store(PORT_A, sram_addr(0), rng.next64());
  load(PORT_A, held);
  @(negedge clk);
  store(PORT_B, posted, rng.next64());
  drain();
  expect_grant(PORT_A, t - 1, 1'b1, sram_addr(0));
  expect_grant(PORT_A, t, 1'b0, held);
  expect_grant(PORT_B, t, 1'b1, posted);

  // The fill goes out before the younger post
  request_beats(t, this_cycle() - 1, SM_READ_LINE, reads);
  request_beats(t, this_cycle() - 1, SM_WRITE_DWORD, writes);
  directed_check(reads.size() == 1 && writes.size() == 1,
                 $sformatf("%0d read lines and %0d write doublewords, expected one each", reads.size(),
                           writes.size()));
  if (reads.size() == 1 && writes.size() == 1)
    directed_check(reads[0] < writes[0],
                   $sformatf("the post left in cycle %0d, before the fill of the older load in %0d",
                             writes[0], reads[0]));
  void'(single_return(PORT_A, t, "missing load"));
endtask

// Two accesses of one M1: a store hit that yields its edge and a younger load on the other port
task automatic same_m1_case(string label, logic [31:0] stored, logic [31:0] loaded, bit meets);
  longint t;
  longint returned;
  logic [63:0] value;

  // Bank 3 stores of both ports in t-1 make B's yield, so that it takes bank 3 at the edge
  // ending t+1 from A's store of t
  @(negedge clk);
  t = this_cycle() + 2;
  value = rng.next64();
  $display("[%s] %s: A stores %h and B loads %h in cycle %0d", test_name, label, stored, loaded, t);
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_B, sram_addr(11), rng.next64());
  store(PORT_A, stored, value);
  @(negedge clk);
  load(PORT_B, loaded);
  drain();
  expect_grant(PORT_A, t - 1, 1'b1, sram_addr(3));
  expect_grant(PORT_B, t - 1, 1'b1, sram_addr(11));
  expect_grant(PORT_A, t, 1'b1, stored);
  expect_grant(PORT_B, t, 1'b0, loaded);

  // A load of another set passes the waiting store, one of its set is cancelled behind it
  returned = single_return(PORT_B, t, label);
  print_figure({label, ", B's load, cycles after its grant"}, $sformatf("%0d", returned - t));
  if (meets)
    directed_check(returned >= t + 4,
                   $sformatf("%s: B's load returned in cycle %0d, before its cancellation allows (%0d)",
                             label, returned, t + 4));
  else
    directed_check(returned == t + 2,
                   $sformatf("%s: B's load returned in cycle %0d, expected %0d", label, returned, t + 2));
  directed_check(model_dword(stored) === value, $sformatf("%s: the model lost A's store", label));
endtask

task automatic test_conflict_same_m1();
  logic [31:0] stored;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  stored = external_addr(CACHED_REGION, 0, 7, 3);
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_A, sram_addr(11), rng.next64());
  dirty_set(stored, external_addr(CACHED_REGION, 1, 7, 0));
  load(PORT_A, external_addr(CACHED_REGION, 0, 8, 0));
  drain();
  same_m1_case("another set", stored, external_addr(CACHED_REGION, 0, 8, 0), 1'b0);
  same_m1_case("same set", stored, external_addr(CACHED_REGION, 1, 7, 0), 1'b1);
endtask

// Run a case of this file by name, and say whether the name is one of them
task automatic run_conflict_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "conflict_same_set": test_conflict_same_set();
    "conflict_port_order": test_conflict_port_order();
    "conflict_same_m1": test_conflict_same_m1();
    default: known = 1'b0;
  endcase
endtask
