// Interrupt tests

// An edge driven on lines when the packet at addr issues, delay clocks later
typedef struct {
  bit [31:0] addr;
  int delay;
  bit [12:0] lines;
  int hold;
} irq_trigger_t;

class fdsp_irq_test extends fdsp_test;
  localparam int NMI_LINE = 12;
  localparam bit [31:0] IRQ_CODE_ADDR = 32'h0000_7400;
  localparam bit [31:0] IRQ_LOG_ADDR = 32'h0000_8000;
  localparam bit [31:0] RESULT_ADDR = 32'h0000_6000;
  localparam bit [31:0] HANDLER_RESULT_ADDR = 32'h0000_6800;

  // Registers of side A kept by the interrupt handlers
  localparam int IRQ_VECTOR = 28;
  localparam int IRQ_SCRATCH = 29;
  localparam int NMI_SCRATCH = 30;
  localparam int LOG_POINTER = 31;
  // B25 carries values into control registers; B19 and B16 point at the results
  localparam int VALUE = 25;
  localparam int RESULT_POINTER = 19;
  localparam int HANDLER_RESULTS = 16;

  localparam bit [31:0] GIE = 32'h1;
  localparam bit [31:0] PGIE = 32'h2;
  localparam bit [31:0] NMIE = 32'h4;

  irq_trigger_t triggers[$];
  bit [12:0] reset_levels = 0;
  bit [12:0] release_levels = 0;
  bit random_edges = 0;
  int edge_percent = 1;
  bit random_nmi = 0;
  int latencies[$];
  int latency_lines[$];
  bit [31:0] start_csr = NMIE | GIE;
  bit [31:0] start_ier = 32'hFFF0;
  int min_interrupts = 1;
  int results = 0;
  int handler_results = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Line number of a vector
  static function int vector_line(int vector);
    return vector == 1 ? NMI_LINE : vector - 4;
  endfunction

  function void edge_at(bit [31:0] addr, int delay, bit [12:0] lines, int hold = 1);
    triggers.push_back('{addr, delay, lines, hold});
  endfunction

  // Move a constant into a control register through B25
  function void set_ctl(int ctl, bit [31:0] value);
    constant(U_S2, VALUE, value);
    void'(prog.pkt(mvc_to(U_S2, ctl, VALUE)));
  endfunction

  // Store a register of side A to the next result word and expect value there
  function void result(int register_number, string what, bit [31:0] value);
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D2, 1, RESULT_POINTER, register_number, 1'b1)));
    expect_word(what, RESULT_ADDR + 4 * results, value);
    results++;
  endfunction

  // Read a control register into A20 and store it as a result
  function void ctl_result(int ctl, string what, bit [31:0] value);
    void'(prog.pkt(mvc_from(U_S1, ctl, 20)));
    result(20, what, value);
  endfunction

  // A handler's result goes to a fixed word, because main's results move on by count
  function void handler_ctl_result(int ctl, string what, bit [31:0] value);
    void'(prog.pkt(mvc_from(U_S1, ctl, 20)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D2, handler_results, HANDLER_RESULTS, 20, 1'b1)));
    expect_word(what, HANDLER_RESULT_ADDR + 4 * handler_results, value);
    handler_results++;
  endfunction

  // Log the vector and the return address as the common handlers do
  function void log_entry(int vector);
    void'(prog.pkt(mvk(U_S1, vector, IRQ_VECTOR)));
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
        ),
        mvc_from(
            U_S1, vector == 1 ? CTL_NRP : CTL_IRP, IRQ_SCRATCH)
    ));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
  endfunction

  // -------------------------------------------------------------------------
  // Vectors and handlers
  // -------------------------------------------------------------------------

  virtual function void nmi_vector();
    prog.add(mvk(U_S1, 1, NMI_SCRATCH));
    prog.add_b(U_S2, "nmi_common");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void maskable_vector(int vector);
    prog.add(mvk(U_S1, vector, IRQ_VECTOR));
    prog.add_b(U_S2, "irq_common");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  // Log the vector and return address, read the saved state, return.
  // The maskable handler logs both words with one doubleword store, because an NMI
  // taken between two word stores would log its own entry inside this one.
  function void common_handlers();
    prog.label("irq_common");
    void'(prog.pkt(mvc_from(U_S1, CTL_IRP, IRQ_SCRATCH)));
    void'(prog.pkt(
        st(
            LS_DW, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
        ),
        mvc_from(
            U_S1, CTL_IRQS, IRQ_SCRATCH)
    ));
    void'(prog.pkt(mvc_from(U_S1, CTL_CSR, IRQ_SCRATCH)));
    void'(prog.pkt(mvc_from(U_S1, CTL_IFR, IRQ_SCRATCH)));
    for (int entry = 0; entry < 5; entry++)
    void'(prog.pkt(mvc_from(U_S1, CTL_IRQT0 + entry, IRQ_SCRATCH)));
    void'(prog.pkt(birp(U_S1)));
    void'(prog.pkt(nop(5)));

    prog.label("nmi_common");
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, NMI_SCRATCH
        ),
        mvc_from(
            U_S1, CTL_NRP, NMI_SCRATCH)
    ));
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, NMI_SCRATCH
        ),
        mvc_from(
            U_S1, CTL_NRQS, NMI_SCRATCH)
    ));
    void'(prog.pkt(mvc_from(U_S1, CTL_CSR, NMI_SCRATCH)));
    void'(prog.pkt(mvc_from(U_S1, CTL_IFR, NMI_SCRATCH)));
    for (int entry = 0; entry < 5; entry++)
    void'(prog.pkt(mvc_from(U_S1, CTL_NRQT0 + entry, NMI_SCRATCH)));
    void'(prog.pkt(bnrp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void exception_vector();
    prog.add_b(U_S1, "exception");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  // Handlers of a test, placed after the common ones
  virtual function void handlers();
  endfunction

  // Vectors, handlers and the start of main with interrupts set up
  function void irq_prologue();
    prog.org(32'h0);
    prog.add_b(U_S1, "main");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org(32'h20);
    nmi_vector();
    prog.org(32'h40);
    exception_vector();
    for (int vector = 4; vector <= 15; vector++) begin
      prog.org(32 * vector);
      maskable_vector(vector);
    end
    prog.org(HANDLER_ADDR);
    prog.label("exception");
    if (record_exceptions) recording_handler();
    else failing_handler();
    prog.org(IRQ_CODE_ADDR);
    common_handlers();
    handlers();

    // Main: log pointers, exception registers, then IER and CSR
    prog.org(MAIN_ADDR);
    prog.label("main");
    constant_pair(LOG_POINTER, IRQ_LOG_ADDR, RESULT_POINTER, RESULT_ADDR);
    constant(U_S2, HANDLER_RESULTS, HANDLER_RESULT_ADDR);
    if (record_exceptions) begin
      constant_pair(VALUE, 32'h0, HANDLER_LOG, LOG_ADDR);
      constant_pair(VALUE, 32'h0, HANDLER_TABLE, SKIP_ADDR);
      void'(prog.pkt(rr(OPC_SUB, U_L2, HANDLER_ZERO, HANDLER_ZERO, HANDLER_ZERO)));
    end
    set_ctl(CTL_IER, start_ier);
    set_ctl(CTL_CSR, start_csr);
  endfunction

  // Turn interrupts off so that nothing is in flight at the end
  function void irq_epilogue();
    set_ctl(CTL_CSR, 32'h0);
    void'(prog.pkt(nop(1)));
    epilogue();
  endfunction

  // Compare the handler log with the model's entries. An NMI taken at a handler's first
  // packets logs ahead of that handler, so entries are matched regardless of order.
  function int check_irq_log(fdsp_image final_data);
    int errors = 0;
    int entries;
    int found;
    bit [63:0] model_entries[$];
    bit [63:0] logged;
    if (fdsp_ref_pkg::fdsp_check::model == null) begin
      $error("%s: no model to compare the interrupt log with", name);
      return 1;
    end
    entries = fdsp_ref_pkg::fdsp_check::model.irq_log_vector.size();
    for (int index = 0; index < entries; index++)
    model_entries.push_back({
                            32'(fdsp_ref_pkg::fdsp_check::model.irq_log_vector[index]),
                            fdsp_ref_pkg::fdsp_check::model.irq_log_addr[index]
                            });
    for (int index = 0; index < entries; index++) begin
      logged = {
        final_data.read32(IRQ_LOG_ADDR + 8 * index), final_data.read32(IRQ_LOG_ADDR + 8 * index + 4)
      };
      found = -1;
      foreach (model_entries[entry]) begin
        if (model_entries[entry] == logged) begin
          found = entry;
          break;
        end
      end
      if (found >= 0) model_entries.delete(found);
      else begin
        if (errors < 10)
          $error(
              "%s: log entry %0d (vector %0d at %h) was not taken by the model",
              name,
              index,
              logged[63:32],
              logged[31:0]
          );
        errors++;
      end
    end
    if (final_data.read32(IRQ_LOG_ADDR + 8 * entries) != 0) begin
      $error("%s: the handlers logged more than the model's %0d interrupts", name, entries);
      errors++;
    end
    if (entries < min_interrupts) begin
      $error("%s: %0d interrupts taken, at least %0d expected", name, entries, min_interrupts);
      errors++;
    end
    $display("[%s] %0d taken at a return's target packet", name,
             fdsp_ref_pkg::fdsp_check::model.irq_taken_at_target);
    $display(
        "[%s] %0d interrupts taken and logged (NMI %0d, INT4 %0d, INT5 %0d, others %0d)", name,
        entries, fdsp_ref_pkg::fdsp_check::model.irq_count[1],
        fdsp_ref_pkg::fdsp_check::model.irq_count[4], fdsp_ref_pkg::fdsp_check::model.irq_count[5],
        entries - fdsp_ref_pkg::fdsp_check::model.irq_count[1] - fdsp_ref_pkg::fdsp_check::model.irq_count[4] - fdsp_ref_pkg::fdsp_check::model.irq_count[5]);
    return errors;
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_irq_log(final_data) + (record_exceptions ? check_exception_log(final_data) : 0);
  endfunction

  // Expect exactly these (vector, address) entries in the handler log
  function void expect_log(int vectors[$], bit [31:0] addrs[$]);
    foreach (vectors[index]) begin
      expect_word($sformatf("log %0d vector", index), IRQ_LOG_ADDR + 8 * index,
                  32'(vectors[index]));
      expect_word($sformatf("log %0d return address", index), IRQ_LOG_ADDR + 8 * index + 4,
                  addrs[index]);
    end
    expect_word("log end", IRQ_LOG_ADDR + 8 * vectors.size(), 32'h0);
  endfunction
endclass

// Interrupt at each of the six boundaries of a branch with 1, 2 or 5 branches in flight
class irq_branch_test extends fdsp_irq_test;
  int branches;

  function new(string test_name, int unsigned test_seed, int branch_count);
    super.new(test_name, test_seed);
    branches = branch_count;
    min_interrupts = 6;
    start_ier = 32'h10;
  endfunction

  virtual function void build();
    bit [31:0] boundary_addr[$];
    int vectors[$];
    bit [31:0] addr;
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10), rr(OPC_SUB, U_L2, 10, 10, 10)));

    for (int boundary = 0; boundary < 6; boundary++) begin
      // ISR in the packet before the boundary packet
      if (boundary == 0) void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
      else void'(prog.pkt(nop(1)));
      for (int slot = 0; slot < 6; slot++) begin
        if (slot < branches) prog.add_b(U_S1, $sformatf("t_%0d_%0d", boundary, slot));
        prog.add(rk(OPC_ADDK, U_L1, 1, 10, 10));
        if (slot == boundary - 1) prog.add(mvc_to(U_S2, CTL_ISR, VALUE));
        addr = prog.endp();
        if (slot == boundary) boundary_addr.push_back(addr);
      end
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));

      // Each target but the last is one packet
      for (int slot = 0; slot < branches; slot++) begin
        for (int pad = rng.range(1, 10); pad > 0; pad--) void'(prog.pkt(nop(1)));
        prog.label($sformatf("t_%0d_%0d", boundary, slot));
        void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
        if (slot != branches - 1) void'(prog.pkt(mvk(U_S2, 16'hBAD, 18)));
      end
      vectors.push_back(4);
    end

    // Each packet and each target ran exactly once
    void'(prog.pkt(nop(1)));
    result(10, "delay-slot packets", 32'd36);
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 10, 20, 1'b1)));
    result(20, "targets", 32'(6 * branches));
    expect_log(vectors, boundary_addr);
    irq_epilogue();
  endfunction
endclass

// MVC to CSR with an interrupt edge in each cycle around it
class irq_csr_edge_test extends fdsp_irq_test;
  int offsets = 12;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h20;
    min_interrupts = offsets;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    constant(U_S2, VALUE, NMIE);
    constant(U_S2, 21, NMIE | GIE);
    for (int offset = 1; offset <= offsets; offset++) begin
      // GIE is cleared four packets after the anchor and set again four later
      anchor = prog.pkt(nop(1));
      edge_at(anchor, offset, 13'(1 << 1));
      for (int index = 0; index < 3; index++) void'(prog.pkt(nop(1)));
      void'(prog.pkt(mvc_to(U_S2, CTL_CSR, VALUE)));
      for (int index = 0; index < 3; index++) void'(prog.pkt(nop(1)));
      void'(prog.pkt(mvc_to(U_S2, CTL_CSR, 21)));
      for (int index = 0; index < 6; index++) void'(prog.pkt(nop(1)));
    end
    expect_word("log end", IRQ_LOG_ADDR + 8 * offsets, 32'h0);
    irq_epilogue();
  endfunction
endclass

// MVC to ICR against an edge of the same flag, and ISR with ICR in one packet
class irq_icr_edge_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_csr = NMIE;
    start_ier = 32'h20;
    min_interrupts = 1;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    constant(U_S2, VALUE, 32'h20);
    for (int offset = 1; offset <= 7; offset++) begin
      // ICR three packets after the anchor
      anchor = prog.pkt(nop(1));
      edge_at(anchor, offset, 13'(1 << 1));
      void'(prog.pkt(nop(1)));
      void'(prog.pkt(nop(1)));
      void'(prog.pkt(mvc_to(U_S2, CTL_ICR, VALUE)));
      void'(prog.pkt(mvc_from(U_S1, CTL_IFR, 20)));
      for (int index = 0; index < 3; index++) void'(prog.pkt(nop(1)));
      if (offset == 1) ctl_result(CTL_IFR, "flag after an edge before the clear", 32'h0);
      else if (offset == 7) ctl_result(CTL_IFR, "flag after an edge after the clear", 32'h20);
      else void'(prog.pkt(mvc_from(U_S1, CTL_IFR, 20)));
      void'(prog.pkt(mvc_to(U_S2, CTL_ICR, VALUE)));
      void'(prog.pkt(nop(2)));
    end

    // ISR and ICR of one flag in one packet leave it set
    void'(prog.pkt(mvc_to(U_S1, CTL_ISR, VALUE, 1'b1), mvc_to(U_S2, CTL_ICR, VALUE)));
    ctl_result(CTL_IFR, "flag after ISR and ICR in one packet", 32'h20);

    // The flag is taken once GIE is set
    set_ctl(CTL_CSR, NMIE | GIE);
    void'(prog.pkt(nop(3)));
    ctl_result(CTL_IFR, "flag after entry", 32'h0);
    irq_epilogue();
  endfunction
endclass

// A return with an MVC to CSR in its fifth delay slot, for B IRP and B NRP
class irq_return_mvc_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h70;
    min_interrupts = 4;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4 || vector == 5) begin
      prog.add_b(U_S2, $sformatf("slot5_int%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  virtual function void nmi_vector();
    prog.add_b(U_S2, "slot5_nmi");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  // The handler's fifth delay slot writes value to CSR
  function void slot5_handler(string name, int vector, bit [31:0] value);
    bit nmi = vector == 1;
    prog.label(name);
    log_entry(vector);
    constant(U_S1, IRQ_SCRATCH, value);
    void'(prog.pkt(nmi ? bnrp(U_S1) : birp(U_S1)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(mvc_to(U_S1, CTL_CSR, IRQ_SCRATCH)));
  endfunction

  virtual function void handlers();
    // INT4 clears PGIE, INT5 sets it, NMI clears NMIE in the fifth slot
    slot5_handler("slot5_int4", 4, NMIE);
    slot5_handler("slot5_int5", 5, NMIE | PGIE);
    slot5_handler("slot5_nmi", 1, GIE);
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();

    // INT4: the MVC in the fifth slot is in effect at the target, so GIE takes its PGIE 0
    constant(U_S2, VALUE, 32'h10);
    void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after B IRP with PGIE cleared in slot 5", NMIE);

    // INT5, pending until GIE is set, sets PGIE in the fifth slot
    set_ctl(CTL_CSR, NMIE);
    set_ctl(CTL_ISR, 32'h20);
    ctl_result(CTL_IFR, "INT5 pending while GIE is clear", 32'h20);
    set_ctl(CTL_CSR, NMIE | GIE);
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after B IRP with PGIE set in slot 5", NMIE | GIE | PGIE);

    // NMI during a NOP 8: NMIE is set by the return although the MVC cleared it
    anchor = prog.pkt(nop(8));
    edge_at(anchor, 2, 13'(1 << NMI_LINE));
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after B NRP with NMIE cleared in slot 5", NMIE | GIE);

    // INT6: the return's target itself writes CSR with GIE 0 and PGIE 0; the restore wins for GIE
    constant(U_S2, 21, NMIE);
    set_ctl(CTL_ISR, 32'h40);
    void'(prog.pkt(mvc_to(U_S2, CTL_CSR, 21)));
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after an MVC in the return's target", NMIE | GIE);
    irq_epilogue();
  endfunction
endclass

// Interrupts in the first delay slot of a branch, whose handlers clear IRP in the first delay
// slot of B IRP and IRQS in the third or the fourth. The return took its target at issue and
// reads its state when its target is dispatched, so only the clear in the third slot drops the
// saved branch.
class irq_return_state_mvc_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h30;
    min_interrupts = 2;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4 || vector == 5) begin
      prog.add_b(U_S2, $sformatf("clear_irqs_int%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  // Clear IRP in the first delay slot of B IRP and IRQS in the given one
  function void clear_handler(string name, int vector, int slot);
    prog.label(name);
    log_entry(vector);
    constant(U_S1, IRQ_SCRATCH, 32'h0);
    void'(prog.pkt(birp(U_S1)));
    void'(prog.pkt(mvc_to(U_S1, CTL_IRP, IRQ_SCRATCH)));
    void'(prog.pkt(nop(slot - 2)));
    void'(prog.pkt(mvc_to(U_S1, CTL_IRQS, IRQ_SCRATCH)));
    void'(prog.pkt(nop(5 - slot)));
  endfunction

  virtual function void handlers();
    clear_handler("clear_irqs_int4", 4, 3);
    clear_handler("clear_irqs_int5", 5, 4);
  endfunction

  virtual function void build();
    bit [31:0] boundary_addr[$];
    bit [31:0] addr;
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    constant(U_S2, 21, 32'h20);
    void'(prog.pkt(rr(OPC_SUB, U_L1, 10, 10, 10), rr(OPC_SUB, U_L2, 12, 12, 12)));
    void'(prog.pkt(rr(OPC_SUB, U_L1, 11, 11, 11)));

    for (int level = 0; level < 2; level++) begin
      // Set the flag in the branch packet, so that the interrupt is taken at the first slot
      for (int slot = 0; slot < 6; slot++) begin
        if (slot == 0) begin
          prog.add_b(U_S1, $sformatf("state_target_%0d", level));
          prog.add(mvc_to(U_S2, CTL_ISR, level == 0 ? VALUE : 21));
        end
        prog.add(rk(OPC_ADDK, U_L1, 1, 10, 10));
        addr = prog.endp();
        if (slot == 1) boundary_addr.push_back(addr);
      end

      // Reached only when the saved branch was dropped
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 11, 11)));
      void'(prog.pkt(nop(1)));
      prog.label($sformatf("state_target_%0d", level));
      void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 12, 12)));
    end

    void'(prog.pkt(nop(1)));
    result(10, "branch and delay-slot packets", 32'd12);
    result(11, "fall-through packets", 32'd1);
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 12, 20, 1'b1)));
    result(20, "targets", 32'd2);
    expect_log('{4, 5}, boundary_addr);
    irq_epilogue();
  endfunction
endclass

// An illegal packet with NMI or INT4 at its boundary, checked again after the return
class irq_illegal_test extends fdsp_irq_test;
  bit use_nmi;

  function new(string test_name, int unsigned test_seed, bit nmi);
    super.new(test_name, test_seed);
    use_nmi = nmi;
    record_exceptions = 1'b1;
    start_ier = 32'h10;
    min_interrupts = 3;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] addr;
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);
    for (int round = 0; round < 3; round++) begin
      // The interrupt is pending when the NOP 8 ends, at the illegal packet
      anchor = prog.pkt(nop(8), use_nmi ? NO_INSTR : mvc_to(U_S2, CTL_ISR, VALUE));
      if (use_nmi) edge_at(anchor, 2, 13'(1 << NMI_LINE));
      case (round)
        0: addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 5), rr(OPC_SUB, U_L1, 3, 4, 6));
        1: addr = prog.pkt(raw(4'hF, 5, 3, 4, 0, OPC_ADD, 0, 0));
        default:
        addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 5, 1'b1), rr(OPC_SUB, U_S1, 3, 5, 6, 1'b1));
      endcase
      expect_exception(addr, 8 - 4 * int'(round == 1),
                       round == 0 ? CAUSE_UNIT : round == 1 ? CAUSE_UNDEFINED : CAUSE_CROSS);
      vectors.push_back(use_nmi ? 1 : 4);
      addrs.push_back(addr);
      void'(prog.pkt(nop(1)));
      ctl_result(CTL_CSR, $sformatf("CSR after round %0d", round),
                 use_nmi ? NMIE | GIE : NMIE | GIE | PGIE);
    end
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// A return to an illegal packet keeps GIE restored
class irq_return_illegal_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    start_ier = 32'h10;
    min_interrupts = 2;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4) begin
      prog.add_b(U_S2, "to_illegal");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  // Log, then return to the address held in B25 instead of IRP
  virtual function void handlers();
    prog.label("to_illegal");
    void'(prog.pkt(mvk(U_S1, 4, IRQ_VECTOR)));
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
        ),
        mvc_from(
            U_S1, CTL_IRP, IRQ_SCRATCH)
    ));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
    void'(prog.pkt(mvc_to(U_S2, CTL_IRP, 18)));
    void'(prog.pkt(birp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] base;
    bit [31:0] boundary;
    bit [31:0] illegal_addr;
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    constant(U_S2, VALUE, 32'h10);

    // The handler returns to the illegal packet after the boundary
    base = prog.here();
    constant(U_S2, 18, base + 16);
    void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
    boundary = prog.pkt(nop(1));
    illegal_addr = prog.pkt(rr(OPC_ADD, U_L1, 3, 4, 5), rr(OPC_SUB, U_L1, 3, 4, 6));
    if (illegal_addr != base + 16) $error("%s: illegal packet placed at %h", name, illegal_addr);
    expect_exception(illegal_addr, 8, CAUSE_UNIT);
    vectors.push_back(4);
    addrs.push_back(boundary);
    void'(prog.pkt(nop(1)));
    ctl_result(CTL_CSR, "CSR after the exception at the return target", NMIE | GIE | PGIE);

    // GIE works: a second interrupt returns normally
    base = prog.here();
    constant(U_S2, 18, base + 12);
    void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
    boundary = prog.pkt(nop(1));
    vectors.push_back(4);
    addrs.push_back(boundary);
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// A taken branch in the delay slots of B IRP raises the return conflict
class irq_return_conflict_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    start_ier = 32'h1F0;
    min_interrupts = 5;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector >= 4 && vector <= 8) begin
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, $sformatf("conflict_%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  // INTn puts a taken branch in delay slot n-3 of its B IRP
  virtual function void handlers();
    bit [31:0] addr;
    for (int vector = 4; vector <= 8; vector++) begin
      prog.label($sformatf("conflict_%0d", vector));
      void'(prog.pkt(
          st(
              LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
          ),
          mvc_from(
              U_S1, CTL_IRP, IRQ_SCRATCH)
      ));
      void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
      void'(prog.pkt(birp(U_S1)));
      for (int slot = 1; slot <= 5; slot++) begin
        if (slot == vector - 3) begin
          prog.add_b(U_S2, "conflict_never");
          addr = prog.endp();
          expect_exception(addr, 4, CAUSE_RETURN);
        end else void'(prog.pkt(nop(1)));
      end

      // The handler dropped the saved B IRP; return again
      void'(prog.pkt(birp(U_S1)));
      void'(prog.pkt(nop(5)));
    end
    prog.label("conflict_never");
    void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
  endfunction

  virtual function void build();
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    for (int vector = 4; vector <= 8; vector++) begin
      constant(U_S2, VALUE, 32'(1) << vector);
      void'(prog.pkt(mvc_to(U_S2, CTL_ISR, VALUE)));
      vectors.push_back(vector);
      addrs.push_back(prog.pkt(nop(1)));
      ctl_result(CTL_CSR, $sformatf("CSR after INT%0d", vector), NMIE | GIE | PGIE);
    end
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// irq and nmi held high across reset, and an edge in the first cycle after it
class irq_reset_levels_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_csr = 0;
    start_ier = 0;
    min_interrupts = 3;
    reset_levels = 13'(1 << NMI_LINE) | 13'(1 << 0) | 13'(1 << 11);
    release_levels = reset_levels | 13'(1 << 1);
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    ctl_result(CTL_IFR, "flags after reset", 32'h20);

    // INT5 is taken once enabled
    set_ctl(CTL_IER, 32'hFFF0);
    set_ctl(CTL_CSR, NMIE | GIE);
    void'(prog.pkt(nop(1)));
    expect_word("first interrupt", IRQ_LOG_ADDR, 32'd5);

    // Lower the held lines, then raise NMI and INT4 again
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'(1 << NMI_LINE) | 13'(1 << 0), 1);
    for (int index = 0; index < 4; index++) void'(prog.pkt(nop(1)));
    anchor = prog.pkt(nop(1));
    edge_at(anchor, 1, 13'(1 << NMI_LINE) | 13'(1 << 0), 2);
    for (int index = 0; index < 12; index++) void'(prog.pkt(nop(1)));
    expect_word("second interrupt", IRQ_LOG_ADDR + 8, 32'd1);
    expect_word("third interrupt", IRQ_LOG_ADDR + 16, 32'd4);
    expect_word("log end", IRQ_LOG_ADDR + 24, 32'd0);
    ctl_result(CTL_IFR, "flags at the end", 32'h0);
    irq_epilogue();
  endfunction
endclass

// NMI and INT4 together with GIE set, and NMI inside a maskable handler
class irq_nmi_priority_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h30;
    min_interrupts = 4;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 5) begin
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, "int5_nmi");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  bit [31:0] nested_boundary;

  virtual function void handlers();
    bit [31:0] anchor;
    prog.label("int5_nmi");
    void'(prog.pkt(
        st(
            LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
        ),
        mvc_from(
            U_S1, CTL_IRP, IRQ_SCRATCH)
    ));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
    anchor = prog.pkt(nop(8));
    edge_at(anchor, 2, 13'(1 << NMI_LINE));
    nested_boundary = prog.pkt(nop(1));
    handler_ctl_result(CTL_CSR, "CSR in the INT5 handler after NMI", NMIE | PGIE);
    void'(prog.pkt(birp(U_S1)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] boundary;
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();

    // Both edges in one cycle: NMI first, then INT4 at the return's target packet
    anchor = prog.pkt(nop(8));
    edge_at(anchor, 2, 13'(1 << NMI_LINE) | 13'(1 << 0));
    boundary = prog.pkt(nop(1));
    void'(prog.pkt(nop(1)));
    vectors = '{1, 4};
    addrs   = '{boundary, boundary};
    ctl_result(CTL_CSR, "CSR after NMI and INT4", NMIE | GIE | PGIE);

    // NMI inside the INT5 handler
    set_ctl(CTL_CSR, NMIE | GIE);
    set_ctl(CTL_ISR, 32'h20);
    boundary = prog.pkt(nop(1));
    vectors.push_back(5);
    addrs.push_back(boundary);
    vectors.push_back(1);
    addrs.push_back(nested_boundary);
    ctl_result(CTL_CSR, "CSR after the INT5 handler", NMIE | GIE | PGIE);
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// A second edge between entry and the first handler packet is kept
class irq_second_edge_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h10;
    min_interrupts = 11;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    bit [31:0] boundary;
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    for (int offset = -1; offset <= 4; offset++) begin
      // First edge inside the NOP 8; entry at the next packet, eight cycles on
      anchor = prog.pkt(nop(8));
      edge_at(anchor, 2, 13'(1 << 0));
      edge_at(anchor, 8 + offset, 13'(1 << 0));
      boundary = prog.pkt(nop(1));
      for (int index = 0; index < 4; index++) void'(prog.pkt(nop(1)));

      // An edge before the boundary cycle merges with the first
      vectors.push_back(4);
      addrs.push_back(boundary);
      if (offset >= 0) begin
        vectors.push_back(4);
        addrs.push_back(boundary);
      end
    end
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// A run of control-register writes does not delay recognition
class irq_ctl_run_test extends fdsp_irq_test;
  int rounds = 8;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h50;
    min_interrupts = 2 * rounds;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    constant(U_S2, VALUE, NMIE | GIE);
    constant(U_S1, 21, 32'h50);
    constant(U_S2, 21, 32'h10);
    for (int round = 0; round < rounds; round++) begin
      // Every packet writes CSR and IER; one sets INT4 through ISR
      anchor = prog.pkt(nop(1));
      edge_at(anchor, 2 + 2 * round, 13'(1 << 2));
      for (int index = 0; index < 20; index++) begin
        if (index == round + 1)
          void'(prog.pkt(mvc_to(U_S1, CTL_IER, 21), mvc_to(U_S2, CTL_ISR, 21)));
        else void'(prog.pkt(mvc_to(U_S1, CTL_IER, 21), mvc_to(U_S2, CTL_CSR, VALUE)));
      end
    end
    expect_word("log end", IRQ_LOG_ADDR + 16 * rounds, 32'h0);
    irq_epilogue();
  endfunction
endclass

// Three levels of nesting with the return state saved by software
class irq_nesting_test extends fdsp_irq_test;
  localparam bit [31:0] STACK_ADDR = 32'h0000_5000;
  localparam int STACK = 18;
  localparam int SAVED = 17;
  bit [31:0] level_boundary[3];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    start_ier = 32'h70;
    min_interrupts = 3;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4 || vector == 5) begin
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, $sformatf("nest_%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  // Save IRP, IRQS and IRQT0 to IRQT4, allow nesting, raise the next level in a
  // branch's delay slot, then restore and return
  virtual function void handlers();
    int ctl[7] = '{
        CTL_IRP,
        CTL_IRQS,
        CTL_IRQT0,
        CTL_IRQT0 + 1,
        CTL_IRQT0 + 2,
        CTL_IRQT0 + 3,
        CTL_IRQT0 + 4
    };
    for (int vector = 4; vector <= 5; vector++) begin
      prog.label($sformatf("nest_%0d", vector));
      void'(prog.pkt(
          st(
              LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
          ),
          mvc_from(
              U_S1, CTL_IRP, IRQ_SCRATCH)
      ));
      void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
      foreach (ctl[index]) begin
        void'(prog.pkt(mvc_from(U_S2, ctl[index], SAVED)));
        void'(prog.pkt(st(LS_W, AM_CST_POST, U_D2, 1, STACK, SAVED)));
      end
      constant(U_S2, SAVED, 32'(1) << (vector + 1));
      constant(U_S2, VALUE, NMIE | PGIE | GIE);
      void'(prog.pkt(mvc_to(U_S2, CTL_CSR, VALUE)));

      // The next level arrives at the second delay slot
      prog.add_b(U_S1, $sformatf("nest_back_%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(mvc_to(U_S2, CTL_ISR, SAVED)));
      level_boundary[vector-3] = prog.pkt(nop(1));
      for (int slot = 3; slot <= 5; slot++) void'(prog.pkt(nop(1)));
      void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
      prog.label($sformatf("nest_back_%0d", vector));
      void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));

      // GIE off, then the saved state back in reverse order
      constant(U_S2, VALUE, NMIE | PGIE);
      void'(prog.pkt(mvc_to(U_S2, CTL_CSR, VALUE)));
      for (int index = 6; index >= 0; index--) begin
        void'(prog.pkt(ld(LS_W, AM_CST_PRE, U_D2, -1, STACK, SAVED)));
        void'(prog.pkt(nop(4)));
        void'(prog.pkt(mvc_to(U_S2, ctl[index], SAVED)));
      end
      void'(prog.pkt(birp(U_S1)));
      void'(prog.pkt(nop(5)));
    end
  endfunction

  virtual function void build();
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    constant(U_S2, STACK, STACK_ADDR);
    constant(U_S2, SAVED, 32'h10);
    void'(prog.pkt(rr(OPC_SUB, U_L2, 10, 10, 10)));

    // INT4 at the third delay slot of a branch in main
    prog.add_b(U_S1, "main_back");
    void'(prog.endp());
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(mvc_to(U_S2, CTL_ISR, SAVED)));
    level_boundary[0] = prog.pkt(nop(1));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
    prog.label("main_back");
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 1, 10, 10)));
    vectors = '{4, 5, 6};
    addrs   = '{level_boundary[0], level_boundary[1], level_boundary[2]};
    expect_log(vectors, addrs);
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 10, 20, 1'b1)));
    result(20, "branch targets after the returns", 32'd3);
    ctl_result(CTL_CSR, "CSR after three levels", NMIE | GIE | PGIE);
    irq_epilogue();
  endfunction
endclass

// Exceptions inside a maskable handler and inside the delay slots of B IRP,
// with a handler that keeps the saved branch queue
class irq_exc_handler_test extends fdsp_irq_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    start_ier = 32'h30;
    min_interrupts = 2;
  endfunction

  virtual function void maskable_vector(int vector);
    if (vector == 4 || vector == 5) begin
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, $sformatf("exc_%0d", vector));
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    end else super.maskable_vector(vector);
  endfunction

  virtual function void exception_vector();
    prog.add_b(U_S1, "keep_queue");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
  endfunction

  // As the recording handler, but NRQS is kept so B NRP restores the queue
  function void keep_queue_handler();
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
    void'(prog.pkt(mvc_from(U_S2, CTL_NRQS, HANDLER_EFR)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(rr(OPC_ADD, U_L2, HANDLER_SKIP, HANDLER_NRP, HANDLER_NRP)));
    void'(prog.pkt(mvc_to(U_S2, CTL_NRP, HANDLER_NRP)));
    void'(prog.pkt(bnrp(U_S2)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void handlers();
    bit [31:0] addr;
    prog.org(HANDLER_ADDR + 32'h100);
    prog.label("keep_queue");
    keep_queue_handler();
    prog.org(IRQ_CODE_ADDR + 32'h200);
    for (int vector = 4; vector <= 5; vector++) begin
      prog.label($sformatf("exc_%0d", vector));
      void'(prog.pkt(
          st(
              LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR
          ),
          mvc_from(
              U_S1, CTL_IRP, IRQ_SCRATCH)
      ));
      void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_SCRATCH)));
      if (vector == 4) begin
        // An illegal packet in the handler body
        addr = prog.pkt(rr(OPC_ADD, U_S1, 3, 4, 5), rr(OPC_SUB, U_S1, 3, 4, 6));
        expect_exception(addr, 8, CAUSE_UNIT);
        void'(prog.pkt(nop(1)));
        handler_ctl_result(CTL_CSR, "CSR in the INT4 handler after the exception", NMIE | PGIE);
        void'(prog.pkt(birp(U_S1)));
        void'(prog.pkt(nop(5)));
      end else begin
        // An illegal packet in the second delay slot of B IRP; the return goes on
        void'(prog.pkt(birp(U_S1)));
        void'(prog.pkt(nop(1)));
        addr = prog.pkt(raw(4'hF, 5, 3, 4, 0, OPC_ADD, 0, 0));
        expect_exception(addr, 4, CAUSE_UNDEFINED);

        // The skipped packet moves the remaining four slots one packet on
        for (int slot = 0; slot < 4; slot++) void'(prog.pkt(nop(1)));
        void'(prog.pkt(mvk(U_S1, 16'hBAD, 18)));
      end
    end
  endfunction

  virtual function void build();
    int vectors[$];
    bit [31:0] addrs[$];
    irq_prologue();
    for (int vector = 4; vector <= 5; vector++) begin
      set_ctl(CTL_ISR, 32'(1) << vector);
      vectors.push_back(vector);
      addrs.push_back(prog.pkt(nop(1)));
      ctl_result(CTL_CSR, $sformatf("CSR after INT%0d", vector), NMIE | GIE | PGIE);
    end
    expect_log(vectors, addrs);
    irq_epilogue();
  endfunction
endclass

// Random interrupts and NMI over random legal packets
class irq_random_test extends fdsp_irq_test;
  int packets = 400;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    min_interrupts = 20;
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  // Edges of one to three lines, NMI among them, some cycles after a random packet
  function void random_edge(bit [31:0] addr);
    bit [12:0] lines = 0;
    for (int count = rng.range(1, 3); count > 0; count--) lines[rng.range(0, NMI_LINE)] = 1'b1;
    edge_at(addr, rng.range(1, 12), lines, rng.range(1, 4));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    bit [31:0] addr;
    generator = new(rng, prog, "legal");
    irq_prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) begin
      addr = prog.here();
      generator.packet();
      if (rng.chance(12)) random_edge(addr);
    end
    generator.drain();
    $display("[%s] %0d packets, %0d instructions", name, packets, generator.instruction_count);
    irq_epilogue();
  endfunction
endclass

// Cycles from an edge to the first handler packet with no branch in flight
class irq_latency_test extends fdsp_irq_test;
  // Interrupts and reset, Interrupts: the first handler packet within 16 cycles
  localparam int LATENCY_LIMIT = 16;
  localparam int PLAIN_ROUNDS = 8;
  localparam int NOP_ROUNDS = 9;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile = WAIT_ZERO;
    start_ier = 32'h10;
    min_interrupts = PLAIN_ROUNDS + NOP_ROUNDS;
  endfunction

  virtual function void build();
    bit [31:0] anchor;
    irq_prologue();
    for (int round = 0; round < PLAIN_ROUNDS; round++) begin
      anchor = prog.pkt(nop(1));
      edge_at(anchor, 1 + round % 2, 13'(1 << 0));
      for (int index = 0; index < 20; index++) void'(prog.pkt(nop(1)));
    end

    // The edge from the cycle the NOP 8 issues to the cycle after its last
    for (int round = 0; round < NOP_ROUNDS; round++) begin
      anchor = prog.pkt(nop(1));
      edge_at(anchor, 1 + round, 13'(1 << 0));
      void'(prog.pkt(nop(8)));
      for (int index = 0; index < 20; index++) void'(prog.pkt(nop(1)));
    end
    irq_epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    int errors;
    int worst  [2];
    errors = super.check(final_data);
    worst  = '{0, 0};
    if (latencies.size() != PLAIN_ROUNDS + NOP_ROUNDS) begin
      $error("%s: %0d latencies measured, %0d expected", name, latencies.size(),
             PLAIN_ROUNDS + NOP_ROUNDS);
      errors++;
    end
    foreach (latencies[index]) begin
      int group = index < PLAIN_ROUNDS ? 0 : 1;
      $display("[%s] edge %0d: %0d cycles to the first handler packet%s", name, index,
               latencies[index], group ? " (NOP 8 in progress)" : "");
      if (latencies[index] > worst[group]) worst[group] = latencies[index];
    end
    $display(
        "[%s] interrupt latency: %0d cycles, %0d with an 8-cycle NOP in progress (requirement %0d)",
        name, worst[0], worst[1], LATENCY_LIMIT);
    foreach (worst[group]) begin
      if (worst[group] > LATENCY_LIMIT) begin
        $error("%s: interrupt latency %0d cycles is above the requirement of %0d", name,
               worst[group], LATENCY_LIMIT);
        errors++;
      end
    end
    return errors;
  endfunction
endclass
