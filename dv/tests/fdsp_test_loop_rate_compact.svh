// Loop rate of compact code at zero wait

// Loops of N execute packets of K slots in fetch packets with headers, run 40 times with
// zero-wait memories. Each loop has its own 4 KB region, its first fetch packet 32 bytes into
// it. An iteration must take from N to max(N, F) clocks, where F counts the fetch packets from
// the one of the first slot to the one of the last slot. With +EXACT_RATE, which the runs on
// the reference model alone set, it must take exactly N.
class compact_loop_rate_test extends fdsp_test;
  localparam bit [31:0] REGION_BASE = 32'h0002_0000;
  localparam bit [31:0] REGION_BYTES = 32'h0000_1000;
  localparam bit [31:0] LOOP_OFFSET = 32'h0000_0020;
  localparam bit [31:0] LOAD_A_ADDR = 32'h0000_4000;
  localparam bit [31:0] LOAD_B_ADDR = 32'h0000_6000;
  localparam int LOAD_BYTES = 4096;
  localparam int ITERATIONS = 40;
  localparam int WARM_UP = 2;
  localparam int SETUP_BYTES = 12;
  localparam int DETAILED_MISSES = 6;

  // Body layouts. Compact pairs every two compact slots in a row, mixed makes every other
  // word a pair where it can, sparse puts one pair in each fetch packet, and alternate puts
  // plain fetch packets between compact ones.
  localparam int LAYOUT_COMPACT = 0;
  localparam int LAYOUT_MIXED = 1;
  localparam int LAYOUT_ALTERNATE = 2;
  localparam int LAYOUT_SPARSE = 3;

  // Slot roles
  localparam int ROLE_COUNT = 8;
  localparam int ROLE_BRANCH = 9;

  typedef struct {
    bit compact;
    half_t half;
    word_t word;
    bit p;
    bit branch;
  } body_slot_t;

  int length;
  int sizes[$];
  int layouts[$];
  bit [31:0] offsets[$];
  bit exact;

  // One entry per loop, in region order
  int loop_sizes[$];
  int loop_layouts[$];
  bit [31:0] loop_starts[$];
  bit [31:0] loop_lasts[$];
  string loop_maps[$];
  bit loop_compact_branch[$];
  bit [31:0] packet_addrs[int][$];
  int loop_of[bit [31:0]];
  int packet_of[bit [31:0]];
  longint unsigned issue_clocks[int][int][$];

  // Fetch packet being filled
  bit [31:0] fp_addr;
  bit fp_header;
  int fp_words;
  string fp_map;
  bit compact_branch;

  function new(string test_name, int unsigned test_seed, int packets, int slots[$],
               int body_layouts[$], bit [31:0] starts[$]);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    length = packets;
    sizes = slots;
    layouts = body_layouts;
    offsets = starts;
    exact = $test$plusargs("EXACT_RATE");
  endfunction

  function string layout_name(int layout);
    case (layout)
      LAYOUT_COMPACT: return "compact";
      LAYOUT_MIXED: return "mixed";
      LAYOUT_SPARSE: return "sparse";
      default: return "alternate";
    endcase
  endfunction

  // Layout name padded for the table
  function string layout_column(int layout);
    string text;
    text = layout_name(layout);
    while (text.len() < 9) text = {text, " "};
    return text;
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
    if (exact) return length;
    packets = fetch_packets(index);
    return packets > length ? packets : length;
  endfunction

  // Units of a packet in slot order. The branch packet puts the count on .L1 and the
  // branch on .S1, so the branch reads 39 down to 0.
  function int role(int size, int position, bit branch_packet);
    int order[$];
    case (size)
      8: order = '{U_L1, U_M1, U_S1, U_D1, U_M2, U_L2, U_S2, U_D2};
      5: order = '{U_L1, U_S1, U_D1, U_L2, U_D2};
      default: order = branch_packet ? '{U_L1, U_S1} : '{U_D1, U_L2};
    endcase
    if (branch_packet && order[position] == U_L1) return ROLE_COUNT;
    if (branch_packet && order[position] == U_S1) return ROLE_BRANCH;
    return order[position];
  endfunction

  // The compact form where there is one, and the 32-bit instruction it expands to
  function body_slot_t encode(int slot_role);
    body_slot_t slot;
    slot.compact = 1'b1;
    slot.branch = 1'b0;
    slot.p = 1'b0;
    case (slot_role)
      U_L1: begin
        slot.half = c_add(SIDE_A, 1'b0, 10, 8);
        slot.word = rr(OPC_ADD, U_L1, 8, 10, 10);
      end
      U_S1: begin
        slot.half = c_sub(SIDE_A, 1'b1, 11, 10);
        slot.word = rr(OPC_SUB, U_S1, 10, 11, 11);
      end
      U_D1: begin
        slot.half = c_ldw_post(SIDE_A, 8, 4, 1);
        slot.word = ld(LS_W, AM_CST_POST, U_D1, 1, 4, 8);
      end
      U_L2: begin
        slot.half = c_add(SIDE_B, 1'b0, 10, 8);
        slot.word = rr(OPC_ADD, U_L2, 8, 10, 10);
      end
      U_S2: begin
        slot.half = c_sub(SIDE_B, 1'b1, 11, 10);
        slot.word = rr(OPC_SUB, U_S2, 10, 11, 11);
      end
      U_D2: begin
        slot.half = c_ldw_post(SIDE_B, 8, 4, 1);
        slot.word = ld(LS_W, AM_CST_POST, U_D2, 1, 4, 8);
      end
      U_M1, U_M2: begin
        slot.compact = 1'b0;
        slot.half = 0;
        slot.word = firs4a(slot_role, 14, 20, 16);
      end
      ROLE_COUNT: begin
        slot.half = c_addk(SIDE_A, 1'b0, 1, -1);
        slot.word = rk(OPC_ADDK, U_L1, -1, 1, 1);
      end
      default: begin
        slot.half = c_b(SIDE_A, 0);
        slot.word = bdisp(U_S1, 0, C_A1);
        slot.branch = 1'b1;
      end
    endcase
    return slot;
  endfunction

  // Open the next fetch packet, with a header unless plain. Every header names A1 for
  // the compact branch.
  function void open_fp(bit header);
    fp_addr = prog.here();
    fp_header = header;
    fp_words = 0;
    if (header) prog.fp_begin(1'b0, 2, 1'b0);
    if (fp_map != "") fp_map = {fp_map, " | "};
    if (header) fp_map = {fp_map, "H "};
    else fp_map = {fp_map, "P "};
  endfunction

  // Fill the rest of the fetch packet with NOP 1 packets and close it. A header packet
  // is filled with compact pairs, because a header without a compact word is undefined.
  function void close_fp();
    if (fp_header) begin
      while (fp_words < 7) begin
        void'(prog.fp_pair(c_nop(1), 1'b0, c_nop(1), 1'b0));
        fp_words++;
        fp_map = {fp_map, "-"};
      end
      if (prog.fp_layout == 0) $fatal(1, "%s: header packet at %h has no compact word", name, fp_addr);
      prog.fp_end();
    end else begin
      while (fp_words < 8) begin
        prog.img.write32(fp_addr + 4 * fp_words, nop(1));
        fp_words++;
        fp_map = {fp_map, "-"};
      end
      prog.org(fp_addr + 32);
    end
  endfunction

  function bit fp_full();
    return fp_words == (fp_header ? 7 : 8);
  endfunction

  // One 32-bit slot at the next word
  function bit [31:0] put_word(body_slot_t slot, string target);
    bit [31:0] where;
    word_t w;
    w = {slot.word[31:1], slot.p};
    if (fp_header) where = prog.fp_word(w);
    else begin
      where = fp_addr + 4 * fp_words;
      prog.img.write32(where, w);
    end
    if (slot.branch) prog.fixups.push_back('{where, target, 0});
    fp_words++;
    fp_map = {fp_map, "w"};
    return where;
  endfunction

  // Two compact slots at the next word
  function bit [31:0] put_pair(body_slot_t low, body_slot_t high, string target);
    bit [31:0] where;
    where = prog.fp_pair(low.half, low.p, high.half, high.p, low.branch ? target : "",
                         high.branch ? target : "");
    if (low.branch || high.branch) compact_branch = 1'b1;
    fp_words++;
    fp_map = {fp_map, "c"};
    return where;
  endfunction

  // One loop from start, with its body laid out as the layout asks
  function void loop(int index, string label, int size, int layout, bit [31:0] start);
    body_slot_t slots[$];
    bit [31:0] slot_addr[$];
    int total;
    int next;
    int items;
    bit want_pair;
    int branch_at;
    branch_at = length - 6;

    // Slots with their p-bits
    for (int packet = 0; packet < length; packet++) begin
      for (int position = 0; position < size; position++) begin
        body_slot_t slot;
        slot = encode(role(size, position, packet == branch_at));
        slot.p = position != size - 1;
        slots.push_back(slot);
      end
    end
    total = slots.size();

    // Single-cycle NOP packets up to the start
    fp_map = "";
    compact_branch = 1'b0;
    open_fp(1'b1);
    while (fp_addr + 4 * fp_words + 4 <= start) begin
      void'(prog.fp_pair(c_nop(1), 1'b0, c_nop(1), 1'b0));
      fp_words++;
      fp_map = {fp_map, "n"};
    end
    prog.label_at(label, start);
    next = 0;
    items = 0;
    if (start[1]) begin
      body_slot_t filler;
      filler = '{1'b1, c_nop(1), nop(1), 1'b0, 1'b0};
      slot_addr.push_back(put_pair(filler, slots[0], label) + 2);
      next = 1;
      items = 1;
    end

    // The body, a word at a time
    while (next < total) begin
      if (fp_full()) begin
        close_fp();
        open_fp(layout == LAYOUT_ALTERNATE ? !fp_header : 1'b1);
      end
      case (layout)
        LAYOUT_MIXED: want_pair = items % 2 == 0;
        LAYOUT_SPARSE: want_pair = prog.fp_layout == 0;
        default: want_pair = 1'b1;
      endcase
      want_pair &= fp_header;
      if (want_pair && next + 1 < total && slots[next].compact && slots[next+1].compact) begin
        bit [31:0] where;
        where = put_pair(slots[next], slots[next+1], label);
        slot_addr.push_back(where);
        slot_addr.push_back(where + 2);
        next += 2;
      end else begin
        slot_addr.push_back(put_word(slots[next], label));
        next++;
      end
      items++;
    end
    close_fp();

    loop_lasts.push_back(slot_addr[total-1]);
    loop_maps.push_back(fp_map);
    loop_compact_branch.push_back(compact_branch);
    for (int packet = 0; packet < length; packet++) begin
      packet_addrs[index].push_back(slot_addr[packet*size]);
      loop_of[slot_addr[packet*size]] = index;
      packet_of[slot_addr[packet*size]] = packet;
    end
    if (slot_addr[0] != start) $fatal(1, "%s: loop %0d laid at %h, not %h", name, index, slot_addr[0], start);
  endfunction

  virtual function void build();
    int count;
    count = sizes.size() * layouts.size() * offsets.size();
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
    prog.add_b(U_S1, "compact_setup_0");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));

    foreach (sizes[size_index]) begin
      foreach (layouts[layout_index]) begin
        foreach (offsets[offset_index]) begin
          int index;
          bit [31:0] region;
          bit [31:0] start;
          index  = loop_sizes.size();
          region = REGION_BASE + REGION_BYTES * index;
          start  = region + LOOP_OFFSET + offsets[offset_index];
          loop_sizes.push_back(sizes[size_index]);
          loop_layouts.push_back(layouts[layout_index]);
          loop_starts.push_back(start);

          // Count and load bases just ahead of the loop's first fetch packet
          prog.org(region);
          while (prog.here() < region + LOOP_OFFSET - SETUP_BYTES) void'(prog.pkt(nop(1)));
          prog.label($sformatf("compact_setup_%0d", index));
          void'(prog.pkt(mvk(U_S1, ITERATIONS - 1, 1), mvk(U_S2, int'(LOAD_B_ADDR), 4)));
          void'(prog.pkt(mvk(U_S1, int'(LOAD_A_ADDR), 4)));
          loop(index, $sformatf("compact_loop_%0d", index), sizes[size_index],
               layouts[layout_index], start);

          // On to the next region
          if (index < count - 1) begin
            prog.add_b(U_S1, $sformatf("compact_setup_%0d", index + 1));
            void'(prog.endp());
            void'(prog.pkt(nop(5)));
          end
        end
      end
    end
    $display("[%s] %0d loops of %0d packets, %0d iterations each, from %h, held to %s cycles", name,
             count, length, ITERATIONS, loop_starts[0], limit());
    epilogue();
  endfunction

  virtual function void issued(bit [31:0] addr, longint unsigned clock);
    int index;
    if (!loop_of.exists(addr)) return;
    index = loop_of[addr];
    issue_clocks[index][packet_of[addr]].push_back(clock);
    if (packet_of[addr] == 0 && issue_clocks[index][0].size() == 1)
      $display("[%s] loop %0d (%0d packets of %0d, %s) at %h entered at clock %0d", name, index,
               length, loop_sizes[index], layout_name(loop_layouts[index]), addr, clock);
  endfunction

  // Issue clocks of every packet in one iteration, from the iteration's first packet
  function string iteration_trace(int index, int iteration);
    string text;
    longint unsigned first;
    first = issue_clocks[index][0][iteration];
    text = "";
    for (int packet = 0; packet < length; packet++) begin
      if (issue_clocks[index][packet].size() <= iteration) text = {text, " ?"};
      else text = {text, $sformatf(" %0d", issue_clocks[index][packet][iteration] - first)};
    end
    return {text, $sformatf(", next %0d", issue_clocks[index][0][iteration+1] - first)};
  endfunction

  function string packet_list(int index);
    string text;
    text = "";
    for (int packet = 0; packet < length; packet++)
      text = {text, $sformatf(" %h", packet_addrs[index][packet])};
    return text;
  endfunction

  // Worst iteration after the warm-up against N and max(N, F)
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    int errors = 0;
    int misses[$];
    int worsts[int];
    string limit_text;
    limit_text = limit();
    $display("[%s] loop rate:    N   K  layout     branch  start      F  expected  fastest  worst", name);
    foreach (loop_starts[index]) begin
      int worst, worst_at, fastest, took;
      int seen;
      string verdict;
      string branch;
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
      if (fastest < length) verdict = "  fast";
      if (worst > bound(index)) verdict = "  slow";
      branch = loop_compact_branch[index] ? "16-bit" : "32-bit";
      $display("[%s] loop rate: %4d %3d  %s  %s  %h %3d %9d %8d %6d%s", name, length,
               loop_sizes[index], layout_column(loop_layouts[index]), branch, loop_starts[index],
               fetch_packets(index), bound(index), fastest, worst, verdict);
      if (fastest < length) begin
        $error("%s: loop at %h took %0d cycles in an iteration, fewer than its %0d packets", name,
               loop_starts[index], fastest, length);
        errors++;
      end
      if (worst > bound(index)) begin
        misses.push_back(index);

        // Show the first few in full, so that they can be rebuilt by hand
        if (misses.size() <= DETAILED_MISSES) begin
          $display("[%s] slow loop %0d, %0d packets of %0d, %s, from %h: up to %0d cycles an iteration, %s %0d with F %0d",
                   name, index, length, loop_sizes[index], layout_name(loop_layouts[index]),
                   loop_starts[index], worst, limit_text, bound(index), fetch_packets(index));
          $display("[%s]   fetch packets from %h: %s", name, {loop_starts[index][31:5], 5'd0},
                   loop_maps[index]);
          $display("[%s]   packets at%s", name, packet_list(index));
          $display("[%s]   iteration %0d issued its packets at%s", name, worst_at,
                   iteration_trace(index, worst_at));
        end
      end
    end

    // List the slow loops before the error, because Verilator stops at the first one
    foreach (misses[position])
      $display("[%s] slow loop, %0d packets of %0d, %s, at %h: up to %0d cycles an iteration, %s %0d with F %0d",
               name, length, loop_sizes[misses[position]], layout_name(loop_layouts[misses[position]]),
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

function automatic fdsp_test create_compact_loop_rate_test(string name, int unsigned seed);
  compact_loop_rate_test created;
  case (name)
    "loop_rate_compact_n6", "loop_rate_compact_n7", "loop_rate_compact_n9":
    created = new(name, seed, name.substr(19, name.len() - 1).atoi(), '{2, 5, 8}, '{
                  compact_loop_rate_test::LAYOUT_COMPACT, compact_loop_rate_test::LAYOUT_MIXED,
                  compact_loop_rate_test::LAYOUT_SPARSE, compact_loop_rate_test::LAYOUT_ALTERNATE}, '{
                  32'h00, 32'h06, 32'h0C, 32'h12, 32'h18, 32'h1A});
    default: return null;
  endcase
  return created;
endfunction
