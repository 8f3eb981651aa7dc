// Kernel throughput tests

// Instructions placed by kernel cycle, laid out as straight code around one loop body
class fdsp_kernel_schedule;
  word_t words[int];
  bit cross_used[int];
  int first_cycle = 1 << 30;
  int last_cycle = -(1 << 30);
  string name;

  function new(string kernel_name);
    name = kernel_name;
  endfunction

  function bit is_free(int cycle, int u);
    return !words.exists(8 * cycle + u);
  endfunction

  function bit cross_free(int cycle, int side);
    return !cross_used.exists(2 * cycle + side);
  endfunction

  // Place one instruction; crosses marks a read of the other side's file
  function void place(int cycle, int u, word_t w, bit crosses = 0);
    if (!is_free(cycle, u)) $fatal(1, "%s: unit %0d taken twice in cycle %0d", name, u, cycle);
    if (crosses && !cross_free(cycle, u / 4))
      $fatal(1, "%s: second cross-path read on side %0d in cycle %0d", name, u / 4, cycle);
    words[8*cycle+u] = w;
    if (crosses) cross_used[2*cycle+u/4] = 1'b1;
    if (cycle < first_cycle) first_cycle = cycle;
    if (cycle > last_cycle) last_cycle = cycle;
  endfunction

  // First cycle from lo to hi in which unit u is free, and the cross path too when asked
  function int first_free(int lo, int hi, int u, bit crosses = 0);
    for (int cycle = lo; cycle <= hi; cycle++)
    if (is_free(cycle, u) && (!crosses || cross_free(cycle, u / 4))) return cycle;
    $fatal(1, "%s: unit %0d has no free cycle from %0d to %0d", name, u, lo, hi);
    return lo;
  endfunction

  function bit same_cycle(int a, int b);
    for (int u = 0; u < 8; u++) begin
      if (words.exists(8 * a + u) != words.exists(8 * b + u)) return 0;
      if (words.exists(8 * a + u) && words[8*a+u] != words[8*b+u]) return 0;
    end
    return 1;
  endfunction

  // Number of bodies of the given length that repeat from start
  function int repeats(int start, int length);
    int count = 1;
    forever begin
      for (int c = 0; c < length; c++) begin
        if (start + count * length + c > last_cycle || !same_cycle(
                start + c, start + count * length + c
            ))
          return count;
      end
      count++;
    end
  endfunction

  // Emit straight packets for cycles lo to hi; empty cycles become NOPs
  function void emit_range(fdsp_prog prog, int lo, int hi);
    int idle;
    idle = 0;
    for (int cycle = lo; cycle <= hi; cycle++) begin
      bit any = 0;
      for (int u = 0; u < 8; u++) if (!is_free(cycle, u)) any = 1;
      if (!any) begin
        idle++;
        if (idle == 8 || cycle == hi) begin
          void'(prog.pkt(nop(idle)));
          idle = 0;
        end
        continue;
      end
      if (idle != 0) void'(prog.pkt(nop(idle)));
      idle = 0;
      for (int u = 0; u < 8; u++) if (!is_free(cycle, u)) prog.add(words[8*cycle+u]);
      void'(prog.endp());
    end
  endfunction

  // Lay the kernel out with one loop of the given body length. The loop counter
  // counts down in the predicate register counter of side B, and the branch uses
  // the first .S unit that is free six cycles before the end of the body.
  function int emit(fdsp_prog prog, int length, int counter, output int start, output int count);
    int best_start, best_count, branch_cycle, branch_unit, step_cycle, step_unit;
    string loop_label;

    // Longest run of equal bodies whose branch slot is free
    best_start = first_cycle;
    best_count = 0;
    for (int s = first_cycle; s < first_cycle + length; s++) begin
      int n = repeats(s, length);
      if (n > best_count && (is_free(s + length - 6, U_S2) || is_free(s + length - 6, U_S1))) begin
        best_count = n;
        best_start = s;
      end
    end
    if (best_count < 2) $fatal(1, "%s: no body of %0d cycles repeats", name, length);
    start = best_start;
    count = best_count;

    // Pick the branch and counter slots in the body
    branch_cycle = start + length - 6;
    branch_unit = is_free(branch_cycle, U_S2) ? U_S2 : U_S1;
    if (!is_free(branch_cycle, branch_unit)) $fatal(1, "%s: no .S unit for the loop branch", name);
    step_cycle = -1;
    for (int cycle = start; cycle < branch_cycle && step_cycle < 0; cycle++) begin
      if (is_free(cycle, U_S2)) begin
        step_cycle = cycle;
        step_unit  = U_S2;
      end else if (is_free(cycle, U_L2)) begin
        step_cycle = cycle;
        step_unit  = U_L2;
      end
    end
    if (step_cycle < 0) $fatal(1, "%s: no unit for the loop counter", name);

    // Prologue, body and epilogue
    loop_label = {name, "_loop"};
    emit_range(prog, first_cycle, start - 1);
    prog.label(loop_label);
    for (int cycle = start; cycle < start + length; cycle++) begin
      for (int u = 0; u < 8; u++) begin
        if (!is_free(cycle, u)) prog.add(words[8*cycle+u]);
        else if (cycle == step_cycle && u == step_unit)
          prog.add(rk(OPC_SUBK, u, 1, counter, counter));
        else if (cycle == branch_cycle && u == branch_unit)
          prog.add_b(u, loop_label, counter_cond(counter));
      end
      if (prog.open_words.size() == 0) prog.add(nop(1));
      void'(prog.endp());
    end
    emit_range(prog, start + count * length, last_cycle);
    return last_cycle - first_cycle + 1;
  endfunction

  function int counter_cond(int counter);
    case (counter)
      0: return C_B0;
      1: return C_B1;
      2: return C_B2;
      default: $fatal(1, "%s: B%0d cannot be a predicate", name, counter);
    endcase
    return C_NONE;
  endfunction
