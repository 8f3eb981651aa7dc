// Random legal and illegal packets, reset in traffic and bypass

class random_legal_test extends fdsp_test;
  int packets = 400;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    generator = new(rng, prog, "legal");
    prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) generator.packet();
    generator.drain();
    $display("[%s] %0d packets, %0d instructions", name, packets, generator.instruction_count);
    epilogue();
  endfunction
endclass

// Random legal packets and header packets with branches to any packet start: loops,
// skips, targets inside compact code and in packets that span two fetch packets, register
// branches, returns through NRP and measured loops
class random_flow_test extends fdsp_test;
  int packets = 600;
  int loops = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] steps[$];
    generator = new(rng, prog, "flow");
    generator.free_branches = 1;
    generator.use_m = 1;
    generator.use_fp = 1;
    if (!$test$plusargs("BRANCH_PERCENT")) generator.branch_percent = 20;
    if (!$test$plusargs("BACKWARD_PERCENT")) generator.backward_percent = 40;
    if (!$test$plusargs("REGISTER_PERCENT")) generator.register_percent = 4;
    if (!$test$plusargs("RETURN_PERCENT")) generator.return_percent = 1;
    if (!$test$plusargs("LOOP_PERCENT")) generator.loop_percent = 1;
    prologue();
    generator.setup(this);
    generator.flow(this, packets, steps);
    generator.drain();
    loops = generator.loop_count;
    if (!$test$plusargs("MAX_CYCLES")) max_cycles = generator.flow_cycles(packets);
    report_mix(generator);
    epilogue();
  endfunction

  function void report_mix(fdsp_rand_gen generator);
    $display("[%s] %0d header packets in %0d runs, %0d forward and %0d backward branches (%0d 32-bit and %0d compact forward and %0d backward in header packets), fuel %0d, watchdog %0d cycles",
             name, generator.header_count, generator.header_runs, generator.forward_count,
             generator.backward_count, generator.header_branch_count,
             generator.compact_branch_count, generator.header_backward_count, generator.fuel,
             max_cycles);
    $display("[%s] register branches %0d, returns through NRP %0d, measured loops %0d of %0d packets in all",
             name, generator.register_branch_count, generator.return_count, generator.loop_count,
             generator.loop_packets);
    $display("[%s] targets: %0d in header packets, %0d at packets that span two fetch packets",
             name, generator.header_target_count, generator.span_target_count);
  endfunction

  // With zero-wait memories a loop of straight packets runs without a stall cycle
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    bit zero_wait = fetch_profile == WAIT_ZERO && data_profile == WAIT_ZERO;
    int errors = 0;
    if (stalls.size() != 2 * loops) begin
      $error("%s: %0d marks seen, %0d expected", name, stalls.size(), 2 * loops);
      return 1;
    end
    for (int index = 0; index < loops; index++) begin
      if (zero_wait && stalls[2*index+1] != stalls[2*index]) begin
        $error("%s: loop %0d took %0d stall cycles, none expected with zero-wait memories", name,
               index, stalls[2*index+1] - stalls[2*index]);
        errors++;
      end
    end
    if (!zero_wait && loops > 0)
      $display("[%s] stall cycles in the loops are checked only with zero-wait memories", name);
    return errors;
  endfunction
endclass

