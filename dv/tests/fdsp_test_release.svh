// Release review tests

// Resets placed inside a maskable interrupt handler, the exception handler and the NMI
// handler, each spinning with branches, loads, stores and multiplies in flight and INT5
// pending, three rounds of each. INT5 rises in the first cycle after every reset, so
// each run finds its flag, and every run stores the registers it finds after reset.
class reset_handlers_test extends fdsp_irq_test;
  localparam bit [31:0] COUNT_ADDR = 32'h0000_2F00;
  localparam bit [31:0] CONTROL_DUMP_ADDR = 32'h0000_3000;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_4000;
  localparam bit [31:0] STORE_ADDR = 32'h0000_9000;
  localparam bit [31:0] DUMP_A_ADDR = 32'hFFFF_FF80;
  localparam bit [31:0] DUMP_B_ADDR = 32'h0000_0000;
  localparam bit [31:0] SELECT_ADDR = 32'h0000_2E00;
  localparam int ROUNDS = 3;
  localparam int RUNS = 3 * ROUNDS + 1;
  localparam int INT5_LINE = 1;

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
  string handler_names[3] = '{"irq_spin", "exc_spin", "nmi_spin"};

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    release_levels = 13'(1 << INT5_LINE);
    min_interrupts = 0;
  endfunction

  // A handler that spins with a branch issued in every packet
  function void spinning_handler(string spin);
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 7, 7)));
    for (int slot = 0; slot < 5; slot++) begin
      prog.add_b(U_S1, spin);
      prog.add(rk(OPC_ADDK, U_L1, 1, 11, 11));
      void'(prog.endp());
    end
    prog.label(spin);
    prog.add_b(U_S1, spin);
    prog.add(ld(LS_W, AM_CST_POST, U_D1, 1, 20, 10));
    prog.add(st(LS_W, AM_CST_POST, U_D2, 1, 20, 11));
    prog.add(mpy4(U_M1, 4, 6, 12));
    prog.add(mpy4(U_M2, 4, 6, 12));
    prog.add(rk(OPC_ADDK, U_L1, 1, 11, 11));
    prog.add(rr(OPC_XOR, U_L2, 10, 11, 11));
    void'(prog.endp());
  endfunction

  // Vector packets that branch to a label
  function void vector_to(bit [31:0] addr, string target);
    prog.org(addr);
    prog.add_b(U_S1, target);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] reset_ifr;

    // Fill the dump areas and the load area
    for (int pair = 0; pair < 16; pair++) begin
      data.write64(DUMP_A_ADDR + 8 * pair, rng.next64() | 64'h1);
      data.write64(DUMP_B_ADDR + 8 * pair, rng.next64() | 64'h1);
    end
    foreach (controls[index]) data.write32(CONTROL_DUMP_ADDR + 4 * index, rng.next() | 32'h1);
    for (int index = 0; index < 512; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    data.write32(COUNT_ADDR, 32'h0);
    for (int run = 1; run < RUNS; run++)
    data.write32(SELECT_ADDR + 4 * run, (run - 1) % 3 < 2 ? 32'((run - 1) % 3 + 1) : 32'(3 + (run - 1) / 3));
    data.write32(SELECT_ADDR + 4 * RUNS, 32'h0);

    // Vectors and handlers
    vector_to(32'h0, "main");
    vector_to(32'h20, "nmi_handler");
    vector_to(32'h40, "exc_handler");
    vector_to(32'h80, "irq_handler");
    for (int vector = 5; vector <= 15; vector++) vector_to(32 * vector, "unexpected");
    prog.org(HANDLER_ADDR);
    prog.label("unexpected");
    failing_handler();
    prog.label("irq_handler");
    spinning_handler(handler_names[0]);
    prog.label("exc_handler");
    spinning_handler(handler_names[1]);
    prog.label("nmi_handler");
    spinning_handler(handler_names[2]);

    // Store every register pair before any packet writes one
    prog.org(MAIN_ADDR);
    prog.label("main");
    for (int pair = 0; pair < 16; pair++) begin
      void'(prog.pkt(st(LS_DW, AM_CST, U_D1, pair - 16, 0, 2 * pair),
                     st(LS_DW, AM_CST, U_D2, pair, 0, 2 * pair)));
      expect_memory($sformatf("A%0d:A%0d after reset", 2 * pair + 1, 2 * pair),
                    DUMP_A_ADDR + 8 * pair, 64'h0);
      expect_memory($sformatf("B%0d:B%0d after reset", 2 * pair + 1, 2 * pair),
                    DUMP_B_ADDR + 8 * pair, 64'h0);
    end

    // Store every control register; IFR holds the edge of the first cycle after reset
    reset_ifr = 32'h20;
    constant(U_S1, 31, CONTROL_DUMP_ADDR);
    void'(prog.pkt(mvc_from(U_S1, controls[0], 2)));
    foreach (controls[index]) begin
      if (index + 1 < controls.size())
        void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 31, 2), mvc_from(U_S1, controls[index+1], 2)));
      else void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 31, 2)));
      expect_word($sformatf("control register %0d after reset", controls[index]),
                  CONTROL_DUMP_ADDR + 4 * index, controls[index] == CTL_IFR ? reset_ifr : 32'h0);
    end

    // Count the run and pick its handler from the table: 1 INT4, 2 exception, 3 and up NMI
    constant(U_S1, 30, COUNT_ADDR);
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 30, 3)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 3, 3)));
    constant(U_S1, 29, SELECT_ADDR);
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 30, 3)));
    void'(prog.pkt(ld(LS_W, AM_REG, U_D1, 3, 29, 3)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(rk(OPC_CMPEQK, U_L1, 1, 3, 1), rk(OPC_CMPEQK, U_L2, 2, 3, 2, 1'b1)));
    expect_word("runs", COUNT_ADDR, RUNS);
    constant_pair(20, LOAD_ADDR, 20, STORE_ADDR);
    set_ctl(CTL_IER, 32'h30);
    prog.add_b(U_S1, "run_irq", C_A1);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.add_b(U_S1, "run_exception", C_B2);
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    for (int round = 0; round < ROUNDS; round++) begin
      void'(prog.pkt(rk(OPC_CMPEQK, U_L1, 3 + round, 3, 1)));
      prog.add_b(U_S1, $sformatf("run_nmi_%0d", round), C_A1);
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end
    prog.add_b(U_S1, "finish");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));

    // INT4 set through ISR, taken with INT5 pending behind it
    prog.label("run_irq");
    set_ctl(CTL_ISR, 32'h10);
    set_ctl(CTL_CSR, NMIE | GIE);
    prog.label("wait_irq");
    prog.add_b(U_S1, "wait_irq");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));

    // An illegal packet with INT5 pending and GIE clear
    prog.label("run_exception");
    set_ctl(CTL_CSR, NMIE);
    void'(prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 5), rr(OPC_SUB, U_L1, 3, 4, 6)));
    prog.label("wait_exception");
    prog.add_b(U_S1, "wait_exception");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));

    // An NMI edge with INT5 pending and GIE clear, from an anchor of its own in each
    // round because an edge fires once
    for (int round = 0; round < ROUNDS; round++) begin
      prog.label($sformatf("run_nmi_%0d", round));
      set_ctl(CTL_CSR, NMIE);
      anchor = prog.pkt(nop(1));
      edge_at(anchor, 1, 13'(1 << NMI_LINE));
      prog.label($sformatf("wait_nmi_%0d", round));
      prog.add_b(U_S1, $sformatf("wait_nmi_%0d", round));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end

    prog.label("finish");
    epilogue();

    // One reset in each handler and round, a few clocks after its spin packet first issues
    for (int run = 0; run < RUNS - 1; run++) begin
      reset_triggers.push_back('{prog.addr(handler_names[run%3]), rng.range(0, 11)});
      $display("[%s] reset %0d clocks into %s", name, reset_triggers[run].delay,
               handler_names[run%3]);
    end
  endfunction

  // The handlers keep no log, so only the model's count of entries is compared
  virtual function int check(fdsp_image final_data);
    return 0;
  endfunction
endclass

// NMI or INT4 edges swept over the cycles of an exception entry, from before the
// illegal packet reaches its boundary to past the first handler packet. The edge of
// delay 1 is seen at the end of the cycle before the boundary, so its flag is read
// there and the interrupt is taken at the illegal packet, which is checked again after
// the return. A later edge waits for the handler's B NRP to set NMIE.
class exc_entry_edges_test extends fdsp_closure_test;
  int last_delay = 22;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h10;
    void'($value$plusargs("LAST_DELAY=%d", last_delay));
    min_interrupts = 2 * last_delay;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] addr;
    irq_prologue();
    for (int line = 0; line < 2; line++) begin
      for (int delay = 1; delay <= last_delay; delay++) begin
        anchor = prog.pkt(nop(1));
        edge_at(anchor, delay, line == 0 ? 13'(1 << NMI_LINE) : 13'(1 << 0));
        void'(prog.pkt(nop(1)));
        addr = unit_conflict();
        expect_exception(addr, 8, CAUSE_UNIT);
        void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 10, 10)));
        for (int pad = 0; pad < 6; pad++) void'(prog.pkt(nop(1)));
      end
    end
    ctl_result(CTL_CSR, "CSR at the end", NMIE | GIE | PGIE);
    irq_epilogue();
  endfunction
