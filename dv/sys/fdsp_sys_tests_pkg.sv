// System test programs

package fdsp_sys_tests_pkg;
  import fdsp_asm_pkg::*;
  import fdsp_tb_pkg::*;
  import fdsp_tests_pkg::*;

  // Controller register window and register offsets
  localparam bit [31:0] REG_BASE = 32'h0002_0000;
  localparam bit [31:0] REG_SIZE = 32'h000;
  localparam bit [31:0] REG_MPU_DEFAULT = 32'h004;
  localparam bit [31:0] REG_MAINT_ADDR = 32'h008;
  localparam bit [31:0] REG_MAINT_COUNT = 32'h00C;
  localparam bit [31:0] REG_MAINT_CMD = 32'h010;
  localparam bit [31:0] REG_FAULT_CLEAR = 32'h014;
  localparam bit [31:0] REG_FAULT_ADDR = 32'h018;
  localparam bit [31:0] REG_FAULT_INFO = 32'h01C;
  localparam bit [31:0] REG_ATTR0 = 32'h020;
  localparam bit [31:0] REG_REGION0_START = 32'h040;

  localparam bit [31:0] RAM_BASE = 32'h0001_0000;
  localparam int RAM_BYTES = 32768;

  // Registers of side A that the system programs keep for themselves
  localparam int R_REG_POINTER = 28;
  localparam int R_REG_VALUE = 29;

  // Where the testbench put the data and how the controller is set up for it
  class fdsp_sys_setup;
    static bit [31:0] base = RAM_BASE;
    static int cache_size = 0;
    static int cached_region = -1;
    static bit program_configures = 1'b0;

    // Largest size code a program set on the way, whose rows of the SRAM part are undefined
    static int largest_size = 0;

    static function int bytes_of(int size);
      return size == 0 ? 0 : 4096 << ((size > 4 ? 4 : size) - 1);
    endfunction

    static function int cache_bytes();
      return bytes_of(cache_size);
    endfunction
  endclass

  // Store a register of the controller from a program: pointer and value in A28 and A29
  function automatic void store_register(fdsp_test test, bit [31:0] offset, bit [31:0] value);
    test.constant(U_S1, R_REG_POINTER, REG_BASE + offset);
    test.constant(U_S1, R_REG_VALUE, value);
    void'(test.prog.pkt(st(LS_W, AM_CST, U_D1, 0, R_REG_POINTER, R_REG_VALUE)));
  endfunction

  // Cache size first, because a size change writes back and invalidates every line
  function automatic void configure_by_program(fdsp_test test);
    if (fdsp_sys_setup::cache_size != 0)
      store_register(test, REG_SIZE, 32'(fdsp_sys_setup::cache_size));
    if (fdsp_sys_setup::cached_region >= 0)
      store_register(test, REG_ATTR0 + 4 * (fdsp_sys_setup::cached_region / 32),
                     32'(1) << (fdsp_sys_setup::cached_region % 32));
  endfunction

  // Random legal packets on data placed by the testbench, with the controller set up by the
  // program's own stores, and maintenance commands issued between the packets
  class sys_random_test extends fdsp_test;
    int packets = 400;
    int maint_percent = 0;
    int maint_count = 0;
    bit size_changes = 1'b0;
    bit size_changed = 1'b0;

    function new(string test_name, int unsigned test_seed);
      super.new(test_name, test_seed);
      void'($value$plusargs("PACKETS=%d", packets));
      void'($value$plusargs("MAINT_PERCENT=%d", maint_percent));
      size_changes = $test$plusargs("SIZE_CHANGES");
      fdsp_sys_setup::program_configures = 1'b1;
    endfunction

    // Writeback commands and size changes only, because an invalidate drops dirty data that the
    // flat memory of the reference model keeps. A size change writes back and invalidates.
    function void maintenance(fdsp_rand_gen generator);
      int command;
      generator.drain();
      if (size_changes && rng.chance(25)) begin
        int size = rng.range(1, 4);

        // Keep the window below the cache when it lies in the SRAM part
        while (fdsp_rand_gen::window >= RAM_BASE && fdsp_rand_gen::window < RAM_BASE + RAM_BYTES &&
               RAM_BASE + RAM_BYTES - fdsp_sys_setup::bytes_of(size) <
               fdsp_rand_gen::window + fdsp_rand_gen::WINDOW_BYTES)
          size--;
        store_register(this, REG_SIZE, 32'(size));
        if (size > fdsp_sys_setup::largest_size) fdsp_sys_setup::largest_size = size;
        size_changed = 1'b1;
        maint_count++;
        return;
      end
      case (rng.range(0, 3))
        0: command = 1;
        1: command = 3;
        2: command = 5;
        default: command = 7;
      endcase
      if (command >= 5) begin
        store_register(this, REG_MAINT_ADDR, fdsp_rand_gen::window + 32'(rng.range(0, 3000)));
        store_register(this, REG_MAINT_COUNT, 32'(rng.range(0, 300)));
      end
      store_register(this, REG_MAINT_CMD, 32'(command));
      maint_count++;
    endfunction

    virtual function void build();
      fdsp_rand_gen generator;
      generator = new(rng, prog, "system");
      prologue();
      configure_by_program(this);
      generator.setup(this);
      for (int index = 0; index < packets; index++) begin
        generator.packet();
        if (maint_percent > 0 && rng.chance(maint_percent)) maintenance(generator);
      end
      generator.drain();
      if (size_changed) store_register(this, REG_SIZE, 32'(fdsp_sys_setup::cache_size));
      $display("[%s] %0d packets, %0d instructions, %0d maintenance commands and size changes",
               name, packets, generator.instruction_count, maint_count);
      epilogue();
    endfunction
  endclass

  // Loads of both sides in the first packet at the reset vector, from doublewords 0 and 1
  // through A0 and B0, which reset clears
  class sys_first_load_test extends fdsp_test;
    localparam bit [31:0] RESULT_ADDR = 32'h0000_6000;

    function new(string test_name, int unsigned test_seed);
      super.new(test_name, test_seed);
      reset_cycles = '{30, 45};
    endfunction

    virtual function void build();
      bit [63:0] first, second;
      first  = rng.next64();
      second = rng.next64();
      data.write64(32'h0, first);
      data.write64(32'h8, second);

      prog.org(32'h0);
      prog.add(ld(LS_DW, AM_CST, U_D1, 0, 0, 4));
      prog.add(ld(LS_DW, AM_CST, U_D2, 1, 0, 4));
      prog.add_b(U_S1, "main");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      prog.org(32'h40);
      prog.add_b(U_S1, "exception");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      prog.org(HANDLER_ADDR);
      prog.label("exception");
      failing_handler();

      // Store both pairs, then run a few packets for the resets to fall into
      prog.org(MAIN_ADDR);
      prog.label("main");
      constant_pair(8, RESULT_ADDR, 8, RESULT_ADDR + 16);
      void'(prog.pkt(st(LS_DW, AM_CST, U_D1, 0, 8, 4), st(LS_DW, AM_CST, U_D2, 0, 8, 4)));
      for (int index = 0; index < 40; index++)
      void'(prog.pkt(rr(OPC_ADD, U_L1, 4, 5, 6), rr(OPC_ADD, U_L2, 4, 5, 6)));
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 2, 8, 6), st(LS_W, AM_CST, U_D2, 2, 8, 6)));
      expect_memory("first load, side A", RESULT_ADDR, first);
      expect_memory("first load, side B", RESULT_ADDR + 16, second);
      expect_word("sum, side A", RESULT_ADDR + 8, first[31:0] + first[63:32]);
      expect_word("sum, side B", RESULT_ADDR + 24, second[31:0] + second[63:32]);
      epilogue();
    endfunction
  endclass

  // A fault record that the testbench puts into the model's memory at the register window
  // when the access that records it is granted, and whose valid and overflow bits it clears at
  // a granted store to FAULT_CLEAR
  typedef struct {
    bit [31:0] trigger;
    bit        store;
    bit [31:0] fault_addr;
    bit [31:0] fault_info;
  } fault_record_t;

  // Protection faults taken through l1d_fault on INT15. The program sets the cache size, the
  // attribute table and two protection regions by stores, then stores to a page without write
  // permission from side A, loads from a page without read permission on side B, and does both
  // in one packet. The handler reads FAULT_ADDR and FAULT_INFO with one doubleword load, stores
  // them as results and clears the record.
  class sys_fault_test extends fdsp_irq_test;
    localparam bit [31:0] WRITE_PAGE = 32'h8000_5000;
    localparam bit [31:0] READ_PAGE = 32'h8000_6000;
    localparam int FAULT_VECTOR = 15;
    localparam int R_WINDOW_POINTER = 21;
    localparam int R_RECORD = 22;
    localparam int R_TARGET = 12;
    localparam int R_DATA = 13;

    fault_record_t records[$];
    int faults = 0;

    function new(string test_name, int unsigned test_seed);
      super.new(test_name, test_seed);
      start_ier = 32'h1 << FAULT_VECTOR;
      min_interrupts = 3;
      fdsp_sys_setup::program_configures = 1'b1;
    endfunction

    virtual function void maskable_vector(int vector);
      prog.add(mvk(U_S1, vector, IRQ_VECTOR));
      prog.add_b(U_S2, vector == FAULT_VECTOR ? "fault_handler" : "irq_common");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    endfunction

    // Log the entry, read the record into A22 and A23, store it as a result, clear it, return
    virtual function void handlers();
      prog.label("fault_handler");
      void'(prog.pkt(mvc_from(U_S1, CTL_IRP, IRQ_SCRATCH)));
      void'(prog.pkt(st(LS_DW, AM_CST_POST, U_D1, 1, LOG_POINTER, IRQ_VECTOR)));
      void'(prog.pkt(ld(LS_DW, AM_CST, U_D1, int'(REG_FAULT_ADDR / 8), R_WINDOW_POINTER, R_RECORD)));
      void'(prog.pkt(nop(5)));
      void'(prog.pkt(st(LS_DW, AM_CST_POST, U_D2, 1, RESULT_POINTER, R_RECORD, 1'b1)));
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, int'(REG_FAULT_CLEAR / 4), R_WINDOW_POINTER,
                        R_WINDOW_POINTER)));
      void'(prog.pkt(birp(U_S1)));
      void'(prog.pkt(nop(5)));
    endfunction

    // The record a fault leaves, by the controller's fault rules
    function void expect_fault(bit [31:0] addr, bit store, bit port_b, int cause, int region,
                               bit overflow = 1'b0);
      fault_record_t record;
      record.trigger = {addr[31:3], 3'b0};
      record.store = store;
      record.fault_addr = {addr[31:3], 3'b0};
      record.fault_info = 32'h1 | (32'(overflow) << 1) | (32'(port_b) << 2) | (32'(store) << 3) |
          (32'(cause) << 4) | (32'(region) << 8);
      records.push_back(record);
      expect_memory($sformatf("fault record %0d", faults), RESULT_ADDR + 8 * faults,
                    {record.fault_info, record.fault_addr});
      faults++;
    endfunction

    // Wait for the interrupt in single-cycle packets
    function void settle();
      for (int index = 0; index < 40; index++) void'(prog.pkt(nop(1)));
    endfunction

    virtual function void build();
      // Data around the two faulting doublewords, which stay zero
      for (int index = 0; index < 64; index++) begin
        data.write32(WRITE_PAGE + 32'h100 + 4 * index, rng.next());
        data.write32(READ_PAGE + 32'h100 + 4 * index, rng.next());
      end

      irq_prologue();
      fdsp_sys_setup::cache_size = 1;
      fdsp_sys_setup::cached_region = int'(WRITE_PAGE[31:24]);
      configure_by_program(this);
      store_register(this, REG_REGION0_START, WRITE_PAGE | 32'h3);
      store_register(this, REG_REGION0_START + 4, WRITE_PAGE);
      store_register(this, REG_REGION0_START + 8, READ_PAGE | 32'h5);
      store_register(this, REG_REGION0_START + 12, READ_PAGE);
      constant(U_S1, R_WINDOW_POINTER, REG_BASE);

      // Allowed accesses beside the faults: a load of the first page on side A and a store
      // of the second on side B
      constant_pair(R_TARGET, WRITE_PAGE + 32'h100, R_TARGET, READ_PAGE + 32'h100);
      void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, R_TARGET, R_DATA)));
      void'(prog.pkt(nop(5)));
      void'(prog.pkt(st(LS_W, AM_CST, U_D2, 2, R_TARGET, R_DATA, 1'b1)));

      // Store without write permission on side A
      constant(U_S1, R_TARGET, WRITE_PAGE + 32'h40);
      expect_fault(WRITE_PAGE + 32'h40, 1'b1, 1'b0, 2, 0);
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, R_TARGET, R_DATA)));
      settle();

      // Load without read permission on side B, which returns zero
      constant(U_S2, R_TARGET, READ_PAGE + 32'h48);
      expect_fault(READ_PAGE + 32'h48, 1'b0, 1'b1, 1, 1);
      void'(prog.pkt(ld(LS_DW, AM_CST, U_D2, 0, R_TARGET, 4)));
      settle();

      // Both in one packet: port A's store fills the record and port B's load sets the
      // overflow bit, so the handler runs once
      constant_pair(R_TARGET, WRITE_PAGE + 32'h50, R_TARGET, READ_PAGE + 32'h58);
      expect_fault(WRITE_PAGE + 32'h50, 1'b1, 1'b0, 2, 0, 1'b1);
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, R_TARGET, R_DATA), ld(LS_DW, AM_CST, U_D2, 0, R_TARGET, 6)));
      settle();
      irq_epilogue();
    endfunction
  endclass

  function automatic fdsp_test create_sys_test(string name, int unsigned seed);
    case (name)
      "sys_random": begin
        sys_random_test created = new(name, seed);
        return created;
      end
      "sys_first_load": begin
        sys_first_load_test created = new(name, seed);
        return created;
      end
      "sys_fault": begin
        sys_fault_test created = new(name, seed);
        return created;
      end
      default: return create_test(name, seed);
    endcase
  endfunction

endpackage