// Random illegal packets of every cause between random legal ones
class random_illegal_test extends fdsp_test;
  int blocks = 40;
  fdsp_rand_gen generator;
  int cause_counts[5];
  bit header_zero = 0;
  int header_zero_count = 0;
  int region_percent = 0;
  int region_count = 0;
  localparam bit [31:0] REGION_FIRST = 32'h0007_0000;
  localparam bit [31:0] REGION_END = 32'h0007_F000;
  localparam bit [31:0] REGION_WORD = 32'hE000_0000;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    void'($value$plusargs("BLOCKS=%d", blocks));
  endfunction

  function int any_dst();
    return rng.range(0, 19);
  endfunction

  // An undefined encoding, one of several kinds
  function void undefined_packet(ref word_t words[$]);
    int dst = any_dst();
    case (rng.range(
        0, 11
    ))
      0: words.push_back(raw(4'hF, dst, 3, 4, 0, OPC_ADD, 0, 0));
      1: words.push_back(raw(4'h1, dst, 3, 4, 0, OPC_ADD, 1, 1));
      2: words.push_back(lane(OPC_ADDV, 8, U_L1, 2, 4, dst & ~1) + word_t'(3 << 4));
      3: words.push_back(raw(C_NONE, dst, 3, 4, 0, OPC_ADD, 2, rng.range(0, 1)));
      4: words.push_back(ld(LS_W, AM_CST, U_D1, 1, 20, dst) | word_t'(1 << 12));
      5: words.push_back(lane(OPC_SUBV, 16, U_S2, 2, 4, dst | 1));
      6: words.push_back(st(LS_BU, AM_CST, U_D2, 1, 20, dst));
      7: words.push_back(ld(LS_W, 3, U_D1, 1, 20, dst));
      8: words.push_back(nop(9));
      9: words.push_back(mvc_to(U_S1, CTL_IFR, dst));
      10: words.push_back(mvc_from(U_S2, 12, dst));
      default: words.push_back(rr(OPC_DMV, U_D1, 3, 4, dst));
    endcase
    if (rng.chance(50)) words.push_back(rk(OPC_ADDK, U_L2, 1, 5, any_dst()));
  endfunction

  // A fetch packet whose header marks no compact word. Its packet starts at its
  // first word, or at the last word of the fetch packet before, which chains into it.
  function void header_zero_packet();
    bit [31:0] addr;
    bit [31:0] base;
    int lead;
    while (prog.here() % 32 != (rng.chance(50) ? 0 : 28)) void'(prog.pkt(nop(1)));
    addr = prog.here();
    lead = int'(addr % 32 != 0);
    if (lead) begin
      prog.img.write32(addr, rk(OPC_ADDK, U_L2, 1, 5, any_dst()) | 32'h1);
      prog.org(addr + 4);
    end
    base = prog.here();
    for (int word = 0; word < 7; word++)
    prog.img.write32(base + 4 * word, rng.chance(50) ? nop(1) : rk(OPC_ADDK, U_L1, 1, 5, any_dst()));
    prog.img.write32(base + 28, header(0, rng.range(0, 16383), rng.range(0, 6), rng.range(0, 1),
                                       rng.range(0, 1)));
    prog.org(base + 32);
    expect_exception(addr, 32 + 4 * lead, CAUSE_UNDEFINED);
    cause_counts[CAUSE_UNDEFINED]++;
    header_zero_count++;
  endfunction

  // FIRS4 and FIRS4A with x = 1 after the blocks. They draw from a generator of their
  // own, so that the blocks stay the same program for each seed.
  function void firs4_cross_packets();
    fdsp_rng own = new(seed ^ 32'h0F15_4A01);
    bit [31:0] addr;
    for (int index = 0; index < 2; index++) begin
      if (index == 0)
        addr = prog.pkt(firs4(U_M1, 2 * own.range(0, 9), 2 * own.range(0, 9), 4 * own.range(0, 4),
                              1'b1));
      else
        addr = prog.pkt(firs4a(U_M2, 2 * own.range(0, 9), 2 * own.range(0, 9), 4 * own.range(0, 4),
                               1'b1));
      expect_exception(addr, 4, CAUSE_UNDEFINED);
      cause_counts[CAUSE_UNDEFINED]++;
      void'(prog.pkt(nop(5)));
    end
  endfunction

  // Fill program memory from REGION_FIRST to REGION_END with headers of layout 0
  function void fill_region();
    for (bit [31:0] addr = REGION_FIRST; addr < REGION_END; addr += 4)
    prog.img.write32(addr, REGION_WORD);
  endfunction

  // Branch through B5 to a random word of the region, with an ADD and NOP 4 in the delay
  // slots. The handler comes back to the packet after the NOP 4.
  function void region_branch();
    bit [31:0] target;
    bit [31:0] back;
    target = REGION_FIRST + 32 * rng.range(0, int'((REGION_END - REGION_FIRST) / 32) - 17) +
        4 * rng.range(0, 7);
    constant(U_S2, 5, target);
    void'(prog.pkt(breg(U_S2, 5)));
    void'(prog.pkt(rr(OPC_ADD, U_L1, 3, 4, any_dst())));
    void'(prog.pkt(nop(4)));
    back = prog.here();
    expect_exception(target, int'(back - target), CAUSE_UNDEFINED);
    cause_counts[CAUSE_UNDEFINED]++;
    region_count++;
  endfunction

  // Build one illegal packet of the given cause; returns its address
  function void illegal_packet(int cause);
    word_t words[$];
    bit [31:0] addr;
    int dst = any_dst();
    if (cause == CAUSE_UNDEFINED && header_zero && rng.chance(60)) begin
      header_zero_packet();
      return;
    end
    case (cause)
      CAUSE_UNDEFINED: undefined_packet(words);
      CAUSE_UNIT: begin
        if (rng.chance(70)) begin
          words.push_back(rr(OPC_ADD, U_L1, 3, 4, dst));
          words.push_back(rr(OPC_SUB, U_L1, 3, 4, (dst + 1) % 20));
        end else begin
          // Nine chained slots, none of them a NOP
          for (int slot = 0; slot < 9; slot++)
          words.push_back(rk(OPC_ADDK, slot % 2 ? U_L2 : U_L1, 1, 5, slot));
        end
      end
      CAUSE_CROSS: begin
        words.push_back(rr(OPC_ADD, U_L1, 3, 4, dst, 1'b1));
        words.push_back(rr(OPC_SUB, U_S1, 3, 5, (dst + 1) % 20, 1'b1));
      end
      CAUSE_COLLISION: begin
        case (rng.range(
            0, 3
        ))
          0: begin
            words.push_back(rr(OPC_ADD, U_L2, 3, 4, dst));
            words.push_back(rr(OPC_SUB, U_S2, 3, 4, dst));
          end
          1: begin
            words.push_back(lane(OPC_ADDV, 16, U_L1, 2, 4, dst & ~1));
            words.push_back(rr(OPC_SUB, U_S1, 3, 4, dst | 1));
          end
          2: begin
            words.push_back(bdisp(U_S1, 0));
            words.push_back(bdisp(U_S2, 0));
          end
          default: begin
            // A load in flight lands with the packet's write
            void'(prog.pkt(ld(LS_W, AM_CST, U_D2, 0, 20, dst)));
            void'(prog.pkt(nop(3)));
            words.push_back(rr(OPC_ADD, U_S2, 3, 4, dst));
          end
        endcase
      end
      default: begin
        // A taken branch while a return is in flight
        constant(U_S1, 5, prog.here() + 32'd40);
        void'(prog.pkt(mvc_to(U_S1, rng.chance(50) ? CTL_NRP : CTL_IRP, 5)));
        void'(prog.pkt(rng.chance(50) ? bnrp(U_S2) : birp(U_S2)));
        for (int slot = rng.range(0, 3); slot > 0; slot--) void'(prog.pkt(nop(1)));
        words.push_back(bdisp(U_S1, 0));
      end
    endcase
    foreach (words[index]) prog.add(words[index]);
    addr = prog.endp();
    expect_exception(addr, 4 * words.size(), cause);
    cause_counts[cause]++;
  endfunction

  virtual function void build();
    generator = new(rng, prog, "illegal");
    prologue();
    generator.setup(this);
    for (int block = 0; block < blocks; block++) begin
      for (int index = rng.range(2, 8); index > 0; index--) generator.packet();
      generator.drain();
      illegal_packet(block % 5);
      void'(prog.pkt(nop(5)));
      if (region_percent > 0) begin
        if (rng.chance(region_percent)) region_branch();
      end
    end
    firs4_cross_packets();
    if (region_percent > 0) fill_region();
    $display(
        "[%s] illegal packets by cause: undefined %0d (%0d headers without compact words, %0d branches into layout 0), unit %0d, cross %0d, collision %0d, return %0d",
        name, cause_counts[0], header_zero_count, region_count, cause_counts[1], cause_counts[2],
        cause_counts[3], cause_counts[4]);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// The loop kernel with resets in mid-traffic; it restarts from the reset vector each time
class reset_traffic_test extends loop_kernel_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    reset_cycles.push_back(rng.range(40, 200));
    reset_cycles.push_back(rng.range(1, 3));
    reset_cycles.push_back(rng.range(100, 400));
  endfunction
endclass

// Bypass from every write port at distances 1 to 5
class bypass_test extends fdsp_test;
  localparam bit [31:0] AREA = 32'h0000_3000;
  localparam bit [31:0] OUT_ADDR = 32'h0000_6000;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Producer on port kind of side; the consumers read the result register
  function void round(int side, int kind);
    int own_l = side == 0 ? U_L1 : U_L2;
    int own_s = side == 0 ? U_S1 : U_S2;
    int own_d = side == 0 ? U_D1 : U_D2;
    int other_l = side == 0 ? U_L2 : U_L1;
    int result = kind == 4 ? 7 : 2;
    int latency = kind == 3 ? 5 : 1;
    int consumers = latency + 4;

    case (kind)
      0: void'(prog.pkt(rk(OPC_ADDK, own_l, rng.range(-16, 15), result, result)));
      1: void'(prog.pkt(mvk(own_s, rng.range(0, 65535), result)));
      2: void'(prog.pkt(rk(OPC_DADDK, own_d, rng.range(0, 31), result, result)));
      3: void'(prog.pkt(ld(LS_W, AM_CST, own_d, rng.range(0, 15), 20, result)));
      default: void'(prog.pkt(ld(LS_W, AM_CST_POST, own_d, 1, result, 8)));
    endcase

    // Own side, cross path, predicate and store data, one packet per distance
    for (int distance = 1; distance <= consumers; distance++) begin
      prog.add(rr(OPC_ADD, own_l, 3, result, 10 + distance));
      prog.add(rr(OPC_XOR, other_l, 3, result, 10 + distance, 1'b1));
      if (result == 2) prog.add(rk(OPC_ADDK, own_s, 1, 3, 3, 1'b0, side == 0 ? C_A2 : C_B2));
      prog.add(st(LS_W, AM_CST_POST, own_d, 1, 21, result));
      void'(prog.endp());
    end
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    for (int index = 0; index < 64; index++)
    data.write32(AREA + 4 * index, rng.chance(20) ? 0 : rng.next());
    prologue();
    constant_pair(20, AREA, 20, AREA + 64);
    constant_pair(21, OUT_ADDR, 21, OUT_ADDR + 32'h800);
    constant_pair(7, AREA + 128, 7, AREA + 192);
    for (int repeat_count = 0; repeat_count < 2; repeat_count++)
    for (int side = 0; side < 2; side++) for (int kind = 0; kind < 5; kind++) round(side, kind);
    epilogue();
  endfunction
endclass
