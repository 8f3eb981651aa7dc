// Loop rate of random layouts at zero wait

// Loops of 6 to 24 execute packets of 1 to 8 slots each. Each packet takes its units in
// random order, and the loop starts at a random word or halfword of its first fetch packet,
// laid out in a random mix of plain and header fetch packets, 32-bit words and compact pairs.
// The directed test lays one fixed loop out from word 5 in each of the four fixed layouts.
class random_loop_rate_test extends compact_loop_base;
  localparam int MIN_PACKETS = 6;
  localparam int MAX_PACKETS = 24;
  localparam int MAX_SLOTS = 8;

  int loops;
  int fixed_sizes[$];
  int fixed_layouts[$];
  bit [31:0] fixed_offset;

  // One entry per loop, in region order
  int loop_layouts[$];
  int loop_slots[$];
  int loop_headers[$];
  int loop_pairs[$];
  bit loop_compact_branch[$];

  function new(string test_name, int unsigned test_seed, int random_loops);
    super.new(test_name, test_seed);
    loops = random_loops;
    detailed_misses = random_loops;
  endfunction

  // A fixed loop laid out from offset in the loop's first fetch packet in each layout
  function void add_fixed(int sizes[$], int layouts[$], bit [31:0] offset);
    fixed_sizes = sizes;
    fixed_layouts = layouts;
    fixed_offset = offset;
    detailed_misses = loops + layouts.size();
  endfunction

  virtual function string columns_heading();
    return "slots  layout     headers  pairs  branch";
  endfunction

  virtual function string columns(int index);
    string chances;
    chances = "      -      -";
    if (loop_layouts[index] == LAYOUT_RANDOM)
      chances = $sformatf("   %3d%%   %3d%%", loop_headers[index], loop_pairs[index]);
    return $sformatf("%5d  %s%s  %s", loop_slots[index], layout_column(loop_layouts[index]),
                     chances, loop_compact_branch[index] ? "16-bit" : "32-bit");
  endfunction

  function bit holds(int list[$], int value);
    foreach (list[position]) if (list[position] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Shuffle from the test's own generator, so that both simulators draw the same loops
  function void shuffle(ref int list[$]);
    for (int position = list.size() - 1; position > 0; position--) begin
      int other;
      int kept;
      other = rng.range(0, position);
      kept = list[position];
      list[position] = list[other];
      list[other] = kept;
    end
  endfunction

  // Count values from lo to hi, each once in turn and the rest drawn, in random order
  function void deal(int lo, int hi, int count, ref int values[$]);
    values.delete();
    for (int value = lo; values.size() < count && value <= hi; value++) values.push_back(value);
    while (values.size() < count) values.push_back(rng.range(lo, hi));
    shuffle(values);
  endfunction

  // Units of one packet in slot order. The branch packet has the branch on .S1 and, unless
  // it has one slot, the count on .L1. Otherwise the next packet has the count on .L1, so
  // that the branch reads 39 down to 0 either way. Fixed loops take the units in the order
  // of the compact tests' full packets.
  function void packet_roles(int size, bit branch_packet, bit count_packet, bit random_order,
                             ref int roles[$]);
    int order[$];
    int units[$];
    int rest[$];
    order = '{U_L1, U_M1, U_S1, U_D1, U_M2, U_L2, U_S2, U_D2};

    // Units the branch and the count need, then the rest
    if (branch_packet) units.push_back(U_S1);
    if ((branch_packet && size > 1) || count_packet) units.push_back(U_L1);
    foreach (order[position]) if (!holds(units, order[position])) rest.push_back(order[position]);
    if (random_order) shuffle(rest);
    while (units.size() < size) units.push_back(rest.pop_front());

    // Slot order
    if (random_order) shuffle(units);
    else begin
      int sorted[$];
      foreach (order[position]) if (holds(units, order[position])) sorted.push_back(order[position]);
      units = sorted;
    end

    roles.delete();
    foreach (units[position]) begin
      if (branch_packet && units[position] == U_S1) roles.push_back(ROLE_BRANCH);
      else if ((branch_packet || count_packet) && units[position] == U_L1) roles.push_back(ROLE_COUNT);
      else roles.push_back(units[position]);
    end
  endfunction

  function bit on_m(int slot_role);
    return slot_role == U_M1 || slot_role == U_M2;
  endfunction

  // A halfword start puts the first slot in the high half of a pair, so it must have a
  // compact form
  function void compact_first(ref int roles[$]);
    int spare[$];
    foreach (roles[position]) begin
      if (!on_m(roles[position])) begin
        int first;
        first = roles[0];
        roles[0] = roles[position];
        roles[position] = first;
        return;
      end
    end
    spare = '{U_L1, U_S1, U_D1, U_L2, U_S2, U_D2};
    foreach (spare[position]) begin
      if (!holds(roles, spare[position])) begin
        roles[0] = spare[position];
        return;
      end
    end
  endfunction

  function string size_list(int sizes[$]);
    string text;
    text = "";
    foreach (sizes[packet]) text = {text, packet == 0 ? "" : " ", $sformatf("%0d", sizes[packet])};
    return text;
  endfunction

  // One loop of the given packet sizes, laid out from start
  function void loop(string label, int sizes[$], int layout, bit [31:0] start, bit random_order);
    body_slot_t slots[$];
    bit [31:0] slot_addr[$];
    bit [31:0] packets[$];
    int firsts[$];
    int branch_at;
    int index;
    string note;
    branch_at = sizes.size() - 6;

    // Slots with their p-bits
    foreach (sizes[packet]) begin
      int roles[$];
      packet_roles(sizes[packet], packet == branch_at, packet == branch_at + 1 && sizes[branch_at] == 1,
                   random_order, roles);
      if (packet == 0 && start[1]) compact_first(roles);
      firsts.push_back(slots.size());
      foreach (roles[position]) begin
        body_slot_t slot;
        slot = encode(roles[position]);
        slot.p = position != roles.size() - 1;
        slots.push_back(slot);
      end
    end

    lay_body(label, slots, layout, start, slot_addr);
    foreach (firsts[packet]) packets.push_back(slot_addr[firsts[packet]]);
    note = $sformatf("sizes %s, %s layout", size_list(sizes), layout_name(layout));
    if (layout == LAYOUT_RANDOM)
      note = $sformatf("seed %0d, %s with %0d%% headers and %0d%% pairs", seed, note, header_percent,
                       pair_percent);
    index = add_loop(packets, slot_addr[slots.size()-1], note, fp_map);
    $display("[%s] loop %0d of %0d packets, %s, from %h: %s", name, index, sizes.size(), note, start,
             fp_map);
    loop_layouts.push_back(layout);
    loop_slots.push_back(slots.size());
    loop_headers.push_back(header_percent);
    loop_pairs.push_back(pair_percent);
    loop_compact_branch.push_back(compact_branch);
  endfunction

  virtual function void build();
    int count;
    int lengths[$];
    int smallest_sizes[$];
    count = loops + fixed_layouts.size();
    begin_program("random_setup_0");

    // Deal the loop lengths and each loop's smallest packet size from decks, so that every
    // value comes up in every seed. The smallest size is drawn first, so that some loops need
    // more fetch packets than they have execute packets.
    deal(MIN_PACKETS, MAX_PACKETS, loops, lengths);
    deal(1, MAX_SLOTS, loops, smallest_sizes);

    for (int index = 0; index < count; index++) begin
      int sizes[$];
      int layout;
      bit [31:0] start;
      bit random_order;

      // Draw the loop, or take the fixed one
      if (index < loops) begin
        for (int packet = 0; packet < lengths[index]; packet++)
          sizes.push_back(rng.range(smallest_sizes[index], MAX_SLOTS));
        layout = LAYOUT_RANDOM;
        header_percent = rng.range(25, 100);
        pair_percent = rng.range(0, 100);
        start = region(index) + LOOP_OFFSET + 2 * rng.range(0, 14);
        random_order = 1'b1;
      end else begin
        sizes = fixed_sizes;
        layout = fixed_layouts[index-loops];
        start = region(index) + LOOP_OFFSET + fixed_offset;
        random_order = 1'b0;
      end

      // Count and load bases just ahead of the loop's first fetch packet
      setup($sformatf("random_setup_%0d", index), index, region(index) + LOOP_OFFSET);
      loop($sformatf("random_loop_%0d", index), sizes, layout, start, random_order);

      // On to the next region
      if (index < count - 1) branch_to($sformatf("random_setup_%0d", index + 1));
    end
    $display("[%s] %0d loops, %0d iterations each, from %h, held to %s cycles", name, count,
             ITERATIONS, loop_starts[0], limit());
    epilogue();
  endfunction
endclass

function automatic fdsp_test create_random_loop_rate_test(string name, int unsigned seed);
  random_loop_rate_test created;
  case (name)
    "loop_rate_random": created = new(name, seed, 24);
    "loop_rate_directed_n16": begin
      created = new(name, seed, 0);
      created.add_fixed('{8, 8, 5, 8, 4, 4, 6, 5, 3, 7, 1, 1, 1, 7, 1, 6}, '{
                        random_loop_rate_test::LAYOUT_COMPACT, random_loop_rate_test::LAYOUT_MIXED,
                        random_loop_rate_test::LAYOUT_SPARSE,
                        random_loop_rate_test::LAYOUT_ALTERNATE}, 32'h14);
    end
    default: return null;
  endcase
  return created;
endfunction
