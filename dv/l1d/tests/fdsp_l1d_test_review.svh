// Design review cases

// Load held at two edges while the other port stores to its doubleword
task automatic test_review_22();
  longint t;
  logic [63:0] value;
  set_port_rates(100, 100);

  // Give bank 3 known contents
  $display("[%s] known contents at 0x018, 0x058 and 0x098", test_name);
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_A, sram_addr(11), rng.next64());
  store(PORT_A, sram_addr(19), rng.next64());
  timing_start("finding 22");

  // B stores in t-1 and t, A loads in t, B stores N to A's doubleword in t+1
  t = this_cycle() + 2;
  value = rng.next64();
  $display("[%s] B stores 0x098 in cycle %0d, A loads 0x018 and B stores 0x058 in %0d, B stores %h to 0x018 in %0d",
           test_name, t - 1, t, value, t + 1);
  store(PORT_B, sram_addr(19), rng.next64());
  store(PORT_B, sram_addr(11), rng.next64());
  store(PORT_B, sram_addr(3), value);
  @(negedge clk);
  load(PORT_A, sram_addr(3));
  timing_stop();

  // Confirm the sequence and the delays that the claim rule gives
  expect_grant(PORT_B, t - 1, 1'b1, sram_addr(19));
  expect_grant(PORT_A, t, 1'b0, sram_addr(3));
  expect_grant(PORT_B, t, 1'b1, sram_addr(11));
  expect_grant(PORT_B, t + 1, 1'b1, sram_addr(3));
  directed_check(next_rvalid(PORT_A, t, t + 10) == t + 3,
                 $sformatf("A's load of 0x018 granted in cycle %0d returned in cycle %0d, expected %0d after one lost edge",
                           t, next_rvalid(PORT_A, t, t + 10), t + 3));

  // Read back what every store left
  load(PORT_A, sram_addr(3));
  load(PORT_B, sram_addr(11));
  load(PORT_A, sram_addr(19));
  drain();

  // The same with B's store of cycle t to an external doubleword that claims banks 3 and 7
  $display("[%s] the same with B's store in t to external doubleword 3", test_name);
  timing_start("finding 22, external store");
  t = this_cycle() + 2;
  store(PORT_B, sram_addr(19), rng.next64());
  store(PORT_B, external_addr(UNCACHED_REGION, 0, 1, 3), rng.next64());
  store(PORT_B, sram_addr(3), rng.next64());
  @(negedge clk);
  load(PORT_A, sram_addr(3));
  timing_stop();
  expect_grant(PORT_A, t, 1'b0, sram_addr(3));
  expect_grant(PORT_B, t, 1'b1, external_addr(UNCACHED_REGION, 0, 1, 3));
  expect_grant(PORT_B, t + 1, 1'b1, sram_addr(3));
  load(PORT_A, sram_addr(3));
  drain();
endtask

// Both ports block in one M1 with both granted behind them
task automatic both_miss_case(string label, logic [31:0] first_a, logic [31:0] first_b,
                              logic [31:0] second_a, logic [31:0] second_b, int operations);
  longint t;
  longint last;
  longint starts[$];
  longint ends[$];
  longint rise;
  longint latest;
  longint returned;
  $display("[%s] %s: A %h and B %h miss, then A %h and B %h", test_name, label, first_a, first_b,
           second_a, second_b);
  drain();
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, first_a);
  load(PORT_B, first_b);
  load(PORT_A, second_a);
  load(PORT_B, second_b);
  drain();
  last = this_cycle() - 1;

  // Sequence as planned
  expect_grant(PORT_A, t, 1'b0, first_a);
  expect_grant(PORT_B, t, 1'b0, first_b);
  expect_grant(PORT_A, t + 1, 1'b0, second_a);
  expect_grant(PORT_B, t + 1, 1'b0, second_b);

  // Stall from the cycle after the first miss's M1, once per blocking operation
  stall_windows(t, last, starts, ends);
  directed_check(starts.size() == operations,
                 $sformatf("%s: %0d stall windows, expected %0d blocking operations", label, starts.size(),
                           operations));
  if (starts.size() == 0) return;
  directed_check(starts[0] == t + 2, $sformatf("%s: l1d_stall rose in cycle %0d, expected %0d", label,
                                      starts[0], t + 2));
  directed_check(port_trace_at(t + 2).gnt === 2'b00, $sformatf("%s: grants %b in cycle %0d after the miss", label,
                                                 port_trace_at(t + 2).gnt, t + 2));

  // The first miss returns by the cycle in which the stall falls
  returned = next_rvalid(PORT_A, t, last);
  directed_check(returned > 0 && returned <= ends[0] + 1,
                 $sformatf("%s: A's missed load returned in cycle %0d, stall fell in %0d", label, returned,
                           ends[0] + 1));

  // Grants stay low until the last held load has passed C0
  rise = grants_high(t + 2, last);
  latest = 0;
  for (int port = 0; port < PORTS; port++) begin
    longint at;
    at = t;
    repeat (2) begin
      at = next_rvalid(port, at, last);
      if (at < 0) break;
      if (at > latest) latest = at;
      at++;
    end
  end
  for (longint at = t + 2; at < rise; at++)
    directed_check(port_trace_at(at).gnt === 2'b00, $sformatf("%s: grants %b in cycle %0d before the replay ended",
                                               label, port_trace_at(at).gnt, at));
  directed_check(rise == latest - 1,
                 $sformatf("%s: grants rose in cycle %0d, the last held load returned in %0d, expected the rise one cycle before",
                           label, rise, latest));
endtask

task automatic test_review_23();
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] other_set;
  logic [31:0] victim_a;
  logic [31:0] victim_b;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // One new line on both ports, as a loop that crosses into it
  first = external_addr(CACHED_REGION, 0, 1, 0);
  both_miss_case("same line", first, first + 8, first + 16, first + 24, 1);

  // Lines of two sets
  first = external_addr(CACHED_REGION, 0, 2, 0);
  other_set = external_addr(CACHED_REGION, 0, 3, 0);
  both_miss_case("two sets", first, other_set + 8, first + 16, other_set + 24, 2);

  // Two lines of one set
  first = external_addr(CACHED_REGION, 0, 4, 0);
  second = external_addr(CACHED_REGION, 1, 4, 0);
  both_miss_case("one set", first, second + 8, first + 16, second + 24, 2);

  // Both ways dirty before both ports miss in their set
  victim_a = external_addr(CACHED_REGION, 0, 5, 0);
  victim_b = external_addr(CACHED_REGION, 1, 5, 0);
  load(PORT_A, victim_a);
  load(PORT_A, victim_b);
  drain();
  store(PORT_A, victim_a + 40, rng.next64());
  store(PORT_B, victim_b + 48, rng.next64());
  drain();
  first = external_addr(CACHED_REGION, 2, 5, 0);
  second = external_addr(CACHED_REGION, 3, 5, 0);
  both_miss_case("dirty victims", first, second + 8, first + 16, second + 24, 2);
  directed_check(model.victims >= 2, $sformatf("only %0d dirty victims written", model.victims));

  // A miss on A and an uncached load on B, then hits on the filled line
  first = external_addr(CACHED_REGION, 0, 6, 0);
  other_set = external_addr(UNCACHED_REGION, 0, 6, 0);
  both_miss_case("miss and uncached load", first, other_set + 8, first + 16, first + 24, 2);
endtask

// Blocking operations of different ages in one M1, write buffer full
task automatic test_review_24();
  logic [31:0] target;
  logic [63:0] value;
  longint t;
  longint last;
  longint rise;
  set_port_rates(100, 100);

  // Cacheable region at size 0, so the load of X is uncached
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  drain();
  target = external_addr(CACHED_REGION, 0, 5, 2);

  // Hold the write buffer full: four entries and the request register
  $display("[%s] five posted stores with the shared memory accepting nothing", test_name);
  set_memory(0, 4, 1);
  for (int index = 0; index <= WBUF_ENTRIES; index++)
    store(index % 2, external_addr(UNCACHED_REGION, 0, index, index), rng.next64());
  wait_ports();
  idle(4);
  directed_check(stall_count(this_cycle() - 12, this_cycle() - 1) == 0,
                 "l1d_stall rose while five stores were posted into an empty write buffer");

  // A loads bank 2 and B loads X in t, then A stores N to X in t+1
  @(negedge clk);
  t = this_cycle() + 1;
  value = rng.next64();
  $display("[%s] A loads 0x010 and B loads %h in cycle %0d, A stores %h to it in %0d", test_name,
           target, t, value, t + 1);
  load(PORT_A, sram_addr(2));
  load(PORT_B, target);
  @(negedge clk);
  store(PORT_A, target, value);
  idle(16);
  set_memory(100, 4, 1);
  drain();
  last = this_cycle() - 1;

  // Sequence as planned: B loses bank 2 and runs C0 again in t+1
  expect_grant(PORT_A, t, 1'b0, sram_addr(2));
  expect_grant(PORT_B, t, 1'b0, target);
  expect_grant(PORT_A, t + 1, 1'b1, target);
  directed_check(port_trace_at(t + 1).gnt[PORT_B] === 1'b0,
                 $sformatf("B's grant is %b in cycle %0d with its load held", port_trace_at(t + 1).gnt[PORT_B], t + 1));
  directed_check(first_stall(t, last, 1'b1) == t + 3,
                 $sformatf("l1d_stall rose in cycle %0d, expected %0d after B's load reached M1 in %0d",
                           first_stall(t, last, 1'b1), t + 3, t + 2));
  load(PORT_B, target);
  drain();

  // The same with X cacheable and not cached
  cache_on(SIZE_4K);
  target = external_addr(CACHED_REGION, 1, 7, 2);
  $display("[%s] the same with %h a cacheable line that is not cached", test_name, target);
  set_memory(0, 4, 1);
  for (int index = 0; index <= WBUF_ENTRIES; index++)
    store(index % 2, external_addr(UNCACHED_REGION, 0, index, index), rng.next64());
  wait_ports();
  idle(4);
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, sram_addr(2));
  load(PORT_B, target);
  @(negedge clk);
  store(PORT_A, target, rng.next64());
  idle(16);
  set_memory(100, 4, 1);
  drain();
  last = this_cycle() - 1;
  expect_grant(PORT_B, t, 1'b0, target);
  expect_grant(PORT_A, t + 1, 1'b1, target);
  directed_check(first_stall(t, last, 1'b1) == t + 3,
                 $sformatf("l1d_stall rose in cycle %0d, expected %0d", first_stall(t, last, 1'b1), t + 3));
  load(PORT_B, target);
  drain();
endtask

// Writeback-invalidate before the attribute bit is cleared, and what happens without it
task automatic test_review_25();
  logic [31:0] line;
  logic [31:0] word_set;
  logic [31:0] word_clear;
  logic [11:0] attr_offset;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  line = {CACHED_REGION, 24'b0};
  attr_offset = REG_ATTR0 + {5'b0, CACHED_REGION[7:5], 2'b0};
  word_set = model.attr[CACHED_REGION[7:5]];
  word_set[CACHED_REGION[4:0]] = 1'b1;
  word_clear = word_set;
  word_clear[CACHED_REGION[4:0]] = 1'b0;

  // Dirty line at the start of the region
  load(PORT_A, line);
  store(PORT_A, line, rng.next64());
  drain();

  $display("[%s] specified sequence on port A, traffic on port B", test_name);
  fork
    begin
      maintain(PORT_A, 3'd7, line, 16);
      reg_write(PORT_A, attr_offset, word_clear);
      store(PORT_A, line, rng.next64());
      load(PORT_A, line);
      reg_write(PORT_A, attr_offset, word_set);
      load(PORT_A, line);
      load(PORT_A, line + 8);
    end
    begin
      for (int index = 0; index < 40; index++) begin
        case (rng.range(0, 3))
          0: store(PORT_B, sram_addr(rng.range(0, 31)), rng.next64());
          1: load(PORT_B, sram_addr(rng.range(0, 31)));
          2: load(PORT_B, external_addr(CACHED_REGION, rng.range(1, 3), rng.range(1, 6), rng.range(0, 7)));
          default: store(PORT_B, external_addr(UNCACHED_REGION, 0, rng.range(0, 3), rng.range(0, 7)),
                         rng.next64());
        endcase
      end
    end
  join
  drain();
  directed_check(line_way(line) >= 0, "the line was not refilled after the bit was set again");

  // Without the writeback-invalidate the stale line hits once the bit is set again
  $display("[%s] bit cleared over a dirty line, against the software rule", test_name);
  store(PORT_A, line + 16, rng.next64());
  reg_write(PORT_A, attr_offset, word_clear);
  store(PORT_A, line + 16, rng.next64());
  load(PORT_A, line + 16);
  reg_write(PORT_A, attr_offset, word_set);
  load(PORT_A, line + 16);
  drain();
endtask

// Store to the evicted line right after the miss, with the shared memory slow to accept
task automatic dirty_victim_store(string label, int tag_base, int line_index, bit during_stall);
  logic [31:0] victim;
  logic [31:0] other;
  logic [31:0] missed;
  longint t;
  longint at;
  longint rise;
  longint cycles[$];
  logic [31:3] addresses[$];
  int set;
  int way;
  victim = external_addr(CACHED_REGION, tag_base, line_index, 2);
  other = external_addr(CACHED_REGION, tag_base + 1, line_index, 0);
  missed = external_addr(CACHED_REGION, tag_base + 2, line_index, 5);

  // Make the victim dirty and the way that the LRU bit names
  set_memory(100, 2, 0);
  load(PORT_A, victim);
  drain();
  store(PORT_A, victim, rng.next64());
  load(PORT_A, other);
  drain();
  set = line_set(victim);
  way = line_way(victim);
  directed_check(way >= 0 && model.dirty[way][set] && int'(model.lru[set]) == way,
                 $sformatf("%s: set-up failed, the victim line is not the dirty LRU way", label));

  // Miss on A, then B's store to the victim
  set_memory(15, 10, 3);
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, missed);
  if (during_stall) begin
    wait_stall(1'b1, 20, at);
    store(PORT_B, victim + 8, rng.next64());
  end else begin
    @(negedge clk);
    store(PORT_B, victim + 8, rng.next64());
  end
  drain();

  // B's store goes after the victim, and in the first cycle of the grants when it waited
  grants_between(PORT_B, t, this_cycle() - 1, cycles, addresses);
  directed_check(cycles.size() == 1, $sformatf("%s: %0d grants on B, expected 1", label, cycles.size()));
  if (during_stall && cycles.size() == 1) begin
    rise = grants_high(t + 2, this_cycle() - 1);
    directed_check(cycles[0] == rise, $sformatf("%s: B's store granted in cycle %0d, grants rose in %0d",
                                       label, cycles[0], rise));
  end
  if (!during_stall && cycles.size() == 1)
    directed_check(cycles[0] == t + 1, $sformatf("%s: B's store granted in cycle %0d, expected %0d", label,
                                        cycles[0], t + 1));

  // Fill the victim again to read what reached the shared memory
  set_memory(100, 2, 0);
  load(PORT_B, victim + 8);
  drain();
endtask

task automatic test_review_26();
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  $display("[%s] store to the victim while the miss stalls", test_name);
  dirty_victim_store("during the stall", 0, 3, 1'b1);
  $display("[%s] store to the victim granted right behind the miss", test_name);
  dirty_victim_store("right behind", 4, 7, 1'b0);
  directed_check(model.victims >= 2, $sformatf("only %0d dirty victims written", model.victims));
endtask

// Grant order across ports where each port alone keeps its order
task automatic test_review_27();
  logic [31:0] line;
  logic [31:0] posted;
  longint t;
  set_port_rates(100, 100);

  // A store that yields twice, then a younger load of its doubleword on the other port
  $display("[%s] B's store yields, A's younger load must see it", test_name);
  store(PORT_A, sram_addr(11), rng.next64());
  timing_start("finding 27, bank 3");
  t = this_cycle() + 1;
  store(PORT_A, sram_addr(3), rng.next64());
  store(PORT_B, sram_addr(11), rng.next64());
  @(negedge clk);
  load(PORT_A, sram_addr(11));
  timing_stop();
  expect_grant(PORT_A, t, 1'b1, sram_addr(3));
  expect_grant(PORT_B, t, 1'b1, sram_addr(11));
  expect_grant(PORT_A, t + 1, 1'b0, sram_addr(11));
  directed_check(next_rvalid(PORT_A, t, t + 12) == t + 5,
                 $sformatf("A's load returned in cycle %0d, expected %0d after two lost edges",
                           next_rvalid(PORT_A, t, t + 12), t + 5));

  // A load miss, then B's store to the same doubleword held behind it
  cache_on(SIZE_4K);
  line = external_addr(CACHED_REGION, 0, 9, 1);
  $display("[%s] A misses on %h, B stores to it one cycle later", test_name, line);
  @(negedge clk);
  t = this_cycle() + 1;
  load(PORT_A, line);
  @(negedge clk);
  store(PORT_B, line, rng.next64());
  drain();
  expect_grant(PORT_A, t, 1'b0, line);
  expect_grant(PORT_B, t + 1, 1'b1, line);
  load(PORT_A, line);
  drain();

  // B's posted store, then A's load miss of the same doubleword
  set_memory(20, 8, 2);
  posted = external_addr(CACHED_REGION, 1, 10, 4);
  $display("[%s] B's store to %h is posted, A's load misses on it one cycle later", test_name, posted);
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_B, posted, rng.next64());
  @(negedge clk);
  load(PORT_A, posted);
  drain();
  expect_grant(PORT_B, t, 1'b1, posted);
  expect_grant(PORT_A, t + 1, 1'b0, posted);
  set_memory(70, 6, 2);
endtask

// Claim rule: meetings that the naive rule misses, each costing one cycle
task automatic claim_stream(string label, int count, int pattern);
  timing_start(label);
  for (int index = 0; index < count; index++) begin
    case (pattern)
      // Cached loads of doubleword 0 on A and 4 on B
      0: begin
        load(PORT_A, external_addr(CACHED_REGION, index % 2, index % 4, 0));
        load(PORT_B, external_addr(CACHED_REGION, index % 2, 4 + index % 4, 4));
      end
      // Store and load of one bank on one port, the other port on other banks
      1: begin
        if (index % 2 == 0) store(PORT_A, sram_addr(3 + 8 * (index % 5)), rng.next64());
        else load(PORT_A, sram_addr(3 + 8 * (index % 7)));
        load(PORT_B, sram_addr(5 + 8 * (index % 6)));
      end
      // Stores of A and loads of B in one bank
      default: begin
        store(PORT_A, sram_addr(3 + 8 * (index % 4)), rng.next64());
        load(PORT_B, sram_addr(3 + 8 * (index % 5)));
      end
    endcase
  end
  timing_stop();
  timing_figures(label);
  directed_check(timing_load_delay == timing_load_losses,
                 $sformatf("%s: loads returned %0d cycles late in all for %0d bank conflicts", label,
                           timing_load_delay, timing_load_losses));
  directed_check(timing_losses > 0, $sformatf("%s: the stream met no bank conflict", label));
endtask

task automatic test_review_28();
  set_port_rates(100, 100);
  cache_on(SIZE_8K);

  // Lines that the stream hits, two to a set
  for (int tag_index = 0; tag_index < 2; tag_index++)
    for (int line_index = 0; line_index < 8; line_index++)
      load(PORT_A, external_addr(CACHED_REGION, tag_index, line_index, 0));
  drain();
  claim_stream("doublewords k and k+4", 32, 0);
  claim_stream("store then load of one bank", 32, 1);
  claim_stream("A stores and B loads in one bank", 32, 2);
endtask

// Grants, stall and every other output come from flops and ignore the inputs of the cycle
bit glitch_watch = 1'b0;
realtime glitch_edge = 0;
int glitch_changes = 0;
int glitches = 0;

always @(posedge clk) glitch_edge = $realtime;

always @(da_gnt, db_gnt, l1d_stall, da_rvalid, db_rvalid, da_rdata, db_rdata, sm_req_valid,
         sm_req_kind, sm_req_addr, sm_req_last, sm_req_wdata, sm_req_wstrb, sm_rsp_ready, l1d_fault) begin
  if (glitch_watch && $realtime != glitch_edge) begin
    glitch_changes++;
    fail($sformatf("an output changed at time %0t, between clock edges, while the inputs were disturbed",
                   $realtime));
  end
end

// Disturb every input in the middle of a cycle and put it back at once. Each input is forced
// back to its own value before the release, because a released variable that a process drives
// keeps the forced value until that process writes it again.
logic glitch_da_req;
logic glitch_db_req;
logic glitch_da_we;
logic glitch_db_we;
logic [31:3] glitch_da_addr;
logic [31:3] glitch_db_addr;
logic [7:0] glitch_da_be;
logic [7:0] glitch_db_be;
logic [63:0] glitch_da_wdata;
logic [63:0] glitch_db_wdata;
logic glitch_sm_req_ready;
logic glitch_sm_rsp_valid;
logic [127:0] glitch_sm_rsp_data;
logic glitch_sm_rsp_last;
logic glitch_sm_rsp_err;

task automatic glitch_inputs();
  @(negedge clk);
  glitch_watch = 1'b1;

  // Invert the inputs
  glitch_da_req = ~da_req;
  glitch_db_req = ~db_req;
  glitch_da_we = ~da_we;
  glitch_db_we = ~db_we;
  glitch_da_addr = ~da_addr;
  glitch_db_addr = ~db_addr;
  glitch_da_be = ~da_be;
  glitch_db_be = ~db_be;
  glitch_da_wdata = ~da_wdata;
  glitch_db_wdata = ~db_wdata;
  glitch_sm_req_ready = ~sm_req_ready;
  glitch_sm_rsp_valid = ~sm_rsp_valid;
  glitch_sm_rsp_data = ~sm_rsp_data;
  glitch_sm_rsp_last = ~sm_rsp_last;
  glitch_sm_rsp_err = ~sm_rsp_err;
  force da_req = glitch_da_req;
  force db_req = glitch_db_req;
  force da_we = glitch_da_we;
  force db_we = glitch_db_we;
  force da_addr = glitch_da_addr;
  force db_addr = glitch_db_addr;
  force da_be = glitch_da_be;
  force db_be = glitch_db_be;
  force da_wdata = glitch_da_wdata;
  force db_wdata = glitch_db_wdata;
  force sm_req_ready = glitch_sm_req_ready;
  force sm_rsp_valid = glitch_sm_rsp_valid;
  force sm_rsp_data = glitch_sm_rsp_data;
  force sm_rsp_last = glitch_sm_rsp_last;
  force sm_rsp_err = glitch_sm_rsp_err;
  #0;
  #0;

  // Restore and release them
  glitch_da_req = ~glitch_da_req;
  glitch_db_req = ~glitch_db_req;
  glitch_da_we = ~glitch_da_we;
  glitch_db_we = ~glitch_db_we;
  glitch_da_addr = ~glitch_da_addr;
  glitch_db_addr = ~glitch_db_addr;
  glitch_da_be = ~glitch_da_be;
  glitch_db_be = ~glitch_db_be;
  glitch_da_wdata = ~glitch_da_wdata;
  glitch_db_wdata = ~glitch_db_wdata;
  glitch_sm_req_ready = ~glitch_sm_req_ready;
  glitch_sm_rsp_valid = ~glitch_sm_rsp_valid;
  glitch_sm_rsp_data = ~glitch_sm_rsp_data;
  glitch_sm_rsp_last = ~glitch_sm_rsp_last;
  glitch_sm_rsp_err = ~glitch_sm_rsp_err;

  // Force the restored values again, because Verilator takes a forced expression once and keeps
  // a released variable at the value forced last
  force da_req = glitch_da_req;
  force db_req = glitch_db_req;
  force da_we = glitch_da_we;
  force db_we = glitch_db_we;
  force da_addr = glitch_da_addr;
  force db_addr = glitch_db_addr;
  force da_be = glitch_da_be;
  force db_be = glitch_db_be;
  force da_wdata = glitch_da_wdata;
  force db_wdata = glitch_db_wdata;
  force sm_req_ready = glitch_sm_req_ready;
  force sm_rsp_valid = glitch_sm_rsp_valid;
  force sm_rsp_data = glitch_sm_rsp_data;
  force sm_rsp_last = glitch_sm_rsp_last;
  force sm_rsp_err = glitch_sm_rsp_err;
  #0;
  release da_req;
  release db_req;
  release da_we;
  release db_we;
  release da_addr;
  release db_addr;
  release da_be;
  release db_be;
  release da_wdata;
  release db_wdata;
  release sm_req_ready;
  release sm_rsp_valid;
  release sm_rsp_data;
  release sm_rsp_last;
  release sm_rsp_err;
  #0;
  #0;
  glitches++;
  glitch_watch = 1'b0;
endtask

task automatic test_review_29();
  mix_t mix;
  bit done;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);
  mix = default_mix();
  mix.register_weight = 0;
  mix.tags = 3;
  mix.lines = 4;
  done = 1'b0;
  $display("[%s] inputs disturbed between edges under traffic with misses and stalls", test_name);
  fork
    begin
      random_traffic(300, mix);
      wait_ports();
      done = 1'b1;
    end
    while (!done) glitch_inputs();
  join
  drain();
  print_figure("cycles with disturbed inputs", $sformatf("%0d", glitches));
  directed_check(glitches > 100, $sformatf("only %0d cycles disturbed", glitches));
  directed_check(glitch_changes == 0, $sformatf("%0d output changes between edges", glitch_changes));
endtask
