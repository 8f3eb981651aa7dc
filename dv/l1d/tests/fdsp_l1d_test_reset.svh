// Controller reset cases

// SRAM doublewords that every case reads back in the first cycle after reset
localparam int RESET_DWORDS = 16;

task automatic write_reset_dwords();
  for (int index = 0; index < RESET_DWORDS; index++) store(index % 2, sram_addr(index), rng.next64());
  drain();
endtask

// Reset from now for some cycles, then access both ports in the first cycle after it
task automatic reset_and_access(string label, int cycles);
  longint last_reset;
  int dword;
  dword = rng.range(0, RESET_DWORDS - 1);
  reset_here(cycles);
  last_reset = this_cycle();

  // Both accesses are requested in the cycle after the first edge with rst_n high
  load(PORT_A, sram_addr(dword));
  store(PORT_B, sram_addr(RESET_DWORDS + dword), rng.next64(), random_be());
  @(negedge clk);
  load(PORT_A, sram_addr(RESET_DWORDS + dword));
  load(PORT_B, sram_addr((dword + 1) % RESET_DWORDS));
  drain();

  // Outputs at the first edge with rst_n high, then grants and response ready in the next cycle
  directed_check(port_trace_at(last_reset).gnt === 2'b00 && port_trace_at(last_reset).stall === 1'b0 &&
                     port_trace_at(last_reset).sm_rsp_ready === 1'b0,
                 $sformatf("%s: grants %b, stall %b, response ready %b at the first edge with rst_n high",
                           label, port_trace_at(last_reset).gnt, port_trace_at(last_reset).stall,
                           port_trace_at(last_reset).sm_rsp_ready));
  directed_check(port_trace_at(last_reset + 1).sm_rsp_ready === 1'b1,
                 $sformatf("%s: response ready is %b in the first cycle after reset", label,
                           port_trace_at(last_reset + 1).sm_rsp_ready));
  expect_grant(PORT_A, last_reset + 1, 1'b0, sram_addr(dword));
  expect_grant(PORT_B, last_reset + 1, 1'b1, sram_addr(RESET_DWORDS + dword));
  directed_check(next_rvalid(PORT_A, last_reset + 1, last_reset + 8) == last_reset + 3,
                 $sformatf("%s: first load after reset returned in cycle %0d, expected %0d", label,
                           next_rvalid(PORT_A, last_reset + 1, last_reset + 8), last_reset + 3));
  $display("[%s] %s: reset of %0d cycles, accesses granted in cycle %0d", test_name, label, cycles,
           last_reset + 1);
endtask

// Count beats in the trace from a cycle
function automatic int response_beats_since(longint first);
  int count;
  count = 0;
  for (longint at = first; at <= this_cycle() - 1; at++) if (port_trace_at(at).sm_rsp_beat) count++;
  return count;
endfunction

function automatic int line_beats_since(longint first);
  int count;
  count = 0;
  for (longint at = first; at <= this_cycle() - 1; at++)
    if (port_trace_at(at).sm_req_beat && port_trace_at(at).sm_kind == SM_WRITE_LINE) count++;
  return count;
endfunction

// Wait until a count from the trace reaches a value
task automatic wait_for_beats(string label, longint first, bit line_requests, int count);
  longint start;
  start = this_cycle();
  while ((line_requests ? line_beats_since(first) : response_beats_since(first)) < count) begin
    @(negedge clk);
    if (this_cycle() - start > 2000) begin
      fail($sformatf("%s: %0d beats not seen within 2000 cycles", label, count));
      return;
    end
  end
endtask

task automatic test_reset_first_cycle();
  set_port_rates(100, 100);
  write_reset_dwords();
  for (int cycles = 1; cycles <= 3; cycles++) begin
    idle(10);
    reset_and_access("idle controller", cycles);
  end
  cache_on(SIZE_8K);
  load(PORT_A, external_addr(CACHED_REGION, 0, 1, 0));
  store(PORT_A, external_addr(CACHED_REGION, 0, 1, 0), rng.next64());
  drain();
  reset_and_access("after a size change", 1);
  load(PORT_A, REG_BASE + REG_SIZE);
  drain();
endtask

task automatic test_reset_mid_miss();
  longint t;
  set_port_rates(100, 100);
  write_reset_dwords();
  for (int round = 0; round < 3; round++) begin
    cache_on(SIZE_4K);
    set_memory(50, 6, 3);

    // Reset after part of the fill, with accesses of both ports held behind the miss
    @(negedge clk);
    t = this_cycle() + 1;
    load(PORT_A, external_addr(CACHED_REGION, round, 3, 2 * round));
    @(negedge clk);
    load(PORT_B, sram_addr(40 + round));
    store(PORT_A, sram_addr(50 + round), rng.next64());
    wait_for_beats("mid-miss", t, 1'b0, round + 1);
    $display("[%s] round %0d: reset after %0d fill beats", test_name, round, round + 1);
    reset_and_access("mid-miss", round + 1);
    set_memory(70, 6, 2);
    cache_on(SIZE_4K);
    load(PORT_B, external_addr(CACHED_REGION, round, 3, 2 * round));
    drain();
  end
endtask

task automatic test_reset_mid_writeback();
  logic [31:0] victim;
  longint t;
  int set;
  set_port_rates(100, 100);
  write_reset_dwords();
  for (int round = 0; round < 3; round++) begin
    cache_on(SIZE_4K);
    set_memory(100, 2, 0);

    // Dirty victim in the way that the LRU bit names
    victim = external_addr(CACHED_REGION, 0, 5 + round, 0);
    load(PORT_A, victim);
    drain();
    store(PORT_A, victim + 8, rng.next64());
    load(PORT_A, external_addr(CACHED_REGION, 1, 5 + round, 0));
    drain();
    set = line_set(victim);
    directed_check(line_way(victim) == int'(model.lru[set]) && model.dirty[line_way(victim)][set],
                   "set-up failed: the dirty line is not the next victim");

    // Reset with the victim's write line half sent
    set_memory(35, 3, 1);
    @(negedge clk);
    t = this_cycle() + 1;
    load(PORT_B, external_addr(CACHED_REGION, 2, 5 + round, 4));
    wait_for_beats("mid-writeback", t, 1'b1, 2);
    $display("[%s] round %0d: reset with the victim write line half sent", test_name, round);
    reset_and_access("mid-writeback", 1 + round);
    set_memory(70, 6, 2);
    cache_on(SIZE_4K);
    load(PORT_A, victim + 8);
    load(PORT_B, external_addr(CACHED_REGION, 2, 5 + round, 4));
    drain();
  end
endtask

task automatic test_reset_mid_maint();
  longint t;
  set_port_rates(100, 100);
  write_reset_dwords();
  for (int round = 0; round < 3; round++) begin
    cache_on(SIZE_4K);
    set_memory(100, 2, 0);
    for (int index = 0; index < 8; index++) load(PORT_A, external_addr(CACHED_REGION, index % 2, index, 0));
    drain();
    for (int index = 0; index < 8; index++)
      store(index % 2, external_addr(CACHED_REGION, index % 2, index, index), rng.next64());
    drain();

    // Reset while the walk still sends write lines, after a line and a half
    set_memory(40, 4, 2);
    @(negedge clk);
    t = this_cycle() + 1;
    maintain(round == 1 ? PORT_B : PORT_A, round == 2 ? 3'd7 : 3'(1 + 2 * round % 4),
             {CACHED_REGION, 24'b0}, 2 * 32'h8000 / 4);
    wait_for_beats("mid-maintenance", t, 1'b1, 6);
    directed_check(l1d_stall === 1'b1, "the maintenance command ended before the reset");
    $display("[%s] round %0d: reset in the middle of a maintenance command", test_name, round);
    reset_and_access("mid-maintenance", 1 + round);
    set_memory(70, 6, 2);
    cache_on(SIZE_4K);
    for (int index = 0; index < 8; index++)
      load(index % 2, external_addr(CACHED_REGION, index % 2, index, index));
    drain();
  end
endtask

task automatic test_reset_traffic();
  mix_t mix;
  bit stop;
  set_port_rates(100, 100);
  write_reset_dwords();
  mix = default_mix();
  mix.register_weight = 0;
  mix.sram_dwords = 256;
  mix.tags = 3;
  mix.lines = 6;
  for (int round = 0; round < 8; round++) begin
    cache_on(3'(rng.range(0, 3)));
    set_memory(rng.range(30, 100), rng.range(1, 10), rng.range(0, 3));
    stop = 1'b0;

    // Traffic stops short of the reset, so that nothing is queued behind the first-cycle accesses
    fork
      while (!stop) random_access(mix);
      begin
        idle(rng.range(20, 150));
        stop = 1'b1;
      end
    join
    $display("[%s] round %0d: reset in traffic, stall %b", test_name, round, l1d_stall);
    reset_and_access("random traffic", rng.range(1, 3));
  end
  cache_on(SIZE_8K);
  random_traffic(300, mix);
  drain();
endtask
