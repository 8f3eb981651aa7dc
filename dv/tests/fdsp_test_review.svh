// Design-review cases

// Taken branch as the last packet of a fetch packet, five full delay slots after it
class branch_full_slots_test extends fdsp_test;
  localparam bit [31:0] STORE_ADDR = 32'h0000_4000;
  int rounds = 8;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // One header fetch packet holding one execute packet of eight slots. Word 0 holds
  // the two ADDKs as compact instructions, because a header must mark a compact word.
  function void full_slot(int index);
    word_t words[6];
    words[0] = rr(OPC_XOR, U_S1, 10, 11, 11);
    words[1] = ld(LS_W, AM_CST, U_D1, index, 20, 12 + index);
    words[2] = rr(OPC_SUB, U_S2, 10, 11, 11, 1'b1);
    words[3] = st(LS_W, AM_CST_POST, U_D2, 1, 20, 10);
    words[4] = mpy4(U_M1, 10, 10, 4);
    words[5] = nop(1);
    prog.fp_begin();
    void'(prog.fp_pair(c_addk(SIDE_A, 1'b0, 10, 1), 1'b1, c_addk(SIDE_B, 1'b0, 10, 3), 1'b1));
    foreach (words[slot]) void'(prog.fp_word(words[slot] | word_t'(slot != 5)));
    prog.fp_end();
  endfunction

  virtual function void build();
    for (int index = 0; index < 64; index++) data.write32(32'h0000_3000 + 4 * index, rng.next());
    prologue();
    constant_pair(20, 32'h0000_3000, 20, STORE_ADDR);
    for (int round = 0; round < rounds; round++) begin
      // Put the branch in word 7
      while (prog.here() % 32 != 28) void'(prog.pkt(nop(1)));
      prog.add_b(U_S1, $sformatf("target_%0d", round));
      void'(prog.endp());
      for (int slot = 0; slot < 5; slot++) full_slot(slot);

      // Skipped code, then the target a few fetch packets away
      void'(prog.pkt(constant_fail_word()));
      for (int pad = rng.range(0, 3) * 8; pad > 0; pad--) void'(prog.pkt(nop(1)));
      if (rng.chance(50)) begin
        int word = rng.range(0, 7);
        while (prog.here() % 32 != 4 * word) void'(prog.pkt(nop(1)));
      end
      prog.label($sformatf("target_%0d", round));
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 5, 15, 15)));
    end
    epilogue();
  endfunction

  // Writes a register that no executed packet writes, so running it is a mismatch
  function word_t constant_fail_word();
    return mvk(U_S1, 16'hBAD, 19);
  endfunction
endclass

// Branches in consecutive packets, two to six of them
class consecutive_branches_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    int count;
    prologue();
    for (int round = 0; round < 10; round++) begin
      count = 2 + round % 5;
      for (int branch = 0; branch < count; branch++) begin
        prog.add_b(branch % 2 == 0 ? U_S1 : U_S2, $sformatf("t_%0d_%0d", round, branch));
        void'(prog.endp());
      end
      for (int slot = count; slot < 6; slot++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 19)));

      // Each target but the last is one packet; the last one continues
      for (int branch = 0; branch < count; branch++) begin
        for (int pad = rng.range(1, 12); pad > 0; pad--) void'(prog.pkt(nop(1)));
        prog.label($sformatf("t_%0d_%0d", round, branch));
        void'(prog.pkt(rk(OPC_ADDK, U_L2, branch + 1, 10 + branch, 10 + branch)));
        if (branch != count - 1) void'(prog.pkt(mvk(U_S2, 16'hBAD, 19)));
        else begin
          prog.add_b(U_S1, $sformatf("next_%0d", round));
          void'(prog.endp());
          void'(prog.pkt(nop(5)));
          void'(prog.pkt(mvk(U_S1, 16'hBAD, 19)));
          prog.label($sformatf("next_%0d", round));
        end
      end
    end
    epilogue();
  endfunction
endclass

