// Throughput and miss penalty targets

// Address of a stream access. Port A keeps to banks 0, 1, 4 and 5 and port B to the others, and
// each port alternates between its two pairs, so that no two claims meet at an edge.
function automatic logic [31:0] stream_addr(int port, int index, bit cached);
  int pair;
  pair = 2 * port + index % 2;
  if (cached) return external_addr(CACHED_REGION, rng.range(0, 1), 8 * port + rng.range(0, 7), pair);
  return sram_addr(8 * rng.range(0, 255) + pair);
endfunction

// Both ports stream loads and stores under the claim rule
task automatic target_stream(string label, int count, int cached_percent);
  longint first[PORTS];
  longint last[PORTS];
  longint cycles[$];
  logic [31:3] addresses[$];
  longint start;
  timing_start(label);
  start = this_cycle();
  for (int index = 0; index < count; index++) begin
    for (int port = 0; port < PORTS; port++) begin
      logic [31:0] byte_addr;
      byte_addr = stream_addr(port, index, rng.chance(cached_percent));
      if (rng.chance(50)) store(port, byte_addr, rng.next64(), random_be());
      else load(port, byte_addr, random_be());
    end
  end
  timing_stop();

  // One grant per port per cycle from the first to the last
  for (int port = 0; port < PORTS; port++) begin
    grants_between(port, start, this_cycle() - 1, cycles, addresses);
    first[port] = cycles.size() > 0 ? cycles[0] : 0;
    last[port] = cycles.size() > 0 ? cycles[$] : -1;
    directed_check(cycles.size() == count, $sformatf("%s: port %s had %0d grants, expected %0d", label,
                                            port_name(port), cycles.size(), count));
    print_figure({label, ", port ", port_name(port), " accesses per cycle"},
                 $sformatf("%0d in %0d cycles", cycles.size(), last[port] - first[port] + 1));
    directed_check(last[port] - first[port] + 1 == count,
                   $sformatf("%s: port %s took %0d cycles for %0d accesses", label, port_name(port),
                             last[port] - first[port] + 1, count));
  end
  timing_figures(label);
  directed_check(timing_stall == 0, $sformatf("%s: %0d stall cycles", label, timing_stall));
  directed_check(timing_losses == 0, $sformatf("%s: the stream met %0d bank conflicts", label, timing_losses));
  directed_check(timing_fast_loads == timing_loads,
                 $sformatf("%s: %0d of %0d loads returned in two cycles", label, timing_fast_loads, timing_loads));
endtask

task automatic test_targets_stream();
  set_port_rates(100, 100);
  cache_on(SIZE_8K);

  // Lines of the cache-hit streams, two to a set
  for (int tag_index = 0; tag_index < 2; tag_index++)
    for (int line_index = 0; line_index < 16; line_index++)
      load(line_index % 2, external_addr(CACHED_REGION, tag_index, line_index, 0));
  drain();
  target_stream("SRAM part", 200, 0);
  target_stream("cache hits", 200, 100);
  target_stream("SRAM part and cache hits", 200, 50);
endtask

// Bank conflicts outside the claim rule, one cycle each
task automatic test_targets_conflict();
  set_port_rates(100, 100);

  // Same-cycle loads of one bank, apart from each other
  timing_start("isolated conflicts");
  for (int index = 0; index < 16; index++) begin
    load(PORT_A, sram_addr(8 * index + index % 8));
    load(PORT_B, sram_addr(8 * (index + 20) + index % 8));
    idle(4);
  end
  timing_stop();
  timing_figures("isolated conflicts");
  directed_check(timing_losses == 16, $sformatf("isolated conflicts: %0d conflicts, expected 16", timing_losses));
  directed_check(timing_load_delay == 16,
                 $sformatf("isolated conflicts: loads returned %0d cycles late in all, expected 16", timing_load_delay));
  directed_check(timing_grant_low[PORT_A] == 0,
                 $sformatf("isolated conflicts: the older port's grant was low in %0d cycles", timing_grant_low[PORT_A]));

  // Both ports walk the banks in step, so they meet once and then run one cycle apart
  timing_start("banks walked in step");
  for (int index = 0; index < 64; index++) begin
    load(PORT_A, sram_addr(index));
    load(PORT_B, sram_addr(256 + index));
  end
  timing_stop();
  timing_figures("banks walked in step");
  directed_check(timing_losses == 1, $sformatf("banks walked in step: %0d conflicts, expected 1", timing_losses));
  directed_check(timing_load_delay == 1,
                 $sformatf("banks walked in step: loads returned %0d cycles late in all, expected 1", timing_load_delay));
  directed_check(timing_grant_low[PORT_A] == 0 && timing_grant_low[PORT_B] == 1,
                 $sformatf("banks walked in step: grants low in %0d cycles on A and %0d on B, expected 0 and 1",
                           timing_grant_low[PORT_A], timing_grant_low[PORT_B]));
