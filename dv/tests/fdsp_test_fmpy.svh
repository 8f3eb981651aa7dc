// Binary32 multiplies of the .M units through the cluster

typedef struct {
  string      name;
  int         op;
  int         mode;
  bit [127:0] src1;
  bit [127:0] src2;
  bit [127:0] result;
  bit [3:0]   flags;
} fmpy_case_t;

// A sample of the fmul and fcmpy vectors in every rounding mode. Each case
// loads its operands, sets FPCR to its mode in the cycle before the multiply,
// reads FPCR three and five cycles after it and stores the quad and both reads.
class fmpy_vector_sample_test extends fdsp_test;
  localparam bit [31:0] IN_ADDR[2] = '{32'h0000_8000, 32'h0000_A000};
  localparam bit [31:0] OUT_ADDR[2] = '{32'h0001_0000, 32'h0001_2000};
  localparam int R_IN = 16;
  localparam int R_OUT = 17;
  localparam int R_MODE = 13;
  localparam int R_FPCR = 20;
  localparam int R_SRC1 = 4;
  localparam int R_SRC2 = 8;
  localparam int R_DST = 12;

  int fmpy4_instructions = 12;
  int fcmpy_instructions = 12;
  fmpy_case_t cases[$];
  bit [31:0] in_cursor[2];
  bit [31:0] out_cursor[2];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Draw count instructions of each mode; FMPY4 packs four vectors of one mode
  function void sample(fdsp_fp_vectors_pkg::fp_operation_e operation, int op, string label,
                       int count);
    fdsp_fp_vectors_pkg::fp_vector_t vectors[$];
    fdsp_fp_vectors_pkg::fp_vector_t drawn;
    int by_mode[4][$];
    void'(fdsp_fp_vectors_pkg::fp_vectors_read(operation, vectors));
    foreach (vectors[index]) by_mode[vectors[index].mode].push_back(index);
    for (int mode = 0; mode < 4; mode++) begin
      if (by_mode[mode].size() == 0) $fatal(1, "%s: no %s vector in mode %0d", name, label, mode);
      for (int draw = 0; draw < count; draw++) begin
        fmpy_case_t item;
        item.op = op;
        item.mode = mode;
        item.flags = 0;
        if (op == OPC_FMPY4) begin
          for (int lane = 0; lane < 4; lane++) begin
            drawn = vectors[by_mode[mode][rng.range(0, by_mode[mode].size()-1)]];
            item.src1[32*lane+:32] = drawn.a[31:0];
            item.src2[32*lane+:32] = drawn.b[31:0];
            item.result[32*lane+:32] = drawn.result[31:0];
            item.flags |= drawn.flags;
          end
        end else begin
          drawn = vectors[by_mode[mode][rng.range(0, by_mode[mode].size()-1)]];
          item.src1 = 128'(drawn.a);
          item.src2 = 128'(drawn.b);
          item.result = drawn.result;
          item.flags = drawn.flags;
        end
        item.name = $sformatf("%s mode %0d a %h b %h", label, mode, item.src1, item.src2);
        cases.push_back(item);
      end
    end
  endfunction

  // One doubleword load through the side's input pointer, with its data placed there
  function word_t load(int side, int dst, bit [63:0] value);
    data.write64(in_cursor[side], value);
    in_cursor[side] += 8;
    return ld(LS_DW, AM_CST_POST, side == 0 ? U_D1 : U_D2, 1, R_IN, dst);
  endfunction

  // One doubleword store through the side's output pointer, checked against expected
  function word_t store(int side, int data_register, string what, bit [63:0] expected);
    expect_memory(what, out_cursor[side], expected);
    out_cursor[side] += 8;
    return st(LS_DW, AM_CST_POST, side == 0 ? U_D1 : U_D2, 1, R_OUT, data_register);
  endfunction

  function void run_case(fmpy_case_t item, int side, bit over_cross);
    int d_unit = side == 0 ? U_D1 : U_D2;
    int s_unit = side == 0 ? U_S1 : U_S2;
    int m_unit = side == 0 ? U_M1 : U_M2;
    int src2_side = over_cross ? 1 - side : side;

    // Load the operands and put the mode in B13
    if (item.op == OPC_FMPY4) begin
      void'(prog.pkt(load(side, R_SRC1, item.src1[63:0]), mvk(U_S2, item.mode, R_MODE)));
      void'(prog.pkt(load(side, R_SRC1 + 2, item.src1[127:64])));
      void'(prog.pkt(load(side, R_SRC2, item.src2[63:0])));
      void'(prog.pkt(load(side, R_SRC2 + 2, item.src2[127:64])));
    end else if (over_cross) begin
      void'(prog.pkt(load(side, R_SRC1, item.src1[63:0]), load(src2_side, R_SRC2, item.src2[63:0]),
                     mvk(U_S2, item.mode, R_MODE)));
    end else begin
      void'(prog.pkt(load(side, R_SRC1, item.src1[63:0]), mvk(U_S2, item.mode, R_MODE)));
      void'(prog.pkt(load(side, R_SRC2, item.src2[63:0])));
    end

    // Set the mode, clearing the flags, in the cycle before the multiply
    void'(prog.pkt(nop(3)));
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, R_MODE)));
    void'(prog.pkt(rr(item.op, m_unit, R_SRC1, R_SRC2, R_DST, over_cross)));

    // Read FPCR before and with the flags, then store the quad and both reads
    void'(prog.pkt(nop(2)));
    void'(prog.pkt(mvc_from(s_unit, CTL_FPCR, R_FPCR + 1)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(mvc_from(s_unit, CTL_FPCR, R_FPCR),
                   store(side, R_DST, {item.name, " lanes 0 and 1"}, item.result[63:0])));
    void'(prog.pkt(store(side, R_DST + 2, {item.name, " lanes 2 and 3"}, item.result[127:64])));
    void'(prog.pkt(store(side, R_FPCR, {item.name, " FPCR with the flags and three cycles after"},
                         {32'(item.mode), 24'd0, item.flags, 2'd0, 2'(item.mode)})));
  endfunction

  virtual function void build();
    int mode_count[4] = '{0, 0, 0, 0};
    int cross_count = 0;
    sample(fdsp_fp_vectors_pkg::FP_FMUL, OPC_FMPY4, "FMPY4", fmpy4_instructions);
    sample(fdsp_fp_vectors_pkg::FP_FCMPY, OPC_FCMPY, "FCMPY", fcmpy_instructions);

    // Shuffle so that the rounding mode and the instruction change between cases
    for (int index = cases.size() - 1; index > 0; index--) begin
      int other = rng.range(0, index);
      fmpy_case_t keep = cases[index];
      cases[index] = cases[other];
      cases[other] = keep;
    end

    in_cursor = IN_ADDR;
    out_cursor = OUT_ADDR;
    prologue();
    constant_pair(R_IN, IN_ADDR[0], R_IN, IN_ADDR[1]);
    constant_pair(R_OUT, OUT_ADDR[0], R_OUT, OUT_ADDR[1]);

    // Alternate the side, and take FCMPY's src2 over the cross path every other time
    foreach (cases[index]) begin
      bit over_cross = cases[index].op == OPC_FCMPY && ((index / 2) % 2 == 1);
      mode_count[cases[index].mode]++;
      if (over_cross) cross_count++;
      run_case(cases[index], index % 2, over_cross);
    end
    $display("[%s] %0d FMPY4 and FCMPY cases, by rounding mode %0d %0d %0d %0d, %0d over the cross path",
             name, cases.size(), mode_count[0], mode_count[1], mode_count[2], mode_count[3],
             cross_count);
    epilogue();
  endfunction
endclass