endclass

// Common part of the kernel tests: data files, marks and the figure check
class fdsp_kernel_test extends fdsp_test;
  string kernel;
  string unit_name;
  real required;
  real work;
  string directory;
  int loop_start, loop_count, kernel_cycles;

  // Loop counter, B2
  localparam int R_LOOP_COUNT = 2;

  // Added to every data address, and to the addresses of the first, second and third array. A
  // testbench with another memory map moves the data before the test is built.
  static bit [31:0] data_base = 32'h0;
  static bit [31:0] array_offset[3] = '{32'h0, 32'h0, 32'h0};

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    fetch_profile = WAIT_ZERO;
    data_profile  = WAIT_ZERO;
    if (!$value$plusargs("KERNEL_DIR=%s", directory)) directory = "dv/tests/cases/kernels";
  endfunction

  // Read the hexadecimal fields of a generated file, skipping comment lines
  function void read_hex(string file_name, ref bit [31:0] values[$]);
    int fd, count, fields;
    string line, path;
    bit [31:0] first_field, second_field;
    path = {directory, "/", file_name};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s (set +KERNEL_DIR)", name, path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      fields = 1;
      for (int i = 1; i < line.len(); i++) if (line[i] == " " && line[i-1] != " ") fields = 2;
      if (fields == 2) count = $sscanf(line, "%h %h", first_field, second_field);
      else count = $sscanf(line, "%h", first_field);
      if (count != fields) $fatal(1, "%s: cannot read %s line '%s'", name, path, line);
      values.push_back(first_field);
      if (fields == 2) values.push_back(second_field);
    end
    $fclose(fd);
    $display("[%s] read %0d values from %s", name, values.size(), file_name);
  endfunction

  // Start mark from B0, which holds MARK_ADDR, in the packet before the kernel
  function void start_mark();
    mark_names.push_back("kernel start");
    mark_names.push_back("kernel end");
    void'(prog.pkt(st(LS_W, AM_CST, U_D2, 0, 0, 0)));
  endfunction

  // End mark in the cycle of the last output store, or the next one with .D2 free,
  // from a register of side B that the kernel no longer reads
  function void end_mark(fdsp_kernel_schedule schedule, int cycle, int register_number);
    int at;
    at = schedule.first_free(cycle, cycle + 8, U_D2);
    schedule.place(schedule.first_free(at - 8, at - 2, U_S2), U_S2, mvk(
                   U_S2, int'(MARK_ADDR[15:0]), register_number));
    schedule.place(schedule.first_free(at - 1, at - 1, U_S2), U_S2, mvkh(
                   U_S2, int'(MARK_ADDR[31:16]), register_number));
    schedule.place(at, U_D2, st(LS_W, AM_CST, U_D2, 0, register_number, register_number));
  endfunction

  // Loop counter first, then the start mark and the kernel
  function void lay_out_with_counter(fdsp_kernel_schedule schedule, int length);
    int start, count;
    fdsp_prog probe;
    // The loop count is known only after the body is found, so find it on a scratch program
    probe = new();
    void'(schedule.emit(probe, length, R_LOOP_COUNT, start, count));
    constant(U_S2, R_LOOP_COUNT, count);
    void'(prog.pkt(nop(4)));
    start_mark();
    lay_out(schedule, length);
  endfunction

  function void lay_out(fdsp_kernel_schedule schedule, int length);
    kernel_cycles = schedule.emit(prog, length, R_LOOP_COUNT, loop_start, loop_count);
    $display(
        "[%s] %0d kernel cycles as scheduled: %0d before the loop, %0d bodies of %0d, %0d after",
        name, kernel_cycles, loop_start - schedule.first_cycle, loop_count, length,
        schedule.last_cycle - (loop_start + loop_count * length) + 1);
    $display("[%s] loop body at %h", name, prog.addr({schedule.name, "_loop"}));
  endfunction

  // Figure between the two marks against the requirement
  virtual function int measure(longint unsigned cycles[$], longint unsigned stalls[$]);
    longint unsigned elapsed, stalled;
    real figure;
    if (cycles.size() != 2) begin
      $error("%s: %0d marks seen, 2 expected", name, cycles.size());
      return 1;
    end
    elapsed = cycles[1] - cycles[0];
    stalled = stalls[1] - stalls[0];
    figure  = work / real'(elapsed);
    $display(
        "[%s] KERNEL %s: %0d cycles from the first kernel packet to the last result, %0d stall cycles",
        name, kernel, elapsed, stalled);
    $display("[%s] KERNEL %s: %.3f %s measured, requirement at least %.3f", name, kernel, figure,
             unit_name, required);
    // The requirement holds with zero-wait memories. With random fetch waits the
    // figure is reported, because the program memory model delivers fewer fetch
    // packets per cycle than a kernel body of full packets needs.
    if (fetch_profile != WAIT_ZERO) begin
      $display(
          "[%s] KERNEL %s: random-wait program memory, figure reported and not held to the requirement",
          name, kernel);
      return 0;
    end
    if (data_profile != WAIT_ZERO) begin
      $display("[%s] KERNEL %s: data memory with waits, figure reported and not held to the requirement",
               name, kernel);
      return 0;
    end
    if (figure < required) begin
      $error("%s: %s reaches %.3f %s, below the requirement of %.3f", name, kernel, figure,
             unit_name, required);
      return 1;
    end
    return 0;
  endfunction
endclass

// 64-tap real FIR with FIRS4A, 1,024 outputs.
// Side A holds taps 0 to 31 and side B taps 32 to 63. Each side runs two
// output groups of four at once, so that every window of eight samples serves
// both groups, and the window walks forward and back on alternate pairs of
// groups so that each step reloads at most one pair.
class fir_kernel_test extends fdsp_kernel_test;
  localparam bit [31:0] C_ADDR = 32'h0000_1000;
  localparam bit [31:0] X_ADDR = 32'h0000_2000;
  localparam bit [31:0] Y_ADDR = 32'h0000_4000;
  localparam int TAPS = 64;
  localparam int OUTPUTS = 1024;
  localparam int SUPER_GROUPS = OUTPUTS / 8;
  localparam int START = 8;

  // Registers of each side
  localparam int R_TEMP = 0;
  localparam int R_IN_A = 2;
  localparam int R_OUT = 3;
  localparam int R_IN_B = 3;
  localparam int R_ACC0 = 4;
  localparam int R_ACC1 = 8;
  localparam int R_WINDOW = 12;
  localparam int R_COEF = 16;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    kernel = "fir";
    unit_name = "MACs per cycle";
    required = 30.0;
    work = real'(TAPS * OUTPUTS);
    max_cycles = 40000;
  endfunction

  // Step c of a super-group: window, group and tap pair
  static function void step_of(bit reversed, int c, output int window, output int group,
                               output int tap);
    int forward_window[16] = '{0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8};
    int forward_group [16] = '{0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1};
    int reverse_window[16] = '{7, 8, 7, 6, 6, 5, 5, 4, 4, 3, 3, 2, 1, 0, 1, 2};
    int reverse_group [16] = '{1, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 0, 0, 0, 1, 1};
    window = reversed ? reverse_window[c] : forward_window[c];
    group = reversed ? reverse_group[c] : forward_group[c];
    tap = window - group;
  endfunction

  virtual function void build();
    bit [31:0] taps[$], samples[$], expected[$];
    fdsp_kernel_schedule schedule;
    int acc[2], swap, held[2][2], pointer[2], last_store;
    int lower[SUPER_GROUPS], upper[SUPER_GROUPS];

    // Data and expected outputs
    read_hex("fir_taps.hex", taps);
    read_hex("fir_x.hex", samples);
    read_hex("fir_y.hex", expected);
    if (taps.size() != TAPS || samples.size() != OUTPUTS + TAPS || expected.size() != OUTPUTS)
      $fatal(1, "%s: data files have the wrong length", name);
    foreach (taps[k]) data.write16(data_base + array_offset[0] + C_ADDR + 2 * k, taps[k][15:0]);
    foreach (samples[m]) data.write16(data_base + array_offset[1] + X_ADDR + 2 * m, samples[m][15:0]);
    for (int n = 0; n < OUTPUTS; n += 4) begin
      expect_memory($sformatf("y[%0d..%0d]", n, n + 3), data_base + array_offset[2] + Y_ADDR + 2 * n, {
                    expected[n+3][15:0], expected[n+2][15:0], expected[n+1][15:0], expected[n][15:0]
                    });
    end

    // Steps, window loads and combines
    schedule = new("fir");
    acc = '{R_ACC0, R_ACC1};
    pointer = '{0, 8};
    foreach (held[side]) held[side] = '{-1, -1};
    for (int q = 0; q < SUPER_GROUPS; q++) begin
      bit reversed = (q % 2) != 0;
      int origin = START + 16 * q;
      bit started[2] = '{0, 0};
      if (reversed) begin
        swap   = acc[0];
        acc[0] = acc[1];
        acc[1] = swap;
      end
      for (int c = 0; c < 16; c++) begin
        int window, group, tap, cycle;
        step_of(reversed, c, window, group, tap);
        cycle = origin + c;
        for (int side = 0; side < 2; side++) begin
          int pair = 2 * q + window + 8 * side;
          int low_slot;
          int mu = side != 0 ? U_M2 : U_M1;
          low_slot = place_window(
              schedule,
              side,
              held[side],
              pointer[side],
              pair,
              cycle,
              q,
              reversed && c == 0 || !reversed && c == 1
          );
          if (!started[group])
            schedule.place(cycle, mu, firs4(
                           mu, R_COEF + 2 * tap, R_WINDOW + 2 * low_slot, acc[group]));
          else
            schedule.place(cycle, mu, firs4a(
                           mu, R_COEF + 2 * tap, R_WINDOW + 2 * low_slot, acc[group]));
        end
        started[group] = 1'b1;
      end
      lower[q] = acc[0];
      upper[q] = acc[1];
    end

    // Combines go in after every load, which has no freedom in its cycle
    for (int q = 0; q < SUPER_GROUPS; q++)
    last_store = combine(schedule, START + 16 * q, lower[q], upper[q]);
    end_mark(schedule, last_store, R_COEF);

    // Program
    prologue();
    constant_pair(R_IN_A, data_base + array_offset[1] + X_ADDR, R_IN_B, data_base + array_offset[1] + X_ADDR + 64);
    constant_pair(R_OUT, data_base + array_offset[2] + Y_ADDR, R_ACC0, data_base + array_offset[0] + C_ADDR + 64);
    constant_pair(R_ACC0, data_base + array_offset[0] + C_ADDR, R_TEMP, MARK_ADDR);
    for (int t = 0; t < 8; t++)
    void'(prog.pkt(
        ld(
            LS_DW, AM_CST, U_D1, t, R_ACC0, R_COEF + 2 * t
        ),
        ld(
            LS_DW, AM_CST, U_D2, t, R_ACC0, R_COEF + 2 * t)
    ));
    lay_out_with_counter(schedule, 64);
    epilogue();
  endfunction

  // Make sure the window quad holds pairs p and p+1 at cycle; returns the slot of p.
  // A pair that is missing is loaded to land exactly in this cycle, so the step
  // before still reads the pair it replaces.
  function int place_window(fdsp_kernel_schedule schedule, int side, ref int held[2],
                            ref int pointer, input int p, input int cycle, input int q,
                            input bit moves_pointer);
    bit have_low, have_high;
    int low_slot;
    have_low  = held[0] == p || held[1] == p;
    have_high = held[0] == p + 1 || held[1] == p + 1;
    if (have_low && have_high) return held[0] == p ? 0 : 1;
    if (!have_low && !have_high) begin
      load_pair(schedule, side, pointer, p, 0, cycle - 1, 0);
      load_pair(schedule, side, pointer, p + 1, 1, cycle, 0);
      held = '{p, p + 1};
      return 0;
    end
    low_slot = have_low ? (held[0] == p ? 0 : 1) : (held[0] == p + 1 ? 1 : 0);
    load_pair(schedule, side, pointer, have_low ? p + 1 : p,
              1 - (have_low ? low_slot : 1 - low_slot), cycle, moves_pointer);
    if (have_low) held[1-low_slot] = p + 1;
    else held[low_slot] = p;
    return low_slot;
  endfunction

  // Load pair p into window slot so that it lands in cycle
  function void load_pair(fdsp_kernel_schedule schedule, int side, ref int pointer, input int p,
                          input int slot, input int cycle, input bit moves_pointer);
    int offset = p - pointer;
    int u = side != 0 ? U_D2 : U_D1;
    if (offset < -16 || offset > 15) $fatal(1, "%s: load offset %0d out of range", name, offset);
    schedule.place(cycle - 5, u, ld(
                   LS_DW,
                   moves_pointer ? AM_CST_PRE : AM_CST,
                   u,
                   offset,
                   side != 0 ? R_IN_B : R_IN_A,
                   R_WINDOW + 2 * slot
                   ));
    if (moves_pointer) pointer = p;
  endfunction

  // Add the two sides, round to 16 bits and store the eight outputs of a super-group.
  // The lower group's sums are readable 17 to 19 cycles after the super-group starts
  // and the upper group's 19 to 21 cycles after, so each side has one pair to work in.
  function int combine(fdsp_kernel_schedule schedule, int origin, int lower, int upper);
    int store;
    schedule.place(origin + 17, U_L1, lane(OPC_ADDV, 32, U_L1, lower + 2, lower + 2, R_TEMP, 1), 1);
    schedule.place(origin + 17, U_L2, lane(OPC_ADDV, 32, U_L2, lower, lower, R_TEMP, 1), 1);
    schedule.place(origin + 18, U_L2, rr(OPC_RSPACK, U_L2, R_TEMP, R_TEMP, R_TEMP, 1), 1);
    schedule.place(origin + 19, U_L1, lane(OPC_ADDV, 32, U_L1, upper, upper, R_TEMP, 1), 1);
    store = schedule.first_free(origin + 20, origin + 21, U_D1, 1);
    schedule.place(store, U_D1, st(LS_DW, AM_CST_POST, U_D1, 1, R_OUT, R_TEMP, 1), 1);
    schedule.place(origin + 21, U_L2, lane(OPC_ADDV, 32, U_L2, upper + 2, upper + 2, R_TEMP, 1), 1);
    schedule.place(origin + 22, U_L1, rr(OPC_RSPACK, U_L1, R_TEMP, R_TEMP, R_TEMP, 1), 1);
    store = schedule.first_free(origin + 23, origin + 33, U_D1);
    schedule.place(store, U_D1, st(LS_DW, AM_CST_POST, U_D1, 1, R_OUT, R_TEMP));
    return store;
  endfunction
endclass

// Complex 16-bit matrix-vector product y = v M with a 4x4 matrix held in registers.
// Side A forms y0 and y1 from blocks M00 and M10, side B forms y2 and y3 from M11
// and M01. Each side loads its own half of v and reads the other half over the
// cross path for the accumulating product.
class matvec_kernel_test extends fdsp_kernel_test;
  localparam bit [31:0] M_ADDR = 32'h0000_1000;
  localparam bit [31:0] V_ADDR = 32'h0000_2000;
  localparam bit [31:0] Y_ADDR = 32'h0000_4000;
  localparam int VECTORS = 256;
  localparam int START = 6;

  // Registers of each side
  localparam int R_VECTOR = 4;
  localparam int R_OUT = 6;
  localparam int R_ACC = 8;
  localparam int R_IN_POINTER = 12;
  localparam int R_OUT_POINTER = 13;
  localparam int R_FIRST_BLOCK = 16;
  localparam int R_SECOND_BLOCK = 20;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    kernel = "matvec";
    unit_name = "% of two complex matrix products per cycle";
    required = 90.0;
    work = 100.0 * 4 * VECTORS / 2;
    max_cycles = 20000;
  endfunction

  virtual function void build();
    bit [31:0] blocks[$], vectors[$], expected[$];
    fdsp_kernel_schedule schedule;
    int last_store;

    // Data and expected outputs
    read_hex("matvec_m.hex", blocks);
    read_hex("matvec_x.hex", vectors);
    read_hex("matvec_y.hex", expected);
    if (blocks.size() != 16 || vectors.size() != 4 * VECTORS || expected.size() != 4 * VECTORS)
      $fatal(1, "%s: data files have the wrong length", name);
    foreach (blocks[i]) data.write32(data_base + array_offset[0] + M_ADDR + 4 * i, blocks[i]);
    foreach (vectors[i]) data.write32(data_base + array_offset[1] + V_ADDR + 4 * i, vectors[i]);
    for (int i = 0; i < 4 * VECTORS; i += 2)
    expect_memory($sformatf("y[%0d][%0d..%0d]", i / 4, i % 4, i % 4 + 1), data_base + array_offset[2] + Y_ADDR + 4 * i, {
                  expected[i+1], expected[i]});

    // Two products per side and vector, then round and store
    schedule = new("matvec");
    for (int n = 0; n < VECTORS; n++) begin
      int origin = START + 2 * n;
      for (int side = 0; side < 2; side++) begin
        int mu = side != 0 ? U_M2 : U_M1;
        int du = side != 0 ? U_D2 : U_D1;
        int lu = side != 0 ? U_L2 : U_L1;
        schedule.place(origin - 5, du, ld(LS_DW, AM_CST_POST, du, 2, R_IN_POINTER, R_VECTOR));
        schedule.place(origin, mu, cmatmpy(mu, R_FIRST_BLOCK, R_VECTOR, R_ACC));
        schedule.place(origin + 1, mu, cmatmpya(mu, R_SECOND_BLOCK, R_VECTOR, R_ACC, 1), 1);
        schedule.place(origin + 5, lu, rr(OPC_RSPACK, lu, R_ACC, R_ACC + 2, R_OUT));
        schedule.place(origin + 6, du, st(LS_DW, AM_CST_POST, du, 2, R_OUT_POINTER, R_OUT));
      end
      last_store = origin + 6;
    end
    end_mark(schedule, last_store, 1);

    // Program
    prologue();
    constant_pair(R_IN_POINTER, data_base + array_offset[1] + V_ADDR, R_IN_POINTER, data_base + array_offset[1] + V_ADDR + 8);
    constant_pair(R_OUT_POINTER, data_base + array_offset[2] + Y_ADDR, R_OUT_POINTER, data_base + array_offset[2] + Y_ADDR + 8);
    constant_pair(R_ACC, data_base + array_offset[0] + M_ADDR, R_ACC, data_base + array_offset[0] + M_ADDR + 32);
    constant_pair(1, 0, 0, MARK_ADDR);
    for (int i = 0; i < 4; i++)
    void'(prog.pkt(
        ld(
            LS_DW, AM_CST, U_D1, i, R_ACC, R_FIRST_BLOCK + 2 * i
        ),
        ld(
            LS_DW, AM_CST, U_D2, i, R_ACC, R_FIRST_BLOCK + 2 * i)
    ));
    lay_out_with_counter(schedule, 32);
    epilogue();
  endfunction