endtask

// Miss, dirty-victim miss and uncached load against the shared memory's own latency
task automatic penalty_case(string label, logic [31:0] byte_addr, sm_kind_e kind);
  longint granted;
  longint returned;
  longint accepted[$];
  longint ends[$];
  longint first_beat;
  longint stalled;
  longint rise;
  drain();
  @(negedge clk);
  granted = this_cycle() + 1;
  load(PORT_A, byte_addr);
  drain();
  expect_grant(PORT_A, granted, 1'b0, byte_addr);
  returned = next_rvalid(PORT_A, granted, this_cycle() - 1);
  stalled = first_stall(granted, this_cycle() - 1, 1'b1);
  rise = stalled > 0 ? grants_high(stalled, this_cycle() - 1) : -1;
  request_beats(granted, this_cycle() - 1, kind, accepted);
  response_ends(granted, this_cycle() - 1, ends);
  first_beat = -1;
  if (accepted.size() == 1)
    for (longint at = accepted[0]; at < this_cycle(); at++)
      if (port_trace_at(at).sm_rsp_beat) begin
        first_beat = at;
        break;
      end
  directed_check(accepted.size() == 1 && ends.size() >= 1 && first_beat > 0 && returned > 0 && rise > 0,
                 $sformatf("%s: %0d read requests, %0d responses, load returned in cycle %0d, grants back in cycle %0d",
                           label, accepted.size(), ends.size(), returned, rise));
  if (accepted.size() != 1 || ends.size() < 1 || first_beat <= 0 || returned <= 0 || rise <= 0) return;

  // The load's doubleword comes in the first response beat of a fill and of a read doubleword
  print_figure({label, ", load data after the grant in cycles"}, $sformatf("%0d", returned - granted));
  print_figure({label, ", shared-memory latency to the first response beat in cycles"},
               $sformatf("%0d", first_beat - accepted[0]));
  print_figure({label, ", shared-memory latency to the last response beat in cycles"},
               $sformatf("%0d", ends[0] - accepted[0]));
  print_figure({label, ", miss penalty of the load beyond the shared-memory latency in cycles"},
               $sformatf("%0d", returned - granted - 2 - (first_beat - accepted[0])));
  print_figure({label, ", stall cycles"}, $sformatf("%0d", stall_count(granted, rise)));
  print_figure({label, ", grant-low cycles beyond the shared-memory latency"},
               $sformatf("%0d", rise - granted - 1 - (ends[0] - accepted[0])));
  directed_check(returned > first_beat, $sformatf("%s: load data in cycle %0d, before the first response beat in %0d",
                                         label, returned, first_beat));
  directed_check(stalled == granted + 2, $sformatf("%s: l1d_stall rose in cycle %0d, expected %0d", label, stalled,
                                          granted + 2));
endtask

task automatic test_targets_miss();
  logic [31:0] dirty_line;
  set_port_rates(100, 100);
  cache_on(SIZE_4K);

  // Shared memory that answers one cycle after each request and sends beats back to back
  set_memory(100, 1, 0);
  penalty_case("clean miss", external_addr(CACHED_REGION, 0, 2, 3), SM_READ_LINE);

  // The same set again, so that the second miss evicts a dirty line
  dirty_line = external_addr(CACHED_REGION, 1, 2, 0);
  load(PORT_A, dirty_line);
  drain();
  store(PORT_A, external_addr(CACHED_REGION, 0, 2, 3), rng.next64());
  store(PORT_A, dirty_line, rng.next64());
  drain();
  load(PORT_A, external_addr(CACHED_REGION, 0, 2, 0));
  drain();
  penalty_case("miss with a dirty victim", external_addr(CACHED_REGION, 2, 2, 5), SM_READ_LINE);
  directed_check(model.victims >= 1, "the second miss evicted no dirty line");
  penalty_case("uncached load", external_addr(UNCACHED_REGION, 0, 1, 1), SM_READ_DWORD);
endtask