endclass

// An illegal packet as the first packet of the NMI handler: a nested exception that
// overwrites NRP, after which the handler returns to main through a known address
class nmi_first_exception_test extends fdsp_closure_test;
  localparam bit [31:0] RESUME_ADDR = 32'h0000_5000;
  bit [31:0] illegal_addr;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 1;
  endfunction

  virtual function void nmi_vector();
    illegal_addr = unit_conflict();
    prog.add_b(U_S2, "nmi_after_exception");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void handlers();
    prog.label("nmi_after_exception");
    handler_ctl_result(CTL_CSR, "CSR in the NMI handler after the exception", NMIE | GIE);
    handler_ctl_result(CTL_EFR, "EFR cleared by the exception handler", 32'h0);
    constant(U_S1, 21, RESUME_ADDR);
    void'(prog.pkt(mvc_to(U_S1, CTL_NRP, 21)));
    void'(prog.pkt(bnrp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    anchor = prog.pkt(nop(2));
    edge_at(anchor, 1, 13'(1 << NMI_LINE));
    prog.label("wait_nmi");
    prog.add_b(U_S1, "wait_nmi");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org(RESUME_ADDR);
    prog.label("resume");
    expect_efr(illegal_addr, 8, (32'(1) << CAUSE_UNIT) | NESTED);
    ctl_result(CTL_CSR, "CSR after the NMI handler", NMIE | GIE);
    irq_epilogue();
  endfunction

  // The handler's own return address is lost, so it logs nothing; the model must have
  // taken exactly one NMI
  virtual function int check(fdsp_image final_data);
    int errors;
    errors = check_exception_log(final_data);
    if (fdsp_ref_pkg::fdsp_check::model == null) return errors + 1;
    if (fdsp_ref_pkg::fdsp_check::model.irq_count[1] != 1) begin
      $error("%s: the model took %0d NMIs, 1 expected", name,
             fdsp_ref_pkg::fdsp_check::model.irq_count[1]);
      errors++;
    end
    return errors;
  endfunction
endclass

// A and B accesses of one packet to overlapping bytes, one of them a store. The two
// transfers take effect in either order, so each load result and each final region
// must match one of the two orders, and a later load must see the order the memory took.
class port_overlap_test extends fdsp_test;
  localparam bit [31:0] REGION_ADDR = 32'h0000_1000;
  localparam bit [31:0] SLOT_ADDR = 32'h0000_5000;
  localparam int ROUNDS = 6;

  typedef struct {
    int typ[2];
    bit store[2];
    int offset[2];
  } overlap_case_t;

  overlap_case_t cases[$] = '{
      '{'{LS_W, LS_W}, '{1'b1, 1'b0}, '{0, 0}},
      '{'{LS_W, LS_W}, '{1'b0, 1'b1}, '{4, 4}},
      '{'{LS_W, LS_W}, '{1'b1, 1'b1}, '{8, 8}},
      '{'{LS_DW, LS_B}, '{1'b1, 1'b1}, '{0, 3}},
      '{'{LS_H, LS_W}, '{1'b1, 1'b0}, '{6, 4}},
      '{'{LS_DW, LS_W}, '{1'b0, 1'b1}, '{8, 12}},
      '{'{LS_DW, LS_DW}, '{1'b1, 1'b1}, '{0, 0}},
      '{'{LS_W, LS_DW}, '{1'b1, 1'b0}, '{4, 0}},
      '{'{LS_B, LS_H}, '{1'b1, 1'b1}, '{9, 8}}
  };

  // Per region: its start, the store data of each side and the load side
  bit [31:0] region_addr[$];
  bit [31:0] slot_addr[$];
  int region_case[$];
  bit [63:0] store_data[$][2];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  static function int size_of(int typ);
    return 1 << (typ >> 1);
  endfunction

  // Apply one side's store to a copy of the region
  function void apply(ref bit [7:0] bytes[16], input int region, input int side);
    overlap_case_t c = cases[region_case[region]];
    for (int b = 0; b < size_of(c.typ[side]); b++)
    bytes[c.offset[side]+b] = store_data[region][side][8*b+:8];
  endfunction

  function bit [63:0] read_load(bit [7:0] bytes[16], int region, int side);
    overlap_case_t c = cases[region_case[region]];
    bit [63:0] value = 0;
    for (int b = 0; b < size_of(c.typ[side]); b++) value[8*b+:8] = bytes[c.offset[side]+b];
    return value;
  endfunction

  virtual function void build();
    bit [63:0] value[2];
    overlap_case_t c;
    int region;
    prologue();
    for (int round = 0; round < ROUNDS; round++) begin
      foreach (cases[index]) begin
        region = region_addr.size();
        c = cases[index];
        region_addr.push_back(REGION_ADDR + 32 * region);
        slot_addr.push_back(SLOT_ADDR + 32 * region);
        region_case.push_back(index);
        data.write64(REGION_ADDR + 32 * region, rng.next64());
        data.write64(REGION_ADDR + 32 * region + 8, rng.next64());
        value[0] = rng.next64();
        value[1] = rng.next64();
        store_data.push_back(value);

        // Bases, store data in A4:A5 and B4:B5, the result slot in A21
        constant_pair(20, REGION_ADDR + 32 * region, 20, REGION_ADDR + 32 * region);
        constant_pair(4, value[0][31:0], 4, value[1][31:0]);
        constant_pair(5, value[0][63:32], 5, value[1][63:32]);
        constant(U_S1, 21, SLOT_ADDR + 32 * region);

        // The packet where the two sides meet
        void'(prog.pkt(
            c.store[0] ? st(c.typ[0], AM_CST, U_D1, c.offset[0] / size_of(c.typ[0]), 20, 4) :
                         ld(c.typ[0], AM_CST, U_D1, c.offset[0] / size_of(c.typ[0]), 20, 10),
            c.store[1] ? st(c.typ[1], AM_CST, U_D2, c.offset[1] / size_of(c.typ[1]), 20, 4) :
                         ld(c.typ[1], AM_CST, U_D2, c.offset[1] / size_of(c.typ[1]), 20, 10)));
        void'(prog.pkt(nop(4)));

        // Keep the load result, then load the region again and keep it
        if (!c.store[0]) void'(prog.pkt(st(LS_DW, AM_CST, U_D1, 0, 21, 10)));
        if (!c.store[1]) void'(prog.pkt(st(LS_DW, AM_CST, U_D1, 0, 21, 10, 1'b1)));
        void'(prog.pkt(ld(LS_DW, AM_CST, U_D1, 0, 20, 14), ld(LS_DW, AM_CST, U_D2, 1, 20, 14)));
        void'(prog.pkt(nop(4)));
        void'(prog.pkt(st(LS_DW, AM_CST, U_D1, 1, 21, 14)));
        void'(prog.pkt(st(LS_DW, AM_CST, U_D1, 2, 21, 14, 1'b1)));
      end
    end
    epilogue();
    $display("[%s] %0d regions, %0d kinds of overlap", name, region_addr.size(), cases.size());
  endfunction

  // Each region ends as A then B or as B then A; a load result sees the other side's
  // store or not; the later loads see the final region
  virtual function int check(fdsp_image final_data);
    int errors = 0;
    int order_seen[2] = '{0, 0};
    bit [7:0] start[16];
    bit [7:0] a_first[16];
    bit [7:0] b_first[16];
    bit [7:0] final_bytes[16];
    bit [63:0] seen;
    bit [63:0] mask;
    bit match_a_first, match_b_first;
    overlap_case_t c;
    foreach (region_addr[region]) begin
      c = cases[region_case[region]];
      for (int b = 0; b < 16; b++) begin
        start[b] = data.read8(region_addr[region] + b);
        final_bytes[b] = final_data.read8(region_addr[region] + b);
      end
      a_first = start;
      b_first = start;
      if (c.store[0]) apply(a_first, region, 0);
      if (c.store[1]) apply(a_first, region, 1);
      if (c.store[1]) apply(b_first, region, 1);
      if (c.store[0]) apply(b_first, region, 0);
      match_a_first = final_bytes == a_first;
      match_b_first = final_bytes == b_first;
      if (!match_a_first && !match_b_first) begin
        $error("%s: region %0d at %h matches neither order", name, region, region_addr[region]);
        errors++;
      end
      if (c.store[0] && c.store[1] && a_first != b_first) begin
        if (match_a_first) order_seen[0]++;
        if (match_b_first) order_seen[1]++;
      end

      // The load saw the region before or after the other side's store
      for (int side = 0; side < 2; side++) begin
        if (c.store[side]) continue;
        mask = size_of(c.typ[side]) == 8 ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF;
        seen = final_data.read64(slot_addr[region]) & mask;
        if (seen != read_load(start, region, side) && seen != read_load(final_bytes, region, side)) begin
          $error("%s: region %0d load on side %s saw %h, neither %h nor %h", name, region,
                 side ? "B" : "A", seen, read_load(start, region, side),
                 read_load(final_bytes, region, side));
          errors++;
        end
      end

      // The later loads saw the final region
      for (int half = 0; half < 2; half++) begin
        seen = final_data.read64(slot_addr[region] + 8 + 8 * half);
        if (seen != final_data.read64(region_addr[region] + 8 * half)) begin
          $error("%s: region %0d doubleword %0d reloaded as %h, holds %h", name, region, half,
                 seen, final_data.read64(region_addr[region] + 8 * half));
          errors++;
        end
      end
    end
    $display("[%s] store pairs ending A then B: %0d, B then A: %0d", name, order_seen[0],
             order_seen[1]);
    if (fdsp_ref_pkg::fdsp_check::model != null)
      $display("[%s] model: %0d loads with two outcomes, %0d took the other one", name,
               fdsp_ref_pkg::fdsp_check::model.either_issued,
               fdsp_ref_pkg::fdsp_check::model.either_other_seen);
    return errors;
  endfunction
