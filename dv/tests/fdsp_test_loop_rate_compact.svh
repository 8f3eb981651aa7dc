// Loop rate of compact code at zero wait

// Slot encodings and the fetch-packet writer of the loop-rate tests with headers
class compact_loop_base extends loop_rate_base;
  localparam bit [31:0] LOOP_OFFSET = 32'h0000_0020;

  // Body layouts. Compact pairs every two compact slots in a row, mixed makes every other
  // word a pair where it can, sparse puts one pair in each fetch packet, and alternate puts
  // plain fetch packets between compact ones. Random draws each fetch packet's header and
  // each word's pair with the chances below.
  localparam int LAYOUT_COMPACT = 0;
  localparam int LAYOUT_MIXED = 1;
  localparam int LAYOUT_ALTERNATE = 2;
  localparam int LAYOUT_SPARSE = 3;
  localparam int LAYOUT_RANDOM = 4;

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

  // Fetch packet being filled
  bit [31:0] fp_addr;
  bit fp_header;
  int fp_words;
  string fp_map;
  bit compact_branch;

  // Chances of the random layout, in percent
  int header_percent = 100;
  int pair_percent = 100;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function string layout_name(int layout);
    case (layout)
      LAYOUT_COMPACT: return "compact";
      LAYOUT_MIXED: return "mixed";
      LAYOUT_SPARSE: return "sparse";
      LAYOUT_RANDOM: return "random";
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

  function bit pairs(body_slot_t slots[$], int slot);
    return slot + 1 < slots.size() && slots[slot].compact && slots[slot+1].compact;
  endfunction

  // A header packet from slot next must get a compact word: a pair of compact slots among
  // its first seven words, or a word left for a NOP pair behind the last slot
  function bit header_fits(body_slot_t slots[$], int next);
    if (slots.size() - next <= 6) return 1'b1;
    for (int slot = next; slot < next + 7; slot++) if (pairs(slots, slot)) return 1'b1;
    return 1'b0;
  endfunction

  // A random layout must take this pair when its header packet has no compact word yet
  // and no later chance of one
  function bit pair_needed(body_slot_t slots[$], int next);
    int left;
    if (!fp_header || prog.fp_layout != 0) return 1'b0;
    left = 6 - fp_words;
    if (slots.size() - next <= left) return 1'b0;
    for (int ahead = 1; ahead <= left; ahead++) if (pairs(slots, next + ahead)) return 1'b0;
    return 1'b1;
  endfunction

  function bit next_header(body_slot_t slots[$], int next, int layout);
    case (layout)
      LAYOUT_ALTERNATE: return !fp_header;
      LAYOUT_RANDOM: return rng.chance(header_percent) && header_fits(slots, next);
      default: return 1'b1;
    endcase
  endfunction

  // Lay the slots out from start as the layout asks, and return the address of each. The
  // first fetch packet has single-cycle NOP packets ahead of start.
  function void lay_body(string label, body_slot_t slots[$], int layout, bit [31:0] start,
                         ref bit [31:0] slot_addr[$]);
    int total;
    int next;
    int items;
    bit header;
    bit want_pair;
    total = slots.size();

    // First fetch packet, with a header unless a random layout draws a plain one. A start
    // at a halfword needs a header, and a start at word 7 needs a plain packet.
    header = 1'b1;
    if (layout == LAYOUT_RANDOM && !start[1]) begin
      if (start[4:2] == 3'd7) header = 1'b0;
      else header = rng.chance(header_percent) && (start[4:2] != 0 || header_fits(slots, 0));
    end
    if (start[1] && slots[0].compact == 1'b0)
      $fatal(1, "%s: loop %s starts at a halfword with a 32-bit slot", name, label);
    fp_map = "";
    compact_branch = 1'b0;
    open_fp(header);
    while (fp_addr + 4 * fp_words + 4 <= start) begin
      if (fp_header) void'(prog.fp_pair(c_nop(1), 1'b0, c_nop(1), 1'b0));
      else prog.img.write32(fp_addr + 4 * fp_words, nop(1));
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
        open_fp(next_header(slots, next, layout));
      end
      case (layout)
        LAYOUT_MIXED: want_pair = items % 2 == 0;
        LAYOUT_SPARSE: want_pair = prog.fp_layout == 0;
        LAYOUT_RANDOM: want_pair = rng.chance(pair_percent) || pair_needed(slots, next);
        default: want_pair = 1'b1;
      endcase
      want_pair &= fp_header;
      if (want_pair && pairs(slots, next)) begin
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
    if (slot_addr[0] != start) $fatal(1, "%s: loop %s laid at %h, not %h", name, label, slot_addr[0], start);
  endfunction
endclass

// Loops of N execute packets of K slots in fetch packets with headers. Each loop's first fetch
// packet is 32 bytes into its region.
class compact_loop_rate_test extends compact_loop_base;
  int length;
  int sizes[$];
  int layouts[$];
  bit [31:0] offsets[$];

  // One entry per loop, in region order
  int loop_sizes[$];
  int loop_layouts[$];
  bit loop_compact_branch[$];

  function new(string test_name, int unsigned test_seed, int packets, int slots[$],
               int body_layouts[$], bit [31:0] starts[$]);
    super.new(test_name, test_seed);
    length = packets;
    sizes = slots;
    layouts = body_layouts;
    offsets = starts;
  endfunction

  virtual function string columns_heading();
    return "  K  layout     branch";
  endfunction

  virtual function string columns(int index);
    return $sformatf("%3d  %s  %s", loop_sizes[index], layout_column(loop_layouts[index]),
                     loop_compact_branch[index] ? "16-bit" : "32-bit");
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

  // One loop from start, with its body laid out as the layout asks
  function void loop(string label, int size, int layout, bit [31:0] start);
    body_slot_t slots[$];
    bit [31:0] slot_addr[$];
    bit [31:0] packets[$];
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

    lay_body(label, slots, layout, start, slot_addr);
    for (int packet = 0; packet < length; packet++) packets.push_back(slot_addr[packet*size]);
    void'(add_loop(packets, slot_addr[slots.size()-1],
                   $sformatf("%0d slots a packet, %s", size, layout_name(layout)), fp_map));
    loop_compact_branch.push_back(compact_branch);
  endfunction

  virtual function void build();
    int count;
    count = sizes.size() * layouts.size() * offsets.size();
    begin_program("compact_setup_0");

    foreach (sizes[size_index]) begin
      foreach (layouts[layout_index]) begin
        foreach (offsets[offset_index]) begin
          int index;
          bit [31:0] start;
          index = loop_sizes.size();
          start = region(index) + LOOP_OFFSET + offsets[offset_index];
          loop_sizes.push_back(sizes[size_index]);
          loop_layouts.push_back(layouts[layout_index]);

          // Count and load bases just ahead of the loop's first fetch packet
          setup($sformatf("compact_setup_%0d", index), index, region(index) + LOOP_OFFSET);
          loop($sformatf("compact_loop_%0d", index), sizes[size_index], layouts[layout_index], start);

          // On to the next region
          if (index < count - 1) branch_to($sformatf("compact_setup_%0d", index + 1));
        end
      end
    end
    $display("[%s] %0d loops of %0d packets, %0d iterations each, from %h, held to %s cycles", name,
             count, length, ITERATIONS, loop_starts[0], limit());
    epilogue();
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
