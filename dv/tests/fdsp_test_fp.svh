// Binary32 instructions through the cluster

typedef struct {
  string     name;
  int        op;
  int        mode;
  bit [63:0] src1;
  bit [63:0] src2;
  bit [63:0] result;
  bit [3:0]  flags;
} fp_case_t;

// Each case: set FPCR to its mode, run one instruction on operands loaded
// from data memory, then store the result and FPCR
class fp_case_test extends fdsp_test;
  localparam bit [31:0] A_ADDR = 32'h0000_8000;
  localparam bit [31:0] B_ADDR = 32'h0000_A000;
  localparam bit [31:0] OUT_ADDR = 32'h0001_0000;
  fp_case_t cases[$];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void add_cases();
  endfunction

  function bit pair_op(int op);
    return op == OPC_FADD2 || op == OPC_FSUB2;
  endfunction

  virtual function void build();
    int unit_list [4] = '{U_L1, U_S1, U_L2, U_S2};
    int mode_count[4] = '{0, 0, 0, 0};
    add_cases();

    prologue();
    constant_pair(10, A_ADDR, 10, B_ADDR);
    constant_pair(11, OUT_ADDR, 11, OUT_ADDR + 8);

    foreach (cases[index]) begin
      fp_case_t item;
      int unit;
      int side;
      item = cases[index];
      unit = unit_list[index%4];
      side = unit / 4;
      mode_count[item.mode]++;

      // The unit's own side holds src1, the other side src2 over the cross path
      data.write64((side == 0 ? A_ADDR : B_ADDR) + 8 * index, item.src1);
      data.write64((side == 0 ? B_ADDR : A_ADDR) + 8 * index, item.src2);

      // Load, then set the mode in the cycle before the instruction
      void'(prog.pkt(
          ld(
              LS_DW, AM_CST_POST, U_D1, 1, 10, 4
          ),
          ld(
              LS_DW, AM_CST_POST, U_D2, 1, 10, 4
          ),
          mvk(
              U_S2, item.mode, 13)
      ));
      void'(prog.pkt(nop(3)));
      void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 13)));
      if (pair_op(item.op)) void'(prog.pkt(rr(item.op, unit, 4, 4, 8, 1'b1)));
      else void'(prog.pkt(rr(item.op, unit, 0, 4, 8, 1'b1)));

      // FPCR five cycles later holds the flags
      void'(prog.pkt(nop(4)));
      void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 12)));
      void'(prog.pkt(
          st(
              LS_DW, AM_CST_POST, U_D1, 2, 11, 8, side == 1
          ),
          st(
              LS_W, AM_CST_POST, U_D2, 4, 11, 12, 1'b1)
      ));

      if (pair_op(item.op))
        expect_memory({item.name, " result"}, OUT_ADDR + 16 * index, item.result);
      else
        expect_memory({item.name, " result"}, OUT_ADDR + 16 * index, item.result,
                      64'h0000_0000_FFFF_FFFF);
      expect_word({item.name, " FPCR"}, OUT_ADDR + 16 * index + 8, {
                  24'd0, item.flags, 2'd0, 2'(item.mode)});
    end
    $display("[%s] %0d binary32 cases, by rounding mode %0d %0d %0d %0d", name, cases.size(),
             mode_count[0], mode_count[1], mode_count[2], mode_count[3]);
    epilogue();
  endfunction
endclass

// A sample of the softfloat vectors in every rounding mode, in random order
class fp_vector_sample_test extends fp_case_test;
  int pair_instructions   = 10;
  int single_instructions = 6;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Draw count instructions of one mode from a file; pair forms take two vectors
  function void sample (fdsp_fp_vectors_pkg::fp_operation_e operation, int op, string label,
                        int count);
    fdsp_fp_vectors_pkg::fp_vector_t vectors[$];
    int by_mode[4][$];
    void'(fdsp_fp_vectors_pkg::fp_vectors_read(operation, vectors));
    foreach (vectors[index]) by_mode[vectors[index].mode].push_back(index);
    for (int mode = 0; mode < 4; mode++) begin
      if (by_mode[mode].size() == 0) $fatal(1, "%s: no %s vector in mode %0d", name, label, mode);
      for (int draw = 0; draw < count; draw++) begin
        fp_case_t item;
        fdsp_fp_vectors_pkg::fp_vector_t low;
        fdsp_fp_vectors_pkg::fp_vector_t high;
        low = vectors[by_mode[mode][rng.range(0, by_mode[mode].size()-1)]];
        high = vectors[by_mode[mode][rng.range(0, by_mode[mode].size()-1)]];
        item.op = op;
        item.mode = mode;
        if (pair_op(op)) begin
          item.src2   = {high.a[31:0], low.a[31:0]};
          item.src1   = {high.b[31:0], low.b[31:0]};
          item.result = {high.result[31:0], low.result[31:0]};
          item.flags  = high.flags | low.flags;
        end else begin
          item.src2   = {32'd0, low.a[31:0]};
          item.src1   = 0;
          item.result = {32'd0, low.result[31:0]};
          item.flags  = low.flags;
        end
        item.name = $sformatf("%s mode %0d a %h b %h", label, mode, item.src2, item.src1);
        cases.push_back(item);
      end
    end
  endfunction

  virtual function void add_cases();
    sample (fdsp_fp_vectors_pkg::FP_FADD, OPC_FADD2, "FADD2", pair_instructions);
    sample (fdsp_fp_vectors_pkg::FP_FSUB, OPC_FSUB2, "FSUB2", pair_instructions);
    sample (fdsp_fp_vectors_pkg::FP_INTSP, OPC_INTSP, "INTSP", single_instructions);
    sample (fdsp_fp_vectors_pkg::FP_SPINT, OPC_SPINT, "SPINT", single_instructions);

    // Shuffle so that the rounding mode changes between packets
    for (int index = cases.size() - 1; index > 0; index--) begin
      int other = rng.range(0, index);
      fp_case_t keep = cases[index];
      cases[index] = cases[other];
      cases[other] = keep;
    end
  endfunction
endclass

// Exact zero sums in every mode: -0 only toward negative, same-sign zeros keep their sign
class fp_cancel_test extends fp_case_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function void add(string label, int op, int mode, bit [63:0] src2, bit [63:0] src1,
                    bit [63:0] result);
    fp_case_t item;
    item.name = $sformatf("%s mode %0d", label, mode);
    item.op = op;
    item.mode = mode;
    item.src2 = src2;
    item.src1 = src1;
    item.result = result;
    item.flags = 0;
    cases.push_back(item);
  endfunction

  virtual function void add_cases();
    bit [31:0] zero;
    for (int mode = 0; mode < 4; mode++) begin
      zero = (mode == 2) ? 32'h8000_0000 : 32'h0000_0000;
      add("1 + -1 and 2^-149 + -2^-149", OPC_FADD2, mode, 64'h0000_0001_3F80_0000,
          64'h8000_0001_BF80_0000, {zero, zero});
      add("3.5 - 3.5 and max - max", OPC_FSUB2, mode, 64'h7F7F_FFFF_4060_0000,
          64'h7F7F_FFFF_4060_0000, {zero, zero});
      add("-1.5 + 1.5 and 2^-126 - 2^-126", OPC_FADD2, mode, 64'h0080_0000_BFC0_0000,
          64'h8080_0000_3FC0_0000, {zero, zero});
      add("-0 + -0 and +0 + +0", OPC_FADD2, mode, 64'h0000_0000_8000_0000, 64'h0000_0000_8000_0000,
          64'h0000_0000_8000_0000);
      add("+0 + -0 and -0 + +0", OPC_FADD2, mode, 64'h8000_0000_0000_0000, 64'h0000_0000_8000_0000,
          {zero, zero});
      add("-0 - +0 and +0 - -0", OPC_FSUB2, mode, 64'h0000_0000_8000_0000, 64'h8000_0000_0000_0000,
          64'h0000_0000_8000_0000);
      add("+0 - +0 and -0 - -0", OPC_FSUB2, mode, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
          {zero, zero});
    end
  endfunction
endclass

// Bypass from the binary32 write ports at distances 1 to 8, with the rounding
// mode changed by MVC before each producer
class fp_bypass_test extends fdsp_test;
  localparam bit [31:0] AREA = 32'h0000_3000;
  localparam bit [31:0] OUT_ADDR = 32'h0000_6000;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function void round(int side, int kind);
    int own_l = side == 0 ? U_L1 : U_L2;
    int own_s = side == 0 ? U_S1 : U_S2;
    int own_d = side == 0 ? U_D1 : U_D2;
    int other_l = side == 0 ? U_L2 : U_L1;
    int other_s = side == 0 ? U_S2 : U_S1;
    int latency = 4;

    // Rounding mode for this producer
    void'(prog.pkt(mvk(U_S2, rng.range(0, 3), 13)));
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 13)));

    // Producer writes pair 2
    case (kind)
      0: void'(prog.pkt(fadd2(own_l, 4, 6, 2)));
      1: void'(prog.pkt(fsub2(own_s, 6, 4, 2, 1'b1)));
      2: void'(prog.pkt(intsp(own_l, 5, 2)));
      default: void'(prog.pkt(spint(own_s, 7, 2, 1'b1)));
    endcase

    // Own side, cross path, predicate, store data and a binary32 consumer
    for (int distance = 1; distance <= latency + 4; distance++) begin
      prog.add(rr(OPC_ADD, own_l, 3, 2, 10 + distance));
      prog.add(rk(OPC_ADDK, own_s, 1, 9, 9, 1'b0, side == 0 ? C_A2 : C_B2));
      prog.add(st(LS_W, AM_CST_POST, own_d, 1, 21, 2));

      // One cross read per side: the binary32 consumer takes it around the landing cycle
      if (distance == latency - 1 || distance == latency)
        prog.add(fadd2(other_s, 4, 2, 20 + 2 * (distance - latency + 2), 1'b1));
      else prog.add(rr(OPC_XOR, other_l, 3, 2, 10 + distance, 1'b1));
      void'(prog.endp());
    end
    void'(prog.pkt(mvc_from(own_s, CTL_FPCR, 19)));
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    for (int index = 0; index < 64; index++) data.write32(AREA + 4 * index, rng.next());
    prologue();
    constant_pair(20, AREA, 20, AREA + 64);
    constant_pair(21, OUT_ADDR, 21, OUT_ADDR + 32'h800);
    void'(prog.pkt(ld(LS_DW, AM_CST, U_D1, 0, 20, 4), ld(LS_DW, AM_CST, U_D2, 0, 20, 4)));
    void'(prog.pkt(ld(LS_DW, AM_CST, U_D1, 1, 20, 6), ld(LS_DW, AM_CST, U_D2, 1, 20, 6)));
    void'(prog.pkt(nop(5)));
    for (int repeat_count = 0; repeat_count < 2; repeat_count++)
    for (int side = 0; side < 2; side++) for (int kind = 0; kind < 4; kind++) round(side, kind);
    epilogue();
  endfunction
endclass