// B; NOP 5 after the fetch buffer has filled with sequential packets
class branch_full_buffer_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile  = WAIT_ZERO;
  endfunction

  virtual function void build();
    prologue();
    mark("first branch");
    for (int round = 0; round < 8; round++) begin
      // One-slot packets keep dispatch slow, so fetch runs ahead and fills the buffer
      for (int index = 0; index < 40; index++) void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      prog.add_b(U_S1, $sformatf("target_%0d", round));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 19)));
      prog.align_fp();
      for (int pad = 0; pad < 16 * (round + 1); pad++) void'(prog.pkt(nop(1)));
      prog.label($sformatf("target_%0d", round));
    end
    mark("last target");
    epilogue();
  endfunction
endclass

// Complementary and both-true predicate pairs within a packet and against the tracker
class predicate_pairs_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  function void illegal(word_t first, word_t second);
    bit [31:0] addr;
    addr = prog.pkt(first, second);
    expect_exception(addr, 8, CAUSE_COLLISION);
  endfunction

  virtual function void build();
    bit [31:0] addr;
    data.write32(32'h0000_3000, 32'h1234_5678);
    prologue();

    // A0 and B0 true, A1 and B1 false
    void'(prog.pkt(mvk(U_S1, 1, 0), mvk(U_S2, 1, 0)));
    void'(prog.pkt(mvk(U_S1, 0, 1), mvk(U_S2, 0, 1)));
    constant_pair(20, 32'h0000_3000, 20, 32'h0000_3000);
    void'(prog.pkt(mvk(U_S1, 3, 4), mvk(U_S2, 1, 5)));
    void'(prog.pkt(nop(1)));

    // Registers: complementary pairs are legal
    void'(prog.pkt(
        rr(OPC_ADD, U_L1, 4, 4, 5, 1'b0, C_A0), rr(OPC_SUB, U_S1, 4, 4, 5, 1'b0, C_NA0)
    ));
    void'(prog.pkt(
        rr(OPC_ADD, U_L1, 4, 4, 5, 1'b0, C_NA0), rr(OPC_SUB, U_S1, 4, 4, 5, 1'b0, C_A0)
    ));
    void'(prog.pkt(
        lane(OPC_ADDV, 16, U_L2, 4, 4, 6, 1'b0, C_B0), rr(OPC_SUB, U_S2, 4, 4, 7, 1'b0, C_NB0)
    ));

    // Registers: both true collide
    illegal(rr(OPC_ADD, U_L1, 4, 4, 5, 1'b0, C_A0), rr(OPC_SUB, U_S1, 4, 4, 5, 1'b0, C_NA1));
    illegal(lane(OPC_ADDV, 16, U_L2, 4, 4, 6, 1'b0, C_B0), rr(OPC_SUB, U_S2, 4, 4, 7, 1'b0, C_NB1));

    // Registers against the tracker: a load to A8 and a write landing with it
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 20, 8)));
    void'(prog.pkt(nop(3)));
    void'(prog.pkt(rr(OPC_ADD, U_L1, 4, 4, 8, 1'b0, C_A1)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 20, 8)));
    void'(prog.pkt(nop(3)));
    addr = prog.pkt(rr(OPC_ADD, U_L1, 4, 4, 8, 1'b0, C_A0));
    expect_exception(addr, 4, CAUSE_COLLISION);
    void'(prog.pkt(nop(5)));

    // Program counter: one of two complementary branches is taken
    prog.add_b(U_S1, "pc_right", C_A0);
    prog.add_b(U_S2, "pc_wrong", C_NA0);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.label("pc_wrong");
    void'(prog.pkt(mvk(U_S1, 16'hBAD, 19)));
    prog.label("pc_right");
    void'(prog.pkt(nop(1)));

    // Program counter: a false branch in the delay slots of a taken one
    prog.add_b(U_S1, "pc_slot_right", C_B0);
    void'(prog.endp());
    prog.add_b(U_S2, "pc_slot_wrong", C_B1);
    void'(prog.endp());
    void'(prog.pkt(nop(4)));
    prog.label("pc_slot_right");
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(nop(5)));
    prog.label("pc_slot_wrong");
    void'(prog.pkt(nop(1)));

    // Program counter: two taken branches collide
    prog.add_b(U_S1, "pc_after", C_A0);
    prog.add_b(U_S2, "pc_after", C_NA1);
    addr = prog.endp();
    expect_exception(addr, 8, CAUSE_COLLISION);
    void'(prog.pkt(nop(5)));
    prog.label("pc_after");
    void'(prog.pkt(nop(1)));

    // Control register: complementary moves to LMR, then both true
    void'(prog.pkt(mvc_to(U_S1, CTL_LMR, 0, 1'b0, C_A0), mvc_to(U_S2, CTL_LMR, 1, 1'b0, C_NA0)));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 9)));
    illegal(mvc_to(U_S1, CTL_LMR, 1, 1'b0, C_A0), mvc_to(U_S2, CTL_LMR, 0, 1'b0, C_B0));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 9)));

    // Control register against an in-flight move: one cycle apart is legal
    void'(prog.pkt(mvc_to(U_S1, CTL_LMR, 0, 1'b0, C_A0)));
    void'(prog.pkt(mvc_to(U_S2, CTL_LMR, 1, 1'b0, C_B0)));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 9)));
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// Loops of one and three packets, with several branches in flight
class short_loop_test extends fdsp_test;
  localparam bit [31:0] OUT_ADDR = 32'h0000_5000;
  int body;
  int count = 20;

  function new(string test_name, int unsigned test_seed, int body_packets);
    super.new(test_name, test_seed);
    body = body_packets;
  endfunction

  virtual function void build();
    int in_flight;
    in_flight = 6 / body;
    prologue();
    constant_pair(1, 32'(count), 20, OUT_ADDR);
    void'(prog.pkt(rr(OPC_SUB, U_L2, 6, 6, 6)));
    mark("loop start");

    // Branches that start the loop, one per body length
    for (int branch = 0; branch < in_flight - 1; branch++) begin
      prog.add_b(U_S1, "loop");
      void'(prog.endp());
      for (int pad = 1; pad < body; pad++) void'(prog.pkt(nop(1)));
    end

    // The body; each pass issues the branch that lands 6 packets later
    prog.label("loop");
    prog.add_b(U_S1, "loop", C_A1);
    prog.add(rk(OPC_SUBK, U_L1, 1, 1, 1, 1'b0, C_A1));
    prog.add(rk(OPC_ADDK, U_L2, 1, 6, 6));
    void'(prog.endp());
    for (int pad = 1; pad < body; pad++) void'(prog.pkt(rk(OPC_ADDK, U_S2, 2, 7, 7)));
    mark("loop end");
    void'(prog.pkt(st(LS_W, AM_CST, U_D2, 0, 20, 6)));
    expect_word("passes", OUT_ADDR, 32'(count + in_flight));
    epilogue();
  endfunction
endclass

// An execute packet that spans two fetch packets after a compact header
class span_compact_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Header packet whose word 6 high half chains into the next fetch packet
  function bit [31:0] spanning_pair(int round);
    bit [31:0] base;
    base = prog.here();
    prog.fp_begin();
    for (int word = 0; word < 6; word++) void'(prog.fp_word(rk(OPC_ADDK, U_L1, word, 10, 10)));
    void'(prog.fp_pair(c_mvk(SIDE_A, 3, round), 1'b0, c_add(SIDE_A, 1'b0, 4, 3), 1'b1));
    prog.fp_end();
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 1 + round % 7, 10, 10)));
    return base + 26;
  endfunction

  virtual function void build();
    bit [31:0] span_addr;
    prologue();
    for (int round = 0; round < 12; round++) begin
      // Branch straight to the spanning packet every other round
      if (round % 2 == 1) begin
        prog.add_b(U_S2, $sformatf("span_%0d", round));
        void'(prog.endp());
        void'(prog.pkt(nop(5)));
      end
      prog.align_fp();
      span_addr = spanning_pair(round);
      if (round % 2 == 1) prog.labels[$sformatf("span_%0d", round)] = span_addr;
    end
    epilogue();
  endfunction
endclass
