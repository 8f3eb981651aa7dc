// Random mixes for long runs

// Random legal packets whose loads and stores crowd round one address from both sides
class random_shared_test extends fdsp_test;
  int packets = 400;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    generator = new(rng, prog, "shared");
    generator.use_m = 1;
    generator.shared_percent = 60;
    generator.branch_percent = 15;
    generator.take_plusargs();
    prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) generator.packet();
    generator.drain();
    $display("[%s] %0d packets, %0d instructions, %0d accesses near the shared address", name,
             packets, generator.instruction_count, generator.shared_count);
    epilogue();
  endfunction
endclass

// Random legal packets with resets placed during multi-cycle NOPs and in the delay
// slots of branches. The program starts again from the reset vector after each.
class reset_placed_test extends fdsp_test;
  int packets = 300;
  int resets = 4;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("PACKETS=%d", packets));
    void'($value$plusargs("RESETS=%d", resets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    int at_nop = 0;
    int at_branch = 0;
    generator = new(rng, prog, "placed");
    generator.use_m = 1;
    generator.nop_percent = 15;
    generator.branch_percent = 12;
    generator.take_plusargs();
    prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) generator.packet();
    generator.drain();
    epilogue();

    // Pick the NOP or branch packet of each reset
    for (int index = 0; index < resets; index++) begin
      int pick;
      if (generator.nop_addrs.size() > 0 &&
          (generator.branch_addrs.size() == 0 || rng.chance(50))) begin
        pick = rng.range(0, generator.nop_addrs.size() - 1);
        reset_triggers.push_back('{generator.nop_addrs[pick],
                                   rng.range(1, generator.nop_lengths[pick] - 1)});
        at_nop++;
      end else if (generator.branch_addrs.size() > 0) begin
        pick = rng.range(0, generator.branch_addrs.size() - 1);
        reset_triggers.push_back('{generator.branch_addrs[pick], rng.range(1, 5)});
        at_branch++;
      end
    end
    $display("[%s] %0d packets, %0d instructions, %0d multi-cycle NOPs, %0d branch packets", name,
             packets, generator.instruction_count, generator.nop_addrs.size(),
             generator.branch_addrs.size());
    $display("[%s] %0d resets placed in NOPs and %0d after branches", name, at_nop, at_branch);
  endfunction
endclass

// Interrupts and NMI placed among long chains of accumulating .M instructions
class irq_m_chain_test extends fdsp_irq_test;
  int packets = 400;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 5;
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] addr;
    bit [12:0] lines;
    generator = new(rng, prog, "chain");
    generator.use_m = 1;
    generator.chain_percent = 90;
    generator.take_plusargs();
    irq_prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) begin
      int chains = generator.chain_count;
      addr = prog.here();
      generator.packet();

      // Edges land a few cycles after a packet that chained
      if (generator.chain_count != chains && rng.chance(40)) begin
        lines = 0;
        lines[rng.chance(20) ? NMI_LINE : rng.range(0, NMI_LINE - 1)] = 1'b1;
        edge_at(addr, rng.range(1, 8), lines, rng.range(1, 4));
      end
    end
    generator.drain();
    $display("[%s] %0d packets, %0d instructions, %0d .M, %0d chained", name, packets,
             generator.instruction_count, generator.m_count, generator.chain_count);
    irq_epilogue();
  endfunction
endclass

// Illegal packets between random legal ones, with interrupt and NMI edges placed
// to arrive before, at and during the exception entry
class irq_illegal_random_test extends fdsp_closure_test;
  int blocks = 40;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 10;
    void'($value$plusargs("BLOCKS=%d", blocks));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] anchor;
    bit [31:0] addr;
    bit [12:0] lines;
    int dst;
    generator = new(rng, prog, "illegal_irq");
    irq_prologue();
    generator.setup(this);
    for (int block = 0; block < blocks; block++) begin
      for (int index = rng.range(2, 8); index > 0; index--) generator.packet();
      generator.drain();

      // Unit conflict or cross path, with the edges counted from the packet before it
      anchor = prog.pkt(nop(1));
      dst = rng.range(0, 18);
      if (rng.chance(50)) begin
        addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, dst), rr(OPC_SUB, U_L1, 3, 4, dst + 1));
        expect_exception(addr, 8, CAUSE_UNIT);
      end else begin
        addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, dst, 1'b1), rr(OPC_SUB, U_S1, 3, 5, dst + 1, 1'b1));
        expect_exception(addr, 8, CAUSE_CROSS);
      end
      lines = 0;
      for (int count = rng.range(1, 2); count > 0; count--)
      lines[rng.chance(40) ? NMI_LINE : rng.range(0, NMI_LINE - 1)] = 1'b1;
      edge_at(anchor, rng.range(1, 14), lines, rng.range(1, 4));
      void'(prog.pkt(nop(5)));
    end
    $display("[%s] %0d illegal packets with edges near their exception entry", name, blocks);
    irq_epilogue();
  endfunction
endclass

// MVC to IFR and to undefined control registers, and MVC from undefined ones, each an
// undefined encoding, on both .S units and between legal packets
class mvc_undefined_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  virtual function void build();
    int targets[] = '{CTL_IFR, 12, 13, 15, 22, 23, 30, 31};
    int sources[] = '{12, 15, 23, 31};
    bit [31:0] addr;
    prologue();
    foreach (targets[index]) begin
      for (int side = 0; side < 2; side++) begin
        addr = prog.pkt(mvc_to(side == 0 ? U_S1 : U_S2, targets[index], 5));
        expect_exception(addr, 4, CAUSE_UNDEFINED);
        void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 6, 6)));
      end
    end
    foreach (sources[index]) begin
      for (int side = 0; side < 2; side++) begin
        addr = prog.pkt(mvc_from(side == 0 ? U_S1 : U_S2, sources[index], 7));
        expect_exception(addr, 4, CAUSE_UNDEFINED);
        void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 6, 6)));
      end
    end
    void'(prog.pkt(nop(5)));
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// Select a test of this file by name
function automatic fdsp_test create_stress_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "random_shared": begin
      random_shared_test created = new(name, seed);
      test = created;
    end
    "reset_placed": begin
      reset_placed_test created = new(name, seed);
      test = created;
    end
    "irq_m_chain": begin
      irq_m_chain_test created = new(name, seed);
      test = created;
    end
    "mvc_undefined": begin
      mvc_undefined_test created = new(name, seed);
      test = created;
    end
    "irq_illegal_random": begin
      irq_illegal_random_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
