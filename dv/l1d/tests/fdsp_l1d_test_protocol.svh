// Protocol model cases

// A replayed store must write before a younger replayed load of its doubleword reads it
task automatic replayed_store_case(int miss_port, int tag_index);
  longint t;
  logic [31:0] missed;
  missed = external_addr(CACHED_REGION, tag_index, 14, 0);
  $display("[%s] %s misses on %h, the other port stores to bank 1, then %s loads it", test_name,
           port_name(miss_port), missed, port_name(miss_port));
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  load(miss_port, missed);
  store(1 - miss_port, sram_addr(1), rng.next64());
  @(negedge clk);
  load(miss_port, sram_addr(1));
  drain();
  expect_grant(miss_port, t, 1'b0, missed);
  expect_grant(1 - miss_port, t, 1'b1, sram_addr(1));
  expect_grant(miss_port, t + 1, 1'b0, sram_addr(1));
endtask

task automatic test_protocol_replay();
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  replayed_store_case(PORT_A, 0);
  replayed_store_case(PORT_B, 1);
  set_memory(20, 8, 2);
  replayed_store_case(PORT_A, 2);
  replayed_store_case(PORT_B, 3);
endtask

// Two stores to one doubleword in one cycle, then a load behind the yielded one on its port
task automatic test_protocol_two_held();
  longint t;
  set_port_rates(100, 100);
  store(PORT_A, sram_addr(8), rng.next64());
  drain();

  // Port B's bytes remain, so the pair is applied strictly in grant order here
  model.free_pairs = 1'b0;
  timing_start("store pair and a load behind it");
  t = this_cycle() + 1;
  store(PORT_A, sram_addr(8), rng.next64());
  store(PORT_B, sram_addr(8), rng.next64());
  load(PORT_B, sram_addr(8));
  timing_stop();
  model.free_pairs = !$test$plusargs("STRICT_PAIRS");
  expect_grant(PORT_B, t + 1, 1'b0, sram_addr(8));
  directed_check(port_trace_at(t + 2).gnt[PORT_B] === 1'b0 && port_trace_at(t + 3).gnt[PORT_B] === 1'b0,
                 "B's grant was not low with its store and load held");
  directed_check(next_rvalid(PORT_B, t, t + 10) == t + 5,
                 $sformatf("B's load returned in cycle %0d, expected %0d", next_rvalid(PORT_B, t, t + 10), t + 5));

  // A held load keeps its bank from a younger store of the other port
  timing_start("held load against a younger store");
  t = this_cycle() + 1;
  store(PORT_B, sram_addr(16), rng.next64());
  store(PORT_B, sram_addr(16), rng.next64());
  @(negedge clk);
  load(PORT_A, sram_addr(16));
  timing_stop();
  expect_grant(PORT_B, t, 1'b1, sram_addr(16));
  expect_grant(PORT_A, t + 1, 1'b0, sram_addr(16));
  expect_grant(PORT_B, t + 1, 1'b1, sram_addr(16));
  load(PORT_A, sram_addr(16));
  drain();
endtask

// Orders at the shared-memory port that the write queue must keep
task automatic test_protocol_queue();
  longint t;
  longint lines[$];
  longint dwords[$];
  logic [31:0] line;
  logic [31:0] first_victim;
  logic [31:0] second_victim;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Load miss behind a posted store to its line
  $display("[%s] load misses behind a posted store to their line", test_name);
  set_memory(20, 8, 2);
  line = external_addr(CACHED_REGION, 0, 16, 0);
  store(PORT_A, line, rng.next64());
  load(PORT_A, line + 8);
  load(PORT_B, line);
  drain();

  // Second dirty victim waits for the first one's write line
  $display("[%s] two misses in one set, each evicting a dirty line", test_name);
  set_memory(100, 2, 0);
  first_victim = external_addr(CACHED_REGION, 0, 17, 0);
  second_victim = external_addr(CACHED_REGION, 1, 17, 0);
  load(PORT_A, first_victim);
  drain();
  load(PORT_A, second_victim);
  drain();
  store(PORT_A, second_victim + 8, rng.next64());
  store(PORT_A, first_victim + 8, rng.next64());
  load(PORT_A, second_victim + 16);
  drain();
  set_memory(15, 6, 2);
  load(PORT_A, external_addr(CACHED_REGION, 2, 17, 0));
  store(PORT_B, external_addr(CACHED_REGION, 2, 17, 3), rng.next64());
  load(PORT_A, external_addr(CACHED_REGION, 3, 17, 0));
  drain();
  directed_check(model.victims >= 2, $sformatf("only %0d dirty victims written", model.victims));

  // Eight requests outstanding and no more
  $display("[%s] posted stores against slow responses", test_name);
  set_memory(100, 200, 0);
  for (int index = 0; index < 14; index++)
    store(index % 2, external_addr(UNCACHED_REGION, 0, index, index % 8), rng.next64());
  drain();
  print_figure("most requests outstanding", $sformatf("%0d", u_shm.max_outstanding_seen));
  directed_check(u_shm.max_outstanding_seen == MAX_OUTSTANDING,
                 $sformatf("at most %0d requests were outstanding, the case needs %0d", u_shm.max_outstanding_seen,
                           MAX_OUTSTANDING));

  // An uncached load behind an older miss held by a bank conflict
  $display("[%s] uncached load of B behind A's miss that lost a bank", test_name);
  set_memory(70, 6, 2);
  line = external_addr(CACHED_REGION, 0, 18, 0);
  drain();
  @(negedge clk);
  t = this_cycle() + 2;
  store(PORT_A, sram_addr(0), rng.next64());
  load(PORT_A, line);
  @(negedge clk);
  load(PORT_B, external_addr(UNCACHED_REGION, 1, 3, 2));
  drain();
  expect_grant(PORT_A, t, 1'b0, line);
  expect_grant(PORT_B, t, 1'b0, external_addr(UNCACHED_REGION, 1, 3, 2));
  request_beats(t, this_cycle() - 1, SM_READ_LINE, lines);
  request_beats(t, this_cycle() - 1, SM_READ_DWORD, dwords);
  directed_check(lines.size() == 1 && dwords.size() == 1 && lines[0] < dwords[0],
                 "B's uncached read left before the older miss's read line");
endtask
