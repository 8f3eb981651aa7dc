// Port trace and claim timing for the directed tests

// One cycle at the ports, sampled in the middle of the cycle
typedef struct {
  longint       cycle;
  bit           rst_n;
  logic [1:0]   req;
  logic [1:0]   gnt;
  logic [1:0]   we;
  logic [31:3]  addr[PORTS];
  logic [1:0]   rvalid;
  logic [63:0]  rdata[PORTS];
  logic         stall;
  logic         fault;
  logic         sm_req_beat;
  logic [1:0]   sm_kind;
  logic         sm_req_last;
  logic         sm_rsp_beat;
  logic         sm_rsp_last;
  logic         sm_rsp_ready;
} port_trace_t;

localparam int PORT_TRACE_LIMIT = 16384;

port_trace_t port_trace[$];
bit print_port_trace = $test$plusargs("PORT_TRACE");
int directed_checks = 0;

// Claim timing state: accesses granted and not yet through their claim edge
typedef struct {
  int          port;
  bit          we;
  logic [31:3] addr;
  logic [7:0]  banks;
  longint      granted;
  longint      claim_cycle;
  int          losses;
} claim_t;

bit timing_on = 1'b0;
string timing_label = "";
claim_t claim_queue[$];
longint rvalid_due[PORTS][$];
bit claim_held[PORTS] = '{1'b0, 1'b0};
longint timing_cycles = 0;
longint timing_grants[PORTS] = '{0, 0};
longint timing_grant_low[PORTS] = '{0, 0};
longint timing_loads = 0;
longint timing_fast_loads = 0;
longint timing_losses = 0;
longint timing_load_losses = 0;
longint timing_load_delay = 0;
longint timing_load_grants[PORTS][$];
longint timing_stall = 0;

// Label of the cycle now running, as the testbench counts it at the edge that ends it
function automatic longint this_cycle();
  return cycle + 1;
endfunction

function automatic void directed_check(bit condition, string message);
  directed_checks++;
  other_checks++;
  if (!condition) fail(message);
endfunction

function automatic bit in_port_trace(longint at);
  return port_trace.size() > 0 && at >= port_trace[0].cycle && at <= port_trace[$].cycle;
endfunction

function automatic port_trace_t port_trace_at(longint at);
  port_trace_t none;
  if (!in_port_trace(at)) begin
    fail($sformatf("cycle %0d is not in the port trace", at));
    none.cycle = -1;
    return none;
  end
  return port_trace[at-port_trace[0].cycle];
endfunction

