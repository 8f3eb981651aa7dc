// Circular addressing and AMR through the cluster

// Byte arithmetic of a circular access, kept apart from the model
class circular_math;
  static function int block_bytes(int field);
    return 1 << ((field < 2 ? 2 : field) + 1);
  endfunction

  // Byte k of an access at address in a block of size bytes
  static function bit [31:0] byte_address(bit [31:0] address, int size, int k);
    return (address & ~32'(size - 1)) | ((address + 32'(k)) & 32'(size - 1));
  endfunction

  static function bit [63:0] load(fdsp_image image, bit [31:0] address, int size, int bytes);
    bit [63:0] value = 0;
    for (int k = 0; k < bytes; k++) value[8*k+:8] = image.read8(byte_address(address, size, k));
    return value;
  endfunction
endclass

// Non-aligned loads and stores that straddle the block end, in blocks of 8 to
// 128 bytes on both sides and both block sizes
class circular_straddle_test extends fdsp_test;
  localparam bit [31:0] LOAD_AREA = 32'h0000_4000;
  localparam bit [31:0] STORE_AREA = 32'h0000_6000;
  localparam bit [31:0] OUT_ADDR = 32'h0001_2000;
  localparam int ROUNDS = 8;
  bit [7:0] stored[bit [31:0]];
  bit [31:0] out_next[2];

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Store a word or pair to the side's output area and expect value there
  function void output_value(int side, int register_number, bit pair, string what,
                             bit [63:0] value);
    int d_unit = side == 0 ? U_D1 : U_D2;
    void'(prog.pkt(
        st(pair ? LS_DW : LS_W, AM_CST_POST, d_unit, pair ? 1 : 2, 21, register_number)
    ));
    if (pair) expect_memory(what, out_next[side], value);
    else expect_word(what, out_next[side], value[31:0]);
    out_next[side] += 8;
  endfunction

  function void round(int index, int side, bit [31:0] amr_value);
    int s_unit = side == 0 ? U_S1 : U_S2;
    int d_unit = side == 0 ? U_D1 : U_D2;
    int slot = rng.range(0, 3);
    int base = 4 + slot;
    int mode = (amr_value >> (8 * side + 2 * slot)) & 3;
    int field = mode == 1 ? amr_value[20:16] : amr_value[25:21];
    int size = circular_math::block_bytes(field);
    bit [31:0] block = LOAD_AREA + 32'h100 * (2 * index + side);
    bit [31:0] address = block + 32'(size - rng.range(1, 7));
    bit [31:0] after_post;
    bit [31:0] store_address;
    bit [63:0] pair_value;
    string label = $sformatf(
        "round %0d side %s A%0d block %0d", index, side ? "B" : "A", base, size
    );

    // LDNDW across the block end, LDNW with post-increment, LDNW from the new base
    constant(s_unit, base, address);
    void'(prog.pkt(ld(LS_NDW, AM_CST, d_unit, 0, base, 8)));
    void'(prog.pkt(ld(LS_NW, AM_CST_POST, d_unit, 1, base, 10)));
    void'(prog.pkt(ld(LS_NW, AM_CST, d_unit, 0, base, 11)));
    void'(prog.pkt(nop(5)));
    pair_value = circular_math::load(data, address, size, 8);
    after_post = circular_math::byte_address(address, size, 4);
    output_value(side, 8, 1'b1, {label, " LDNDW"}, pair_value);
    output_value(side, 10, 1'b0, {label, " LDNW post-increment"}, circular_math::load(
                 data, address, size, 4));
    output_value(side, 11, 1'b0, {label, " LDNW from the wrapped base"}, circular_math::load(
                 data, after_post, size, 4));
    output_value(side, base, 1'b0, {label, " base after post-increment"}, 64'(after_post));

    // STNDW of the loaded pair across the block end of the store area
    store_address = STORE_AREA + 32'h100 * (2 * index + side) + 32'(size - rng.range(1, 7));
    constant(s_unit, base, store_address);
    void'(prog.pkt(st(LS_NDW, AM_CST, d_unit, 0, base, 8)));
    for (int k = 0; k < 8; k++)
    stored[circular_math::byte_address(store_address, size, k)] = pair_value[8*k+:8];
  endfunction

  virtual function void build();
    int fields[ROUNDS] = '{0, 1, 2, 3, 4, 5, 6, 2};
    bit [31:0] amr_value;
    bit [63:0] expected;
    bit [63:0] mask;
    bit [31:0] doubleword;
    bit seen[bit [31:0]];
    for (int index = 0; index < 1024; index++) data.write32(LOAD_AREA + 4 * index, rng.next());
    out_next = '{OUT_ADDR, OUT_ADDR + 32'h1000};

    prologue();
    constant_pair(21, OUT_ADDR, 21, OUT_ADDR + 32'h1000);
    for (int index = 0; index < ROUNDS; index++) begin
      // Every base register circular, on BK0 or BK1; the two fields differ
      amr_value = 0;
      for (int register_index = 0; register_index < 8; register_index++)
      amr_value[2*register_index+:2] = 2'(rng.range(1, 2));
      amr_value[20:16] = 5'(fields[index]);
      amr_value[25:21] = 5'(fields[(index+3)%ROUNDS]);
      constant(U_S1, 1, amr_value);
      void'(prog.pkt(mvc_to(U_S1, CTL_AMR, 1)));
      round(index, 0, amr_value);
      round(index, 1, amr_value);
    end

    // Expect the stored bytes, doubleword by doubleword
    foreach (stored[address]) begin
      doubleword = {address[31:3], 3'b000};
      if (seen.exists(doubleword)) continue;
      seen[doubleword] = 1;
      expected = 0;
      mask = 0;
      for (int k = 0; k < 8; k++) begin
        if (stored.exists(doubleword + k)) begin
          expected[8*k+:8] = stored[doubleword+k];
          mask[8*k+:8] = 8'hFF;
        end
      end
      expect_memory($sformatf("STNDW bytes at %h", doubleword), doubleword, expected, mask);
    end
    epilogue();
  endfunction
endclass

// MVC to AMR: the access in the same packet uses the old mode, the next packet the new one
class amr_late_test extends fdsp_test;
  localparam bit [31:0] AREA = 32'h0000_4000;
  localparam bit [31:0] OUT_ADDR = 32'h0001_2000;
  localparam bit [31:0] STORE_DATA = 32'hA1B2_C3D4;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  virtual function void build();
    // A5 circular on BK0, B6 circular on BK1, both 8-byte blocks (fields 2 and 0)
    bit [31:0] amr_on = (1 << 2) | (2 << 12) | (2 << 16) | (0 << 21);
    int size = 8;
    bit [31:0] a5;
    bit [31:0] b6;
    bit [31:0] out;
    bit [31:0] store_address;
    bit [63:0] expected[$];
    bit is_pair[$];
    for (int index = 0; index < 64; index++) data.write32(AREA + 4 * index, rng.next());

    prologue();
    constant(U_S1, 1, amr_on);
    void'(prog.pkt(mvk(U_S1, 0, 3)));
    constant(U_S1, 13, STORE_DATA);
    constant_pair(5, AREA + 6, 6, AREA + 32'h86);
    constant_pair(21, OUT_ADDR, 21, OUT_ADDR + 32'h100);

    // Cycle t: AMR set; these accesses are still linear
    void'(prog.pkt(
        mvc_to(
            U_S1, CTL_AMR, 1
        ),
        ld(
            LS_NW, AM_CST, U_D1, 0, 5, 8
        ),
        ld(
            LS_NDW, AM_CST, U_D2, 0, 6, 8)
    ));
    // Cycle t+1: circular
    void'(prog.pkt(ld(LS_NW, AM_CST, U_D1, 0, 5, 9), ld(LS_NDW, AM_CST, U_D2, 0, 6, 10)));
    // Cycle t+2: AMR cleared; these base updates still wrap
    void'(prog.pkt(
        mvc_to(
            U_S1, CTL_AMR, 3
        ),
        ld(
            LS_W, AM_CST_POST, U_D1, 1, 5, 10
        ),
        ld(
            LS_NW, AM_CST_PRE, U_D2, 1, 6, 12)
    ));
    // Cycle t+3: linear again
    void'(prog.pkt(ld(LS_NW, AM_CST, U_D1, 0, 5, 11), ld(LS_NW, AM_CST, U_D2, 1, 6, 13)));
    // Cycle t+4: AMR set, linear pre-increment; t+5: circular store across the block end
    void'(prog.pkt(mvc_to(U_S1, CTL_AMR, 1), ld(LS_NW, AM_CST_PRE, U_D1, 2, 5, 12)));
    void'(prog.pkt(st(LS_NW, AM_CST, U_D1, -1, 5, 13)));
    void'(prog.pkt(nop(5)));

    // Expected values from the byte arithmetic
    a5 = AREA + 6;
    b6 = AREA + 32'h86;
    expected.push_back(circular_math::load(data, a5, 1 << 30, 4));  // A8 linear
    expected.push_back(circular_math::load(data, a5, size, 4));  // A9 circular
    expected.push_back(circular_math::load(data, a5 & ~32'h3, 1 << 30, 4));  // A10 aligned word
    a5 = circular_math::byte_address(a5, size, 4);
    expected.push_back(circular_math::load(data, a5, 1 << 30, 4));  // A11 linear
    a5 = a5 + 8;
    expected.push_back(circular_math::load(data, a5, 1 << 30, 4));  // A12 linear
    for (int index = 0; index < 5; index++) is_pair.push_back(0);
    expected.push_back(circular_math::load(data, b6, 1 << 30, 8));  // B8:B9 linear
    expected.push_back(circular_math::load(data, b6, size, 8));  // B10:B11 circular
    b6 = circular_math::byte_address(b6, size, 4);
    expected.push_back(circular_math::load(data, b6, size, 4));  // B12 circular pre-increment
    expected.push_back(circular_math::load(data, b6 + 4, 1 << 30, 4));  // B13 linear
    is_pair.push_back(1);
    is_pair.push_back(1);
    is_pair.push_back(0);
    is_pair.push_back(0);

    // Store the results and the bases
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 8), st(LS_DW, AM_CST_POST, U_D2, 1, 21, 8)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 9), st(LS_DW, AM_CST_POST, U_D2, 1, 21, 10)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 10), st(LS_W, AM_CST_POST, U_D2, 2, 21, 12)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 11), st(LS_W, AM_CST_POST, U_D2, 2, 21, 13)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 12), st(LS_W, AM_CST_POST, U_D2, 2, 21, 6)));
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 2, 21, 5)));
    out = OUT_ADDR;
    for (int index = 0; index < 5; index++) begin
      expect_word($sformatf("A%0d", 8 + index), out, expected[index][31:0]);
      out += 8;
    end
    expect_word("A5 after the linear pre-increment", out, a5);
    out = OUT_ADDR + 32'h100;
    expect_memory("B8:B9 linear in the packet of the MVC", out, expected[5]);
    expect_memory("B10:B11 circular one packet later", out + 8, expected[6]);
    expect_word("B12 circular pre-increment in the packet of the clearing MVC", out + 16,
                expected[7][31:0]);
    expect_word("B13 linear one packet later", out + 24, expected[8][31:0]);
    expect_word("B6 after the wrapped pre-increment", out + 32, b6);

    // The circular store: two bytes up to the block end, two at the block start
    store_address = (a5 & ~32'(size - 1)) | ((a5 - 4) & 32'(size - 1));
    for (int k = 0; k < 4; k++) begin
      bit [31:0] address;
      address = circular_math::byte_address(store_address, size, k);
      expect_memory($sformatf("circular store byte %0d", k), {address[31:3], 3'b000},
                    64'(STORE_DATA[8*k+:8]) << (8 * address[2:0]), 64'hFF << (8 * address[2:0]));
    end
    epilogue();
  endfunction
endclass

// Random legal packets with binary32 instructions and circular accesses; AMR is
// drawn again after each block
class random_fp_circular_test extends fdsp_test;
  int blocks = 5;
  int packets_per_block = 80;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    void'($value$plusargs("BLOCKS=%d", blocks));
  endfunction

  virtual function void build();
    fdsp_rand_gen generator;
    generator = new(rng, prog, "fpcirc");
    generator.use_fp = 1;
    generator.use_circular = 1;
    prologue();
    generator.setup(this);
    generator.setup_circular(this);
    for (int block = 0; block < blocks; block++) begin
      for (int index = 0; index < packets_per_block; index++) generator.packet();
      generator.drain();
      if (block != blocks - 1) generator.change_amr(this);
    end
    $display("[%s] %0d packets, %0d instructions, %0d binary32, %0d circular, %0d AMR settings",
             name, blocks * packets_per_block, generator.instruction_count, generator.fp_count,
             generator.circular_count, generator.amr_count);
    epilogue();
  endfunction
endclass
