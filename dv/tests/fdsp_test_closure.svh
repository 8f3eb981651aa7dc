// Interrupt, exception and reset closure tests

// Random legal packets with a fetch packet of every header layout
class random_layouts_test extends fdsp_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    int layouts[$];
    int run;
    generator = new(rng, prog, "layout");
    generator.use_m = 1;
    generator.use_fp = 1;
    prologue();
    generator.setup(this);

    // Every layout once, in random order, in runs of one to three header packets
    for (int layout = 1; layout < 128; layout++) layouts.push_back(layout);
    for (int index = layouts.size() - 1; index > 0; index--) begin
      int other = rng.range(0, index);
      int keep = layouts[index];
      layouts[index] = layouts[other];
      layouts[other] = keep;
    end
    while (layouts.size() > 0) begin
      for (int index = rng.range(0, 3); index > 0; index--) generator.packet();
      generator.header_start();
      run = rng.range(1, 3);
      if (run > layouts.size()) run = layouts.size();
      for (int index = 0; index < run; index++) begin
        int layout = layouts.pop_front();
        generator.header_packet(layout, index < run - 1 && rng.chance(50));
      end
    end
    generator.drain();
    $display("[%s] %0d header packets, %0d compact and %0d 32-bit instructions, %0d packets span two fetch packets",
             name, generator.header_count, generator.compact_count, generator.instruction_count,
             generator.span_count);
    epilogue();
  endfunction
endclass

// Illegal packets including fetch packets whose header marks no compact word
class random_illegal_header_test extends random_illegal_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    header_zero = 1;
  endfunction
endclass

// Illegal packets as above, and branches into a region of headers of layout 0
class random_illegal_region_test extends random_illegal_header_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    region_percent = 50;
    void'($value$plusargs("REGION_PERCENT=%d", region_percent));
  endfunction
endclass

// Random interrupts and NMI over random packets of every kind: .M chains, binary32,
// circular and split accesses, branches, multi-cycle NOPs, header packets and MVC
// to LMR, AMR and FPCR
class irq_random_mixed_test extends fdsp_irq_test;
  int packets = 600;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 30;
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  function void random_edge(bit [31:0] addr);
    bit [12:0] lines = 0;
    for (int count = rng.range(1, 3); count > 0; count--) lines[rng.range(0, NMI_LINE)] = 1'b1;
    edge_at(addr, rng.range(1, 16), lines, rng.range(1, 4));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] addr;
    int headers = 0;
    generator = new(rng, prog, "mixed");
    generator.use_m = 1;
    generator.use_fp = 1;
    generator.use_circular = 1;
    irq_prologue();
    generator.setup(this);
    generator.setup_circular(this);
    for (int index = 0; index < packets; index++) begin
      addr = prog.here();

      // New AMR now and then, with nothing in flight
      if (rng.chance(2)) begin
        generator.drain();
        generator.change_amr(this);
      end

      // A short run of header packets
      if (rng.chance(4)) begin
        generator.header_start();
        addr = prog.here();
        for (int count = rng.range(1, 2); count > 0; count--)
        generator.header_packet(rng.range(1, 127), count > 1 && rng.chance(50));
        headers++;
      end else generator.packet();
      if (rng.chance(15)) random_edge(addr);
    end
    generator.drain();
    $display(
        "[%s] %0d packets, %0d instructions, %0d .M (%0d chained), %0d binary32, %0d circular, %0d AMR writes, %0d header runs",
        name, packets, generator.instruction_count, generator.m_count, generator.chain_count,
        generator.fp_count, generator.circular_count, generator.amr_count, headers);
    irq_epilogue();
  endfunction
endclass

// The free-branch mix of random_flow with random interrupt edges at its packets. NMI is left
// out, because an NMI entry between the NRP write and B NRP of a return would send that
// return back to itself.
class random_flow_irq_test extends fdsp_irq_test;
  int packets = 600;
  int placed_edge_percent = 10;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 10;
    void'($value$plusargs("PACKETS=%d", packets));
    void'($value$plusargs("EDGE_PERCENT=%d", placed_edge_percent));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] steps[$];
    int edges = 0;
    generator = new(rng, prog, "flow_irq");
    generator.free_branches = 1;
    generator.use_m = 1;
    generator.use_fp = 1;
    if (!$test$plusargs("BRANCH_PERCENT")) generator.branch_percent = 20;
    if (!$test$plusargs("BACKWARD_PERCENT")) generator.backward_percent = 40;
    if (!$test$plusargs("REGISTER_PERCENT")) generator.register_percent = 4;
    if (!$test$plusargs("RETURN_PERCENT")) generator.return_percent = 1;
    if ($test$plusargs("LOOP_PERCENT")) $fatal(1, "%s: measured loops need a run without interrupts", name);
    irq_prologue();
    generator.setup(this);
    generator.flow(this, packets, steps);
    generator.drain();

    // Edges on one to three maskable lines, some cycles after a step's first packet issues
    foreach (steps[index]) begin
      bit [12:0] lines = 0;
      if (!rng.chance(placed_edge_percent)) continue;
      for (int count = rng.range(1, 3); count > 0; count--) lines[rng.range(0, NMI_LINE - 1)] = 1'b1;
      edge_at(steps[index], rng.range(1, 16), lines, rng.range(1, 4));
      edges++;
    end

    // Each interrupt adds the handler's packets to the run
    if (!$test$plusargs("MAX_CYCLES")) max_cycles = generator.flow_cycles(packets) + 200 * edges;
    $display("[%s] %0d header packets in %0d runs, %0d forward and %0d backward branches, register branches %0d, returns through NRP %0d, edges placed %0d, watchdog %0d cycles",
             name, generator.header_count, generator.header_runs, generator.forward_count,
             generator.backward_count, generator.register_branch_count, generator.return_count,
             edges, max_cycles);
    irq_epilogue();
  endfunction
endclass

// Closure tests that log exceptions: helpers shared by them
class fdsp_closure_test extends fdsp_irq_test;
  localparam bit [31:0] NESTED = 32'h4000_0000;
  localparam bit [31:0] INTERNAL = 32'h8000_0000;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  // Note an illegal packet whose EFR value is given in full
  function void expect_efr(bit [31:0] addr, int bytes, bit [31:0] efr);
    data.write32(SKIP_ADDR + 4 * skip_bytes.size(), 32'(bytes));
    skip_bytes.push_back(32'(bytes));
    expected_efr.push_back(efr);
    expected_nrp.push_back(addr);
  endfunction

  // Two .L1 writes to one register: a unit conflict
  function bit [31:0] unit_conflict();
    return prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 5), rr(OPC_SUB, U_L1, 3, 4, 6));
  endfunction
endclass

// A taken branch in each delay slot of B NRP in main
class bnrp_conflict_test extends fdsp_closure_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 0;
  endfunction

  virtual function void build();
    bit [31:0] addr;
    irq_prologue();
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10)));
    for (int slot = 1; slot <= 5; slot++) begin
      // The handler drops the saved B NRP and returns to the next packet
      constant(U_S2, VALUE, 32'h0);
      void'(prog.pkt(mvc_to(U_S2, CTL_NRP, VALUE)));
      void'(prog.pkt(bnrp(U_S2)));
      for (int index = 1; index <= 5; index++) begin
        if (index == slot) begin
          prog.add_b(U_S1, "bnrp_never");
          addr = prog.endp();
          expect_exception(addr, 4, CAUSE_RETURN);
        end else void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      end

      // The handler's return target reads CSR before its return sets NMIE
      void'(prog.pkt(nop(1)));
      ctl_result(CTL_CSR, $sformatf("CSR after the conflict in slot %0d", slot), NMIE | GIE);
    end
    void'(prog.pkt(nop(1)));
    result(10, "delay-slot packets run", 32'd20);
    prog.add_b(U_S1, "bnrp_done");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.label("bnrp_never");
    void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
    prog.label("bnrp_done");
    irq_epilogue();
  endfunction
endclass

// An illegal packet in the delay slots of the exception handler's own B NRP. NMIE is
// still clear there, so the exception is nested and the handler's return is lost.
// The packet is predicated on A2, which the handler copies from A1 and then clears,
// so the nested pass runs it as a no-op.
class exc_bnrp_slot_test extends fdsp_closure_test;
  bit collision;
  bit [31:0] slot_addr;

  function new(string test_name, int unsigned test_seed, bit write_collision);
    super.new(test_name, test_seed);
    collision = write_collision;
    min_interrupts = 0;
  endfunction

  virtual function void exception_vector();
    prog.add_b(U_S1, "slot_handler");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void handlers();
    prog.label("slot_handler");
    void'(prog.pkt(
        mvc_from(
            U_S2, CTL_EFR, HANDLER_EFR
        ),
        ld(
            LS_W, AM_CST_POST, U_D2, 1, HANDLER_TABLE, HANDLER_SKIP)
    ));
    void'(prog.pkt(
        mvc_from(
            U_S2, CTL_NRP, HANDLER_NRP
        ),
        st(
            LS_W, AM_CST_POST, U_D2, 1, HANDLER_LOG, HANDLER_EFR)
    ));
    void'(prog.pkt(
        mvc_to(
            U_S2, CTL_EFR, HANDLER_ZERO
        ),
        st(
            LS_W, AM_CST_POST, U_D2, 1, HANDLER_LOG, HANDLER_NRP)
    ));
    void'(prog.pkt(mvc_to(U_S2, CTL_NRQS, HANDLER_ZERO), rr(OPC_MV, U_L1, 0, 1, 2)));
    void'(prog.pkt(mvk(U_S1, 0, 1)));
    void'(prog.pkt(rr(OPC_ADD, U_L2, HANDLER_SKIP, HANDLER_NRP, HANDLER_NRP)));

    // B24 keeps the first pass's return address
    void'(prog.pkt(mvc_to(U_S2, CTL_NRP, HANDLER_NRP),
                   rr(OPC_MV, U_L2, 0, HANDLER_NRP, 24, 1'b0, C_A2)));
    void'(prog.pkt(bnrp(U_S2)));
    void'(prog.pkt(nop(1)));
    if (collision)
      slot_addr = prog.pkt(rk(OPC_ADDK, U_L1, 1, 7, 7, 1'b0, C_A2),
                           rk(OPC_SUBK, U_S1, 1, 7, 7, 1'b0, C_A2));
    else begin
      prog.add_b(U_S1, "slot_never", C_A2);
      slot_addr = prog.endp();
    end
    for (int slot = 3; slot <= 5; slot++) void'(prog.pkt(nop(1)));

    // Reached after the nested pass only
    void'(prog.pkt(mvc_to(U_S2, CTL_NRP, 24)));
    void'(prog.pkt(bnrp(U_S2)));
    void'(prog.pkt(nop(5)));
    prog.label("slot_never");
    void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
  endfunction

  virtual function void build();
    bit [31:0] addr;
    irq_prologue();
    void'(prog.pkt(mvk(U_S1, 1, 1)));
    addr = unit_conflict();
    expect_efr(addr, 8, 32'(1) << CAUSE_UNIT);
    expect_efr(slot_addr, collision ? 8 : 4,
               (32'(1) << (collision ? CAUSE_COLLISION : CAUSE_RETURN)) | NESTED);
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after the nested exception", NMIE | GIE);
    irq_epilogue();
  endfunction
endclass

// An illegal packet inside the NMI handler: nested, so the handler keeps its own copy
// of NRP and puts it back before its return
class nmi_exception_test extends fdsp_closure_test;
  localparam int SAVED_NRP = 22;
  bit [31:0] illegal_addr;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 1;
  endfunction

  virtual function void nmi_vector();
    prog.add(mvk(U_S1, 1, NMI_SCRATCH));
    prog.add_b(U_S2, "nmi_illegal");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void handlers();
    prog.label("nmi_illegal");
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, NMI_SCRATCH
        ),
        mvc_from(
            U_S1, CTL_NRP, SAVED_NRP)
    ));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, SAVED_NRP)));
    handler_ctl_result(CTL_CSR, "CSR in the NMI handler", GIE);
    illegal_addr = unit_conflict();
    void'(prog.pkt(nop(1)));

    // The exception handler's return set NMIE again
    handler_ctl_result(CTL_CSR, "CSR in the NMI handler after the exception", NMIE | GIE);
    handler_ctl_result(CTL_EFR, "EFR cleared by the exception handler", 32'h0);
    void'(prog.pkt(mvc_to(U_S1, CTL_NRP, SAVED_NRP)));
    void'(prog.pkt(bnrp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] boundary;
    irq_prologue();
    anchor = prog.pkt(nop(8));
    edge_at(anchor, 2, 13'(1 << NMI_LINE));
    boundary = prog.pkt(nop(1));
    expect_efr(illegal_addr, 8, (32'(1) << CAUSE_UNIT) | NESTED);
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after the NMI", NMIE | GIE);
    expect_log('{1}, '{boundary});
    irq_epilogue();
  endfunction
endclass

// NMI and INT4 edges while the exception handler runs with NMIE clear. Either is taken
// exactly at the target of the handler's B NRP, which sets NMIE there.
class exception_nmi_test extends fdsp_closure_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h10;
    min_interrupts = 6;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] addr;
    int delays[3] = '{3, 8, 14};
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    for (int round = 0; round < 6; round++) begin
      anchor = prog.pkt(nop(1));
      edge_at(anchor, delays[round%3], round < 3 ? 13'(1 << NMI_LINE) : 13'(1 << 0));
      addr = unit_conflict();
      expect_exception(addr, 8, CAUSE_UNIT);
      vectors.push_back(round < 3 ? 1 : 4);
      addrs.push_back(addr + 8);
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      for (int pad = 0; pad < 4; pad++) void'(prog.pkt(nop(1)));
    end
    expect_log(vectors, addrs);
    ctl_result(CTL_CSR, "CSR at the end", NMIE | GIE | PGIE);
    irq_epilogue();
  endfunction
endclass

// INT5 raised inside the INT4 handler is taken exactly at the target of its B IRP,
// which lies in the delay slots of a branch, and the branch still lands once
class irq_return_target_test extends fdsp_closure_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b0;
    start_ier = 32'h30;
    min_interrupts = 6;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4) begin
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, "int4_raise");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  virtual function void handlers();
    prog.label("int4_raise");
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
        ),
        mvc_from(
            U_S1, CTL_IRP, IRQ_SCRATCH)
    ));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH), mvk(U_S2, 32'h20, 23)));
    void'(prog.pkt(mvc_to(U_S2, CTL_ISR, 23)));
    void'(prog.pkt(birp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] boundary;
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10)));

    // INT4 at delay slot 1 to 3 of a branch
    for (int slot = 1; slot <= 3; slot++) begin
      prog.add_b(U_S1, $sformatf("target_%0d", slot));
      if (slot == 1) prog.add(mvc_to(U_S2, CTL_ISR, VALUE));
      void'(prog.endp());
      for (int index = 1; index <= 5; index++) begin
        if (index == slot - 1) prog.add(mvc_to(U_S2, CTL_ISR, VALUE));
        prog.add(nop(1));
        if (index == slot) boundary = prog.endp();
        else void'(prog.endp());
      end
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
      prog.label($sformatf("target_%0d", slot));
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
      vectors.push_back(4);
      addrs.push_back(boundary);
      vectors.push_back(5);
      addrs.push_back(boundary);
    end
    void'(prog.pkt(nop(1)));
    result(10, "branch targets reached", 32'd3);
    ctl_result(CTL_CSR, "CSR after the returns", NMIE | GIE | PGIE);
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// Interrupts held while a B IRP or B NRP, used here as a jump to the next packet, is in
// flight, and NMI edges that land in each delay slot of a branch
class irq_return_in_flight_test extends fdsp_closure_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b0;
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h10;
    start_csr = NMIE | PGIE | GIE;
    min_interrupts = 9;
  endfunction

  virtual function void build();
    bit [31:0] start;
    bit [31:0] anchor;
    bit [31:0] target;
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10)));

    // INT4 and NMI against B IRP and B NRP; the return's target is its fall-through packet
    for (int round = 0; round < 4; round++) begin
      bit use_nrp = round >= 2;
      bit use_nmi = round % 2 == 1;
      start = prog.here();
      target = start + 32'd36;
      constant(U_S1, 21, target);
      void'(prog.pkt(mvc_to(U_S1, use_nrp ? CTL_NRP : CTL_IRP, 21)));
      void'(prog.pkt(use_nrp ? bnrp(U_S2) : birp(U_S2)));
      if (use_nmi) begin
        anchor = prog.pkt(nop(1));
        edge_at(anchor, 1, 13'(1 << NMI_LINE));
      end else void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
      for (int slot = 2; slot <= 5; slot++) void'(prog.pkt(nop(1)));
      if (prog.here() != target) $error("%s: return target placed at %h", name, prog.here());
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    end

    // NMI edges one to five clocks after a taken branch issues
    for (int delay = 1; delay <= 5; delay++) begin
      prog.add_b(U_S1, $sformatf("nmi_slot_%0d", delay));
      anchor = prog.endp();
      edge_at(anchor, delay, 13'(1 << NMI_LINE));
      for (int slot = 1; slot <= 5; slot++) void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
      prog.label($sformatf("nmi_slot_%0d", delay));
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
    end
    void'(prog.pkt(nop(1)));
    result(10, "return targets and branch targets reached", 32'd9);
    irq_epilogue();
  endfunction
endclass

// EFR bit 31 is written and read by MVC, stays set as a sticky bit and raises no exception
class efr_internal_test extends fdsp_closure_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 0;
  endfunction

  virtual function void build();
    bit [31:0] addr;
    irq_prologue();
    set_ctl(CTL_EFR, 32'hFFFF_FFFF);
    ctl_result(CTL_EFR, "EFR written with ones", NESTED | INTERNAL | 32'h1F);
    set_ctl(CTL_EFR, INTERNAL);
    void'(prog.pkt(nop(3)));
    ctl_result(CTL_EFR, "EFR with bit 31 only", INTERNAL);
    addr = unit_conflict();
    expect_efr(addr, 8, INTERNAL | (32'(1) << CAUSE_UNIT));
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_EFR, "EFR after the handler cleared it", 32'h0);
    irq_epilogue();
  endfunction
endclass

// Resets while stores and loads are in flight. Each run stores to an area of its own,
// taken from a pointer in memory, and loads from the area of the run before, so a
// store dropped by reset stays visible to the loads and the final memory check.
class reset_stores_test extends fdsp_test;
  localparam bit [31:0] POINTER_ADDR = 32'h0000_2F00;
  localparam bit [31:0] FIRST_AREA = 32'h0000_3800;
  localparam bit [31:0] AREA_BYTES = 32'h0000_1000;
  localparam bit [31:0] WINDOW_LOW = 32'h0000_2800;
  localparam bit [31:0] WINDOW_HIGH = 32'h0000_B000;
  localparam int RESETS = 6;
  int packets = 360;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    for (int index = 0; index < RESETS; index++) reset_cycles.push_back(rng.range(120, 520));
  endfunction

  virtual function void build();
    for (bit [31:0] addr = WINDOW_LOW; addr < WINDOW_HIGH; addr += 4) data.write32(addr, rng.next());
    data.write32(POINTER_ADDR, FIRST_AREA);
    prologue();

    // Store areas: A21 and B22 in this run's area, B21 and A24 in the run before's
    constant(U_S1, 20, POINTER_ADDR);
    constant_pair(23, AREA_BYTES, 23, AREA_BYTES / 2 + 3);
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 20, 21)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(rr(OPC_ADD, U_L1, 23, 21, 22), rr(OPC_MV, U_L2, 0, 21, 21, 1'b1)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 20, 22), rr(OPC_ADD, U_L2, 23, 21, 22),
                   rr(OPC_SUB, U_S1, 23, 21, 24)));
    void'(prog.pkt(rr(OPC_MV, U_L2, 0, 24, 21, 1'b1), rr(OPC_ADD, U_L1, 24, 23, 24, 1'b1)));
    void'(prog.pkt(rk(OPC_ADDK, U_L1, 2, 24, 24)));

    // Stores of doublewords, split words and bytes, loads of words and split
    // doublewords into A10-A15 and B10-B15, and arithmetic on A0-A9 and B0-B9
    for (int index = 0; index < packets; index++) begin
      int loaded = 10 + index % 6;
      int data_register = rng.chance(30) ? 10 + rng.range(0, 4) : rng.range(0, 9);
      if (index % 2 == 0) begin
        prog.add(st(LS_DW, AM_CST_POST, U_D1, 1, 21, data_register & ~1));
        prog.add(ld(LS_W, AM_CST_POST, U_D2, 1, 21, loaded));
      end else begin
        prog.add(ld(LS_NDW, AM_CST_POST, U_D1, 1, 24, 10 + 2 * rng.range(0, 2)));
        prog.add(st(rng.chance(25) ? LS_B : LS_NW, AM_CST_POST, U_D2, 1, 22, data_register));
      end
      prog.add(rk(OPC_ADDK, U_L1, rng.range(-16, 15), rng.range(0, 9), rng.range(0, 9)));
      prog.add(rr(OPC_XOR, U_L2, rng.range(0, 15), rng.range(0, 15), rng.range(0, 9)));
      void'(prog.endp());
    end
    void'(prog.pkt(nop(5)));
    epilogue();
  endfunction

  // The memory after the last run equals the model's, stores dropped by reset included
  virtual function int check(fdsp_image final_data);
    fdsp_ref_pkg::fdsp_ref_model model;
    int errors = 0;
    bit [31:0] expected;
    bit [31:0] seen;
    model = fdsp_ref_pkg::fdsp_check::model;
    if (model == null) begin
      $error("%s: no model to compare the memory with", name);
      return 1;
    end
    for (bit [31:0] addr = WINDOW_LOW; addr < WINDOW_HIGH; addr += 4) begin
      expected = model.dmem.read32(addr);
      seen = final_data.read32(addr);
      if (seen != expected) begin
        if (errors < 10) $error("%s: memory at %h is %h, the model has %h", name, addr, seen, expected);
        errors++;
      end
    end
    $display("[%s] %0d store transfers dropped by %0d resets, memory compared from %h to %h", name,
             model.stores_dropped, RESETS, WINDOW_LOW, WINDOW_HIGH);
    if (model.stores_dropped == 0) begin
      $error("%s: no store was in flight at any reset", name);
      errors++;
    end
    return errors;
  endfunction
endclass

// Select a closure test by name
function automatic fdsp_test create_closure_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "random_layouts": begin
      random_layouts_test created = new(name, seed);
      test = created;
    end
    "random_illegal_header": begin
      random_illegal_header_test created = new(name, seed);
      test = created;
    end
    "random_illegal_region": begin
      random_illegal_region_test created = new(name, seed);
      test = created;
    end
    "irq_random_mixed": begin
      irq_random_mixed_test created = new(name, seed);
      test = created;
    end
    "random_flow_irq": begin
      random_flow_irq_test created = new(name, seed);
      test = created;
    end
    "bnrp_conflict": begin
      bnrp_conflict_test created = new(name, seed);
      test = created;
    end
    "exc_bnrp_conflict", "exc_bnrp_collision": begin
      exc_bnrp_slot_test created = new(name, seed, name == "exc_bnrp_collision");
      test = created;
    end
    "nmi_exception": begin
      nmi_exception_test created = new(name, seed);
      test = created;
    end
    "exception_nmi": begin
      exception_nmi_test created = new(name, seed);
      test = created;
    end
    "irq_return_target": begin
      irq_return_target_test created = new(name, seed);
      test = created;
    end
    "irq_return_in_flight": begin
      irq_return_in_flight_test created = new(name, seed);
      test = created;
    end
    "efr_internal": begin
      efr_internal_test created = new(name, seed);
      test = created;
    end
    "reset_stores": begin
      reset_stores_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
