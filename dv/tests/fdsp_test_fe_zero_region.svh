// Zero-layout regions under fetch waits

// Code of zero-layout headers only, so that no fetch packet holds a packet end. Register
// branches land on every word of the large region, and straight code runs into short regions
// in main. The handler resumes after the branch or after the short region.
class fe_zero_region_test extends fdsp_test;
  localparam bit [31:0] ZERO_HEADER = 32'hE000_0000;
  localparam bit [31:0] REGION_BASE = 32'h0007_0000;
  localparam bit [31:0] REGION_END = 32'h0007_F000;
  localparam bit [31:0] RESULT_ADDR = 32'h0000_3000;
  localparam int BRANCHES_PER_OFFSET = 12;
  localparam int INLINE_PACKETS = 32;
  localparam int INLINE_REGIONS = 4;
  localparam int LOG_ENTRIES = (SKIP_ADDR - LOG_ADDR) / 8;

  int offset_counts[8];
  int inline_count = 0;
  int ended_count = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
    data_profile = WAIT_ZERO;
  endfunction

  // Fill fetch packets with zero-layout headers
  function void zero_fill(bit [31:0] first, bit [31:0] last);
    for (bit [31:0] addr = first; addr < last; addr += 4) prog.img.write32(addr, ZERO_HEADER);
  endfunction

  // Load B5 with MVK and MVKH, branch to it, with an ADD and NOP 4 in the delay slots
  function void branch_into(bit [31:0] target);
    bit [31:0] resume;
    constant(U_S2, 5, target);
    void'(prog.pkt(breg(U_S2, 5)));
    void'(prog.pkt(rr(OPC_ADD, U_L1, 11, 10, 10)));
    void'(prog.pkt(nop(4)));
    resume = prog.here();
    expect_exception(target, int'(resume - target), CAUSE_UNDEFINED);
    offset_counts[target[4:2]]++;
  endfunction

  // Straight code into a short region, ending a packet on word 7 or chaining into the region
  function void fall_into(bit chained);
    bit [31:0] start;
    bit [31:0] region;
    while (prog.here() % 32 != (chained ? 24 : 28)) void'(prog.pkt(nop(1)));
    start = prog.here();
    if (chained) begin
      prog.img.write32(start, rk(OPC_ADDK, U_L1, 1, 13, 13) | 32'h1);
      prog.img.write32(start + 4, rk(OPC_ADDK, U_L2, 1, 13, 13) | 32'h1);
      region = start + 8;
    end else begin
      void'(prog.pkt(rk(OPC_ADDK, U_L1, 1, 12, 12)));
      region = prog.here();
      ended_count++;
    end
    zero_fill(region, region + 32 * INLINE_PACKETS);
    prog.org(region + 32 * INLINE_PACKETS);
    expect_exception(chained ? start : region, int'(prog.here() - (chained ? start : region)),
                     CAUSE_UNDEFINED);
    inline_count++;
  endfunction

  virtual function void build();
    int offsets[$];
    int total;
    prologue();
    zero_fill(REGION_BASE, REGION_END);

    // Clear the counts in A10, A12 and A13, with the increment in A11
    constant_pair(10, 32'h0, 13, 32'h0);
    constant_pair(11, 32'h1, 11, 32'h1);
    constant_pair(12, 32'h0, 12, 32'h0);
    void'(prog.pkt(rr(OPC_SUB, U_L1, 13, 13, 13)));

    // Shuffle the word offsets with the test's own generator, so both simulators agree
    for (int round = 0; round < 8 * BRANCHES_PER_OFFSET; round++) offsets.push_back(round % 8);
    for (int index = offsets.size() - 1; index > 0; index--) begin
      int other;
      int swap;
      other = rng.range(0, index);
      swap = offsets[index];
      offsets[index] = offsets[other];
      offsets[other] = swap;
    end

    // Branch into the large region, leaving 4 KB ahead of every target for the run-ahead
    total = offsets.size();
    foreach (offsets[index]) begin
      bit [31:0] packet;
      packet = REGION_BASE + 32 * rng.range(0, (REGION_END - REGION_BASE - 4096) / 32 - 1);
      branch_into(packet + 4 * offsets[index]);
      if (index % (total / INLINE_REGIONS) == total / INLINE_REGIONS - 1)
        fall_into(inline_count % 2);
    end

    // Store the delay-slot count and the two landing registers
    constant(U_S1, 14, RESULT_ADDR);
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 0, 14, 10)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 1, 14, 12)));
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 2, 14, 13)));
    expect_word("ADD in the delay slots of every branch", RESULT_ADDR, 32'(total));
    expect_word("A12 after the packets that end before a short region", RESULT_ADDR + 4,
                32'(ended_count));
    expect_word("A13 after the annulled packets that chain into a short region", RESULT_ADDR + 8,
                32'h0);

    $display("[%s] %0d branches into %h to %h", name, total, REGION_BASE, REGION_END);
    foreach (offset_counts[word])
      $display("[%s] %0d branches to word %0d", name, offset_counts[word], word);
    $display("[%s] %0d short regions of %0d fetch packets reached in sequence", name,
             inline_count, INLINE_PACKETS);
    epilogue();
  endfunction

  // Count the logged undefined-encoding exceptions, then compare each with its address
  virtual function int check(fdsp_image final_data);
    int errors = 0;
    int logged = 0;
    while (logged < LOG_ENTRIES && final_data.read32(LOG_ADDR + 8 * logged) == 32'h1) logged++;
    $display("[%s] %0d undefined-encoding exceptions logged, %0d expected", name, logged,
             expected_efr.size());
    if (logged != expected_efr.size()) begin
      $error("%s: %0d undefined-encoding exceptions logged, %0d expected", name, logged,
             expected_efr.size());
      errors++;
    end
    return errors + check_exception_log(final_data);
  endfunction
endclass