// Banks that an access claims, by its class
function automatic logic [7:0] claim_banks(logic [31:3] addr);
  logic [31:0] offset;
  if (in_ram_window(addr)) begin
    offset = {addr, 3'b0} - RAM_BASE;
    if (offset >= model.sram_bytes()) return 8'h00;
    return 8'h01 << offset[5:3];
  end
  if (in_reg_window(addr)) return 8'h00;
  return (8'h01 << addr[5:3]) | (8'h01 << (addr[5:3] ^ 3'd4));
endfunction

// Settle the claims at the edge that ends this cycle, oldest first
function automatic void settle_claims(longint now);
  int order[$];
  logic [7:0] taken;
  for (int index = 0; index < claim_queue.size(); index++)
    if (claim_queue[index].claim_cycle == now) order.push_back(index);
  order.sort() with (claim_queue[item].granted * 2 + claim_queue[item].port);

  // A bank goes to its oldest claimant even when that claimant loses another of its banks
  taken = '0;
  foreach (order[position]) begin
    claim_t entry;
    entry = claim_queue[order[position]];
    if ((entry.banks & taken) == 0) begin
      claim_queue[order[position]].claim_cycle = -1;
      if (!entry.we) begin
        rvalid_due[entry.port].push_back(now + 2);
        timing_loads++;
        if (entry.losses == 0) timing_fast_loads++;
      end
    end else begin
      claim_queue[order[position]].claim_cycle = now + 1;
      claim_queue[order[position]].losses++;
      timing_losses++;
      if (!entry.we) timing_load_losses++;
    end
    taken |= entry.banks;
  end

  for (int index = claim_queue.size() - 1; index >= 0; index--)
    if (claim_queue[index].claim_cycle < 0) claim_queue.delete(index);
  for (int port = 0; port < PORTS; port++) begin
    claim_held[port] = 1'b0;
    foreach (claim_queue[index]) if (claim_queue[index].port == port && claim_queue[index].losses > 0) claim_held[port] = 1'b1;
  end
endfunction

// Compare one cycle with the claim rule
function automatic void check_timing(port_trace_t now);
  timing_cycles++;
  if (now.stall !== 1'b0) begin
    timing_stall++;
    fail($sformatf("%s: l1d_stall is %b in cycle %0d with no blocking operation", timing_label,
                   now.stall, now.cycle));
  end
  for (int port = 0; port < PORTS; port++) begin
    bit want_rvalid;
    if (now.gnt[port] !== !claim_held[port])
      fail($sformatf("%s: port %s grant is %b in cycle %0d, the claim rule gives %b", timing_label,
                     port_name(port), now.gnt[port], now.cycle, !claim_held[port]));
    if (now.gnt[port] !== 1'b1) timing_grant_low[port]++;
    want_rvalid = rvalid_due[port].size() > 0 && rvalid_due[port][0] == now.cycle;
    if (want_rvalid) void'(rvalid_due[port].pop_front());
    if (now.rvalid[port] === 1'b1 && timing_load_grants[port].size() > 0)
      timing_load_delay += now.cycle - timing_load_grants[port].pop_front() - 2;
    if (now.rvalid[port] !== want_rvalid)
      fail($sformatf("%s: port %s rvalid is %b in cycle %0d, the claim rule gives %b", timing_label,
                     port_name(port), now.rvalid[port], now.cycle, want_rvalid));
    if (now.req[port] && now.gnt[port] === 1'b1) begin
      claim_t entry;
      entry.port = port;
      entry.we = now.we[port];
      entry.addr = now.addr[port];
      entry.banks = claim_banks(now.addr[port]);
      entry.granted = now.cycle;
      entry.claim_cycle = now.we[port] ? now.cycle + 1 : now.cycle;
      entry.losses = 0;
      claim_queue.push_back(entry);
      timing_grants[port]++;
      if (!now.we[port]) timing_load_grants[port].push_back(now.cycle);
    end
  end
  settle_claims(now.cycle);
endfunction

// Sample the ports in the middle of every cycle
always @(negedge clk) begin
  port_trace_t now;
  now.cycle = this_cycle();
  now.rst_n = rst_n;
  now.req = {db_req, da_req};
  now.gnt = {db_gnt, da_gnt};
  now.we = {db_we, da_we};
  now.addr[PORT_A] = da_addr;
  now.addr[PORT_B] = db_addr;
  now.rvalid = {db_rvalid, da_rvalid};
  now.rdata[PORT_A] = da_rdata;
  now.rdata[PORT_B] = db_rdata;
  now.stall = l1d_stall;
  now.fault = l1d_fault;
  now.sm_req_beat = sm_req_valid === 1'b1 && sm_req_ready === 1'b1;
  now.sm_kind = sm_req_kind;
  now.sm_req_last = sm_req_last;
  now.sm_rsp_beat = sm_rsp_valid === 1'b1 && sm_rsp_ready === 1'b1;
  now.sm_rsp_last = sm_rsp_last;
  now.sm_rsp_ready = sm_rsp_ready;
  if (print_port_trace)
    $display("ports %0d: rst_n %b req %b gnt %b we %b addr %h %h rvalid %b stall %b fault %b sm req %b kind %0d rsp %b last %b",
             now.cycle, now.rst_n, now.req, now.gnt, now.we, {now.addr[PORT_A], 3'b0},
             {now.addr[PORT_B], 3'b0}, now.rvalid, now.stall, now.fault, now.sm_req_beat,
             now.sm_kind, now.sm_rsp_beat, now.sm_rsp_last);
  port_trace.push_back(now);
  if (port_trace.size() > PORT_TRACE_LIMIT) void'(port_trace.pop_front());
  if (timing_on) check_timing(now);
end

// Start the claim check with nothing in flight
task automatic timing_start(string label);
  drain();
  @(negedge clk);
  claim_queue.delete();
  for (int port = 0; port < PORTS; port++) begin
    rvalid_due[port].delete();
    claim_held[port] = 1'b0;
    timing_grants[port] = 0;
    timing_grant_low[port] = 0;
    timing_load_grants[port].delete();
  end
  timing_cycles = 0;
  timing_loads = 0;
  timing_fast_loads = 0;
  timing_losses = 0;
  timing_load_losses = 0;
  timing_load_delay = 0;
  timing_stall = 0;
  timing_label = label;
  timing_on = 1'b1;
endtask

// Stop it once every access has claimed and every load has returned
task automatic timing_stop();
  longint start;
  start = this_cycle();
  wait_ports();
  while (claim_queue.size() > 0 || rvalid_due[PORT_A].size() > 0 || rvalid_due[PORT_B].size() > 0) begin
    @(negedge clk);
    if (this_cycle() - start > 200) begin
      fail($sformatf("%s: %0d accesses still claiming after 200 cycles", timing_label, claim_queue.size()));
      break;
    end
  end
  @(negedge clk);
  timing_on = 1'b0;
endtask

// Wait until the cycle now running is the given one
task automatic wait_until_cycle(longint at);
  if (this_cycle() > at) fail($sformatf("cycle %0d already passed, now %0d", at, this_cycle()));
  while (this_cycle() < at) @(negedge clk);
endtask

// Cycles in which a port transferred a request
function automatic void grants_between(int port, longint first, longint last,
                                       ref longint cycles[$], ref logic [31:3] addresses[$]);
  cycles.delete();
  addresses.delete();
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.req[port] && now.gnt[port] === 1'b1) begin
      cycles.push_back(at);
      addresses.push_back(now.addr[port]);
    end
  end
endfunction

// The port must transfer exactly this request in exactly this cycle
function automatic void expect_grant(int port, longint at, bit store_access, logic [31:0] byte_addr);
  port_trace_t now;
  now = port_trace_at(at);
  directed_check(now.req[port] === 1'b1 && now.gnt[port] === 1'b1 && now.we[port] === store_access &&
            now.addr[port] === byte_addr[31:3],
        $sformatf("sequence not reached: port %s %s %h expected granted in cycle %0d, seen req %b gnt %b we %b addr %h",
                  port_name(port), store_access ? "store" : "load", byte_addr, at, now.req[port],
                  now.gnt[port], now.we[port], {now.addr[port], 3'b0}));
endfunction

// First cycle from a start at which a port's rvalid is high
function automatic longint next_rvalid(int port, longint first, longint last);
  for (longint at = first; at <= last; at++) if (port_trace_at(at).rvalid[port] === 1'b1) return at;
  return -1;
endfunction

// Load data of the first load granted on a port from a cycle, against a value worked out by hand
function automatic void expect_rdata(int port, longint granted, logic [63:0] value, string label);
  longint at;
  at = next_rvalid(port, granted + 2, this_cycle() - 1);
  directed_check(at > 0 && port_trace_at(at).rdata[port] === value,
                 $sformatf("%s: port %s returned %h in cycle %0d, expected %h", label, port_name(port),
                           at > 0 ? port_trace_at(at).rdata[port] : 64'bx, at, value));
endfunction

function automatic longint first_stall(longint first, longint last, bit level);
  for (longint at = first; at <= last; at++) if (port_trace_at(at).stall === level) return at;
  return -1;
endfunction

function automatic int stall_count(longint first, longint last);
  int count;
  count = 0;
  for (longint at = first; at <= last; at++) if (port_trace_at(at).stall === 1'b1) count++;
  return count;
endfunction

// Stall windows between two cycles, each as its first and last cycle
function automatic void stall_windows(longint first, longint last, ref longint starts[$],
                                      ref longint ends[$]);
  bit in_window;
  starts.delete();
  ends.delete();
  in_window = 1'b0;
  for (longint at = first; at <= last; at++) begin
    bit high;
    high = port_trace_at(at).stall === 1'b1;
    if (high && !in_window) starts.push_back(at);
    if (!high && in_window) ends.push_back(at - 1);
    in_window = high;
  end
  if (in_window) ends.push_back(last);
endfunction

// First cycle from a start in which both grants are high
function automatic longint grants_high(longint first, longint last);
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.gnt === 2'b11) return at;
  end
  return -1;
endfunction

// Accepted request beats of a kind between two cycles
function automatic void request_beats(longint first, longint last, sm_kind_e kind,
                                      ref longint cycles[$]);
  cycles.delete();
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.sm_req_beat && now.sm_kind == kind) cycles.push_back(at);
  end
endfunction

function automatic void response_ends(longint first, longint last, ref longint cycles[$]);
  cycles.delete();
  for (longint at = first; at <= last; at++) begin
    port_trace_t now;
    now = port_trace_at(at);
    if (now.sm_rsp_beat && now.sm_rsp_last) cycles.push_back(at);
  end
endfunction

// Wait for the stall to reach a level, failing after a limit
task automatic wait_stall(bit level, int limit, output longint at);
  longint start;
  start = this_cycle();
  at = -1;
  while (this_cycle() - start < limit) begin
    @(negedge clk);
    if (l1d_stall === level) begin
      at = this_cycle();
      return;
    end
  end
  fail($sformatf("l1d_stall did not become %b within %0d cycles of cycle %0d", level, limit, start));
endtask

// Reset now, in the middle of whatever runs
task automatic reset_here(int cycles);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  $display("[%s] reset for %0d cycles, released in cycle %0d", test_name, cycles, this_cycle());
endtask

// Record reads must be checked by the model, never left open
task automatic read_record_checked(int port);
  int reads_before;
  reads_before = model.unknown_record_reads;
  read_faults(port);
  wait_ports();
  directed_check(model.unknown_record_reads == reads_before,
                 "the model could not predict a fault record read, so it went unchecked");
endtask

// Cache of a size with the test's region cacheable
task automatic cache_on(logic [2:0] code);
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, code);
  drain();
endtask

// Set index of a line, for the test's own bookkeeping
function automatic int line_set(logic [31:0] byte_addr);
  return int'(set_of(model.size_code, byte_addr[31:3]));
endfunction

function automatic int line_way(logic [31:0] byte_addr);
  return model.lookup(byte_addr[31:3], line_set(byte_addr));
endfunction

function automatic void print_figure(string name, string value);
  $display("[%s] figure %s: %s", test_name, name, value);
endfunction

// Figures of the last claim check, each on its own line
function automatic void timing_figures(string label);
  print_figure({label, ", cycles"}, $sformatf("%0d", timing_cycles));
  print_figure({label, ", stall cycles"}, $sformatf("%0d", timing_stall));
  print_figure({label, ", bank conflicts by the claim rule"}, $sformatf("%0d", timing_losses));
  print_figure({label, ", bank conflicts of loads"}, $sformatf("%0d", timing_load_losses));
  print_figure({label, ", load delay seen beyond two cycles"}, $sformatf("%0d", timing_load_delay));
  print_figure({label, ", loads returned in two cycles"},
               $sformatf("%0d of %0d", timing_fast_loads, timing_loads));
  print_figure({label, ", port A grants and low-grant cycles"},
               $sformatf("%0d, %0d", timing_grants[PORT_A], timing_grant_low[PORT_A]));
  print_figure({label, ", port B grants and low-grant cycles"},
               $sformatf("%0d, %0d", timing_grants[PORT_B], timing_grant_low[PORT_B]));
endfunction