endclass

// Loads whose data returns a fixed number of cycles after the grant. Data seen in the
// cycle the load is in E5 is used one cycle later, so a wait of three cycles costs one
// stall cycle per load packet and every further cycle one more.
class load_e5_test extends fdsp_test;
  localparam bit [31:0] LOAD_ADDR = 32'h0000_4000;
  localparam int GROUPS = 8;
  int fixed_wait = 1;
  int issue_cycles = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    if (!$value$plusargs("DATA_FIXED_WAIT=%d", fixed_wait))
      $fatal(1, "%s needs +DATA_FIXED_WAIT", test_name);
  endfunction

  virtual function void build();
    for (int index = 0; index < 2 * GROUPS; index++) data.write32(LOAD_ADDR + 4 * index, rng.next());
    prologue();
    constant_pair(20, LOAD_ADDR, 20, LOAD_ADDR + 4 * GROUPS);
    void'(prog.pkt(nop(5)));

    // Count the issue cycles from one mark store to the next
    mark("start");
    for (int group = 0; group < GROUPS; group++) begin
      void'(prog.pkt(ld(LS_W, AM_CST, U_D1, group, 20, 10), ld(LS_W, AM_CST, U_D2, group, 20, 10)));
      void'(prog.pkt(nop(5)));
    end
    issue_cycles = 6 * GROUPS + 3;
    mark("end");
    epilogue();
  endfunction

  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    longint unsigned expected;
    if (cycles.size() < 2) begin
      $error("%s: %0d marks seen, 2 expected", name, cycles.size());
      return 1;
    end
    expected = issue_cycles + GROUPS * (fixed_wait > 2 ? fixed_wait - 2 : 0);
    $display("[%s] data %0d cycles after the grant: %0d cycles between the marks, %0d expected",
             name, fixed_wait, cycles[1] - cycles[0], expected);
    if (cycles[1] - cycles[0] != expected) begin
      $error("%s: %0d cycles between the marks, %0d expected", name, cycles[1] - cycles[0],
             expected);
      return 1;
    end
    return 0;
  endfunction
endclass

// Select a release review test by name
function automatic fdsp_test create_release_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "reset_handlers": begin
      reset_handlers_test created = new(name, seed);
      test = created;
    end
    "exc_entry_edges": begin
      exc_entry_edges_test created = new(name, seed);
      test = created;
    end
    "nmi_first_exception": begin
      nmi_first_exception_test created = new(name, seed);
      test = created;
    end
    "port_overlap": begin
      port_overlap_test created = new(name, seed);
      test = created;
    end
    "load_e5": begin
      load_e5_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
