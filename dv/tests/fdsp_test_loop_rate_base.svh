// Loop-rate measurement

// Shared by the loop-rate tests. Each loop has its own 4 KB region and runs 40 times with
// zero-wait memories. An iteration must take from N to max(N, F) clocks, where F counts the
// fetch packets from the one of the first slot to the one of the last slot. With +EXACT_RATE,
// which the runs on the reference model alone may set, it must take exactly N.
class loop_rate_base extends fdsp_test;
  localparam bit [31:0] REGION_BASE = 32'h0002_0000;
  localparam bit [31:0] REGION_BYTES = 32'h0000_1000;
  localparam bit [31:0] LOAD_A_ADDR = 32'h0000_4000;
  localparam bit [31:0] LOAD_B_ADDR = 32'h0000_6000;
  localparam int LOAD_BYTES = 4096;
  localparam int ITERATIONS = 40;
  localparam int WARM_UP = 2;
  localparam int SETUP_BYTES = 12;

  bit exact;
  int detailed_misses = 6;

  // One entry per loop, in region order
  int loop_lengths[$];
  bit [31:0] loop_starts[$];
  bit [31:0] loop_lasts[$];
  string loop_notes[$];
  string loop_maps[$];
  bit [31:0] packet_addrs[int][$];
  int loop_of[bit [31:0]];
  int packet_of[bit [31:0]];
  longint unsigned issue_clocks[int][int][$];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    exact = $test$plusargs("EXACT_RATE");
  endfunction

  // Columns of the table that describe a loop, and their headings
  virtual function string columns_heading();
    return "";
  endfunction

  virtual function string columns(int index);
    return "";
  endfunction

  // Register a loop by the address of each packet and of its last slot. The note describes
  // the loop in messages, and the map of its fetch packets is shown under a slow loop.
  function int add_loop(bit [31:0] packets[$], bit [31:0] last, string note, string map = "");
    int index;
    index = loop_starts.size();
    loop_lengths.push_back(packets.size());
    loop_starts.push_back(packets[0]);
    loop_lasts.push_back(last);
    loop_notes.push_back(note);
    loop_maps.push_back(map);
    foreach (packets[packet]) begin
      if (loop_of.exists(packets[packet]))
        $fatal(1, "%s: packet at %h belongs to two loops", name, packets[packet]);
      packet_addrs[index].push_back(packets[packet]);
      loop_of[packets[packet]] = index;
      packet_of[packets[packet]] = packet;
    end
    return index;
  endfunction

  function bit [31:0] region(int index);
    return REGION_BASE + REGION_BYTES * index;
  endfunction

  // Fetch packets that hold a slot of the loop
  function int fetch_packets(int index);
    return int'((loop_lasts[index] >> 5) - (loop_starts[index] >> 5)) + 1;
  endfunction

  function string limit();
    if (exact) return "N";
    return "max(N, F)";
  endfunction

  function int bound(int index);
    int packets;
    if (exact) return loop_lengths[index];
    packets = fetch_packets(index);
    return packets > loop_lengths[index] ? packets : loop_lengths[index];
  endfunction

  // Load data, the prologue and the multiplier operands, then on to the first loop
  function void begin_program(string first);
    for (int offset = 0; offset < LOAD_BYTES; offset += 4) begin
      data.write32(LOAD_A_ADDR + offset, rng.next());
      data.write32(LOAD_B_ADDR + offset, rng.next());
    end
    prologue();

    // Multiplier operands on both sides
    for (int reg_num = 14; reg_num < 16; reg_num++)
      constant_pair(reg_num, rng.next(), reg_num, rng.next());
    for (int reg_num = 20; reg_num < 24; reg_num++)
      constant_pair(reg_num, rng.next(), reg_num, rng.next());
    branch_to(first);
  endfunction

  // Count and load bases in the 12 bytes before entry, from the start of the region
  function void setup(string label, int index, bit [31:0] entry);
    prog.org(region(index));
    while (prog.here() < entry - SETUP_BYTES) void'(prog.pkt(nop(1)));
    prog.label(label);
    void'(prog.pkt(mvk(U_S1, ITERATIONS - 1, 1), mvk(U_S2, int'(LOAD_B_ADDR), 4)));
    void'(prog.pkt(mvk(U_S1, int'(LOAD_A_ADDR), 4)));
  endfunction

  function void branch_to(string label);
    prog.add_b(U_S1, label);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void issued(bit [31:0] addr, longint unsigned clock);
    int index;
    if (!loop_of.exists(addr)) return;
    index = loop_of[addr];
    issue_clocks[index][packet_of[addr]].push_back(clock);
    if (packet_of[addr] == 0 && issue_clocks[index][0].size() == 1)
      $display("[%s] loop %0d (%0d packets, %s) at %h entered at clock %0d", name, index,
               loop_lengths[index], loop_notes[index], addr, clock);
  endfunction

  // Issue clocks of every packet in one iteration, from the iteration's first packet
  function string iteration_trace(int index, int iteration);
    string text;
    longint unsigned first;
    first = issue_clocks[index][0][iteration];
    text = "";
    for (int packet = 0; packet < loop_lengths[index]; packet++) begin
      if (!issue_clocks[index].exists(packet) || issue_clocks[index][packet].size() <= iteration)
        text = {text, " ?"};
      else text = {text, $sformatf(" %0d", issue_clocks[index][packet][iteration] - first)};
    end
    return {text, $sformatf(", next %0d", issue_clocks[index][0][iteration+1] - first)};
  endfunction

  function string packet_list(int index);
    string text;
    text = "";
    for (int packet = 0; packet < loop_lengths[index]; packet++)
      text = {text, $sformatf(" %h", packet_addrs[index][packet])};
    return text;
  endfunction

  // A slow loop in full, so that it can be rebuilt by hand
  virtual function void show_miss(int index, int worst, int worst_at);
    $display("[%s] slow loop %0d, %0d packets, %s, from %h: up to %0d cycles an iteration, %s %0d with F %0d",
             name, index, loop_lengths[index], loop_notes[index], loop_starts[index], worst,
             limit(), bound(index), fetch_packets(index));
    if (loop_maps[index] != "")
      $display("[%s]   fetch packets from %h: %s", name, {loop_starts[index][31:5], 5'd0},
               loop_maps[index]);
    $display("[%s]   packets at%s", name, packet_list(index));
    $display("[%s]   iteration %0d issued its packets at%s", name, worst_at,
             iteration_trace(index, worst_at));
  endfunction

  // Worst iteration after the warm-up against N and the limit
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    int errors = 0;
    int misses[$];
    int worsts[int];
    string limit_text;
    limit_text = limit();
    $display("[%s] loop rate:    N %s  start      F  expected  fastest  worst", name,
             columns_heading());
    foreach (loop_starts[index]) begin
      int worst, worst_at, fastest, took;
      int seen;
      string verdict;
      seen = issue_clocks.exists(index) && issue_clocks[index].exists(0) ?
          issue_clocks[index][0].size() : 0;
      if (seen != ITERATIONS) begin
        $error("%s: loop at %h issued its first packet %0d times, %0d expected", name,
               loop_starts[index], seen, ITERATIONS);
        errors++;
        continue;
      end
      worst = 0;
      worst_at = WARM_UP;
      fastest = 0;
      for (int iteration = WARM_UP; iteration < ITERATIONS - 1; iteration++) begin
        took = int'(issue_clocks[index][0][iteration+1] - issue_clocks[index][0][iteration]);
        if (took > worst) begin
          worst = took;
          worst_at = iteration;
        end
        if (iteration == WARM_UP || took < fastest) fastest = took;
      end
      worsts[index] = worst;
      verdict = "";
      if (fastest < loop_lengths[index]) verdict = "  fast";
      if (worst > bound(index)) verdict = "  slow";
      $display("[%s] loop rate: %4d %s  %h %3d %9d %8d %6d%s", name, loop_lengths[index],
               columns(index), loop_starts[index], fetch_packets(index), bound(index), fastest,
               worst, verdict);
      if (fastest < loop_lengths[index]) begin
        $error("%s: loop at %h took %0d cycles in an iteration, fewer than its %0d packets", name,
               loop_starts[index], fastest, loop_lengths[index]);
        errors++;
      end
      if (worst > bound(index)) begin
        misses.push_back(index);
        if (misses.size() <= detailed_misses) show_miss(index, worst, worst_at);
      end
    end

    // List the slow loops before the error, because Verilator stops at the first one
    foreach (misses[position])
      $display("[%s] slow loop, %0d packets, %s, at %h: up to %0d cycles an iteration, %s %0d with F %0d",
               name, loop_lengths[misses[position]], loop_notes[misses[position]],
               loop_starts[misses[position]], worsts[misses[position]], limit_text,
               bound(misses[position]), fetch_packets(misses[position]));
    $display("[%s] %0d of %0d loops slower than %s", name, misses.size(), loop_starts.size(), limit_text);
    if (misses.size() > 0) begin
      $error("%s: %0d of %0d loops slower than %s", name, misses.size(), loop_starts.size(), limit_text);
      errors += misses.size();
    end
    return errors;
  endfunction
endclass
