// Release acceptance tests

// Register files and control registers after resets in mid-traffic. Each run first
// stores every register pair and every control register, then counts itself, changes
// every register and control register and spins in a one-packet loop with five
// branches, loads, stores and multiplies in flight until the next reset.
class reset_state_test extends fdsp_test;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_2F00;
  localparam bit [31:0] CONTROL_DUMP_ADDR = 32'h0000_3000;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_4000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_8000;
  localparam bit [31:0] DUMP_A_ADDR = 32'hFFFF_FF80;
  localparam bit [31:0] DUMP_B_ADDR = 32'h0000_0000;
  localparam bit [31:0] MOVED_VTB = 32'h0000_4000;
  localparam int RESETS = 4;

  int controls[$] = '{
      CTL_CSR,
      CTL_IER,
      CTL_IFR,
      CTL_ISR,
      CTL_ICR,
      CTL_VTB,
      CTL_IRP,
      CTL_NRP,
      CTL_EFR,
      CTL_LMR,
      CTL_AMR,
      CTL_FPCR,
      CTL_IRQS,
      CTL_IRQT0,
      CTL_IRQT0 + 1,
      CTL_IRQT0 + 2,
      CTL_IRQT0 + 3,
      CTL_IRQT0 + 4,
      CTL_NRQS,
      CTL_NRQT0,
      CTL_NRQT0 + 1,
      CTL_NRQT0 + 2,
      CTL_NRQT0 + 3,
      CTL_NRQT0 + 4
  };

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    for (int index = 0; index < RESETS; index++) reset_cycles.push_back(rng.range(700, 1600));
  endfunction

  // Write a control register through B25
  function void write_control(int control, bit [31:0] value);
    constant(U_S2, 25, value);
    void'(prog.pkt(mvc_to(U_S2, control, 25)));
  endfunction

  // A saved-state value with every entry valid and no entry of the reserved kind 3
  function bit [31:0] legal_status(bit [31:0] value);
    bit [31:0] status = 32'h1F;
    for (int entry = 1; entry <= 5; entry++) status[2*entry+3+:2] = 2'(value[2*entry+:2] % 3);
    return status;
  endfunction

  virtual function void build();
    // Fill the dump areas so that the last run's zeros are seen
    for (int pair = 0; pair < 16; pair++) begin
      data.write64(DUMP_A_ADDR + 8 * pair, rng.next64() | 64'h1);
      data.write64(DUMP_B_ADDR + 8 * pair, rng.next64() | 64'h1);
    end
    foreach (controls[index]) data.write32(CONTROL_DUMP_ADDR + 4 * index, rng.next() | 32'h1);
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    data.write32(COUNT_ADDR, 32'h0);

    // Reset vector, both exception vectors and the failing handler
    prog.org(32'h0);
    prog.add_b(U_S1, "main");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    for (int copy = 0; copy < 2; copy++) begin
      prog.org(copy == 0 ? 32'h40 : MOVED_VTB + 32'h40);
      prog.add_b(U_S1, "exception");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end
    prog.org(HANDLER_ADDR);
    prog.label("exception");
    failing_handler();
    prog.org(MAIN_ADDR);
    prog.label("main");

    // Store every register pair before any packet writes one, based on A0 and B0
    for (int pair = 0; pair < 16; pair++) begin
      void'(prog.pkt(st(LS_DW, AM_CST, U_D1, pair - 16, 0, 2 * pair),
                     st(LS_DW, AM_CST, U_D2, pair, 0, 2 * pair)));
      expect_memory($sformatf("A%0d:A%0d after reset", 2 * pair + 1, 2 * pair),
                    DUMP_A_ADDR + 8 * pair, 64'h0);
      expect_memory($sformatf("B%0d:B%0d after reset", 2 * pair + 1, 2 * pair),
                    DUMP_B_ADDR + 8 * pair, 64'h0);
    end

    // Store every control register
    constant(U_S1, 31, CONTROL_DUMP_ADDR);
    void'(prog.pkt(mvc_from(U_S1, controls[0], 2)));
    foreach (controls[index]) begin
      if (index + 1 < controls.size())
        void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 31, 2), mvc_from(U_S1, controls[index+1], 2)));
      else void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 31, 2)));
      expect_word($sformatf("control register %0d after reset", controls[index]),
                  CONTROL_DUMP_ADDR + 4 * index, 32'h0);
    end

    // Count the run and finish after the last reset
    constant(U_S1, 30, COUNT_ADDR);
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 30, 3)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 3, 3)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 30, 3), rk(OPC_CMPGTK, U_L1, RESETS, 3, 1)));
    prog.add_b(U_S1, "finish", C_A1);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    expect_word("runs", COUNT_ADDR, RESETS + 1);

    // Change every control register that software can write, interrupts held off by GIE
    write_control(CTL_IER, 32'h0000_FFF0);
    write_control(CTL_ISR, 32'h0000_FFF0);
    write_control(CTL_CSR, 32'h6);
    write_control(CTL_VTB, MOVED_VTB);
    write_control(CTL_IRP, rng.next() | 32'h2);
    write_control(CTL_NRP, rng.next() | 32'h2);
    write_control(CTL_EFR, 32'h8000_001F);
    write_control(CTL_LMR, 32'h3);
    write_control(CTL_AMR, rng.next() & 32'h03FF_FFFF | 32'h1);
    write_control(CTL_FPCR, 32'hF3);
    write_control(CTL_IRQS, legal_status(rng.next()));
    write_control(CTL_NRQS, legal_status(rng.next()));
    for (int entry = 0; entry < 5; entry++) begin
      write_control(CTL_IRQT0 + entry, rng.next() | 32'h2);
      write_control(CTL_NRQT0 + entry, rng.next() | 32'h2);
    end

    // Load every register pair, the base pairs last
    constant_pair(20, LOAD_ADDR, 20, LOAD_ADDR + 32'h200);
    for (int pair = 0; pair < 16; pair++)
    if (pair != 10)
      void'(prog.pkt(ld(LS_DW, AM_CST_POST, U_D1, 1, 20, 2 * pair),
                     ld(LS_DW, AM_CST_POST, U_D2, 1, 20, 2 * pair)));
    void'(prog.pkt(ld(LS_DW, AM_CST, U_D1, 0, 20, 20), ld(LS_DW, AM_CST, U_D2, 0, 20, 20)));
    void'(prog.pkt(nop(5)));

    // Spin with a branch issued in every packet
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    for (int slot = 0; slot < 5; slot++) begin
      prog.add_b(U_S1, "spin");
      prog.add(rk(OPC_ADDK, U_L1, 1, 11, 11));
      void'(prog.endp());
    end
    prog.label("spin");
    prog.add_b(U_S1, "spin");
    prog.add(ld(LS_W, AM_CST_POST, U_D1, 1, 20, 10));
    prog.add(st(LS_W, AM_CST_POST, U_D2, 1, 20, 11));
    prog.add(mpy4(U_M1, 4, 6, 12));
    prog.add(mpy4(U_M2, 4, 6, 12));
    prog.add(rk(OPC_ADDK, U_L1, 1, 11, 11));
    prog.add(rr(OPC_XOR, U_L2, 10, 11, 11));
    void'(prog.endp());

    prog.label("finish");
    epilogue();
  endfunction
endclass

// Illegal packets with two or more causes. EFR and the log hold only the first cause
// of the list in the specification's order.
class exc_priority_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  int cause_counts[5];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  // A load with x set, which is undefined
  function word_t undefined_load();
    return ld(LS_W, AM_CST, U_D1, 1, 20, 8) | word_t'(1 << 12);
  endfunction

  // Build one packet; the return or a load landing with B11 go ahead of it
  function void illegal(string what, int cause, word_t words[$], bit after_return = 0,
                        bit load_in_flight = 0);
    bit [31:0] addr;
    if (after_return) begin
      constant(U_S1, 5, prog.here() + 32'd40);
      void'(prog.pkt(mvc_to(U_S1, CTL_IRP, 5)));
      void'(prog.pkt(birp(U_S2)));
      void'(prog.pkt(nop(1)));
    end
    if (load_in_flight) begin
      void'(prog.pkt(ld(LS_W, AM_CST, U_D2, 0, 20, 11)));
      void'(prog.pkt(nop(3)));
    end
    foreach (words[index]) prog.add(words[index]);
    addr = prog.endp();
    expect_exception(addr, 4 * words.size(), cause);
    cause_counts[cause]++;
    $display("[%s] %s at %h, expected EFR bit %0d", name, what, addr, cause);
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    word_t add_l2 = rr(OPC_ADD, U_L2, 3, 4, 9);
    word_t sub_l2 = rr(OPC_SUB, U_L2, 3, 4, 10);
    word_t cross_l1 = rr(OPC_ADD, U_L1, 3, 4, 9, 1'b1);
    word_t cross_s1 = rr(OPC_SUB, U_S1, 3, 5, 10, 1'b1);
    word_t cross_m1 = mpy4(U_M1, 4, 6, 12, 1'b1);
    word_t undefined_mvc = mvc_from(U_S2, 12, 11);
    for (int index = 0; index < 64; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    constant_pair(20, LOAD_ADDR, 20, LOAD_ADDR + 32'h80);
    for (int register_number = 3; register_number <= 7; register_number++)
    constant_pair(register_number, rng.next(), register_number, rng.next());

    // Pairs of causes
    illegal("undefined and unit conflict", CAUSE_UNDEFINED, '{undefined_load(), add_l2, sub_l2});
    illegal("undefined and cross path", CAUSE_UNDEFINED, '{undefined_mvc, cross_l1, cross_s1});
    illegal("undefined and write collision", CAUSE_UNDEFINED,
            '{undefined_mvc, rr(OPC_ADD, U_L1, 3, 4, 9), rr(OPC_DADD, U_D1, 3, 4, 9)});
    illegal("undefined and return conflict", CAUSE_UNDEFINED, '{bdisp(U_S1, 0), undefined_mvc},
            1'b1);
    illegal("undefined predicate and write collision", CAUSE_UNDEFINED,
            '{raw(4'hF, 13, 3, 4, 0, OPC_ADD, 0, 0), rr(OPC_ADD, U_S1, 3, 4, 9),
              rr(OPC_DADD, U_D1, 3, 4, 9)});
    illegal("unit conflict and cross path", CAUSE_UNIT, '{add_l2, sub_l2, cross_l1, cross_s1});
    illegal("unit conflict and write collision", CAUSE_UNIT,
            '{add_l2, sub_l2, rr(OPC_ADD, U_S1, 3, 4, 11), rr(OPC_DADD, U_D1, 3, 4, 11)});
    illegal("unit conflict and return conflict", CAUSE_UNIT, '{bdisp(U_S1, 0), add_l2, sub_l2},
            1'b1);
    illegal("two NOPs and cross path", CAUSE_UNIT, '{nop(1), nop(1), cross_l1, cross_s1});
    illegal("cross path and write collision", CAUSE_CROSS,
            '{cross_l1, cross_s1, rr(OPC_ADD, U_L2, 3, 4, 11), rr(OPC_DADD, U_D2, 3, 4, 11)});
    illegal("cross path and return conflict", CAUSE_CROSS, '{bdisp(U_S2, 0), cross_l1, cross_s1},
            1'b1);
    illegal("two branches and return conflict", CAUSE_COLLISION, '{bdisp(U_S1, 0), bdisp(U_S2, 0)},
            1'b1);
    illegal("register collision and return conflict", CAUSE_COLLISION,
            '{bdisp(U_S1, 0), rr(OPC_ADD, U_L2, 3, 4, 11), rr(OPC_DADD, U_D2, 3, 4, 11)}, 1'b1);

    // Collisions with a load in flight
    illegal("collision in flight and cross path", CAUSE_CROSS,
            '{rr(OPC_ADD, U_L2, 3, 4, 11), cross_l1, cross_s1}, 1'b0, 1'b1);
    illegal("collision in flight and unit conflict", CAUSE_UNIT,
            '{rr(OPC_ADD, U_L2, 3, 4, 11), rr(OPC_SUB, U_L2, 3, 4, 10)}, 1'b0, 1'b1);
    illegal("collision in flight and undefined", CAUSE_UNDEFINED,
            '{rr(OPC_ADD, U_L2, 3, 4, 11), mvc_from(U_S2, 12, 10)}, 1'b0, 1'b1);

    // Three to five causes
    illegal("all five causes", CAUSE_UNDEFINED,
            '{bdisp(U_S1, 0), bdisp(U_S2, 0), undefined_load(), add_l2, sub_l2, cross_l1, cross_m1},
            1'b1);
    illegal("unit, cross, collision and return", CAUSE_UNIT,
            '{bdisp(U_S1, 0), bdisp(U_S2, 0), add_l2, sub_l2, cross_l1, cross_m1}, 1'b1);
    illegal("cross, collision and return", CAUSE_CROSS,
            '{bdisp(U_S1, 0), bdisp(U_S2, 0), cross_l1, cross_m1}, 1'b1);
    $display("[%s] packets by first cause: undefined %0d, unit %0d, cross %0d, collision %0d",
             name, cause_counts[0], cause_counts[1], cause_counts[2], cause_counts[3]);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// INT4 and NMI edges at each clock over the states the pipeline can be in: a
// multi-cycle NOP, the second transfer of a split load or store, a load in E5 whose
// data is late, l1d_stall, a request without a grant and DP starved after a branch
class irq_states_test extends fdsp_irq_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  localparam int DELAYS = 8;
  localparam int TAIL = 10;
  localparam bit [31:0] STALL_BURST = 32'h0000_0601;
  localparam bit [31:0] GRANT_HOLD = 32'h0006_0001;

  typedef enum int {
    STATE_NOP,
    STATE_SPLIT_LOAD,
    STATE_SPLIT_STORE,
    STATE_SLOW_LOAD,
    STATE_STALL,
    STATE_HOLD,
    STATE_STARVE,
    STATE_COUNT
  } state_e;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h10;
    min_interrupts = STATE_COUNT * DELAYS;
  endfunction

  function void state_block(state_e state, int round);
    case (state)
      STATE_NOP: begin
        void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
        void'(prog.pkt(nop(8)));
      end
      STATE_SPLIT_LOAD: begin
        void'(prog.pkt(ld(LS_NW, AM_CST, U_D1, 0, 21, 12)));
        void'(prog.pkt(ld(LS_NDW, AM_CST, U_D1, 1, 21, 14)));
      end
      STATE_SPLIT_STORE: begin
        void'(prog.pkt(st(LS_NW, AM_CST, U_D2, 0, 21, 11)));
        void'(prog.pkt(st(LS_NDW, AM_CST, U_D2, 1, 21, 12)));
      end
      STATE_SLOW_LOAD: begin
        void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 22, 13)));
        void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 1, 22, 15)));
      end
      STATE_STALL: begin
        void'(prog.pkt(st(LS_W, AM_CST, U_D2, 0, 22, 23)));
        void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 2, 20, 12)));
      end
      STATE_HOLD: begin
        void'(prog.pkt(st(LS_W, AM_CST, U_D2, 0, 22, 24)));
        for (int index = 0; index < 3; index++)
        void'(prog.pkt(ld(LS_W, AM_CST, U_D1, index, 20, 12), st(LS_W, AM_CST_POST, U_D2, 1, 20, 11)));
      end
      default: begin
        prog.add_b(U_S1, $sformatf("far_%0d", round));
        void'(prog.endp());
        void'(prog.pkt(nop(5)));
        void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
        prog.align_fp();
        for (int pad = 0; pad < 24; pad++) void'(prog.pkt(nop(1)));
        prog.label($sformatf("far_%0d", round));
      end
    endcase
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    int round = 0;
    for (int index = 0; index < 256; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    irq_prologue();
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    constant_pair(21, LOAD_ADDR + 32'h106, 21, STORE_ADDR + 32'h806);
    constant_pair(22, SLOW_ADDR, 22, BURST_ADDR);
    constant_pair(10, 32'h0, 23, STALL_BURST);
    constant_pair(11, rng.next(), 24, GRANT_HOLD);
    constant_pair(12, rng.next(), 11, rng.next());
    constant(U_S2, 13, rng.next());

    // One round per state and edge delay, NMI on odd delays
    for (int state = 0; state < STATE_COUNT; state++) begin
      for (int delay = 1; delay <= DELAYS; delay++) begin
        anchor = prog.pkt(nop(1));
        edge_at(anchor, delay, delay % 2 ? 13'h1000 : 13'h1);
        state_block(state_e'(state), round);
        for (int index = 0; index < TAIL; index++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
        round++;
      end
    end
    irq_epilogue();
  endfunction
endclass

// Every kind of undefined encoding the specification names, each in a packet of its own,
// in 32-bit words and in compact halves
class undefined_kinds_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3000;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_3800;
  int kinds = 0;
  int word_kinds = 0;
  int half_kinds = 0;

  // MVC to IFR or to an undefined number runs apart from the other kinds
  bit mvc_to_only;

  function new(string test_name, int unsigned test_seed, bit mvc_to_kinds);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    mvc_to_only = mvc_to_kinds;
  endfunction

  // One 32-bit instruction as a packet of its own
  function void word_kind(string what, word_t w);
    bit [31:0] addr;
    if (prog.here() % 32 == 28) void'(prog.pkt(nop(1)));
    addr = prog.pkt(w);
    expect_exception(addr, 4, CAUSE_UNDEFINED);
    kinds++;
    word_kinds++;
    $display("[%s] %s at %h: %h", name, what, addr, w);
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
  endfunction

  // A compact half as a packet of its own; the other half is a legal ADDK
  function void half_kind(string what, half_t h, bit high);
    bit [31:0] base;
    prog.align_fp();
    prog.fp_begin();
    if (high) base = prog.fp_pair(c_addk(SIDE_B, 1'b0, 10, 1), 1'b0, h, 1'b0) + 2;
    else base = prog.fp_pair(h, 1'b0, c_addk(SIDE_B, 1'b0, 10, 1), 1'b0);
    void'(prog.fp_word(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    prog.fp_end();
    expect_exception(base, 2, CAUSE_UNDEFINED);
    kinds++;
    half_kinds++;
    $display("[%s] %s at %h: %h", name, what, base, h);
  endfunction

  virtual function void build();
    bit [31:0] base;
    for (int index = 0; index < 64; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    constant_pair(20, LOAD_ADDR, 20, LOAD_ADDR + 32'h80);
    for (int register_number = 3; register_number <= 9; register_number++)
    constant_pair(register_number, rng.next(), register_number, rng.next());
    constant_pair(10, 32'h0, 10, 32'h0);
    if (mvc_to_only) begin
      word_kind("MVC to IFR", mvc_to(U_S1, CTL_IFR, 3));
      word_kind("MVC to control register 15", mvc_to(U_S1, 15, 3));
      word_kind("MVC to control register 31", mvc_to(U_S2, 31, 3));
      word_kind("MVC to control register 23", mvc_to(U_S2, 23, 3));
      finish_count();
      return;
    end

    // Predicates
    word_kind("creg 0 with z 1", raw(4'h1, 11, 3, 4, 0, OPC_ADD, 0, 0));
    word_kind("creg 7", raw(4'hF, 11, 3, 4, 0, OPC_ADD, 1, 1));
    word_kind("creg 7 with z 0", raw(4'hE, 11, 3, 4, 0, OPC_ADD, 0, 1));

    // Opcodes and formats
    word_kind(".L opcode not listed", rr('h0C, U_L1, 3, 4, 11));
    word_kind(".L opcode with bits 2:0 of 5", rr('h0D, U_L1, 3, 4, 11));
    word_kind(".S opcode not listed", rr('hF8, U_S2, 3, 4, 11));
    word_kind("lane width code 3", lane(OPC_ADDV, 8, U_L1, 2, 4, 12) + word_t'(3 << 4));
    word_kind(".M opcode not listed", rr('h03, U_M1, 4, 4, 12));
    word_kind(".D arithmetic opcode not listed", rr('h05, U_D1, 3, 4, 11));
    word_kind("store of an unsigned byte", st(LS_BU, AM_CST, U_D2, 1, 20, 11));
    word_kind("store of an unsigned halfword", st(LS_HU, AM_CST, U_D1, 1, 20, 11));
    word_kind("addressing mode 3", ld(LS_W, 3, U_D1, 1, 20, 11));
    word_kind("addressing mode 7", ld(LS_W, 7, U_D2, 1, 20, 11));

    // Register alignment
    word_kind("odd pair destination", lane(OPC_SUBV, 16, U_S2, 2, 4, 9));
    word_kind("odd pair source", lane(OPC_ADDV, 8, U_L1, 2, 5, 12));
    word_kind("quad destination not a multiple of 4", mpy4(U_M1, 4, 6, 14));
    word_kind("quad source not a multiple of 4", mpyr8(U_M2, 4, 6, 12));
    word_kind("odd doubleword store data", st(LS_DW, AM_CST, U_D1, 0, 20, 9));
    word_kind("odd doubleword load destination", ld(LS_DW, AM_CST, U_D2, 0, 20, 11));

    // Cross path where it is not allowed
    word_kind("x on a load", ld(LS_W, AM_CST, U_D1, 1, 20, 11) | word_t'(1 << 12));
    word_kind("x on .D arithmetic", rr(OPC_DADD, U_D1, 3, 4, 11, 1'b1));
    word_kind("x on MVC from", rr(OPC_MVCFROM, U_S1, 0, CTL_CSR, 11, 1'b1));
    word_kind("x on a quad .M source", mpyr8(U_M1, 4, 8, 12, 1'b1));

    // Fields that must be 0
    word_kind("NOP 0", nop(0));
    word_kind("NOP 9", nop(9));
    word_kind("NOP with a destination", nop(1) | word_t'(1 << 23));
    word_kind("NOP on side B", nop(1) | word_t'(2));
    word_kind("MVD with src1", rr(OPC_MVD, U_L1, 1, 4, 12));
    word_kind("UNPKLU with src1", rr(OPC_UNPKLU, U_S1, 1, 4, 12));
    word_kind("INTSP with src1", rr(OPC_INTSP, U_L2, 1, 3, 11));
    word_kind("register branch with dst", rr(OPC_BREG, U_S1, 0, 3, 1));
    word_kind("register branch with src1", rr(OPC_BREG, U_S2, 1, 3, 0));
    word_kind("B IRP with src2", rr(OPC_BIRP, U_S1, 0, 1, 0));
    word_kind("MVC to with src1", rr(OPC_MVCTO, U_S1, 1, 3, CTL_LMR));
    word_kind("DMV with src1", rr(OPC_DMV, U_D2, 3, 4, 11));

    // Control register numbers
    word_kind("MVC from control register 12", mvc_from(U_S2, 12, 11));
    word_kind("MVC from control register 22", mvc_from(U_S1, 22, 11));

    // Compact forms
    half_kind("compact form 14", c_raw(14, 0), 1'b0);
    half_kind("compact form 15", c_raw(15, 12'hFFF), 1'b1);
    half_kind("compact NOP with bits 11:3 set", c_nop(1) | half_t'(1 << 7), 1'b0);
    half_kind("compact LDDW with an odd ra", c_lddw(SIDE_A, 3, 0, 0), 1'b1);
    half_kind("compact STDW with an odd ra", c_stdw(SIDE_B, 5, 0, 0), 1'b0);

    // A header with reserved bits set makes both compact halves undefined and leaves
    // the 32-bit words alone
    prog.align_fp();
    prog.fp_begin(0, 0, 0, 1);
    base = prog.fp_pair(c_addk(SIDE_A, 1'b0, 10, 1), 1'b0, c_addk(SIDE_B, 1'b0, 10, 1), 1'b0);
    void'(prog.fp_word(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    prog.fp_end();
    expect_exception(base, 2, CAUSE_UNDEFINED);
    expect_exception(base + 2, 2, CAUSE_UNDEFINED);
    kinds += 2;

    finish_count();
  endfunction

  // Check that every legal neighbour ran once
  function void finish_count();
    void'(prog.pkt(nop(1)));
    constant_pair(21, COUNT_ADDR, 21, COUNT_ADDR);
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 21, 10), st(LS_W, AM_CST, U_D2, 1, 21, 10)));
    expect_word("legal neighbours on side A", COUNT_ADDR, 32'(half_kinds + (mvc_to_only ? 0 : 1)));
    expect_word("legal neighbours on side B", COUNT_ADDR + 4, 32'(word_kinds + half_kinds));
    $display("[%s] %0d undefined packets", name, kinds);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// Every control register written with all ones, zero and a random value, and read back
// through the masks of the control register table. ISR and ICR are checked through IFR.
class control_fields_test extends fdsp_test;
  localparam bit [31:0] DUMP_ADDR = 32'h0000_3000;
  int reads = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function void write_control(int control, bit [31:0] value);
    constant(U_S2, 25, value);
    void'(prog.pkt(mvc_to(U_S2, control, 25)));
  endfunction

  function void read_control(int control, bit [31:0] expected);
    void'(prog.pkt(mvc_from(U_S1, control, 2)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 21, 2)));
    expect_word($sformatf("control register %0d read %0d", control, reads), DUMP_ADDR + 4 * reads,
                expected);
    reads++;
  endfunction

  function void fields(int control, bit [31:0] mask, bit [31:0] restore);
    bit [31:0] value = rng.next();
    write_control(control, 32'hFFFF_FFFF);
    read_control(control, mask);
    write_control(control, 32'h0);
    read_control(control, 32'h0);
    write_control(control, value);
    read_control(control, value & mask);
    write_control(control, restore);
  endfunction

  // The saved-state registers take every kind but the reserved kind 3, so all ones is
  // written as valid bits and kinds of 1, then of 2, with ones above bit 14
  function void status_fields(int control);
    write_control(control, 32'hFFFF_AABF);
    read_control(control, 32'h0000_2ABF);
    write_control(control, 32'h0);
    read_control(control, 32'h0);
    write_control(control, 32'hFFFF_D55F);
    read_control(control, 32'h0000_555F);
    write_control(control, 32'h0);
  endfunction

  virtual function void build();
    prologue();
    constant(U_S1, 21, DUMP_ADDR);

    // IER first, so that CSR with GIE set meets no enabled flag
    fields(CTL_IER, 32'h0000_FFF0, 32'h0);
    fields(CTL_CSR, 32'h0000_0007, 32'h4);
    fields(CTL_VTB, 32'hFFFF_FE00, 32'h0);
    fields(CTL_IRP, 32'hFFFF_FFFE, 32'h0);
    fields(CTL_NRP, 32'hFFFF_FFFE, 32'h0);
    fields(CTL_EFR, 32'hC000_001F, 32'h0);
    fields(CTL_LMR, 32'h0000_0003, 32'h0);
    fields(CTL_AMR, 32'h03FF_FFFF, 32'h0);
    fields(CTL_FPCR, 32'h0000_00F3, 32'h0);
    status_fields(CTL_IRQS);
    status_fields(CTL_NRQS);
    for (int entry = 0; entry < 5; entry++) begin
      fields(CTL_IRQT0 + entry, 32'hFFFF_FFFE, 32'h0);
      fields(CTL_NRQT0 + entry, 32'hFFFF_FFFE, 32'h0);
    end

    // ISR and ICR read as 0 and act on IFR bits 15:4
    write_control(CTL_ISR, 32'hFFFF_FFFF);
    read_control(CTL_ISR, 32'h0);
    read_control(CTL_IFR, 32'h0000_FFF0);
    write_control(CTL_ICR, 32'h0000_5550);
    read_control(CTL_ICR, 32'h0);
    read_control(CTL_IFR, 32'h0000_AAA0);
    write_control(CTL_ICR, 32'hFFFF_FFFF);
    read_control(CTL_IFR, 32'h0);
    $display("[%s] %0d control register reads", name, reads);
    epilogue();
  endfunction
endclass

// All twelve lines and NMI in one clock, taken in priority order at one packet, then
// the maskable lines with half of them disabled until an MVC to IER enables the rest
class irq_priority_all_test extends fdsp_irq_test;
  int expected_vectors[$];
  int groups[$];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'hFFF0;
    min_interrupts = 25;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10)));

    // Every line at once
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'h1FFF);
    for (int index = 0; index < 12; index++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    expected_vectors.push_back(1);
    for (int vector = 4; vector <= 15; vector++) expected_vectors.push_back(vector);
    groups.push_back(13);

    // Odd lines disabled, then enabled
    set_ctl(CTL_IER, 32'h0000_5550);
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'h0FFF);
    for (int index = 0; index < 12; index++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    for (int vector = 4; vector <= 14; vector += 2) expected_vectors.push_back(vector);
    groups.push_back(6);
    ctl_result(CTL_IFR, "flags of the disabled lines", 32'h0000_AAA0);
    set_ctl(CTL_IER, 32'h0000_FFF0);
    for (int index = 0; index < 12; index++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    for (int vector = 5; vector <= 15; vector += 2) expected_vectors.push_back(vector);
    groups.push_back(6);
    ctl_result(CTL_IFR, "flags after all were taken", 32'h0);
    result(10, "main packets", 32'd36);
    irq_epilogue();
  endfunction

  // Vectors in priority order, and one return address in each group
  virtual function int check(fdsp_image final_data);
    int errors = check_irq_log(final_data);
    int index = 0;
    bit [31:0] first;
    foreach (expected_vectors[entry]) begin
      if (final_data.read32(IRQ_LOG_ADDR + 8 * entry) != expected_vectors[entry]) begin
        $error("%s: log entry %0d holds vector %0d, expected %0d", name, entry,
               final_data.read32(IRQ_LOG_ADDR + 8 * entry), expected_vectors[entry]);
        errors++;
      end
    end
    foreach (groups[group]) begin
      first = final_data.read32(IRQ_LOG_ADDR + 8 * index + 4);
      for (int entry = index; entry < index + groups[group]; entry++) begin
        if (final_data.read32(IRQ_LOG_ADDR + 8 * entry + 4) != first) begin
          $error("%s: log entry %0d returns to %h, the group's first to %h", name, entry,
                 final_data.read32(IRQ_LOG_ADDR + 8 * entry + 4), first);
          errors++;
        end
      end
      index += groups[group];
    end
    $display("[%s] %0d vectors compared with the priority order", name, expected_vectors.size());
    return errors;
  endfunction
endclass

// A false predicate annuls a write, a store, a load, a branch, a saturating lane add and
// a binary32 overflow with their flags, for each predicate register and z. The same
// packets with a true predicate take effect. Compact branches take bcreg and bz from
// the header.
class predicate_annul_test extends fdsp_test;
  localparam bit [31:0] STORE_ADDR = 32'h0000_3000;
  localparam bit [31:0] READ_ADDR = 32'h0000_3400;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_3800;
  localparam bit [31:0] UNTOUCHED = 32'h0BAD_0BAD;
  localparam bit [31:0] MARKER = 32'h0000_600D;
  localparam bit [31:0] FLAGS_OVERFLOW = 32'hA0;

  bit [31:0] predicate_values[6] = '{32'h0, 32'h5, 32'h0, 32'h7, 32'h0, 32'hFFFF_FFFF};

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function bit holds(int creg, bit z);
    return z ? predicate_values[creg-1] == 0 : predicate_values[creg-1] != 0;
  endfunction

  virtual function void build();
    int trues = 0;
    int falses = 0;
    int compact_falses = 0;
    int reads = 0;
    for (int index = 0; index < 64; index++) begin
      data.write32(STORE_ADDR + 4 * index, UNTOUCHED);
      data.write32(LOAD_ADDR + 4 * index, rng.next());
    end
    prologue();

    // Operands: lanes that saturate, binary32 lanes that overflow
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    constant_pair(21, READ_ADDR, 21, READ_ADDR + 32'h4);
    constant(U_S2, 11, MARKER);
    constant_pair(12, 32'h7F7F_FFFF, 12, 32'h7F7F_7F7F);
    constant_pair(13, 32'h7F7F_FFFF, 13, 32'h7F7F_7F7F);
    constant_pair(4, rng.next(), 14, 32'h0101_0101);
    constant_pair(5, rng.next(), 15, 32'h0101_0101);
    constant_pair(6, rng.next(), 6, rng.next());
    constant_pair(7, rng.next(), 7, rng.next());
    constant_pair(10, 32'h0, 10, 32'h0);
    constant_pair(9, 32'h0, 9, 32'h0);
    constant_pair(0, predicate_values[0], 0, predicate_values[3]);
    constant_pair(1, predicate_values[1], 1, predicate_values[4]);
    constant_pair(2, predicate_values[2], 2, predicate_values[5]);
    constant(U_S2, 25, 32'h1);
    void'(prog.pkt(mvc_to(U_S2, CTL_LMR, 25)));

    // 32-bit instructions under each predicate
    for (int creg = 1; creg <= 6; creg++) begin
      for (int z = 0; z <= 1; z++) begin
        int cond = 2 * creg + z;
        int case_index = 2 * (creg - 1) + z;
        bit truth = holds(creg, z[0]);
        void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10, 1'b0, cond),
                       st(LS_W, AM_CST, U_D2, case_index, 20, 11, 1'b0, cond),
                       lane(OPC_ADDV, 8, U_L2, 12, 14, 16, 1'b0, cond),
                       fadd2(U_S1, 12, 12, 14, 1'b0, cond),
                       ld(LS_W, AM_CST, U_D1, case_index, 20, 18, cond),
                       mpy4(U_M1, 4, 6, 24, 1'b0, cond)));
        prog.add_b(U_S2, $sformatf("skip_%0d", case_index), cond);
        void'(prog.endp());
        void'(prog.pkt(nop(5)));
        void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
        prog.label($sformatf("skip_%0d", case_index));

        // Read the flags once they have landed, then clear them
        void'(prog.pkt(nop(2)));
        void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 8), mvc_from(U_S2, CTL_FPCR, 8)));
        void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 8), st(LS_W, AM_CST_POST, U_D2, 2, 21, 8),
                       mvc_to(U_S2, CTL_LMR, 25)));
        void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 9)));
        expect_word($sformatf("LMR after predicate %0d", cond), READ_ADDR + 8 * reads,
                    truth ? 32'h3 : 32'h1);
        expect_word($sformatf("FPCR after predicate %0d", cond), READ_ADDR + 8 * reads + 4,
                    truth ? FLAGS_OVERFLOW : 32'h0);
        expect_word($sformatf("store under predicate %0d", cond), STORE_ADDR + 4 * case_index,
                    truth ? MARKER : UNTOUCHED);
        reads++;
        if (truth) trues++;
        else falses++;
      end
    end

    // Compact branches predicated by the header
    for (int creg = 1; creg <= 6; creg++) begin
      for (int z = 0; z <= 1; z++) begin
        prog.align_fp();
        prog.fp_begin(0, creg, z[0]);
        void'(prog.fp_pair(c_b(SIDE_B, 0), 1'b0, c_nop(5), 1'b0, $sformatf("compact_%0d_%0d", creg, z)));
        void'(prog.fp_word(rk(OPC_ADDK, U_L2, 1, 9, 9)));
        prog.fp_end();
        prog.label($sformatf("compact_%0d_%0d", creg, z));
        if (!holds(creg, z[0])) compact_falses++;
      end
    end

    // Counts of the packets that ran
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 10), st(LS_W, AM_CST_POST, U_D2, 2, 21, 10)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D2, 0, 21, 9)));
    expect_word("true predicates", READ_ADDR + 8 * reads, 32'(trues));
    expect_word("branches not taken", READ_ADDR + 8 * reads + 4, 32'(falses));
    expect_word("compact branches not taken", READ_ADDR + 8 * reads + 12, 32'(compact_falses));
    $display("[%s] %0d true and %0d false predicates, %0d compact branches not taken", name,
             trues, falses, compact_falses);
    epilogue();
  endfunction
endclass

// A multi-cycle NOP of 1 to 8 cycles started in each delay slot of a branch. A NOP that
// reaches past the fifth slot loses its remaining cycles and the target issues in t+6.
// Sequential packets after a shorter NOP fill the slots left.
class branch_nop_test extends fdsp_test;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_3000;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    int ahead = 0;
    int filled = 0;
    prologue();
    constant_pair(10, 32'h0, 10, 32'h0);
    constant_pair(21, COUNT_ADDR, 21, COUNT_ADDR + 32'h4);
    for (int slot = 1; slot <= 5; slot++) begin
      for (int cycles = 1; cycles <= 8; cycles++) begin
        string target = $sformatf("target_%0d_%0d", slot, cycles);
        prog.add_b(slot % 2 ? U_S1 : U_S2, target);
        prog.add(rk(OPC_ADDK, U_L1, 1, 10, 10));
        void'(prog.endp());
        for (int index = 1; index < slot; index++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
        void'(prog.pkt(nop(cycles)));
        for (int index = slot + cycles; index <= 5; index++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
        void'(prog.pkt(mvk(U_S1, 16'hBAD, 19)));
        if (rng.chance(50)) prog.align_fp();
        prog.label(target);
        ahead += slot;
        if (slot + cycles <= 5) filled += 6 - slot - cycles;
      end
    end
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 21, 10), st(LS_W, AM_CST, U_D2, 0, 21, 10)));
    expect_word("packets ahead of the NOP", COUNT_ADDR, 32'(ahead));
    expect_word("packets after the NOP", COUNT_ADDR + 4, 32'(filled));
    epilogue();
  endfunction
endclass

// Two MVC writes to one control register in one packet collide, unless one of them has
// a false predicate. ISR and ICR of one flag in one packet are no collision.
class control_collision_test extends fdsp_test;
  localparam bit [31:0] RESULT_ADDR = 32'h0000_3000;
  int results = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  function void colliding(int control);
    bit [31:0] addr;
    addr = prog.pkt(mvc_to(U_S1, control, 3), mvc_to(U_S2, control, 4));
    expect_exception(addr, 8, CAUSE_COLLISION);
    void'(prog.pkt(nop(1)));
  endfunction

  function void read_back(int control, bit [31:0] expected);
    void'(prog.pkt(mvc_from(U_S1, control, 8)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 21, 8)));
    expect_word($sformatf("control register %0d", control), RESULT_ADDR + 4 * results, expected);
    results++;
  endfunction

  virtual function void build();
    prologue();
    constant(U_S1, 21, RESULT_ADDR);
    constant_pair(3, 32'h0000_0013, 3, 32'h0);
    constant_pair(1, 32'h0, 4, 32'h0000_0001);
    constant_pair(9, 32'h0, 9, 32'h0000_0010);

    colliding(CTL_LMR);
    colliding(CTL_AMR);
    colliding(CTL_FPCR);
    colliding(CTL_IER);
    colliding(CTL_IRP);
    colliding(CTL_IRQT0 + 2);
    colliding(CTL_NRQS);
    colliding(CTL_EFR);
    read_back(CTL_LMR, 32'h0);
    read_back(CTL_AMR, 32'h0);
    read_back(CTL_IER, 32'h0);
    read_back(CTL_IRP, 32'h0);

    // A false predicate is no write
    void'(prog.pkt(mvc_to(U_S1, CTL_LMR, 3, 1'b0, C_A1), mvc_to(U_S2, CTL_LMR, 4)));
    read_back(CTL_LMR, 32'h1);
    void'(prog.pkt(mvc_to(U_S1, CTL_AMR, 3), mvc_to(U_S2, CTL_AMR, 4, 1'b0, C_B0)));
    read_back(CTL_AMR, 32'h13);

    // ISR and ICR of INT4 in one packet leave the flag set
    void'(prog.pkt(mvc_to(U_S1, CTL_ISR, 3), mvc_to(U_S2, CTL_ICR, 9)));
    read_back(CTL_IFR, 32'h10);
    void'(prog.pkt(mvc_to(U_S2, CTL_ICR, 9)));
    read_back(CTL_IFR, 32'h0);
    void'(prog.pkt(mvc_to(U_S1, CTL_AMR, 1), mvc_to(U_S2, CTL_LMR, 3)));
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// Exception, INT4 and NMI taken through a vector table moved by MVC to VTB. The moved
// vectors log their own numbers plus 100, and the moved exception vector counts in A27.
class vtb_moved_test extends fdsp_irq_test;
  localparam bit [31:0] MOVED_VTB = 32'h0000_6000;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_6F00;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    start_ier = 32'h10;
    min_interrupts = 2;
  endfunction

  function void moved_vectors();
    bit [31:0] back = prog.here();
    prog.org(MOVED_VTB + 32'h20);
    prog.add(mvk(U_S1, 101, NMI_SCRATCH));
    prog.add_b(U_S2, "nmi_common");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org(MOVED_VTB + 32'h40);
    prog.add(rk(OPC_ADDK, U_L1, 1, 27, 27));
    prog.add_b(U_S1, "exception");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    for (int vector = 4; vector <= 15; vector++) begin
      prog.org(MOVED_VTB + 32 * vector);
      prog.add(mvk(U_S1, 100 + vector, IRQ_VECTOR));
      prog.add_b(U_S2, "irq_common");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end
    prog.org(back);
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] addr;
    irq_prologue();
    moved_vectors();
    void'(prog.pkt(rr(OPC_SUB, U_L1, 27, 27, 27)));
    set_ctl(CTL_VTB, MOVED_VTB);

    // Exception
    addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 9), rr(OPC_SUB, U_L1, 3, 4, 10));
    expect_exception(addr, 8, CAUSE_UNIT);
    void'(prog.pkt(nop(1)));

    // INT4, then NMI
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'h1);
    for (int index = 0; index < 12; index++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'h1000);
    for (int index = 0; index < 12; index++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
    ctl_result(CTL_VTB, "VTB", MOVED_VTB);
    result(27, "exceptions through the moved vector", 32'h1);
    irq_epilogue();
  endfunction

  // The log holds INT4 and NMI from the moved table at the model's boundaries
  virtual function int check(fdsp_image final_data);
    int errors = check_exception_log(final_data);
    int vectors[2] = '{4, 1};
    fdsp_ref_pkg::fdsp_ref_model model = fdsp_ref_pkg::fdsp_check::model;
    if (model == null || model.irq_log_vector.size() != 2) begin
      $error("%s: the model took %0d interrupts, expected 2", name,
             model == null ? 0 : model.irq_log_vector.size());
      return errors + 1;
    end
    foreach (vectors[index]) begin
      if (model.irq_log_vector[index] != vectors[index] ||
          final_data.read32(IRQ_LOG_ADDR + 8 * index) != 100 + vectors[index] ||
          final_data.read32(IRQ_LOG_ADDR + 8 * index + 4) != model.irq_log_addr[index]) begin
        $error("%s: log entry %0d holds vector %0d at %h, expected %0d at %h", name, index,
               final_data.read32(IRQ_LOG_ADDR + 8 * index),
               final_data.read32(IRQ_LOG_ADDR + 8 * index + 4), 100 + vectors[index],
               model.irq_log_addr[index]);
        errors++;
      end
    end
    if (final_data.read32(IRQ_LOG_ADDR + 16) != 0) begin
      $error("%s: more than two interrupts logged", name);
      errors++;
    end
    $display("[%s] interrupts through the moved table compared", name);
    return errors;
  endfunction
endclass

// Random packets of every kind with random edges on the maskable lines in every clock
// and through three resets in mid-run. Edges keep coming while rst_n is low, so lines
// are high at the release and rise in the first cycles after it. NMI stays low, because
// an NMI inside a maskable handler's logging would split its log entry.
class reset_irq_test extends irq_random_mixed_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h30;
    random_edges = 1'b1;
    edge_percent = 1;
    random_nmi = 1'b0;
    min_interrupts = 1;
    for (int index = 0; index < 3; index++) reset_cycles.push_back(rng.range(300, 1500));
  endfunction

  // Drop the edges placed at packets, NMI among them
  virtual function void build();
    super.build();
    triggers.delete();
  endfunction

  // The model and the handlers both restart their logs at reset, so the log holds the
  // last run at its start. Earlier runs may have left longer logs behind it, so the
  // words past the last run's entries are not checked.
  virtual function int check(fdsp_image final_data);
    int errors = 0;
    int found;
    bit [63:0] model_entries[$];
    bit [63:0] logged;
    fdsp_ref_pkg::fdsp_ref_model model = fdsp_ref_pkg::fdsp_check::model;
    if (model == null) begin
      $error("%s: no model to compare the interrupt log with", name);
      return 1;
    end
    foreach (model.irq_log_vector[index])
    model_entries.push_back({32'(model.irq_log_vector[index]), model.irq_log_addr[index]});
    for (int index = 0; index < model.irq_log_vector.size(); index++) begin
      logged = {final_data.read32(IRQ_LOG_ADDR + 8 * index),
                final_data.read32(IRQ_LOG_ADDR + 8 * index + 4)};
      found = -1;
      foreach (model_entries[entry]) if (model_entries[entry] == logged) found = entry;
      if (found >= 0) model_entries.delete(found);
      else begin
        if (errors < 10)
          $error("%s: log entry %0d (vector %0d at %h) was not taken by the model", name, index,
                 logged[63:32], logged[31:0]);
        errors++;
      end
    end
    if (model.irq_log_vector.size() < min_interrupts) begin
      $error("%s: %0d interrupts in the last run, at least %0d expected", name,
             model.irq_log_vector.size(), min_interrupts);
      errors++;
    end
    $display("[%s] %0d interrupts of the last run compared (NMI %0d, INT4 %0d, INT5 %0d)", name,
             model.irq_log_vector.size(), model.irq_count[1], model.irq_count[4],
             model.irq_count[5]);
    return errors;
  endfunction
endclass

// Select an acceptance test by name
function automatic fdsp_test create_accept_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "reset_state": begin
      reset_state_test created = new(name, seed);
      test = created;
    end
    "exc_priority": begin
      exc_priority_test created = new(name, seed);
      test = created;
    end
    "irq_states": begin
      irq_states_test created = new(name, seed);
      test = created;
    end
    "undefined_kinds", "undefined_mvc_to": begin
      undefined_kinds_test created = new(name, seed, name == "undefined_mvc_to");
      test = created;
    end
    "reset_irq": begin
      reset_irq_test created = new(name, seed);
      test = created;
    end
    "branch_nop": begin
      branch_nop_test created = new(name, seed);
      test = created;
    end
    "control_collision": begin
      control_collision_test created = new(name, seed);
      test = created;
    end
    "vtb_moved": begin
      vtb_moved_test created = new(name, seed);
      test = created;
    end
    "predicate_annul": begin
      predicate_annul_test created = new(name, seed);
      test = created;
    end
    "control_fields": begin
      control_fields_test created = new(name, seed);
      test = created;
    end
    "irq_priority_all": begin
      irq_priority_all_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