endclass

// Complex binary32 FIR, 32 taps and 256 outputs.
// Each side runs blocks of four outputs, tap by tap: FCMPY on .M, FADD2 on .L to
// form (re, im), FADD2 on .S to add it to the output's pair. Every output has one
// add chain of latency 4, so the sum runs in tap order. Side A takes outputs 8b to
// 8b+3 and side B 8b+4 to 8b+7.
class cfir_kernel_test extends fdsp_kernel_test;
  localparam bit [31:0] H_ADDR = 32'h0000_1000;
  localparam bit [31:0] X_ADDR = 32'h0000_2000;
  localparam bit [31:0] Y_ADDR = 32'h0000_4000;
  localparam int TAPS = 32;
  localparam int OUTPUTS = 256;
  localparam int BLOCKS = OUTPUTS / 8;
  localparam int SAMPLES_PER_BLOCK = TAPS + 3;
  localparam int START = 12;

  // One empty cycle per block, so that the first form of a block lands one cycle
  // after the last sum of the block before has been stored
  localparam int BLOCK_CYCLES = 4 * TAPS + 1;

  // Registers of each side
  localparam int R_H_POINTER = 4;
  localparam int R_X_POINTER = 5;
  localparam int R_OUT_POINTER = 6;
  localparam int R_BACK = 7;
  localparam int R_PRODUCT = 8;
  localparam int R_ACC = 12;
  localparam int R_FORM = 20;
  localparam int R_X = 22;
  localparam int R_H0 = 30;
  localparam int R_H1 = 0;

  // Circular addressing of A4 and B4 with BK0 = 7, a block of 256 bytes for the taps
  localparam bit [31:0] AMR_TAPS = 32'h0007_0101;

  int last_load[2][2];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    kernel = "cfir";
    unit_name = "multiplies per cycle";
    required = 7.5;
    work = real'(4 * TAPS * OUTPUTS);
    max_cycles = 30000;
  endfunction

  // Cycle of the first and last use of sample i of a block, counted from its start
  static function int first_use(int i);
    int k = i > 3 ? i - 3 : 0;
    return 4 * k + (i - k);
  endfunction

  static function int last_use(int i);
    int k = i < TAPS - 1 ? i : TAPS - 1;
    return 4 * k + (i - k);
  endfunction

  // Place a load in the first free cycle after the stream's previous load
  function void place_load(fdsp_kernel_schedule schedule, int side, int stream, int land_lo,
                           int land_hi, word_t w);
    int u = side != 0 ? U_D2 : U_D1;
    for (int land = land_lo; land <= land_hi; land++) begin
      if (land - 5 > last_load[side][stream] && schedule.is_free(land - 5, u)) begin
        schedule.place(land - 5, u, w);
        last_load[side][stream] = land - 5;
        return;
      end
    end
    $fatal(1, "%s: no cycle for a load landing from %0d to %0d", name, land_lo, land_hi);
  endfunction

  virtual function void build();
    bit [31:0] taps[$], samples[$], expected[$];
    fdsp_kernel_schedule schedule;
    int last_store;

    // Data and expected outputs
    read_hex("cfir_h.hex", taps);
    read_hex("cfir_x.hex", samples);
    read_hex("cfir_y.hex", expected);
    if (taps.size() != 2 * TAPS || samples.size() != 2 * (OUTPUTS + TAPS) ||
        expected.size() != 2 * OUTPUTS)
      $fatal(1, "%s: data files have the wrong length", name);
    foreach (taps[i]) data.write32(data_base + array_offset[0] + H_ADDR + 4 * i, taps[i]);
    foreach (samples[i]) data.write32(data_base + array_offset[1] + X_ADDR + 4 * i, samples[i]);
    for (int n = 0; n < OUTPUTS; n++)
    expect_memory($sformatf("y[%0d]", n), data_base + array_offset[2] + Y_ADDR + 8 * n, {expected[2*n+1], expected[2*n]});

    // Stores first: each sum is stored in the cycle it lands
    schedule = new("cfir");
    for (int b = 0; b < BLOCKS; b++) begin
      int origin = START + BLOCK_CYCLES * b;
      for (int side = 0; side < 2; side++) begin
        int du = side != 0 ? U_D2 : U_D1;
        for (int j = 0; j < 4; j++)
        schedule.place(origin + 4 * TAPS + 8 + j, du, st(
                       LS_DW, AM_CST_POST, du, j == 3 ? 5 : 1, R_OUT_POINTER, R_ACC + 2 * j));
      end
      last_store = origin + 4 * TAPS + 11;
    end

    // Tap loads, which have the narrower windows, then sample loads
    last_load = '{'{-1000, -1000}, '{-1000, -1000}};
    for (int b = 0; b < BLOCKS; b++) begin
      int origin = START + BLOCK_CYCLES * b;
      for (int side = 0; side < 2; side++) begin
        int du = side != 0 ? U_D2 : U_D1;
        for (int k = 0; k < TAPS; k++)
        place_load(schedule, side, 1, origin + 4 * (k - 2) + 4 - (k < 2 ? 1 : 0), origin + 4 * k,
                   ld(LS_DW, AM_CST_POST, du, 1, R_H_POINTER, (k % 2) != 0 ? R_H1 : R_H0));
      end
    end
    for (int b = 0; b < BLOCKS; b++) begin
      int origin = START + BLOCK_CYCLES * b;
      for (int side = 0; side < 2; side++) begin
        int du = side != 0 ? U_D2 : U_D1;
        for (int i = 0; i < SAMPLES_PER_BLOCK; i++) begin
          int previous, slot_mate;
          slot_mate = i + 4 * ((SAMPLES_PER_BLOCK - 1 - i) / 4);
          previous  = i >= 4 ? last_use(i - 4) : last_use(slot_mate) - BLOCK_CYCLES;
          place_load(schedule, side, 0, origin + previous + 1, origin + first_use(i), ld(
                     LS_DW,
                     i == 0 ? AM_REG_PRE : AM_CST_PRE,
                     du,
                     i == 0 ? R_BACK : 1,
                     R_X_POINTER,
                     R_X + 2 * (i % 4)
                     ));
        end
      end
    end

    // Products, forms and adds
    for (int b = 0; b < BLOCKS; b++) begin
      int origin = START + BLOCK_CYCLES * b;
      for (int side = 0; side < 2; side++) begin
        int mu = side != 0 ? U_M2 : U_M1;
        int lu = side != 0 ? U_L2 : U_L1;
        int su = side != 0 ? U_S2 : U_S1;
        for (int k = 0; k < TAPS; k++) begin
          for (int j = 0; j < 4; j++) begin
            int cycle = origin + 4 * k + j;
            schedule.place(cycle, mu, fcmpy(
                           mu, (k % 2) != 0 ? R_H1 : R_H0, R_X + 2 * ((k + j) % 4), R_PRODUCT));
            schedule.place(cycle + 4, lu, fadd2(
                           lu, R_PRODUCT, R_PRODUCT + 2, k == 0 ? R_ACC + 2 * j : R_FORM));
            if (k != 0)
              schedule.place(cycle + 8, su, fadd2(su, R_ACC + 2 * j, R_FORM, R_ACC + 2 * j));
          end
        end
      end
    end
    end_mark(schedule, last_store, 1);

    // Program
    prologue();
    constant_pair(R_H_POINTER, data_base + array_offset[0] + H_ADDR, R_H_POINTER, data_base + array_offset[0] + H_ADDR);
    constant_pair(R_X_POINTER, data_base + array_offset[1] + X_ADDR + 8 * 26, R_X_POINTER, data_base + array_offset[1] + X_ADDR + 8 * 30);
    constant_pair(R_OUT_POINTER, data_base + array_offset[2] + Y_ADDR, R_OUT_POINTER, data_base + array_offset[2] + Y_ADDR + 32);
    constant_pair(R_BACK, -26, R_BACK, -26);
    constant_pair(1, 0, 0, MARK_ADDR);
    constant(U_S2, 2, AMR_TAPS);
    void'(prog.pkt(mvc_to(U_S2, CTL_AMR, 2)));
    lay_out_with_counter(schedule, BLOCK_CYCLES);
    epilogue();
  endfunction
endclass
