// Top-level test programs

package fdsp_tests_pkg;
  import fdsp_asm_pkg::*;
  import fdsp_tb_pkg::*;

  typedef struct {
    string     what;
    bit [31:0] addr;
    bit [63:0] data;
    bit [63:0] mask;
  } memory_check_t;

  // A reset placed delay clocks after the packet at addr issues
  typedef struct {
    bit [31:0] addr;
    int        delay;
  } reset_trigger_t;

  typedef struct {
    string     name;
    bit [7:0]  op;
    int        kind;
    bit        saturate;
    bit [63:0] src1;
    bit [63:0] src2;
    bit [63:0] result;
    bit        satf;
  } lane_vector_t;

  // Vector kinds written by gen_lane_vectors.py
  localparam int VK_SCALAR = 0;
  localparam int VK_SCALAR_K = 1;
  localparam int VK_LANE = 2;
  localparam int VK_LANE_SHIFT = 3;
  localparam int VK_PACK = 4;

  // Program layout
  localparam bit [31:0] MAIN_ADDR = 32'h0000_0200;
  localparam bit [31:0] HANDLER_ADDR = 32'h0000_7000;
  localparam bit [31:0] LOG_ADDR = 32'h0000_E000;
  localparam bit [31:0] SKIP_ADDR = 32'h0000_F000;
  localparam bit [31:0] DONE_CODE = 32'h0000_600D;

  // Registers kept by the exception handlers
  localparam int HANDLER_ZERO = 26;
  localparam int HANDLER_NRP = 27;
  localparam int HANDLER_EFR = 28;
  localparam int HANDLER_SKIP = 29;
  localparam int HANDLER_LOG = 30;
  localparam int HANDLER_TABLE = 31;

  // Exception causes as EFR bits
  localparam int CAUSE_UNDEFINED = 0;
  localparam int CAUSE_UNIT = 1;
  localparam int CAUSE_CROSS = 2;
  localparam int CAUSE_COLLISION = 3;
  localparam int CAUSE_RETURN = 4;

  class fdsp_test;
    string name;
    int unsigned seed;
    fdsp_rng rng;
    fdsp_prog prog;
    fdsp_image data;
    memory_check_t checks[$];
    wait_profile_e fetch_profile = WAIT_RANDOM;
    wait_profile_e data_profile = WAIT_RANDOM;
    longint unsigned max_cycles = 200000;
    int reset_cycles[$];
    reset_trigger_t reset_triggers[$];
    bit record_exceptions = 1'b0;
    bit [31:0] expected_efr[$];
    bit [31:0] expected_nrp[$];
    bit [31:0] skip_bytes[$];
    string mark_names[$];

    function new(string test_name, int unsigned test_seed);
      name = test_name;
      seed = test_seed;
      rng  = new(test_seed);
      data = new();
      prog = new();
    endfunction

    virtual function void build();
    endfunction

    // Checks beyond the memory checks; returns the number of errors
    virtual function int check(fdsp_image final_data);
      return 0;
    endfunction

    // Every packet that issues, with the clock count since reset
    virtual function void issued(bit [31:0] addr, longint unsigned clock);
    endfunction

    // Checks on the cycle and stall counts at the marks; returns the number of errors
    virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
      return 0;
    endfunction

    function void expect_memory(string what, bit [31:0] addr, bit [63:0] value,
                                bit [63:0] mask = '1);
      checks.push_back('{what, addr, value, mask});
    endfunction

    function void expect_word(string what, bit [31:0] addr, bit [31:0] value);
      if (addr[2]) expect_memory(what, {addr[31:3], 3'b0}, {value, 32'h0}, 64'hFFFF_FFFF_0000_0000);
      else expect_memory(what, {addr[31:3], 3'b0}, {32'h0, value}, 64'h0000_0000_FFFF_FFFF);
    endfunction

    // Load a 32-bit constant with MVK and MVKH on unit u
    function void constant(int u, int register_number, bit [31:0] value);
      void'(prog.pkt(mvk(u, int'(value[15:0]), register_number)));
      void'(prog.pkt(mvkh(u, int'(value[31:16]), register_number)));
    endfunction

    // Load one constant on each side in the same two packets
    function void constant_pair(int register_a, bit [31:0] value_a, int register_b,
                                bit [31:0] value_b);
      void'(prog.pkt(
          mvk(U_S1, int'(value_a[15:0]), register_a), mvk(U_S2, int'(value_b[15:0]), register_b)
      ));
      void'(prog.pkt(
          mvkh(U_S1, int'(value_a[31:16]), register_a), mvkh(U_S2, int'(value_b[31:16]), register_b)
      ));
    endfunction

    // Mark a point for the stall report
    function void mark(string what);
      mark_names.push_back(what);
      constant(U_S1, 27, MARK_ADDR);
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 27, 27)));
    endfunction

    // Reset vector, exception vector and the start of main
    function void prologue();
      prog.org(32'h0);
      prog.add_b(U_S1, "main");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      prog.org(32'h40);
      prog.add_b(U_S1, "exception");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      prog.org(HANDLER_ADDR);
      prog.label("exception");
      if (record_exceptions) recording_handler();
      else failing_handler();
      prog.org(MAIN_ADDR);
      prog.label("main");

      // Enable exception nesting detection and set up the handler registers
      constant(U_S2, 25, 32'h4);
      void'(prog.pkt(mvc_to(U_S2, CTL_CSR, 25)));
      if (record_exceptions) begin
        constant_pair(25, 32'h0, HANDLER_LOG, LOG_ADDR);
        constant_pair(25, 32'h0, HANDLER_TABLE, SKIP_ADDR);
        void'(prog.pkt(rr(OPC_SUB, U_L2, HANDLER_ZERO, HANDLER_ZERO, HANDLER_ZERO)));
      end
    endfunction

    // An unexpected exception stores EFR to the failure address and spins
    function void failing_handler();
      void'(prog.pkt(mvc_from(U_S1, CTL_EFR, 28)));
      constant(U_S1, 29, FAIL_ADDR);
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 29, 28)));
      prog.label("fail_spin");
      prog.add_b(U_S1, "fail_spin");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
    endfunction

    // Log EFR and NRP, drop the saved branch queue and return to the next packet.
    // The byte count to skip comes from a table in data memory, one word per exception.
    function void recording_handler();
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
      void'(prog.pkt(mvc_to(U_S2, CTL_NRQS, HANDLER_ZERO)));
      void'(prog.pkt(nop(1)));
      void'(prog.pkt(rr(OPC_ADD, U_L2, HANDLER_SKIP, HANDLER_NRP, HANDLER_NRP)));
      void'(prog.pkt(mvc_to(U_S2, CTL_NRP, HANDLER_NRP)));
      void'(prog.pkt(bnrp(U_S2)));
      void'(prog.pkt(nop(5)));
    endfunction

    // Note an illegal packet built at addr, its byte length and its cause
    function void expect_exception(bit [31:0] addr, int bytes, int cause);
      data.write32(SKIP_ADDR + 4 * skip_bytes.size(), 32'(bytes));
      skip_bytes.push_back(32'(bytes));
      expected_efr.push_back(32'(1) << cause);
      expected_nrp.push_back(addr);
    endfunction

    // Store the done code and spin
    function void epilogue();
      constant_pair(26, DONE_ADDR, 27, DONE_CODE);
      void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 26, 27, 1'b1)));
      prog.label("done_spin");
      prog.add_b(U_S1, "done_spin");
      void'(prog.endp());
      void'(prog.pkt(nop(5)));
      prog.finish();
    endfunction

    // Compare the exception log with the expected causes and addresses
    function int check_exception_log(fdsp_image final_data);
      int errors = 0;
      bit [31:0] efr;
      bit [31:0] nrp;
      foreach (expected_efr[index]) begin
        efr = final_data.read32(LOG_ADDR + 8 * index);
        nrp = final_data.read32(LOG_ADDR + 8 * index + 4);
        if (efr != expected_efr[index] || nrp != expected_nrp[index]) begin
          $error("%s: exception %0d expected EFR %h at %h, seen EFR %h at %h", name, index,
                 expected_efr[index], expected_nrp[index], efr, nrp);
          errors++;
        end
      end
      efr = final_data.read32(LOG_ADDR + 8 * expected_efr.size());
      if (efr != 0) begin
        $error("%s: %0d exceptions expected, another was logged (EFR %h)", name,
               expected_efr.size(), efr);
        errors++;
      end
      $display("[%s] %0d exceptions logged and compared", name, expected_efr.size());
      return errors;
    endfunction
  endclass

  `include "fdsp_test_directed.svh"
  `include "fdsp_test_review.svh"
  `include "fdsp_rand_gen.svh"
  `include "fdsp_test_random.svh"
  `include "fdsp_test_mul.svh"
  `include "fdsp_test_fp.svh"
  `include "fdsp_test_fmpy.svh"
  `include "fdsp_test_circular.svh"
  `include "fdsp_test_kernels.svh"
  `include "fdsp_test_irq.svh"
  `include "fdsp_test_flags.svh"
  `include "fdsp_test_mwrap.svh"
  `include "fdsp_test_fe.svh"
  `include "fdsp_test_fe_zero_region.svh"
  `include "fdsp_test_select_fe.svh"
  `include "fdsp_test_cover.svh"
  `include "fdsp_test_closure.svh"
  `include "fdsp_test_stress.svh"
  `include "fdsp_test_accept.svh"
  `include "fdsp_test_encodings.svh"
  `include "fdsp_test_release.svh"
  `include "fdsp_test_loop_rate_base.svh"
  `include "fdsp_test_loop_rate.svh"
  `include "fdsp_test_loop_rate_compact.svh"
  `include "fdsp_test_loop_rate_random.svh"

  // Select an interrupt test by name
  function automatic fdsp_test create_irq_test(string name, int unsigned seed);
    fdsp_test test;
    case (name)
      "irq_branch_one", "irq_branch_two", "irq_branch_five": begin
        irq_branch_test created = new(name, seed, name == "irq_branch_one" ? 1 :
                                      name == "irq_branch_two" ? 2 : 5);
        test = created;
      end
      "irq_csr_edge": begin
        irq_csr_edge_test created = new(name, seed);
        test = created;
      end
      "irq_icr_edge": begin
        irq_icr_edge_test created = new(name, seed);
        test = created;
      end
      "irq_return_mvc": begin
        irq_return_mvc_test created = new(name, seed);
        test = created;
      end
      "irq_return_state_mvc": begin
        irq_return_state_mvc_test created = new(name, seed);
        test = created;
      end
      "irq_illegal_nmi", "irq_illegal_int4": begin
        irq_illegal_test created = new(name, seed, name == "irq_illegal_nmi");
        test = created;
      end
      "irq_return_illegal": begin
        irq_return_illegal_test created = new(name, seed);
        test = created;
      end
      "irq_return_conflict": begin
        irq_return_conflict_test created = new(name, seed);
        test = created;
      end
      "irq_reset_levels": begin
        irq_reset_levels_test created = new(name, seed);
        test = created;
      end
      "irq_nmi_priority": begin
        irq_nmi_priority_test created = new(name, seed);
        test = created;
      end
      "irq_second_edge": begin
        irq_second_edge_test created = new(name, seed);
        test = created;
      end
      "irq_ctl_run": begin
        irq_ctl_run_test created = new(name, seed);
        test = created;
      end
      "irq_nesting": begin
        irq_nesting_test created = new(name, seed);
        test = created;
      end
      "irq_exc_handler": begin
        irq_exc_handler_test created = new(name, seed);
        test = created;
      end
      "irq_random": begin
        irq_random_test created = new(name, seed);
        test = created;
      end
      "irq_latency": begin
        irq_latency_test created = new(name, seed);
        test = created;
      end
      default: test = null;
    endcase
    return test;
  endfunction

  // Select a test by name
  function automatic fdsp_test create_test(string name, int unsigned seed);
    fdsp_test test;
    case (name)
      "loop_kernel": begin
        loop_kernel_test created = new(name, seed);
        test = created;
      end
      "absadd_table2": begin
        absadd_table2_test created = new(name, seed);
        test = created;
      end
      "lane_sat", "lane_wrap": begin
        lane_vector_test created = new(name, seed, name == "lane_sat");
        test = created;
      end
      "dport_order": begin
        dport_order_test created = new(name, seed);
        test = created;
      end
      "branch_full_slots": begin
        branch_full_slots_test created = new(name, seed);
        test = created;
      end
      "consecutive_branches": begin
        consecutive_branches_test created = new(name, seed);
        test = created;
      end
      "branch_full_buffer": begin
        branch_full_buffer_test created = new(name, seed);
        test = created;
      end
      "predicate_pairs": begin
        predicate_pairs_test created = new(name, seed);
        test = created;
      end
      "loop_one", "loop_three": begin
        short_loop_test created = new(name, seed, name == "loop_one" ? 1 : 3);
        test = created;
      end
      "span_compact": begin
        span_compact_test created = new(name, seed);
        test = created;
      end
      "random_legal": begin
        random_legal_test created = new(name, seed);
        test = created;
      end
      "random_flow": begin
        random_flow_test created = new(name, seed);
        test = created;
      end
      "random_illegal": begin
        random_illegal_test created = new(name, seed);
        test = created;
      end
      "reset_traffic": begin
        reset_traffic_test created = new(name, seed);
        test = created;
      end
      "bypass": begin
        bypass_test created = new(name, seed);
        test = created;
      end
      "fp_vectors": begin
        fp_vector_sample_test created = new(name, seed);
        test = created;
      end
      "fp_cancel": begin
        fp_cancel_test created = new(name, seed);
        test = created;
      end
      "fp_bypass": begin
        fp_bypass_test created = new(name, seed);
        test = created;
      end
      "fmpy_vectors": begin
        fmpy_vector_sample_test created = new(name, seed);
        test = created;
      end
      "circular_straddle": begin
        circular_straddle_test created = new(name, seed);
        test = created;
      end
      "amr_late": begin
        amr_late_test created = new(name, seed);
        test = created;
      end
      "random_fp_circular": begin
        random_fp_circular_test created = new(name, seed);
        test = created;
      end
      "mult16_table2": begin
        mult16_table2_test created = new(name, seed);
        test = created;
      end
      "cmpyr4_min": begin
        cmpyr4_min_test created = new(name, seed);
        test = created;
      end
      "m_acc_chain": begin
        m_acc_chain_test created = new(name, seed);
        test = created;
      end
      "m_load_stall": begin
        m_load_stall_test created = new(name, seed);
        test = created;
      end
      "m_bypass": begin
        m_bypass_test created = new(name, seed);
        test = created;
      end
      "m_acc_collision": begin
        m_acc_collision_test created = new(name, seed);
        test = created;
      end
      "firs4_cross": begin
        firs4_cross_test created = new(name, seed);
        test = created;
      end
      "random_legal_m": begin
        random_legal_m_test created = new(name, seed);
        test = created;
      end
      "fir_kernel": begin
        fir_kernel_test created = new(name, seed);
        test = created;
      end
      "matvec_kernel": begin
        matvec_kernel_test created = new(name, seed);
        test = created;
      end
      "cfir_kernel": begin
        cfir_kernel_test created = new(name, seed);
        test = created;
      end
      "cover_irq_mul": begin
        cover_irq_mul_test created = new(name, seed);
        test = created;
      end
      "cover_corner": begin
        cover_corner_test created = new(name, seed);
        test = created;
      end
      default: test = create_irq_test(name, seed);
    endcase
    if (test == null) test = create_fe_flag_test(name, seed);
    if (test == null) test = create_closure_test(name, seed);
    if (test == null) test = create_stress_test(name, seed);
    if (test == null) test = create_accept_test(name, seed);
    if (test == null) test = create_encoding_test(name, seed);
    if (test == null) test = create_release_test(name, seed);
    if (test == null) test = create_loop_rate_test(name, seed);
    if (test == null) test = create_compact_loop_rate_test(name, seed);
    if (test == null) test = create_random_loop_rate_test(name, seed);
    return test;
  endfunction

endpackage
