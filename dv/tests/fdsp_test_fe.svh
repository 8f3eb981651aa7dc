// Front-end tests

// Fetch packets of compact and 32-bit slots with chosen packet boundaries.
// Registers 3 to 9 take the arithmetic, A10 is the load base and A11 the load
// result, B10 the store pointer, and A12 to A15 and B12 to B15 the .M results.
class fe_stream;
  localparam int FP_COMPACT = 0;
  localparam int FP_MIXED = 1;
  localparam int FP_PLAIN = 2;
  localparam int MAX_CHAIN = 5;

  fdsp_prog prog;
  fdsp_rng rng;

  // Execute packet being filled
  bit [7:0] units_used;
  bit [31:0] dst_used[2];
  bit nop_used;
  int chain;

  // Slot addresses of the fetch packets built so far
  bit [31:0] slot_addr[$];
  int spans = 0;
  int compact_spans = 0;
  int exact_ends = 0;

  function new(fdsp_prog builder, fdsp_rng random);
    prog = builder;
    rng  = random;
    close();
  endfunction

  function void close();
    units_used = 0;
    dst_used = '{0, 0};
    nop_used = 0;
    chain = 0;
  endfunction

  // Pick a free arithmetic destination of a side
  function int pick_dst(int side);
    int reg_num;
    for (int tries = 0; tries < 20; tries++) begin
      reg_num = rng.range(3, 9);
      if (!dst_used[side][reg_num]) break;
    end
    if (dst_used[side][reg_num]) for (reg_num = 3; reg_num < 9 && dst_used[side][reg_num]; reg_num++);
    dst_used[side][reg_num] = 1'b1;
    return reg_num;
  endfunction

  // A free unit among those allowed by mask, or -1
  function int pick_unit(bit [7:0] allowed);
    int free[$];
    for (int unit = 0; unit < 8; unit++) if (allowed[unit] && !units_used[unit]) free.push_back(unit);
    if (free.size() == 0) return -1;
    return free[rng.range(0, free.size() - 1)];
  endfunction

  // One compact instruction on a free unit of .L, .S or .D, or a NOP
  function half_t compact();
    int unit;
    int side;
    int ra;
    unit = pick_unit(8'b1011_1011);
    if (unit < 0 || (!nop_used && rng.chance(8))) begin
      nop_used = 1'b1;
      return c_nop(rng.chance(80) ? 1 : rng.range(2, 3));
    end
    units_used[unit] = 1'b1;
    side = unit / 4;
    case (unit % 4)
      0, 1: begin
        ra = pick_dst(side);
        case (rng.range(0, unit % 4 == 1 ? 4 : 3))
          0: return c_add(side, unit % 4 == 1, ra, rng.range(3, 9));
          1: return c_sub(side, unit % 4 == 1, ra, rng.range(3, 9));
          2: return c_mv(side, unit % 4 == 1, ra, rng.range(3, 9));
          3: return c_addk(side, unit % 4 == 1, ra, rng.range(-16, 15));
          default: return c_mvk(side, ra, rng.range(-64, 63));
        endcase
      end
      default: begin
        if (side == SIDE_A && rng.chance(60)) return c_ldw(SIDE_A, 11, 10, rng.range(0, 7));
        if (side == SIDE_B && rng.chance(60)) return c_stw_post(SIDE_B, rng.range(3, 9), 10, 1);
        return c_daddk(side, pick_dst(side), rng.range(-16, 15));
      end
    endcase
  endfunction

  // One 32-bit instruction on any free unit
  function word_t full_word();
    int unit;
    int side;
    unit = pick_unit(8'hFF);
    if (unit < 0) begin
      nop_used = 1'b1;
      return nop(1);
    end
    units_used[unit] = 1'b1;
    side = unit / 4;
    case (unit % 4)
      0: return rr(rng.chance(50) ? OPC_ADD : OPC_XOR, unit, rng.range(3, 9), rng.range(3, 9),
                   pick_dst(side));
      1: return rng.chance(50) ? mvk(unit, rng.range(0, 65535), pick_dst(side)) :
          rr(OPC_SUB, unit, rng.range(3, 9), rng.range(3, 9), pick_dst(side));
      2: return mpy4(unit, 4, 6, 12);
      default: begin
        if (side == SIDE_A) return ld(LS_W, AM_CST, unit, rng.range(0, 15), 10, 11);
        return st(LS_W, AM_CST_POST, unit, 1, 10, rng.range(3, 9));
      end
    endcase
  endfunction

  // Whether the slot after this one joins its packet. With span 1 the last slot starts a
  // packet of its own, so that it can always run into the next fetch packet.
  function bit chain_on(int slot, int total, int span);
    bit more;
    if (slot == total - 1 && span >= 0) more = span != 0;
    else if (slot == total - 2 && span == 1) more = 1'b0;
    else more = chain < MAX_CHAIN - 1 && rng.chance(55);
    if (chain >= MAX_CHAIN - 1) more = 1'b0;
    if (slot == total - 1) begin
      if (more) spans++;
      else exact_ends++;
      if (more && total == 14) compact_spans++;
    end
    if (more) chain++;
    else close();
    return more;
  endfunction


  // One fetch packet of the given kind. span 1 chains its last slot into the next
  // fetch packet, 0 ends a packet exactly there, -1 leaves it to chance.
  function void fetch_packet(int kind, int span = -1);
    bit [31:0] base;
    bit [6:0] layout;
    int slot;
    int total;
    prog.align_fp();
    base = prog.here();
    if (kind == FP_PLAIN) begin
      for (int word = 0; word < 8; word++) begin
        word_t w;
        w = full_word();
        w[0] = chain_on(word, 8, span);
        slot_addr.push_back(base + 4 * word);
        prog.img.write32(base + 4 * word, w);
      end
      prog.org(base + 32);
      return;
    end

    // A mixed packet keeps at least one compact word, so its header is legal
    layout = kind == FP_COMPACT ? 7'h7F : 7'(rng.range(1, 126));
    total = 7 + $countones(layout);
    slot = 0;
    prog.fp_begin();
    for (int word = 0; word < 7; word++) begin
      if (layout[word]) begin
        half_t low, high;
        bit p_low, p_high;
        low = compact();
        p_low = chain_on(slot++, total, span);
        high = compact();
        p_high = chain_on(slot++, total, span);
        slot_addr.push_back(base + 4 * word);
        slot_addr.push_back(base + 4 * word + 2);
        void'(prog.fp_pair(low, p_low, high, p_high));
      end else begin
        word_t w;
        w = full_word();
        w[0] = chain_on(slot++, total, span);
        slot_addr.push_back(base + 4 * word);
        void'(prog.fp_word(w));
      end
    end
    prog.fp_end();
  endfunction

  // Fetch packets of random kinds; the last one ends its packet exactly
  function void region(int count);
    for (int index = 0; index < count; index++)
      fetch_packet(rng.range(FP_COMPACT, FP_PLAIN), index == count - 1 ? 0 : -1);
  endfunction

  // A slot address of the fetch packets from first on, and a target that selects it
  function bit [31:0] slot_in(bit [31:0] first, bit [31:0] last);
    bit [31:0] candidates[$];
    foreach (slot_addr[index]) if (slot_addr[index] >= first && slot_addr[index] < last)
      candidates.push_back(slot_addr[index]);
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction
endclass

// Common set-up of the stream registers
function automatic void fe_stream_registers(fdsp_test test, bit [31:0] load_addr,
                                            bit [31:0] store_addr);
  test.constant_pair(10, load_addr, 10, store_addr);
  for (int reg_num = 3; reg_num < 10; reg_num++)
    test.constant_pair(reg_num, test.rng.next(), reg_num, test.rng.next());
endfunction

// Branches to every kind of slot: compact halves, 32-bit words, the header word,
// packets that end on a fetch packet's last slot or span into the next one
class fe_targets_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  int rounds = 40;
  fe_stream stream;
  int compact_targets = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Target address for a slot: the slot itself, inside a 32-bit word, or the header word
  function bit [31:0] target_for(bit [31:0] slot, int variant);
    bit [31:0] fp;
    bit [31:0] header;
    bit compact_word;
    fp = {slot[31:5], 5'd0};
    header = prog.img.read32(fp + 28);
    compact_word = header[31:28] == 4'b1110 && slot[4:2] != 3'd7 && header[21+slot[4:2]];
    if (variant == 1 && !compact_word) return slot + 2;
    if (variant == 2 && header[31:28] == 4'b1110) return fp + 28;
    return slot;
  endfunction

  virtual function void build();
    bit [31:0] first;
    bit [31:0] target;
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    fe_stream_registers(this, LOAD_ADDR, STORE_ADDR);
    stream = new(prog, rng);

    for (int round = 0; round < rounds; round++) begin
      string name;
      name = $sformatf("target_%0d", round);

      // The branch: 32-bit, or a compact branch in a header packet
      if (round % 3 == 2) begin
        prog.align_fp();
        prog.fp_begin();
        void'(prog.fp_pair(c_b(SIDE_B, 0), 1'b0, c_nop(1), 1'b0, name));
        prog.fp_end();
      end else begin
        prog.add_b(round % 2 ? U_S2 : U_S1, name);
        void'(prog.endp());
      end

      // Delay slots, then fetch packets that the branch skips in part
      stream.close();
      stream.region(3);
      first = prog.here() + 32 * rng.range(0, 1);
      prog.org(first);
      stream.fetch_packet(round % 3, 1);
      stream.fetch_packet(rng.range(0, 2), round % 2);
      stream.fetch_packet(rng.range(0, 2), 0);
      target = target_for(stream.slot_in(first, first + 64), round % 4);
      if (target[1]) compact_targets++;
      prog.label_at(name, target);
    end
    $display("[%s] %0d branches, %0d to the high half of a word", name, rounds, compact_targets);
    $display("[%s] %0d packets span into the next fetch packet (%0d from 14 compact slots), %0d end on its last slot",
             name, stream.spans, stream.compact_spans, stream.exact_ends);
    epilogue();
  endfunction
endclass

// Loops of full fetch packets, each one execute packet of eight 32-bit instructions,
// with zero-wait memories. The branch is in the packet five before the end, the first
// one of a six-packet loop, so the target issues right after the last packet.
class fe_full_loops_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_6000;
  localparam int PASSES = 12;
  localparam int FIRST_MARKED = 2;
  localparam int LAST_MARKED = PASSES - 1;
  int lengths[$] = '{6, 7, 8, 12};

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile  = WAIT_ZERO;
  endfunction

  // Filler on every unit that the packet leaves free
  function void fill(ref word_t words[8]);
    word_t filler[8];
    filler[U_L1] = rk(OPC_ADDK, U_L1, 1, 10, 10);
    filler[U_S1] = rr(OPC_XOR, U_S1, 10, 11, 11);
    filler[U_M1] = mpy4(U_M1, 4, 6, 12);
    filler[U_D1] = ld(LS_W, AM_CST_POST, U_D1, 1, 20, 16);
    filler[U_L2] = rk(OPC_ADDK, U_L2, 3, 10, 10);
    filler[U_S2] = rr(OPC_SUB, U_S2, 10, 11, 11);
    filler[U_M2] = mpy4(U_M2, 4, 6, 12);
    filler[U_D2] = st(LS_W, AM_CST_POST, U_D2, 1, 20, 10);
    foreach (words[unit]) if (words[unit] == NO_INSTR) words[unit] = filler[unit];
  endfunction

  function void loop(int length);
    int branch_at;
    string name;
    branch_at = length - 6;
    name = $sformatf("loop_%0d", length);
    mark_names.push_back($sformatf("%0d-packet loop, pass %0d", length, FIRST_MARKED));
    mark_names.push_back($sformatf("%0d-packet loop, pass %0d", length, LAST_MARKED));

    // A1 counts the passes; B2 selects the passes that store a mark
    constant(U_S1, 1, PASSES - 1);
    void'(prog.pkt(rr(OPC_SUB, U_L2, 2, 2, 2)));
    prog.align_fp();
    prog.label(name);
    for (int packet = 0; packet < length; packet++) begin
      word_t words[8];
      foreach (words[unit]) words[unit] = NO_INSTR;
      if (packet == branch_at) begin
        words[U_S1] = bdisp(U_S1, 0, C_A1);
        words[U_L1] = rk(OPC_SUBK, U_L1, 1, 1, 1);
      end
      if (packet == branch_at + 1)
        words[U_L2] = rk(OPC_CMPEQK, U_L2, PASSES - 1 - FIRST_MARKED, 1, 2, 1'b1);
      if (packet == branch_at + 3)
        words[U_L2] = rk(OPC_CMPEQK, U_L2, PASSES - 1 - LAST_MARKED, 1, 2, 1'b1);
      if (packet == branch_at + 2 || packet == branch_at + 4)
        words[U_D2] = st(LS_W, AM_CST, U_D2, 0, 27, 27, 1'b0, C_B2);
      fill(words);
      foreach (words[unit]) begin
        if (unit == U_S1 && packet == branch_at) prog.add_b(U_S1, name, C_A1);
        else prog.add(words[unit]);
      end
      void'(prog.endp());
    end
  endfunction

  virtual function void build();
    for (int index = 0; index < 1024; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    constant(U_S2, 27, MARK_ADDR);
    foreach (lengths[index]) loop(lengths[index]);
    epilogue();
  endfunction

  // No stall cycle between the marks, and exactly the packets of the passes
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    int errors = 0;
    longint unsigned elapsed, expected;
    if (cycles.size() != 2 * lengths.size()) begin
      $error("%s: %0d marks seen, %0d expected", name, cycles.size(), 2 * lengths.size());
      return 1;
    end
    foreach (lengths[index]) begin
      elapsed  = cycles[2*index+1] - cycles[2*index];
      expected = (LAST_MARKED - FIRST_MARKED) * lengths[index] + 2;
      $display("[%s] %0d-packet loop: %0d cycles and %0d stall cycles over %0d passes", name,
               lengths[index], elapsed, stalls[2*index+1] - stalls[2*index],
               LAST_MARKED - FIRST_MARKED);
      if (stalls[2*index+1] != stalls[2*index] || elapsed != expected) begin
        $error("%s: %0d-packet loop took %0d cycles with %0d stall cycles, %0d cycles and no stall expected",
               name, lengths[index], elapsed, stalls[2*index+1] - stalls[2*index], expected);
        errors++;
      end
    end
    return errors;
  endfunction
endclass

// A header whose layout marks no compact word, reached in sequence, by a packet that
// chains into it, and by a branch into its middle
class fe_zero_layout_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  // Seven 32-bit instructions that would write registers if the header were read as legal
  function bit [31:0] zero_layout_fp();
    bit [31:0] base;
    prog.align_fp();
    base = prog.here();
    prog.fp_begin();
    for (int word = 0; word < 7; word++)
      void'(prog.fp_word(mvk(word % 2 ? U_S2 : U_S1, 16'hBAD0 + word, 19) | word_t'(word % 3 != 2)));
    prog.fp_end();
    return base;
  endfunction

  virtual function void build();
    bit [31:0] base;
    bit [31:0] start;
    prologue();

    for (int round = 0; round < 3; round++) begin
      // In sequence, after a packet that ends on the last word
      prog.align_fp();
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      while (prog.here() % 32 != 24) void'(prog.pkt(nop(1)));
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10), rk(OPC_ADDK, U_L2, 1, 10, 10)));
      base = zero_layout_fp();
      expect_exception(base, 32, CAUSE_UNDEFINED);

      // A 32-bit packet that chains into it
      while (prog.here() % 32 != 24) void'(prog.pkt(nop(1)));
      start = prog.here();
      prog.img.write32(start, rk(OPC_ADDK, U_L1, 1, 10, 10) | 32'h1);
      prog.img.write32(start + 4, rk(OPC_ADDK, U_L2, 1, 10, 10) | 32'h1);
      prog.org(start + 8);
      base = zero_layout_fp();
      expect_exception(start, base + 32 - start, CAUSE_UNDEFINED);

      // A compact packet whose last slot chains into it
      prog.fp_begin();
      void'(prog.fp_pair(c_addk(SIDE_A, 1'b0, 3, 1), 1'b0, c_addk(SIDE_B, 1'b0, 3, 1), 1'b0));
      for (int word = 1; word < 6; word++) void'(prog.fp_word(nop(1)));
      start = prog.fp_pair(c_addk(SIDE_A, 1'b0, 4, 1), 1'b1, c_addk(SIDE_B, 1'b0, 4, 1), 1'b1);
      prog.fp_end();
      base = zero_layout_fp();
      expect_exception(start, base + 32 - start, CAUSE_UNDEFINED);

      // A branch into its middle
      prog.add_b(U_S1, $sformatf("zero_%0d", round));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      base = zero_layout_fp();
      prog.label_at($sformatf("zero_%0d", round), base + 4 * (2 + round));
      expect_exception(base + 4 * (2 + round), 32 - 4 * (2 + round), CAUSE_UNDEFINED);
    end
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// Interrupt edges at every clock of a run through compact, mixed and spanning fetch packets
class fe_irq_refill_test extends fdsp_irq_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  int rounds = 24;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h10;
    min_interrupts = rounds;
  endfunction

  virtual function void build();
    fe_stream stream;
    bit [31:0] anchor;
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    irq_prologue();
    fe_stream_registers(this, LOAD_ADDR, STORE_ADDR);
    stream = new(prog, rng);

    // Each round takes one INT4, a clock later than the round before
    for (int round = 0; round < rounds; round++) begin
      anchor = prog.pkt(nop(1));
      edge_at(anchor, 1 + round, 13'h1);
      stream.close();
      stream.fetch_packet(fe_stream::FP_COMPACT, 1);
      stream.fetch_packet(round % 3, round % 2);
      stream.fetch_packet(fe_stream::FP_COMPACT, 1);
      stream.fetch_packet(fe_stream::FP_PLAIN, 1);
      stream.fetch_packet(rng.range(0, 2), 0);
      prog.align_fp();
    end
    irq_epilogue();
  endfunction
endclass

// Five branches in flight at an interrupt, their targets in compact and spanning packets,
// restored by B IRP; every other round runs without the interrupt
class fe_irq_return_five_test extends fdsp_irq_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  int rounds = 8;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h10;
    min_interrupts = rounds / 2;
  endfunction

  // One fetch packet region holding target k, which is one packet long unless it is the last
  function void target_region(fe_stream stream, string name, int kind);
    bit [31:0] base;
    stream.close();
    prog.align_fp();
    base = prog.here();
    case (kind)
      // High half of a middle word of 14 compact slots
      0: begin
        stream.fetch_packet(fe_stream::FP_COMPACT, 0);
        prog.label_at(name, base + 4 * rng.range(1, 5) + 2);
      end
      // Last slot of 14 compact slots, a packet that spans into the next fetch packet
      1: begin
        stream.fetch_packet(fe_stream::FP_COMPACT, 1);
        stream.fetch_packet(fe_stream::FP_PLAIN, 0);
        prog.label_at(name, base + 26);
      end
      // Inside the 32-bit word 6 of a plain packet
      2: begin
        stream.fetch_packet(fe_stream::FP_PLAIN, 0);
        prog.label_at(name, base + 26);
      end
      // The header word, so the next fetch packet
      3: begin
        stream.fetch_packet(fe_stream::FP_MIXED, 0);
        stream.fetch_packet(fe_stream::FP_COMPACT, 0);
        prog.label_at(name, base + 28);
      end
      // Low half of a word of a mixed packet, or its 32-bit word
      default: begin
        stream.fetch_packet(fe_stream::FP_MIXED, 0);
        prog.label_at(name, base + 4 * rng.range(0, 6));
      end
    endcase
  endfunction

  virtual function void build();
    fe_stream stream;
    bit [31:0] boundary_addr[$];
    bit [31:0] boundary;
    int vectors[$];
    int order[5];
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    fe_stream_registers(this, LOAD_ADDR, STORE_ADDR);
    stream = new(prog, rng);

    for (int round = 0; round < rounds; round++) begin
      bit with_irq;
      with_irq = round % 2 == 0;

      // Five branches, then the boundary packet P as the first delay slot of the last
      for (int branch = 0; branch < 5; branch++) begin
        prog.add_b(branch % 2 ? U_S2 : U_S1, $sformatf("five_%0d_%0d", round, branch));
        prog.add(rk(OPC_ADDK, U_L1, 1, 17, 17));
        if (branch == 4 && with_irq) prog.add(mvc_to(U_S2, CTL_ISR, VALUE));
        void'(prog.endp());
      end
      boundary = prog.pkt(rk(OPC_ADDK, U_L2, 1, 17, 17));
      if (with_irq) begin
        boundary_addr.push_back(boundary);
        vectors.push_back(4);
      end
      for (int slot = 0; slot < 4; slot++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 2, 17, 17)));
      void'(prog.pkt(mvk(U_S2, 16'hBAD, 18)));

      // Targets in a shuffled order of kinds; the last one runs on into the next round
      order = '{0, 1, 2, 3, 4};
      order.shuffle();
      for (int branch = 0; branch < 5; branch++)
        target_region(stream, $sformatf("five_%0d_%0d", round, branch), (order[branch] + round) % 5);
      prog.align_fp();
    end
    expect_log(vectors, boundary_addr);
    irq_epilogue();
  endfunction
endclass

// Data-memory stall bursts and grant holds placed around the landing of a branch
class fe_stall_switch_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  int rounds = 48;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    fe_stream stream;
    bit [31:0] first;
    bit [31:0] burst;
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    fe_stream_registers(this, LOAD_ADDR, STORE_ADDR);
    constant_pair(21, 32'h0, 21, BURST_ADDR);
    stream = new(prog, rng);

    for (int round = 0; round < rounds; round++) begin
      string name;
      int stall;
      int hold;
      name  = $sformatf("switch_%0d", round);
      stall = (round / 12) % 2 == 0 ? 1 + round % 3 : 0;
      hold  = (round / 12) > 0 ? 1 + (round + 1) % 3 : 0;
      burst = {8'd0, 8'(hold), 8'(stall), 8'(round % 12)};

      // The burst store and the branch in one packet
      constant(U_S2, 24, burst);
      prog.add(st(LS_W, AM_CST, U_D2, 0, 21, 24));
      prog.add_b(U_S1, name);
      void'(prog.endp());

      // Delay slots and a target region, each with loads and stores
      stream.close();
      stream.region(3);
      first = prog.here();
      stream.fetch_packet(round % 3, 1);
      stream.fetch_packet(rng.range(0, 2), 0);
      prog.label_at(name, stream.slot_in(first, first + 32));
    end
    epilogue();
  endfunction
endclass

// Resets whose first low edge carries a fetch request, a fetch response and data grants
class fe_reset_edge_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_6000;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_5FF0;
  localparam int PACKETS = 160;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile  = WAIT_ZERO;
    reset_cycles  = '{70, 83, 97};
  endfunction

  virtual function void build();
    for (int index = 0; index < 1024; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    constant_pair(21, COUNT_ADDR, 4, rng.next());

    // Full fetch packets, each one execute packet with a load and a store
    prog.align_fp();
    for (int packet = 0; packet < PACKETS; packet++)
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10), rr(OPC_XOR, U_S1, 10, 11, 11),
                     mpy4(U_M1, 4, 6, 12), ld(LS_W, AM_CST_POST, U_D1, 1, 20, 16),
                     rk(OPC_ADDK, U_L2, 3, 10, 10), rr(OPC_SUB, U_S2, 10, 11, 11),
                     mpy4(U_M2, 4, 6, 12), st(LS_W, AM_CST_POST, U_D2, 1, 20, 10)));

    // Registers start from zero at every reset, so the count covers the last run only
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 21, 10)));
    expect_word("packets after the last reset", COUNT_ADDR, PACKETS);
    epilogue();
  endfunction
endclass
