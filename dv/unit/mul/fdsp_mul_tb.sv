// .M unit testbench

module fdsp_mul_tb;
  import fdsp_pkg::*;
  import fdsp_predecode_pkg::*;
  import fdsp_mul_model_pkg::*;
  import fdsp_fp_vectors_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned UNITS = 2;
  localparam int unsigned OPS = 22;
  localparam int unsigned STAGES = 5;

  typedef struct {
    string group;
    logic [31:0] instr;
    logic [127:0] src1;
    logic [127:0] src2;
    bit sat;
    logic [1:0] rm;
    bit pred;
    bit kill;
    bit chained;
    bit has_golden;
    logic [127:0] golden;
    bit golden_sat;
    logic [3:0] golden_flags;
    bit acc_given;
    logic [127:0] acc_value;
  } test_t;

  typedef struct {
    int unit;
    test_t t;
    longint issued;
    bit sat;
    logic [1:0] rm;
    bit ready;
    m_expect_t e;
  } flight_t;

  logic clk;
  logic rst_n;
  logic sat_mode;
  logic [UNITS-1:0] sat_event;
  logic [1:0] fpcr_rm;
  logic [3:0] fp_flags[UNITS];

  fdsp_issue_if issue ();

  // Decode both packets as DC does, because the testbench drives E1 itself
  fdsp_packet_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .dc_pkt(issue.dc_pkt),
      .e1_pkt(issue.e1_pkt),
      .dc_dec(issue.dc_dec),
      .e1_dec(issue.e1_dec)
  );
  fdsp_opnd_if opnd_m1 ();
  fdsp_opnd_if opnd_m2 ();
  fdsp_wport_if wp_m1 ();
  fdsp_wport_if wp_m2 ();
  fdsp_acc_if acc_m1 ();
  fdsp_acc_if acc_m2 ();

  // Both units as arrays
  logic [127:0] src1[UNITS];
  logic [127:0] src2[UNITS];
  wres_t res[UNITS];
  logic acc_req[UNITS];
  logic [4:0] acc_reg[UNITS];
  logic [127:0] acc_data[UNITS];

  assign opnd_m1.src1 = src1[0];
  assign opnd_m1.src2 = src2[0];
  assign opnd_m1.src3 = 64'h0123_4567_89AB_CDEF;
  assign opnd_m2.src1 = src1[1];
  assign opnd_m2.src2 = src2[1];
  assign opnd_m2.src3 = 64'hFEDC_BA98_7654_3210;
  assign res[0] = wp_m1.res;
  assign res[1] = wp_m2.res;
  assign acc_req[0] = acc_m1.req;
  assign acc_req[1] = acc_m2.req;
  assign acc_reg[0] = acc_m1.reg_num;
  assign acc_reg[1] = acc_m2.reg_num;
  assign acc_m1.data = acc_data[0];
  assign acc_m2.data = acc_data[1];

  fdsp_m_unit #(
      .SLOT(SLOT_M1)
  ) u_m1 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_m1.unit),
      .wp_m(wp_m1.src),
      .acc(acc_m1.m),
      .sat_mode(sat_mode),
      .sat_event(sat_event[0]),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[0])
  );

  fdsp_m_unit #(
      .SLOT(SLOT_M2)
  ) u_m2 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_m2.unit),
      .wp_m(wp_m2.src),
      .acc(acc_m2.m),
      .sat_mode(sat_mode),
      .sat_event(sat_event[1]),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[1])
  );

  `include "mult16_table2.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  localparam slot_e SLOTS[UNITS] = '{SLOT_M1, SLOT_M2};

  logic [7:0] op_codes[OPS] = '{
      OP_MPY4,
      OP_MPYU4,
      OP_MPYSU4,
      OP_MPYR8,
      OP_MPYUR8,
      OP_MPYL8,
      OP_DOTP4,
      OP_DOTP4A,
      OP_FIRS4,
      OP_FIRS4A,
      OP_CMPY2,
      OP_CMPYR4,
      OP_CMPYR4C,
      OP_CMATMPY,
      OP_CMATMPYA,
      OP_CMATMPYR,
      OP_MPY32L4,
      OP_MPY32RH4,
      OP_MPY32F2,
      OP_MPY32UF2,
      OP_FMPY4,
      OP_FCMPY
  };
  string op_names[OPS] = '{
      "MPY4",
      "MPYU4",
      "MPYSU4",
      "MPYR8",
      "MPYUR8",
      "MPYL8",
      "DOTP4",
      "DOTP4A",
      "FIRS4",
      "FIRS4A",
      "CMPY2",
      "CMPYR4",
      "CMPYR4C",
      "CMATMPY",
      "CMATMPYA",
      "CMATMPYR",
      "MPY32L4",
      "MPY32RH4",
      "MPY32F2",
      "MPY32UF2",
      "FMPY4",
      "FCMPY"
  };

  // Register file contents that an accumulating form reads, one per side
  logic [31:0] regs[UNITS][32];

  test_t queue[UNITS][$];
  test_t e1_test[UNITS];
  bit e1_valid[UNITS];
  bit e1_pkt_valid;
  flight_t flight[$];
  longint ucycle;
  int unsigned errors;
  int unsigned results;
  int unsigned saturations;
  int unsigned golden_checks;
  int unsigned chain_links;
  int unsigned cycles;
  int unsigned stall_cycles;
  int unsigned stage_stalls[STAGES];
  int unsigned fp_stage_stalls[STAGES];
  int unsigned fp_results;
  int unsigned fp_flagged;
  int unsigned wrap_tests;
  bit wrap_seen[OPS][M_TILES];
  bit wrap_used[OPS][M_TILES];
  bit stall;

  // Draw random bits already cut to their width
  function automatic logic [31:0] draw(int bits);
    return $urandom & ((32'd1 << bits) - 32'd1);
  endfunction

  function automatic logic [127:0] random128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int op_index(logic [7:0] op);
    foreach (op_codes[i]) if (op_codes[i] == op) return i;
    return -1;
  endfunction

  // Operand shapes of the instruction table
  function automatic bit src1_pair(logic [7:0] op);
    case (op)
      OP_MPY4, OP_MPYU4, OP_MPYSU4, OP_FIRS4, OP_FIRS4A, OP_CMPY2, OP_MPY32F2, OP_MPY32UF2,
      OP_FCMPY:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit src2_pair(logic [7:0] op);
    return src1_pair(op) || op == OP_CMATMPY || op == OP_CMATMPYA || op == OP_CMATMPYR;
  endfunction

  function automatic bit is_fir(logic [7:0] op);
    return op == OP_FIRS4 || op == OP_FIRS4A;
  endfunction

  function automatic bit is_fp_test(test_t t);
    return m_is_fp(t.instr[11:4]);
  endfunction

  // Edge-biased 16-bit and 32-bit lanes
  function automatic logic [15:0] edge16();
    case ($urandom_range(
        0, 9
    ))
      0: return 16'h0000;
      1: return 16'h0001;
      2: return 16'hFFFF;
      3: return 16'h8000;
      4: return 16'h7FFF;
      5: return 16'h8001;
      6: return 16'h7FFE;
      default: return 16'(draw(16));
    endcase
  endfunction

  function automatic logic [127:0] edge_operand(bit words);
    logic [127:0] v;
    v = random128();
    for (int i = 0; i < 8; i++) begin
      if (words && i % 2 == 0 && $urandom_range(0, 3) == 0) v[16*i+:32] = {edge16(), 16'h0000};
      else if ($urandom_range(0, 1) == 0) v[16*i+:16] = edge16();
    end
    return v;
  endfunction

  // Binary32 lanes biased to special values and to products near the ends of the range
  function automatic logic [31:0] fp_edge();
    logic sign;
    sign = 1'(draw(1));
    case ($urandom_range(
        0, 15
    ))
      0: return {sign, 31'd0};
      1: return {sign, 8'd0, 23'(draw(23))};
      2: return {sign, 8'd0, 23'd1};
      3: return {sign, 8'd0, 23'h7FFFFF};
      4: return {sign, 8'hFF, 23'd0};
      5: return {sign, 8'hFF, 1'b1, 22'(draw(22))};
      6: return {sign, 8'hFF, 1'b0, 22'(draw(22)) | 22'd1};
      7: return {sign, 8'd1, 23'(draw(23))};
      8: return {sign, 8'hFE, 23'(draw(23))};
      9: return {sign, 8'($urandom_range(20, 110)), 23'(draw(23))};
      10: return {sign, 8'($urandom_range(170, 254)), 23'(draw(23))};
      11: return {sign, 8'($urandom_range(40, 90)), 23'h7FFFFF - 23'(draw(3))};
      12: return {sign, 8'd127, 23'(draw(2))};
      default: return {sign, 8'($urandom_range(1, 254)), 23'(draw(23))};
    endcase
  endfunction

  function automatic logic [127:0] fp_operand();
    return {fp_edge(), fp_edge(), fp_edge(), fp_edge()};
  endfunction

  // Encode with register numbers that fit the operand widths
  function automatic logic [31:0] encode(int unit, logic [7:0] op, logic [4:0] dst,
                                         logic [4:0] src2, logic [4:0] src1, logic x);
    return canon(3'd0, 1'b0, dst, src2, src1, x, op, UNIT_M, 1'(unit));
  endfunction

  function automatic test_t make_test(int unit, string group, logic [7:0] op, logic [4:0] dst,
                                      logic [127:0] src1, logic [127:0] src2, bit upper, bit sat);
    test_t t;
    logic [4:0] src1_reg;
    logic [4:0] src2_reg;
    logic x;
    src1_reg = src1_pair(op) ? 5'(draw(4) << 1) : 5'(draw(3) << 2);
    src2_reg = src2_pair(op) ? 5'(draw(4) << 1) : 5'(draw(3) << 2);
    x = src2_pair(op) && !is_fir(op) && draw(1) != 0;
    if (is_fir(op)) src2_reg = {3'(draw(3)), upper, 1'b0};
    t.group = group;
    t.instr = encode(unit, op, dst, src2_reg, src1_reg, x);
    t.src1 = src1;
    t.src2 = src2;
    t.sat = sat;
    t.rm = 2'(draw(2));
    t.pred = $urandom_range(0, 9) != 0;
    t.kill = $urandom_range(0, 24) == 0;
    t.chained = 1'b0;
    t.has_golden = 1'b0;
    t.golden = '0;
    t.golden_sat = 1'b0;
    t.golden_flags = '0;
    t.acc_given = 1'b0;
    t.acc_value = '0;
    return t;
  endfunction

  function automatic logic [4:0] random_dst(logic [7:0] op);
    return (op == OP_CMATMPYR) ? 5'(draw(4) << 1) : 5'(draw(3) << 2);
  endfunction

  // Operands as the router presents them: the bits above a pair are not the unit's
  function automatic logic [127:0] presented(logic [127:0] value, bit pair);
    return pair ? {$urandom, $urandom, value[63:0]} : value;
  endfunction

  // Values that the specification states or that the published table gives
  task automatic queue_golden();
    bit [31:0] first[$];
    bit [31:0] second[$];
    bit [63:0] product[$];
    test_t t;
    mult16_table2_rows(first, second, product);
    foreach (first[i]) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        t = make_test(
            unit,
            "MPYU4 Table II",
            OP_MPYU4,
            random_dst(
                OP_MPYU4
            ),
            presented(
                {96'd0, first[i]}, 1'b1
            ),
            presented(
                {96'd0, second[i]}, 1'b1
            ),
            1'b0,
            1'(draw(
                1))
        );
        t.has_golden = 1'b1;
        t.golden = {64'd0, product[i]};
        queue[unit].push_front(t);
      end
    end

    // MPYR8 of -32768 and -32768 in both lane modes
    for (int sat = 0; sat < 2; sat++) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        t = make_test(
            unit,
            "MPYR8 -32768",
            OP_MPYR8,
            random_dst(
                OP_MPYR8
            ),
            {8{16'h8000}},
            {8{16'h8000}},
            1'b0,
            1'(sat)
        );
        t.has_golden = 1'b1;
        t.golden = (sat != 0) ? {8{16'h7FFF}} : {8{16'h8000}};
        t.golden_sat = 1'(sat);
        queue[unit].push_back(t);
      end
    end
    $display("[tb] queued %0d Table II mult16 rows and the MPYR8 lane mode example", first.size());
  endtask

  // Complex products of -32768 in every part position, both lane modes
  task automatic queue_complex_edges();
    logic [15:0] parts[4] = '{16'h8000, 16'h7FFF, 16'h0000, 16'hFFFF};
    logic [127:0] a;
    logic [127:0] b;
    int count;
    count = 0;
    for (int sat = 0; sat < 2; sat++) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          a = {4{16'h8000, parts[i]}};
          b = {4{parts[j], 16'h8000}};
          a[31:0] = 32'h8000_8000;
          b[31:0] = 32'h8000_8000;
          for (int unit = 0; unit < UNITS; unit++) begin
            queue[unit].push_back(
                make_test(
                unit, "CMPYR4 -32768", OP_CMPYR4, random_dst(OP_CMPYR4), a, b, 1'b0, 1'(sat)));
            queue[unit].push_back(
                make_test(
                unit, "CMPYR4C -32768", OP_CMPYR4C, random_dst(OP_CMPYR4C), a, b, 1'b0, 1'(sat)));
            queue[unit].push_back(make_test(
                                  unit,
                                  "CMPY2 -32768",
                                  OP_CMPY2,
                                  random_dst(
                                      OP_CMPY2
                                  ),
                                  a,
                                  presented(
                                      b, 1'b1
                                  ),
                                  1'b0,
                                  1'(sat)
                                  ));
            queue[unit].push_back(make_test(
                                  unit,
                                  "CMATMPYR -32768",
                                  OP_CMATMPYR,
                                  random_dst(
                                      OP_CMATMPYR
                                  ),
                                  a,
                                  presented(
                                      b, 1'b1
                                  ),
                                  1'b0,
                                  1'(sat)
                                  ));
            count += 4;
          end
        end
      end
    end
    $display("[tb] queued %0d complex products of -32768 in both lane modes", count);
  endtask

  // Accumulating chains on one quad, issued back to back
  task automatic queue_chains(int chains);
    logic [7:0] ops[3] = '{OP_DOTP4A, OP_FIRS4A, OP_CMATMPYA};
    logic [7:0] op;
    logic [4:0] dst;
    test_t t;
    int links;
    links = 0;
    for (int c = 0; c < chains; c++) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        dst = 5'(draw(3) << 2);
        for (int k = 0; k < 6 + c % 5; k++) begin
          op = (c % 4 == 3) ? ops[$urandom_range(0, 2)] : ops[c%3];
          t = make_test(
              unit,
              "chain",
              op,
              dst,
              presented(
                  edge_operand(1'b0), src1_pair(op)
              ),
              presented(
                  edge_operand(1'b0), src2_pair(op) && !is_fir(op)
              ),
              1'(draw(
                  1
              )),
              c % 2 == 1
          );
          t.pred = 1'b1;
          t.kill = 1'b0;
          t.chained = 1'b1;
          queue[unit].push_back(t);
          links++;
        end
      end
    end
    $display("[tb] queued %0d accumulating chains, %0d instructions", chains * UNITS, links);
  endtask

  // Queue word and binary32 products that make the tile vectors wrap. Every pair of the list goes
  // through every lane, so each tile sees each pair of its halves.
  task automatic queue_wrapping();
    logic [31:0] words[] = '{
        32'h8000_0000,
        32'h7FFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'hFFFF_0000,
        32'h8000_FFFF,
        32'h7FFF_0001,
        32'h0001_8000,
        32'hAAAA_5555,
        32'h5555_AAAA,
        32'h0000_0001,
        32'hFFFF_8000,
        32'h8001_7FFF,
        32'hC000_4000
    };
    logic [31:0] floats[] = '{
        32'h3FFF_FFFF,
        32'hBF80_0000,
        32'h3FC0_0000,
        32'hC0AA_AAAA,
        32'h3FD5_5555,
        32'h3F80_0001,
        32'h007F_FFFF,
        32'h8000_0001,
        32'h4F7F_FF00,
        32'hB37F_80FF,
        32'h7F7F_FFFF,
        32'h0080_0000,
        32'h3F7F_FFFF,
        32'hC2FF_FF81
    };
    logic [7:0] word_ops[4] = '{OP_MPY32L4, OP_MPY32RH4, OP_MPY32F2, OP_MPY32UF2};
    logic [127:0] a;
    logic [127:0] b;
    logic [7:0] op;
    int pairs;
    int lanes;
    int count;
    int first;
    int second;
    test_t t;

    count = 0;
    foreach (word_ops[k]) begin
      op = word_ops[k];
      lanes = src1_pair(op) ? 2 : 4;
      pairs = words.size() * words.size();
      for (int n = 0; n < pairs; n++) begin
        a = '0;
        b = '0;
        for (int lane = 0; lane < lanes; lane++) begin
          first = ((n + lane) % pairs) / words.size();
          second = ((n + lane) % pairs) % words.size();
          a[32*lane+:32] = words[first];
          b[32*lane+:32] = words[second];
        end
        t = make_test(count % UNITS, "wrap", op, random_dst(op), presented(a, src1_pair(op)),
                      presented(b, src2_pair(op)), 1'b0, 1'(draw(1)));
        queue[count%UNITS].push_back(t);
        count++;
      end
    end

    pairs = floats.size() * floats.size();
    for (int n = 0; n < pairs; n++) begin
      for (int lane = 0; lane < 4; lane++) begin
        first = ((n + lane) % pairs) / floats.size();
        second = ((n + lane) % pairs) % floats.size();
        a[32*lane+:32] = floats[first];
        b[32*lane+:32] = floats[second];
      end
      t = make_test(count % UNITS, "wrap", OP_FMPY4, random_dst(OP_FMPY4), a, b, 1'b0,
                    1'(draw(1)));
      queue[count%UNITS].push_back(t);
      count++;
      t = make_test(count % UNITS, "wrap", OP_FCMPY, random_dst(OP_FCMPY),
                    presented(a[63:0], 1'b1), presented(b[127:64], 1'b1), 1'b0, 1'(draw(1)));
      queue[count%UNITS].push_back(t);
      count++;
    end
    $display("[tb] queued %0d word and binary32 products chosen to wrap the tile vectors", count);
  endtask

  // A tile's vectors wrap when either has its top bit set. Read as 34-bit two's-complement
  // numbers they then add to 2^34 less than their columns do, which only E3's constant may undo.
  function automatic bit vectors_wrap(logic [M_PRODUCT_BITS-1:0] sum,
                                      logic [M_PRODUCT_BITS-1:0] carry);
    return sum[M_PRODUCT_BITS-1] || carry[M_PRODUCT_BITS-1];
  endfunction

  // Record which tiles of a directed product in E3 hold overflowing vectors
  task automatic sample_wrap(int unit, int index, logic [7:0] op);
    logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] sum;
    logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] carry;
    int tiles;
    sum = (unit == 0) ? u_m1.product_sum : u_m2.product_sum;
    carry = (unit == 0) ? u_m1.product_carry : u_m2.product_carry;
    tiles = (op == OP_MPY32F2 || op == OP_MPY32UF2) ? M_TILES / 2 : M_TILES;
    for (int tile = 0; tile < tiles; tile++) begin
      wrap_used[index][tile] = 1'b1;
      if (vectors_wrap(sum[tile], carry[tile])) wrap_seen[index][tile] = 1'b1;
    end
  endtask

  // Random operands, every opcode, both lane modes
  task automatic queue_random(int count);
    logic [7:0] op;
    for (int n = 0; n < count; n++) begin
      foreach (op_codes[i]) begin
        op = op_codes[i];
        for (int unit = 0; unit < UNITS; unit++) begin
          queue[unit].push_back(make_test(
                                unit,
                                op_names[i],
                                op,
                                random_dst(
                                    op
                                ),
                                presented(
                                    m_is_fp(
                                        op
                                    ) ? fp_operand() : edge_operand(
                                        op >= OP_MPY32L4
                                    ),
                                    src1_pair(
                                        op)
                                ),
                                presented(
                                    m_is_fp(
                                        op
                                    ) ? fp_operand() : edge_operand(
                                        op >= OP_MPY32L4
                                    ),
                                    src2_pair(
                                        op
                                    ) && !is_fir(
                                        op)
                                ),
                                1'(draw(
                                    1
                                )),
                                1'(draw(
                                    1))
                                ));
        end
      end
    end
    $display("[tb] queued %0d random cases for each opcode and unit", count);
  endtask

  // Vector files of the NumPy generator, one per opcode
  task automatic queue_vectors(string dir, int stride);
    int fd;
    int fields;
    int lines;
    int taken;
    string line;
    string path;
    logic [7:0] op;
    int sat;
    int pair;
    logic [127:0] src1;
    logic [127:0] src2;
    logic [127:0] acc_value;
    logic [127:0] dst;
    int flag;
    test_t t;
    int unit;

    foreach (op_names[i]) begin
      if (m_is_fp(op_codes[i])) continue;
      path = {dir, "/", op_names[i].tolower(), ".txt"};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        errors++;
        $error("[tb] cannot open vector file %0s", path);
        continue;
      end
      lines = 0;
      taken = 0;
      while (!$feof(
          fd
      )) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        fields = $sscanf(line, "%h %h %h %h %h %h %h %h", op, sat, pair, src1, src2, acc_value, dst,
                         flag);
        if (fields != 8 || op != op_codes[i]) begin
          errors++;
          $error("[tb] %0s: cannot read '%0s'", path, line);
          continue;
        end
        lines++;
        if ((lines - 1) % stride != 0) continue;
        unit = taken % UNITS;
        t = make_test(
            unit,
            {
              op_names[i], " vector"
            },
            op,
            random_dst(
                op
            ),
            presented(
                src1, src1_pair(op)
            ),
            presented(
                src2, src2_pair(op) && !is_fir(op)
            ),
            pair != 0,
            sat != 0
        );
        t.has_golden = 1'b1;
        t.golden = dst;
        t.golden_sat = flag != 0;
        t.acc_given = 1'b1;
        t.acc_value = acc_value;
        queue[unit].push_back(t);
        taken++;
      end
      $fclose(fd);
      if (lines == 0) begin
        errors++;
        $error("[tb] %0s holds no vectors", path);
      end
      $display("[tb] queued %0d of %0d vectors from %0s", taken, lines, path);
    end
  endtask

  // Softfloat vectors: four FMUL vectors of one mode per FMPY4, each vector once in every lane
  task automatic queue_fp_vectors();
    fp_vector_t vectors[$];
    fp_vector_t by_mode[4][$];
    fp_vector_t lane_vector;
    logic [127:0] src1;
    logic [127:0] src2;
    logic [127:0] golden;
    logic [3:0] flags;
    test_t t;
    int count;
    int size;
    int taken;

    count = fp_vectors_read(FP_FMUL, vectors);
    foreach (vectors[i]) by_mode[vectors[i].mode].push_back(vectors[i]);
    taken = 0;
    for (int mode = 0; mode < 4; mode++) begin
      size = by_mode[mode].size();
      for (int i = 0; i < size; i++) begin
        flags = '0;
        for (int lane = 0; lane < 4; lane++) begin
          lane_vector = by_mode[mode][(i+lane)%size];
          src1[32*lane+:32] = lane_vector.a[31:0];
          src2[32*lane+:32] = lane_vector.b[31:0];
          golden[32*lane+:32] = lane_vector.result[31:0];
          flags |= lane_vector.flags;
        end
        t = make_test(
            taken % UNITS,
            "FMPY4 softfloat",
            OP_FMPY4,
            random_dst(
                OP_FMPY4
            ),
            src1,
            src2,
            1'b0,
            1'(draw(
                1))
        );
        t.rm = 2'(mode);
        t.has_golden = 1'b1;
        t.golden = golden;
        t.golden_flags = flags;
        queue[taken%UNITS].push_back(t);
        taken++;
      end
    end
    $display("[tb] queued %0d FMPY4 tests from the %0d vectors of %0s", taken, count,
             fp_vectors_file(FP_FMUL));

    vectors.delete();
    count = fp_vectors_read(FP_FCMPY, vectors);
    foreach (vectors[i]) begin
      t = make_test(
          i % UNITS,
          "FCMPY softfloat",
          OP_FCMPY,
          random_dst(
              OP_FCMPY
          ),
          presented(
              {64'd0, vectors[i].a}, 1'b1
          ),
          presented(
              {64'd0, vectors[i].b}, 1'b1
          ),
          1'b0,
          1'(draw(
              1))
      );
      t.rm = vectors[i].mode;
      t.has_golden = 1'b1;
      t.golden = vectors[i].result;
      t.golden_flags = vectors[i].flags;
      queue[i%UNITS].push_back(t);
    end
    $display("[tb] queued %0d FCMPY tests from %0s", count, fp_vectors_file(FP_FCMPY));
  endtask

  // Decode of every .M opcode
  task automatic check_decode();
    predec_t pd;
    dec_t dec;
    logic [7:0] op;
    int index;
    int checked;
    checked = 0;
    for (int code = 0; code < 256; code++) begin
      op = 8'(code);
      index = op_index(op);
      for (int n = 0; n < 8; n++) begin
        logic [4:0] dst;
        logic [4:0] src2;
        logic [4:0] src1;
        logic x;
        bit expect_undef;
        width_e w1;
        width_e w2;
        width_e wd;
        dst = 5'(draw(5));
        src2 = 5'(draw(5));
        src1 = 5'(draw(5));
        x = 1'(draw(1));
        if (n < 4) begin
          dst[1:0]  = 2'b00;
          src1[1:0] = 2'b00;
          src2[1:0] = 2'b00;
          if (n < 2) x = 1'b0;
        end
        pd = predecode(canon(3'd0, 1'b0, dst, src2, src1, x, op, UNIT_M, 1'(n % 2)));
        dec = decode_m(canon(3'd0, 1'b0, dst, src2, src1, x, op, UNIT_M, 1'(n % 2)));
        checked++;
        if (index < 0) begin
          if (!pd.undef) begin
            errors++;
            $error("[tb] .M opcode %h decodes as defined", op);
          end
          continue;
        end
        w1 = src1_pair(op) ? W64 : W128;
        w2 = src2_pair(op) ? W64 : W128;
        wd = (op == OP_CMATMPYR) ? W64 : W128;
        expect_undef = (w1 == W128 && src1[1:0] != 0) || (w1 == W64 && src1[0]) ||
            (wd == W128 && dst[1:0] != 0) || (wd == W64 && dst[0]) || src2[0] ||
            (!is_fir(op) && w2 == W128 && src2[1]) || (x && (w2 == W128 || is_fir(op)));
        if (pd.undef !== expect_undef) begin
          errors++;
          $error("[tb] %0s dst %0d src2 %0d src1 %0d x %0b: undef %0b, expected %0b",
                 op_names[index], dst, src2, src1, x, pd.undef, expect_undef);
        end else if (!expect_undef && (
            !pd.rd1.en || pd.rd1.width != w1 || pd.rd1.reg_num != src1 || pd.rd1.xpath ||
            !pd.rd2.en || pd.rd2.width != (is_fir(
                op
            ) ? W128 : w2) || pd.rd2.reg_num != (is_fir(
                op
            ) ? {src2[4:2], 2'b00} : src2) || pd.rd2.xpath != x || pd.rd3.en || !pd.wr.en ||
                pd.wr.width != wd || pd.wr.reg_num != dst || pd.wr.lat != 3'(LAT_MUL) ||
                pd.unit != UNIT_M)) begin
          errors++;
          $error("[tb] %0s decodes with wrong operands: rd1 %p rd2 %p wr %p", op_names[index],
                 pd.rd1, pd.rd2, pd.wr);
        end

        // The DC decoder reads the same registers and marks the accumulating forms
        if (!expect_undef && (dec.rd1 !== pd.rd1 || dec.rd2 !== pd.rd2 || dec.rd3.en ||
                              dec.wr !== pd.wr || dec.wr_base.en || dec.src1_cst ||
                              dec.accumulates !== (op inside {OP_DOTP4A, OP_FIRS4A, OP_CMATMPYA}))) begin
          errors++;
          $error("[tb] %0s DC decode differs: rd1 %p rd2 %p wr %p accumulates %0b",
                 op_names[index], dec.rd1, dec.rd2, dec.wr, dec.accumulates);
        end
      end
    end
    $display("[tb] checked the decode of %0d .M encodings", checked);
  endtask

  // Accumulator value as a packet issued now would read it
  function automatic logic [127:0] read_quad(int unit, logic [4:0] num);
    logic [127:0] v;
    for (int w = 0; w < 4; w++) v[32*w+:32] = regs[unit][{num[4:2], 2'(w)}];
    return v;
  endfunction

  task automatic land(flight_t f);
    int words;
    words = f.e.pair_result ? 2 : 4;
    for (int w = 0; w < words; w++) regs[f.unit][f.t.instr[27:23]+5'(w)] = f.e.value[32*w+:32];
  endtask

  // Work out the results in E4, before the clock edge that registers them
  task automatic drive_e4();
    logic [127:0] acc_next[UNITS];
    logic [  7:0] op;
    for (int unit = 0; unit < UNITS; unit++) acc_next[unit] = random128();
    foreach (flight[i]) begin
      if (flight[i].issued + 3 != ucycle) continue;
      op = flight[i].t.instr[11:4];
      if (m_accumulates(op)) begin
        acc_next[flight[i].unit] = flight[i].t.acc_given ? flight[i].t.acc_value :
            read_quad(flight[i].unit, flight[i].t.instr[27:23]);
      end
      if (flight[i].ready) continue;
      flight[i].e = model_m(
          op,
          flight[i].t.src1,
          flight[i].t.src2,
          flight[i].t.instr[19],
          acc_next[flight[i].unit],
          flight[i].sat,
          flight[i].rm
      );
      if (flight[i].t.has_golden) begin
        golden_checks++;
        if (flight[i].e.value !== flight[i].t.golden ||
            flight[i].e.saturated !== flight[i].t.golden_sat ||
            flight[i].e.flags !== flight[i].t.golden_flags) begin
          errors++;
          $error("[tb] model gives %h/%0b/%h for %0s rm %0d, the reference gives %h/%0b/%h",
                 flight[i].e.value, flight[i].e.saturated, flight[i].e.flags, flight[i].t.group,
                 flight[i].rm, flight[i].t.golden, flight[i].t.golden_sat,
                 flight[i].t.golden_flags);
        end
        flight[i].e.value = flight[i].t.golden;
        flight[i].e.saturated = flight[i].t.golden_sat;
        flight[i].e.flags = flight[i].t.golden_flags;
      end
      flight[i].ready = 1'b1;
    end
    acc_data = acc_next;
  endtask

  // Compare the outputs of this cycle
  task automatic check_outputs();
    bit res_due[UNITS];
    bit acc_due[UNITS];
    bit sat_due[UNITS];
    logic [3:0] flags_due[UNITS];
    foreach (res_due[u]) begin
      res_due[u]   = 1'b0;
      acc_due[u]   = 1'b0;
      sat_due[u]   = 1'b0;
      flags_due[u] = '0;
    end

    foreach (flight[i]) begin
      automatic int u = flight[i].unit;
      automatic logic [7:0] op = flight[i].t.instr[11:4];
      automatic logic [4:0] dst = flight[i].t.instr[27:23];

      if (flight[i].issued + 2 == ucycle && flight[i].t.group == "wrap") begin
        sample_wrap(u, op_index(op), op);
        if (!stall) wrap_tests++;
      end

      if (flight[i].issued + 2 == ucycle && m_accumulates(op)) begin
        acc_due[u] = 1'b1;
        if (acc_req[u] !== 1'b1 || acc_reg[u] !== dst) begin
          errors++;
          $error("[tb] unit %0d %0s: accumulator request %0b for %0d, expected %0d", u,
                 flight[i].t.group, acc_req[u], acc_reg[u], dst);
        end
      end

      if (flight[i].issued + 3 == ucycle && !stall) begin
        if (flight[i].e.saturated) saturations++;
        if (m_is_fp(op)) begin
          fp_results++;
          if (flight[i].e.flags != 0) fp_flagged++;
        end
      end

      // Flag events are registered beside the result and held with it
      if (flight[i].issued + 4 == ucycle) begin
        res_due[u] = 1'b1;
        sat_due[u] = flight[i].e.saturated;
        if (m_is_fp(op)) flags_due[u] = flight[i].e.flags;
        if (res[u].valid !== 1'b1 || res[u].reg_num !== dst ||
            res[u].width !== (flight[i].e.pair_result ? W64 : W128) ||
            res[u].data !== flight[i].e.value) begin
          errors++;
          $error(
              "[tb] unit %0d %0s instr %h src1 %h src2 %h sat %0b: result %0b %0d/%0d/%h, expected %0d/%h",
              u, flight[i].t.group, flight[i].t.instr, flight[i].t.src1, flight[i].t.src2,
              flight[i].sat, res[u].valid, res[u].reg_num, res[u].width, res[u].data, dst,
              flight[i].e.value);
        end
      end
    end

    for (int u = 0; u < UNITS; u++) begin
      if (!res_due[u] && res[u].valid !== 1'b0) begin
        errors++;
        $error("[tb] unit %0d presents a result that no instruction issued four cycles ago", u);
      end
      if (!acc_due[u] && acc_req[u] !== 1'b0) begin
        errors++;
        $error("[tb] unit %0d requests an accumulator without an accumulating form in E3", u);
      end
      if (sat_event[u] !== sat_due[u]) begin
        errors++;
        $error("[tb] unit %0d sat_event %0b, expected %0b", u, sat_event[u], sat_due[u]);
      end
      if (fp_flags[u] !== flags_due[u]) begin
        errors++;
        $error("[tb] unit %0d fp_flags %b, expected %b", u, fp_flags[u], flags_due[u]);
      end
    end
  endtask

  // Count stalls seen by an instruction in each stage, E1 to the result register
  task automatic count_stage_stalls();
    if (!stall) return;
    for (int u = 0; u < UNITS; u++) begin
      if (e1_pkt_valid && e1_valid[u] && e1_test[u].pred && !issue.e1_kill) begin
        stage_stalls[0]++;
        if (m_is_fp(e1_test[u].instr[11:4])) fp_stage_stalls[0]++;
      end
    end
    foreach (flight[i]) begin
      if (ucycle - flight[i].issued >= 1 && ucycle - flight[i].issued <= 4) begin
        stage_stalls[int'(ucycle-flight[i].issued)]++;
        if (m_is_fp(flight[i].t.instr[11:4])) fp_stage_stalls[int'(ucycle-flight[i].issued)]++;
      end
    end
  endtask

  // Move the next packet into E1 after an unstalled edge
  task automatic advance();
    bit chained;
    bit bubble;
    chained = (queue[0].size() > 0 && queue[0][0].chained) ||
        (queue[1].size() > 0 && queue[1][0].chained);
    bubble = !chained && $urandom_range(0, 29) == 0;
    e1_pkt_valid = !bubble;
    for (int u = 0; u < UNITS; u++) e1_valid[u] = 1'b0;
    if (bubble) return;
    for (int u = 0; u < UNITS; u++) begin
      if (queue[u].size() == 0) continue;
      if (!queue[u][0].chained && $urandom_range(0, 9) == 0) continue;
      if (u == 1 && e1_valid[0] && queue[1][0].sat != e1_test[0].sat) continue;
      if (u == 1 && e1_valid[0] && is_fp_test(
              queue[1][0]
          ) && is_fp_test(
              e1_test[0]
          ) && queue[1][0].rm != e1_test[0].rm)
        continue;
      e1_test[u]  = queue[u].pop_front();
      e1_valid[u] = 1'b1;
    end
  endtask

  task automatic drive_e1();
    packet_t pkt;
    predec_t pd;
    pkt = '0;
    pkt.valid = e1_pkt_valid;
    pkt.nop_count = 4'd1;
    issue.e1_pred = '0;
    issue.e1_kill = 1'b0;
    sat_mode = e1_valid[0] ? e1_test[0].sat : e1_valid[1] ? e1_test[1].sat : 1'(draw(1));
    if (e1_valid[0] && is_fp_test(e1_test[0])) fpcr_rm = e1_test[0].rm;
    else if (e1_valid[1] && is_fp_test(e1_test[1])) fpcr_rm = e1_test[1].rm;
    else fpcr_rm = 2'(draw(2));
    for (int u = 0; u < UNITS; u++) begin
      if (e1_valid[u]) begin
        pkt.uop[SLOTS[u]].valid = 1'b1;
        pkt.uop[SLOTS[u]].instr = e1_test[u].instr;
        pd = predecode(e1_test[u].instr);
        issue.e1_pred[SLOTS[u]] = e1_test[u].pred;
        if (e1_test[u].kill) issue.e1_kill = 1'b1;
        if (pd.undef) begin
          errors++;
          $error("[tb] test %0s encodes an undefined instruction %h", e1_test[u].group,
                 e1_test[u].instr);
        end
        src1[u] = e1_test[u].src1;
        src2[u] = e1_test[u].src2;
      end else begin
        src1[u] = random128();
        src2[u] = random128();
      end
    end
    issue.e1_pkt = pkt;
    issue.dc_pkt = '0;
  endtask

  // Record what issues, and put back what was annulled
  task automatic commit_e1();
    flight_t f;
    for (int u = 0; u < UNITS; u++) begin
      if (!e1_valid[u]) continue;
      if (e1_pkt_valid && e1_test[u].pred && !issue.e1_kill) begin
        f.unit = u;
        f.t = e1_test[u];
        f.issued = ucycle;
        f.sat = sat_mode;
        f.rm = fpcr_rm;
        f.ready = 1'b0;
        f.e = '{value: '0, saturated: 1'b0, pair_result: 1'b0, flags: '0};
        flight.push_back(f);
        if (e1_test[u].chained) chain_links++;
      end else begin
        e1_test[u].pred = $urandom_range(0, 9) != 0;
        e1_test[u].kill = $urandom_range(0, 24) == 0;
        e1_test[u].chained = 1'b0;
        queue[u].push_back(e1_test[u]);
      end
    end
  endtask

  initial begin
    int count;
    int chains;
    int stall_percent;
    int stride;
    string vector_dir;
    bit last_stall;

    if (!$value$plusargs("count=%d", count)) count = 40;
    if (!$value$plusargs("chains=%d", chains)) chains = 12;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;

    errors = 0;
    results = 0;
    saturations = 0;
    golden_checks = 0;
    chain_links = 0;
    cycles = 0;
    stall_cycles = 0;
    foreach (stage_stalls[i]) stage_stalls[i] = 0;
    foreach (fp_stage_stalls[i]) fp_stage_stalls[i] = 0;
    fp_results = 0;
    fp_flagged = 0;
    wrap_tests = 0;
    foreach (wrap_seen[i, j]) begin
      wrap_seen[i][j] = 1'b0;
      wrap_used[i][j] = 1'b0;
    end
    for (int u = 0; u < UNITS; u++) begin
      for (int r = 0; r < 32; r++) regs[u][r] = $urandom;
    end

    check_decode();

    // Queue the tests
    queue_golden();
    queue_complex_edges();
    queue_chains(chains);
    if ($value$plusargs("vectors=%s", vector_dir)) begin
      queue_vectors(vector_dir, stride);
    end else begin
      errors++;
      $error("[tb] +vectors=<folder of the .M vector files> is not given");
    end
    queue_fp_vectors();
    queue_wrapping();
    queue_random(count);
    $display("[tb] %0d tests for .M1, %0d for .M2, stalls in %0d%% of cycles", queue[0].size(),
             queue[1].size(), stall_percent);

    // Reset with an empty pipeline
    rst_n = 1'b0;
    ucycle = 0;
    stall = 1'b0;
    e1_pkt_valid = 1'b0;
    foreach (e1_valid[u]) e1_valid[u] = 1'b0;
    issue.stall = 1'b0;
    drive_e1();
    for (int u = 0; u < UNITS; u++) acc_data[u] = random128();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_stall = 1'b1;

    while (queue[0].size() > 0 || queue[1].size() > 0 || e1_valid[0] || e1_valid[1] ||
           flight.size() > 0) begin
      cycles++;
      if (cycles > CYCLE_LIMIT) begin
        errors++;
        $error("[tb] watchdog: %0d cycles without finishing", CYCLE_LIMIT);
        break;
      end

      if (!last_stall) advance();
      stall = $urandom_range(0, 99) < stall_percent;
      issue.stall = stall;
      drive_e1();
      drive_e4();
      #1;
      check_outputs();
      count_stage_stalls();

      // Clock edge
      if (stall) begin
        stall_cycles++;
      end else begin
        commit_e1();
        ucycle++;
        foreach (flight[i]) begin
          if (flight[i].issued + 4 == ucycle) begin
            land(flight[i]);
            results++;
          end
        end
        while (flight.size() > 0 && flight[0].issued + 4 < ucycle) void'(flight.pop_front());
      end
      last_stall = stall;

      if (cycles % 5000 == 0) begin
        $display("[tb] cycle %0d: %0d results checked, %0d tests left, %0d errors", cycles,
                 results, queue[0].size() + queue[1].size(), errors);
      end
      @(negedge clk);
    end

    // Every tile of every directed mode must have held overflowing vectors
    foreach (wrap_used[i, j]) begin
      if (wrap_used[i][j] && !wrap_seen[i][j]) begin
        errors++;
        $error("[tb] %0s: the vectors of tile %0d never overflowed in the directed products",
               op_names[i], j);
      end
    end
    foreach (op_codes[i]) begin
      if (op_codes[i] >= OP_MPY32L4 && !wrap_used[i][0]) begin
        errors++;
        $error("[tb] %0s: no directed product reached E3", op_names[i]);
      end
    end
    $display("[tb] %0d directed word and binary32 products reached E3", wrap_tests);

    // Every stage must have seen a stall with an instruction in it
    foreach (stage_stalls[i]) begin
      if (stage_stalls[i] == 0) begin
        errors++;
        $error("[tb] no stall hit an instruction in stage %0d", i);
      end
      if (fp_stage_stalls[i] == 0) begin
        errors++;
        $error("[tb] no stall hit a binary32 instruction in stage %0d", i);
      end
    end

    $display(
        "[tb] %0d cycles (%0d stalled), %0d results, %0d saturating, %0d chained, %0d with reference values",
        cycles, stall_cycles, results, saturations, chain_links, golden_checks);
    $display("[tb] stalls by stage E1 E2 E3 E4 result: %0d %0d %0d %0d %0d", stage_stalls[0],
             stage_stalls[1], stage_stalls[2], stage_stalls[3], stage_stalls[4]);
    $display("[tb] binary32: %0d results, %0d with flags; stalls by stage %0d %0d %0d %0d %0d",
             fp_results, fp_flagged, fp_stage_stalls[0], fp_stage_stalls[1], fp_stage_stalls[2],
             fp_stage_stalls[3], fp_stage_stalls[4]);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
