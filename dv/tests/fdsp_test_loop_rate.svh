// Loop rate at zero wait

// Loops of N execute packets of K 32-bit instructions each, with no header, run 40 times
// with zero-wait memories. Each loop sits in its own 4 KB region at the same offset from the
// region base as its start address from 0x20000, so the addresses agree in their low 12 bits.
// An iteration must take from N to max(N, F) clocks, where F counts the fetch packets from the
// one of the first slot to the one of the last slot.
class loop_rate_test extends fdsp_test;
  localparam bit [31:0] REGION_BASE = 32'h0002_0000;
  localparam bit [31:0] REGION_BYTES = 32'h0000_1000;
  localparam bit [31:0] LOAD_A_ADDR = 32'h0000_4000;
  localparam bit [31:0] LOAD_B_ADDR = 32'h0000_6000;
  localparam int LOAD_BYTES = 4096;
  localparam int ITERATIONS = 40;
  localparam int WARM_UP = 2;
  localparam int SETUP_BYTES = 12;

  int length;
  int sizes[$];
  bit [31:0] offsets[$];

  // One entry per loop, in region order
  int loop_sizes[$];
  bit [31:0] loop_starts[$];
  int loop_at[bit [31:0]];
  longint unsigned issue_clocks[int][$];

  function new(string test_name, int unsigned test_seed, int packets, int instructions[$],
               bit [31:0] starts[$]);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    length = packets;
    sizes = instructions;
    offsets = starts;
  endfunction

  // Fetch packets that hold a slot of the loop
  function int fetch_packets(int index);
    bit [31:0] first, last;
    first = loop_starts[index];
    last = first + 4 * length * loop_sizes[index] - 4;
    return int'((last >> 5) - (first >> 5)) + 1;
  endfunction

  function int bound(int index);
    int packets;
    packets = fetch_packets(index);
    return packets > length ? packets : length;
  endfunction

  // Slot instructions in the order they are taken
  function word_t slot(int position);
    case (position)
      0: return ld(LS_DW, AM_CST_POST, U_D1, 1, 4, 10);
      1: return rr(OPC_XOR, U_L2, 10, 12, 12);
      2: return rr(OPC_ADD, U_S2, 11, 13, 13);
      3: return firs4a(U_M1, 14, 20, 16);
      4: return firs4a(U_M2, 14, 20, 16);
      5: return ld(LS_DW, AM_CST_POST, U_D2, 1, 4, 10);
      6: return rr(OPC_XOR, U_L1, 10, 12, 12);
      default: return rr(OPC_ADD, U_S1, 11, 13, 13);
    endcase
  endfunction

  // One loop. The branch is in packet N-6 with the count on .L1 beside it, or for K = 1
  // in the next packet, so that the branch reads 39 down to 0 either way.
  function void loop(string name, int size);
    int branch_at;
    branch_at = length - 6;
    prog.label(name);
    for (int packet = 0; packet < length; packet++) begin
      if (packet == branch_at) begin
        prog.add_b(U_S1, name, C_A1);
        if (size > 1) prog.add(rk(OPC_ADDK, U_L1, -1, 1, 1));
        for (int position = 0; position < size - 2; position++) prog.add(slot(position));
      end else if (size == 1 && packet == branch_at + 1) begin
        prog.add(rk(OPC_ADDK, U_L1, -1, 1, 1));
      end else begin
        for (int position = 0; position < size; position++) prog.add(slot(position));
      end
      void'(prog.endp());
    end
  endfunction

  virtual function void build();
    int count;
    count = sizes.size() * offsets.size();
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
    prog.add_b(U_S1, "rate_setup_0");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));

    foreach (sizes[size_index]) begin
      foreach (offsets[offset_index]) begin
        int index;
        bit [31:0] region;
        bit [31:0] start;
        index  = loop_sizes.size();
        region = REGION_BASE + REGION_BYTES * index;
        start  = region + offsets[offset_index];
        loop_sizes.push_back(sizes[size_index]);
        loop_starts.push_back(start);
        loop_at[start] = index;

        // Count, load bases, then the loop right behind them
        prog.org(region);
        while (prog.here() < start - SETUP_BYTES) void'(prog.pkt(nop(1)));
        prog.label($sformatf("rate_setup_%0d", index));
        void'(prog.pkt(mvk(U_S1, ITERATIONS - 1, 1), mvk(U_S2, int'(LOAD_B_ADDR), 4)));
        void'(prog.pkt(mvk(U_S1, int'(LOAD_A_ADDR), 4)));
        loop($sformatf("rate_loop_%0d", index), sizes[size_index]);

        // On to the next region
        if (index < count - 1) begin
          prog.add_b(U_S1, $sformatf("rate_setup_%0d", index + 1));
          void'(prog.endp());
          void'(prog.pkt(nop(5)));
        end
      end
    end
    $display("[%s] %0d loops of %0d packets, %0d iterations each, from %h", name, count, length,
             ITERATIONS, loop_starts[0]);
    epilogue();
  endfunction

  virtual function void issued(bit [31:0] addr, longint unsigned clock);
    int index;
    if (!loop_at.exists(addr)) return;
    index = loop_at[addr];
    issue_clocks[index].push_back(clock);
    if (issue_clocks[index].size() == 1)
      $display("[%s] loop %0d of %0d packets of %0d at %h entered at clock %0d", name, index, length,
               loop_sizes[index], addr, clock);
  endfunction

  // Worst iteration after the warm-up against N and max(N, F)
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    int errors = 0;
    string misses[$];
    $display("[%s] loop rate:    N   K  start     F  expected  worst", name);
    foreach (loop_starts[index]) begin
      int worst, fastest, took;
      string verdict;
      int seen;
      seen = issue_clocks.exists(index) ? issue_clocks[index].size() : 0;
      if (seen != ITERATIONS) begin
        $error("%s: loop at %h issued its first packet %0d times, %0d expected", name,
               loop_starts[index], seen, ITERATIONS);
        errors++;
        continue;
      end
      worst = 0;
      fastest = 0;
      for (int iteration = WARM_UP; iteration < ITERATIONS - 1; iteration++) begin
        took = int'(issue_clocks[index][iteration+1] - issue_clocks[index][iteration]);
        if (took > worst) worst = took;
        if (iteration == WARM_UP || took < fastest) fastest = took;
      end
      verdict = worst > bound(index) ? "  slow" : "";
      $display("[%s] loop rate: %4d %3d  %h %3d %9d %6d%s", name, length, loop_sizes[index],
               loop_starts[index], fetch_packets(index), bound(index), worst, verdict);
      if (fastest < length) begin
        $error("%s: loop at %h took %0d cycles in an iteration, fewer than its %0d packets", name,
               loop_starts[index], fastest, length);
        errors++;
      end
      if (worst > bound(index))
        misses.push_back($sformatf(
                         "%0d packets of %0d at %h: up to %0d cycles an iteration, max(N, F) %0d with F %0d",
                         length, loop_sizes[index], loop_starts[index], worst, bound(index),
                         fetch_packets(index)));
    end

    // List the slow loops before the error, because Verilator stops at the first one
    foreach (misses[index]) $display("[%s] slow loop, %s", name, misses[index]);
    $display("[%s] %0d of %0d loops slower than max(N, F)", name, misses.size(), loop_starts.size());
    if (misses.size() > 0) begin
      $error("%s: %0d of %0d loops slower than max(N, F)", name, misses.size(), loop_starts.size());
      errors += misses.size();
    end
    return errors;
  endfunction
endclass

function automatic fdsp_test create_loop_rate_test(string name, int unsigned seed);
  loop_rate_test created;
  case (name)
    "loop_rate_n6", "loop_rate_n7", "loop_rate_n9", "loop_rate_n12", "loop_rate_n16",
        "loop_rate_n24":
    created = new(name, seed, name.substr(11, name.len() - 1).atoi(), '{1, 4, 7, 8}, '{
                  32'h0C, 32'h10, 32'h14, 32'h18, 32'h1C, 32'h20, 32'h24, 32'h28});
    "loop_rate_aligned": created = new(name, seed, 6, '{8}, '{32'h20});
    default: return null;
  endcase
  return created;
endfunction
