// .M instructions at the cluster ports

// Register loads and result stores shared by the .M tests
class m_test extends fdsp_test;
  localparam int IN_BASE = 22;
  localparam int OUT_BASE = 23;
  localparam bit [31:0] IN_ADDR[2] = '{32'h0000_4000, 32'h0000_5000};
  localparam bit [31:0] OUT_ADDR[2] = '{32'h0000_8000, 32'h0000_A000};
  bit [31:0] in_next [2];
  bit [31:0] out_next[2];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    in_next  = IN_ADDR;
    out_next = OUT_ADDR;
  endfunction

  function int m_unit(int side);
    return side == 0 ? U_M1 : U_M2;
  endfunction

  function int d_unit(int side);
    return side == 0 ? U_D1 : U_D2;
  endfunction

  function int l_unit(int side);
    return side == 0 ? U_L1 : U_L2;
  endfunction

  function int s_unit(int side);
    return side == 0 ? U_S1 : U_S2;
  endfunction

  // Point the load and store base registers of both sides at their areas
  function void set_bases();
    constant_pair(IN_BASE, IN_ADDR[0], IN_BASE, IN_ADDR[1]);
    constant_pair(OUT_BASE, OUT_ADDR[0], OUT_BASE, OUT_ADDR[1]);
  endfunction

  // A load of the next input doubleword of a side into a pair; the caller places it
  function word_t load_next(int side, int first, bit [63:0] value);
    data.write64(in_next[side], value);
    in_next[side] += 8;
    return ld(LS_DW, AM_CST_POST, d_unit(side), 1, IN_BASE, first);
  endfunction

  // Load count registers from first, one pair per packet, and let them land
  function void fill(int side, int first, int count, bit [127:0] value);
    for (int pair = 0; pair < count / 2; pair++)
    void'(prog.pkt(load_next(side, first + 2 * pair, value[64*pair+:64])));
    void'(prog.pkt(nop(5)));
  endfunction

  // Store count registers from first (1, 2 or 4) and expect their value
  function void store_expect(string what, int side, int first, int count, bit [127:0] value);
    if (count == 1) begin
      void'(prog.pkt(st(LS_W, AM_CST_POST, d_unit(side), 2, OUT_BASE, first)));
      expect_word($sformatf("%s, %s%0d", what, side ? "B" : "A", first), out_next[side],
                  value[31:0]);
      out_next[side] += 8;
      return;
    end
    for (int pair = 0; pair < count / 2; pair++) begin
      void'(prog.pkt(st(LS_DW, AM_CST_POST, d_unit(side), 1, OUT_BASE, first + 2 * pair)));
      expect_memory($sformatf(
                    "%s, %s%0d:%s%0d",
                    what,
                    side ? "B" : "A",
                    first + 2 * pair + 1,
                    side ? "B" : "A",
                    first + 2 * pair
                    ), out_next[side], value[64*pair+:64]);
      out_next[side] += 8;
    end
  endfunction

  // Set LMR to the lane mode with a clear flag, from register 1 of side A
  function void set_lane_mode(bit saturate);
    constant(U_S1, 1, 32'(saturate));
    void'(prog.pkt(mvc_to(U_S1, CTL_LMR, 1)));
  endfunction

  // Store LMR through side A and expect SAT and SATF
  function void expect_lmr(string what, bit saturate, bit satf);
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 1)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, OUT_BASE, 1)));
    expect_word({what, ", LMR"}, out_next[0], {30'd0, satf, saturate});
    out_next[0] += 8;
  endfunction

  // Signed 16-bit lane of a value
  function longint lane16(bit [127:0] value, int index);
    return longint'(signed'(value[16*index+:16]));
  endfunction

  function longint lane32(bit [127:0] value, int index);
    return longint'(signed'(value[32*index+:32]));
  endfunction

  // Add to an accumulator lane: clamp when saturating, wrap otherwise
  function longint accumulate(longint acc, longint term, bit saturate, ref bit satf);
    longint total;
    total = acc + term;
    if (saturate && total > 64'sh7FFF_FFFF) begin
      satf = 1;
      return 64'sh7FFF_FFFF;
    end
    if (saturate && total < -64'sh8000_0000) begin
      satf = 1;
      return -64'sh8000_0000;
    end
    return longint'(signed'(total[31:0]));
  endfunction

  // Random 16-bit lanes, some of them at the edges
  function bit [127:0] random_lanes();
    bit [127:0] value;
    bit [ 15:0] edges [4] = '{16'h8000, 16'h7FFF, 16'hFFFF, 16'h0000};
    for (int index = 0; index < 8; index++)
    value[16*index+:16] = rng.chance(25) ? edges[rng.range(0, 3)] : 16'(rng.next());
    return value;
  endfunction
endclass

// Table II mult16 rows as MPYU4 on both sides, with src2 over the cross path every other time
class mult16_table2_test extends m_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  `include "fixtures/mult16_table2.svh"

  virtual function void build();
    bit [31:0] first[$];
    bit [31:0] second[$];
    bit [63:0] product[$];
    int count = 0;
    mult16_table2_rows(first, second, product);
    prologue();
    set_bases();
    for (int saturate = 0; saturate < 2; saturate++) begin
      set_lane_mode(saturate);
      foreach (first[row]) begin
        for (int side = 0; side < 2; side++) begin
          bit over_cross = (count % 2) == 1;
          fill(side, 4, 2, 128'(first[row]));
          fill(side ^ over_cross, 6, 2, 128'(second[row]));
          void'(prog.pkt(mpyu4(m_unit(side), 4, 6, 8, over_cross)));
          void'(prog.pkt(nop(3)));
          store_expect($sformatf("mode %0d row %0d side %0d", saturate, row, side), side, 8, 4, {
                       64'd0, product[row]});
          count++;
        end
      end
      void'(prog.pkt(nop(5)));
      expect_lmr($sformatf("mode %0d", saturate), saturate, 0);
    end
    $display("[%s] %0d Table II products", name, count);
    epilogue();
  endfunction
endclass

// CMPYR4 of -32768 parts in both lane modes
class cmpyr4_min_test extends m_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    // Lanes: (-32768, 0)(-32768, 0), (-32768, -32768) squared, (-32768j) squared, (-32768)(-32768j)
    bit [127:0] first = 128'h0000_8000_8000_0000_8000_8000_0000_8000;
    bit [127:0] second = 128'h8000_0000_8000_0000_8000_8000_0000_8000;
    bit [127:0] saturated = 128'h7FFF_0000_0000_8000_7FFF_0000_0000_7FFF;
    bit [127:0] wrapped = 128'h8000_0000_0000_8000_0000_0000_0000_8000;
    prologue();
    set_bases();
    for (int saturate = 1; saturate >= 0; saturate--) begin
      set_lane_mode(saturate);
      for (int side = 0; side < 2; side++) begin
        fill(side, 4, 4, first);
        fill(side, 8, 4, second);
        void'(prog.pkt(cmpyr4(m_unit(side), 4, 8, 12)));
        void'(prog.pkt(nop(3)));
        store_expect($sformatf("CMPYR4 mode %0d side %0d", saturate, side), side, 12, 4,
                     saturate ? saturated : wrapped);
      end
      expect_lmr($sformatf("CMPYR4 mode %0d", saturate), saturate, saturate);
    end
    epilogue();
  endfunction
endclass

// DOTP4A, FIRS4A and CMATMPYA chains of four issued in consecutive cycles
class m_acc_chain_test extends m_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function void dotp_chain(int side, bit saturate, ref bit satf);
    bit [127:0] acc = random_lanes();
    bit [127:0] quads[4];
    int first_of[4] = '{0, 4, 8, 16};
    int src1_of[4] = '{0, 1, 0, 1};
    int src2_of[4] = '{2, 3, 3, 2};
    longint lanes[4];
    bit [127:0] expected;
    foreach (quads[index]) quads[index] = random_lanes();
    fill(side, 12, 4, acc);
    foreach (quads[index]) fill(side, first_of[index], 4, quads[index]);
    for (int lane = 0; lane < 4; lane++) lanes[lane] = lane32(acc, lane);
    for (int step = 0; step < 4; step++) begin
      void'(prog.pkt(dotp4a(m_unit(side), first_of[src1_of[step]], first_of[src2_of[step]], 12)));
      for (int lane = 0; lane < 4; lane++) begin
        longint term = 0;
        for (int half = 0; half < 2; half++)
        term += lane16(
            quads[src1_of[step]], 2 * lane + half
        ) * lane16(
            quads[src2_of[step]], 2 * lane + half
        );
        lanes[lane] = accumulate(lanes[lane], term, saturate, satf);
      end
    end
    void'(prog.pkt(nop(3)));
    for (int lane = 0; lane < 4; lane++) expected[32*lane+:32] = 32'(lanes[lane]);
    store_expect($sformatf("DOTP4A chain mode %0d side %0d", saturate, side), side, 12, 4,
                 expected);
  endfunction

  // The window slides by one pair per step while the other pair is reloaded
  function void firs_chain(int side, bit saturate, ref bit satf);
    bit [127:0] acc = random_lanes();
    bit [127:0] coefficients[2];
    bit [127:0] samples_low = random_lanes();
    bit [127:0] samples_high = random_lanes();
    bit [15:0] samples[20];
    longint lanes[4];
    bit [127:0] expected;
    foreach (coefficients[index]) coefficients[index] = random_lanes();
    for (int index = 0; index < 8; index++) samples[index] = samples_low[16*index+:16];
    for (int index = 0; index < 8; index++) samples[8+index] = samples_high[16*index+:16];
    for (int index = 16; index < 20; index++) samples[index] = 16'(rng.next());
    fill(side, 12, 4, acc);
    fill(side, 0, 4, coefficients[0]);
    fill(side, 4, 4, coefficients[1]);
    fill(side, 8, 4, samples_low);

    // Reloads land in the cycles of steps 1, 2 and 3
    void'(prog.pkt(load_next(side, 8, samples_high[63:0])));
    void'(prog.pkt(load_next(side, 10, samples_high[127:64])));
    void'(prog.pkt(load_next(side, 8, {samples[19], samples[18], samples[17], samples[16]})));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(firs4a(m_unit(side), 0, 8, 12)));
    void'(prog.pkt(firs4a(m_unit(side), 2, 10, 12)));
    void'(prog.pkt(firs4a(m_unit(side), 4, 8, 12)));
    void'(prog.pkt(firs4a(m_unit(side), 6, 10, 12)));
    void'(prog.pkt(nop(3)));

    for (int lane = 0; lane < 4; lane++) lanes[lane] = lane32(acc, lane);
    for (int step = 0; step < 4; step++) begin
      for (int lane = 0; lane < 4; lane++) begin
        longint term = 0;
        for (int tap = 0; tap < 4; tap++)
        term += lane16(
            coefficients[step/2], 4 * (step % 2) + tap
        ) * longint'(signed'(samples[4*step+lane+tap]));
        lanes[lane] = accumulate(lanes[lane], term, saturate, satf);
      end
    end
    for (int lane = 0; lane < 4; lane++) expected[32*lane+:32] = 32'(lanes[lane]);
    store_expect($sformatf("FIRS4A chain mode %0d side %0d", saturate, side), side, 12, 4,
                 expected);
  endfunction

  // Step 1 takes its vector over the cross path
  function void cmatmpy_chain(int side, bit saturate, ref bit satf);
    bit [127:0] acc = random_lanes();
    bit [127:0] matrices[4];
    int matrix_of[4] = '{0, 16, 24, 28};
    bit [127:0] vectors;
    bit [127:0] cross_vector;
    longint lanes[4];
    longint x_re[2], x_im[2], m_re, m_im;
    bit [127:0] vector;
    bit [127:0] expected;
    foreach (matrices[index]) matrices[index] = random_lanes();
    vectors = random_lanes();
    cross_vector = random_lanes();
    fill(side, 12, 4, acc);
    foreach (matrices[index]) fill(side, matrix_of[index], 4, matrices[index]);
    fill(side, 4, 4, vectors);
    fill(1 - side, 6, 2, cross_vector);
    for (int step = 0; step < 4; step++)
    void'(prog.pkt(cmatmpya(m_unit(side), matrix_of[step], step % 2 ? 6 : 4, 12, step == 1)));
    void'(prog.pkt(nop(3)));

    for (int lane = 0; lane < 4; lane++) lanes[lane] = lane32(acc, lane);
    for (int step = 0; step < 4; step++) begin
      if (step == 1) vector = cross_vector;
      else vector = (step == 3) ? vectors >> 64 : vectors;
      for (int row = 0; row < 2; row++) begin
        x_re[row] = lane16(vector, 2 * row);
        x_im[row] = lane16(vector, 2 * row + 1);
      end
      for (int column = 0; column < 2; column++) begin
        longint re = 0;
        longint im = 0;
        for (int row = 0; row < 2; row++) begin
          m_re = lane16(matrices[step], 4 * row + 2 * column);
          m_im = lane16(matrices[step], 4 * row + 2 * column + 1);
          re += x_re[row] * m_re - x_im[row] * m_im;
          im += x_re[row] * m_im + x_im[row] * m_re;
        end
        lanes[2*column]   = accumulate(lanes[2*column], re, saturate, satf);
        lanes[2*column+1] = accumulate(lanes[2*column+1], im, saturate, satf);
      end
    end
    for (int lane = 0; lane < 4; lane++) expected[32*lane+:32] = 32'(lanes[lane]);
    store_expect($sformatf("CMATMPYA chain mode %0d side %0d", saturate, side), side, 12, 4,
                 expected);
  endfunction

  virtual function void build();
    bit satf;
    prologue();
    set_bases();
    for (int saturate = 0; saturate < 2; saturate++) begin
      for (int side = 0; side < 2; side++) begin
        satf = 0;
        set_lane_mode(saturate);
        dotp_chain(side, saturate, satf);
        firs_chain(side, saturate, satf);
        cmatmpy_chain(side, saturate, satf);
        void'(prog.pkt(nop(5)));
        expect_lmr($sformatf("chains mode %0d side %0d", saturate, side), saturate, satf);
      end
    end
    epilogue();
  endfunction
endclass

// A load issued in t and a multiply in t+1 land together in t+5 while a late
// load response stalls that cycle
class m_load_stall_test extends m_test;
  int rounds = 8;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    bit [127:0] operands;
    bit [31:0] old_load, old_product, loaded, slow_addr;
    longint product[4];
    prologue();
    set_bases();
    for (int round = 0; round < rounds; round++) begin
      for (int side = 0; side < 2; side++) begin
        operands = random_lanes();
        old_load = rng.next();
        old_product = rng.next();
        loaded = rng.next();
        slow_addr = SLOW_ADDR + 32'(16 * round + 8 * side);
        data.write32(slow_addr, loaded);
        for (int lane = 0; lane < 4; lane++)
        product[lane] = lane16(operands, lane) * lane16(operands, 4 + lane);
        fill(side, 4, 4, operands);
        constant(s_unit(side), 21, slow_addr);
        constant(s_unit(side), 20, old_load);
        constant(s_unit(side), 12, old_product);

        void'(prog.pkt(ld(LS_W, AM_CST, d_unit(side), 0, 21, 20)));
        void'(prog.pkt(mpy4(m_unit(side), 4, 6, 12)));
        void'(prog.pkt(nop(2)));
        void'(prog.pkt(rr(OPC_ADD, l_unit(side), 20, 12, 24)));
        void'(prog.pkt(rr(OPC_ADD, l_unit(side), 20, 12, 25), rr(OPC_MV, s_unit(side), 0, 15, 26)));
        store_expect($sformatf("round %0d side %0d", round, side), side, 24, 2, {
                     64'd0, loaded + 32'(product[0]), old_load + old_product});
        store_expect($sformatf("round %0d side %0d lane 3", round, side), side, 26, 1,
                     128'(32'(product[3])));
      end
    end
    epilogue();
  endfunction
endclass

// Bypass from the .M write port at distances 1 to 8: own side, cross path,
// predicate, store data and .M operand
class m_bypass_test extends m_test;
  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  function void round(int side);
    int other = 1 - side;
    bit [127:0] operands = random_lanes();
    bit [127:0] old = random_lanes();
    bit [127:0] fresh_value;
    bit [31:0] addend = rng.next();
    bit [31:0] mask = rng.next();
    bit [31:0] seen;
    int taken = 0;
    bit [31:0] base = out_next[side];

    // Lane 1 of the product is a predicate, zero in some rounds
    if (rng.chance(40)) operands[31:16] = 16'h0;
    for (int lane = 0; lane < 4; lane++)
    fresh_value[32*lane+:32] = 32'(lane16(operands, lane) * lane16(operands, 4 + lane));
    fill(side, 4, 4, operands);
    fill(side, 0, 4, old);
    if (side == 0) begin
      constant_pair(8, addend, 8, mask);
      constant_pair(9, 32'h0, 9, 32'h0);
    end else begin
      constant_pair(8, mask, 8, addend);
      constant_pair(9, 32'h0, 9, 32'h0);
    end
    out_next[side] += 32;

    void'(prog.pkt(mpy4(m_unit(side), 4, 6, 0)));
    for (int distance = 1; distance <= 8; distance++) begin
      prog.add(rr(OPC_ADD, l_unit(side), 8, 3, 10 + distance));
      prog.add(rr(OPC_XOR, l_unit(other), 8, 2, 10 + distance, 1'b1));
      prog.add(rk(OPC_ADDK, s_unit(side), 1, 9, 9, 1'b0, side == 0 ? C_A1 : C_B1));
      prog.add(st(LS_W, AM_CST_POST, d_unit(side), 1, OUT_BASE, 0));
      prog.add(mpy4(m_unit(side), 0, 0, 24));
      void'(prog.endp());
      seen = distance >= 4 ? fresh_value[31:0] : old[31:0];
      expect_word($sformatf("side %0d distance %0d store data", side, distance),
                  base + 4 * (distance - 1), seen);
      if ((distance >= 4 ? fresh_value[63:32] : old[63:32]) != 0) taken++;
    end
    void'(prog.pkt(nop(5)));

    // Sums, cross-path values and the predicate count
    for (int distance = 1; distance <= 8; distance++) begin
      store_expect($sformatf("side %0d distance %0d own side", side, distance), side, 10 + distance,
                   1, 128'(addend + (distance >= 4 ? fresh_value[127:96] : old[127:96])));
      store_expect($sformatf("side %0d distance %0d cross path", side, distance), other,
                   10 + distance, 1,
                   128'(mask ^ (distance >= 4 ? fresh_value[95:64] : old[95:64])));
    end
    store_expect($sformatf("side %0d predicate count", side), side, 9, 1, 128'(taken));
  endfunction

  virtual function void build();
    prologue();
    set_bases();
    for (int repeat_count = 0; repeat_count < 3; repeat_count++)
    for (int side = 0; side < 2; side++) round(side);
    epilogue();
  endfunction
endclass

// Latency-1 writes into the quad of an accumulating instruction, next to legal cases
class m_acc_collision_test extends m_test;
  int legal_cases = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  // The accumulating instruction, gap NOP packets, then the packet under test
  function void accumulate_case(word_t accumulating, int gap, word_t w0, word_t w1 = NO_INSTR,
                                int cause = -1);
    bit [31:0] addr;
    void'(prog.pkt(accumulating));
    for (int slot = 0; slot < gap; slot++) void'(prog.pkt(nop(1)));
    addr = prog.pkt(w0, w1);
    if (cause >= 0) expect_exception(addr, w1 == NO_INSTR ? 4 : 8, cause);
    else legal_cases++;
    void'(prog.pkt(nop(5)));
  endfunction

  virtual function void build();
    prologue();
    set_bases();
    fill(0, 4, 4, random_lanes());
    fill(0, 16, 4, random_lanes());
    fill(1, 4, 4, random_lanes());
    fill(1, 8, 4, random_lanes());
    constant_pair(1, 32'h1, 1, 32'h1);

    // Collisions with the accumulator read
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 0, rr(OPC_ADD, U_L1, 1, 1, 13), NO_INSTR,
                    CAUSE_COLLISION);
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 1, mvk(U_S1, 3, 15), NO_INSTR, CAUSE_COLLISION);
    accumulate_case(firs4a(U_M2, 4, 8, 12), 0, ld(LS_W, AM_CST_POST, U_D2, 1, 14, 20), NO_INSTR,
                    CAUSE_COLLISION);
    accumulate_case(cmatmpya(U_M1, 16, 4, 12), 1, lane(OPC_ADDV, 16, U_L1, 4, 4, 12), NO_INSTR,
                    CAUSE_COLLISION);
    accumulate_case(cmatmpya(U_M2, 4, 8, 12), 0, rk(OPC_DADDK, U_D2, 1, 15, 15), rr(
                    OPC_ADD, U_L1, 1, 1, 20), CAUSE_COLLISION);

    // Landing with the result is an ordinary collision
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 2, rr(OPC_ADD, U_L1, 1, 1, 12), NO_INSTR,
                    CAUSE_COLLISION);

    // Legal neighbours
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 3, rr(OPC_ADD, U_L1, 1, 1, 12));
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 0, rr(OPC_ADD, U_L1, 1, 1, 13, 1'b0, C_NA1));
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 0, ld(LS_W, AM_CST, U_D1, 0, IN_BASE, 13));
    accumulate_case(dotp4a(U_M1, 4, 4, 12), 1, rr(OPC_ADD, U_L2, 1, 1, 13));
    accumulate_case(firs4a(U_M2, 4, 8, 12), 0, rr(OPC_ADD, U_L2, 1, 1, 16));
    accumulate_case(cmatmpya(U_M1, 16, 4, 12), 0, cmatmpya(U_M1, 16, 4, 12));

    // Undefined .M encodings
    accumulate_case(nop(1), 0, dotp4(U_M1, 4, 8, 12, 1'b1), NO_INSTR, CAUSE_UNDEFINED);
    accumulate_case(nop(1), 0, mpy4(U_M2, 5, 6, 12), NO_INSTR, CAUSE_UNDEFINED);
    accumulate_case(nop(1), 0, mpyr8(U_M1, 4, 4, 14), NO_INSTR, CAUSE_UNDEFINED);
    $display("[%s] %0d illegal and %0d legal packets", name, expected_efr.size(), legal_cases);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

// The random legal generator with .M instructions
class random_legal_m_test extends fdsp_test;
  int packets = 400;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    generator = new(rng, prog, "legal_m");
    generator.use_m = 1;
    prologue();
    generator.setup(this);
    for (int index = 0; index < packets; index++) generator.packet();
    generator.drain();
    $display("[%s] %0d packets, %0d instructions, %0d of them .M", name, packets,
             generator.instruction_count, generator.m_count);
    epilogue();
  endfunction
endclass

// FIRS4 and FIRS4A with x = 1 are undefined, between legal packets that use the cross path
class firs4_cross_test extends m_test;
  int legal_m_packets = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  function word_t firs(bit accumulating, int side, int src2, bit x);
    if (accumulating) return firs4a(m_unit(side), 4, src2, 12, x);
    return firs4(m_unit(side), 4, src2, 12, x);
  endfunction

  // One illegal packet with a legal cross-path MPY4 ahead and the legal form behind
  function void firs_case(int side, bit accumulating, bit upper);
    int other = 1 - side;
    string what = $sformatf("%s side %0d pair %0d", accumulating ? "FIRS4A" : "FIRS4", side, upper);
    bit [127:0] coefficients = random_lanes();
    bit [127:0] window = random_lanes();
    bit [127:0] cross_window = random_lanes();
    bit [127:0] old = random_lanes();
    bit [31:0] marker = rng.next();
    bit [127:0] product;
    bit [127:0] expected;
    bit [31:0] addr;
    longint sum;
    bit satf;

    // Operands on both sides, old destination and an ADD target
    fill(side, 4, 2, coefficients);
    fill(side, 8, 4, window);
    fill(other, 8, 4, cross_window);
    fill(side, 12, 4, old);
    constant(s_unit(side), 20, marker);

    // Legal cross-path MPY4, then the illegal packet with an ADD that must be annulled
    void'(prog.pkt(mpy4(m_unit(side), 4, upper ? 10 : 8, 16, 1'b1)));
    addr = prog.pkt(firs(accumulating, side, upper ? 10 : 8, 1'b1),
                    rr(OPC_ADD, l_unit(side), 4, 5, 20));
    expect_exception(addr, 8, CAUSE_UNDEFINED);

    // Nothing of the illegal packet lands
    store_expect({what, " destination kept"}, side, 12, 4, old);
    store_expect({what, " ADD annulled"}, side, 20, 1, 128'(marker));

    // The same instruction on the own side's window runs
    void'(prog.pkt(firs(accumulating, side, upper ? 10 : 8, 1'b0)));
    void'(prog.pkt(nop(3)));
    legal_m_packets++;
    for (int lane = 0; lane < 4; lane++) begin
      sum = 0;
      for (int tap = 0; tap < 4; tap++)
      sum += lane16(coefficients, tap) * lane16(window, (4 * upper + lane + tap) % 8);
      if (accumulating) sum = accumulate(lane32(old, lane), sum, 1'b0, satf);
      expected[32*lane+:32] = 32'(sum);
    end
    store_expect({what, " without x"}, side, 12, 4, expected);

    // The MPY4 ahead of the illegal packet landed
    product = 0;
    for (int lane = 0; lane < 4; lane++)
    product[32*lane+:32] = 32'(lane16(coefficients, lane) * lane16(cross_window, 4 * upper + lane));
    store_expect({what, " MPY4 over the cross path"}, side, 16, 4, product);
    legal_m_packets++;
  endfunction

  virtual function void build();
    prologue();
    set_bases();
    set_lane_mode(0);
    for (int side = 0; side < 2; side++)
    for (int accumulating = 0; accumulating < 2; accumulating++)
    for (int upper = 0; upper < 2; upper++) firs_case(side, accumulating, upper);
    void'(prog.pkt(nop(5)));
    expect_lmr("FIR cases", 0, 0);
    $display("[%s] %0d illegal and %0d legal .M packets", name, expected_efr.size(),
             legal_m_packets);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass
