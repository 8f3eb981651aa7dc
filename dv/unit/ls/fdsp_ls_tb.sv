// .L/.S unit testbench

module fdsp_ls_tb;
  import fdsp_pkg::*;
  import fdsp_predecode_pkg::*;
  import fdsp_ls_model_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam slot_e SLOT_LU = SLOT_L2;
  localparam slot_e SLOT_SU = SLOT_S1;

  typedef struct {
    string group;
    logic [31:0] instr;
    logic [31:0] addr;
    logic [63:0] src1;
    logic [63:0] src2;
    bit sat_mode;
    bit pred;
    bit kill;
    bit has_golden;
    logic [31:0] golden;
  } test_t;

  typedef struct {
    bit valid;
    logic [4:0] reg_num;
    width_e width;
    logic [63:0] data;
    bit sat;
    logic [31:0] sat_instr;
  } expect_res_t;

  logic clk;
  logic rst_n;
  logic sat_mode;
  logic sat_event_l;
  logic sat_event_s;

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

  // Decoders of one .L and one .S slot, driven alone by the decode check
  uop_t [1:0] probe_uop;
  dec_t [1:0] probe_dec;

  fdsp_decode #(
      .SLOT(SLOT_LU)
  ) u_probe_l (
      .clk(clk),
      .rst_n(rst_n),
      .stall(1'b1),
      .kill(1'b0),
      .uop(probe_uop[0]),
      .dc_dec(probe_dec[0]),
      .e1_dec()
  );

  fdsp_decode #(
      .SLOT(SLOT_SU)
  ) u_probe_s (
      .clk(clk),
      .rst_n(rst_n),
      .stall(1'b1),
      .kill(1'b0),
      .uop(probe_uop[1]),
      .dc_dec(probe_dec[1]),
      .e1_dec()
  );
  fdsp_opnd_if opnd_l ();
  fdsp_opnd_if opnd_s ();
  fdsp_wport_if wp_l ();
  fdsp_wport_if wp_s ();
  fdsp_ctl_if ctl_l ();
  fdsp_ctl_if ctl_s ();

  fdsp_ls_unit #(
      .SLOT(SLOT_LU),
      .IS_S(1'b0)
  ) u_l (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_l.unit),
      .wp_int(wp_l.src),
      .ctl(ctl_l.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event_l)
  );

  fdsp_ls_unit #(
      .SLOT(SLOT_SU),
      .IS_S(1'b1)
  ) u_s (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_s.unit),
      .wp_int(wp_s.src),
      .ctl(ctl_s.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event_s)
  );

  // Control register contents seen by MVC from
  function automatic logic [31:0] ctl_value(logic [4:0] num);
    return {num, 3'b101, ~num, 3'b010, num ^ 5'h15, 11'h2A5};
  endfunction

  assign ctl_l.rd_data = ctl_value(ctl_l.rd_num);
  assign ctl_s.rd_data = ctl_value(ctl_s.rd_num);

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Tests waiting for each unit
  test_t l_queue[$];
  test_t s_queue[$];
  test_t l_dc;
  test_t s_dc;
  test_t l_e1;
  test_t s_e1;
  bit l_dc_valid;
  bit s_dc_valid;
  bit l_e1_valid;
  bit s_e1_valid;
  bit e1_pkt_valid;
  expect_res_t l_expect;
  expect_res_t s_expect;
  int unsigned errors;
  int unsigned committed_l;
  int unsigned committed_s;
  int unsigned saturations;
  int unsigned golden_checks;
  int unsigned cycles;
  int unsigned stall_cycles;

  // Draw random bits already cut to their width, so that no cast has to drop the rest
  function automatic logic [31:0] draw(int bits);
    return $urandom & ((32'd1 << bits) - 32'd1);
  endfunction

  // Encoding helpers
  function automatic logic [31:0] encode(logic [7:0] op, unit_e unit, logic side, logic [4:0] dst,
                                         logic [4:0] src2, logic [4:0] src1, logic x);
    return canon(3'd0, 1'b0, dst, src2, src1, x, op, unit, side);
  endfunction

  function automatic logic [4:0] random_reg(bit pair);
    logic [4:0] num;
    num = 5'(draw(5));
    if (pair) num[0] = 1'b0;
    return num;
  endfunction

  // Edge-biased lane values
  function automatic logic [63:0] edge_operand(int width);
    logic [63:0] v;
    longint lane;
    longint top;
    top = (longint'(1) << (width - 1));
    v   = {$urandom, $urandom};
    for (int i = 0; i < 64 / width; i++) begin
      case ($urandom_range(
          0, 9
      ))
        0: lane = 0;
        1: lane = 1;
        2: lane = -1;
        3: lane = top;
        4: lane = top - 1;
        5: lane = top + 1;
        6: lane = top - 2;
        7: lane = 2;
        default: lane = longint'({$urandom, $urandom});
      endcase
      for (int b = 0; b < width; b++) v[width*i+b] = lane[b];
    end
    return v;
  endfunction

  function automatic logic [63:0] uniform_operand(int width, longint lane);
    logic [63:0] v;
    for (int i = 0; i < 64 / width; i++) begin
      for (int b = 0; b < width; b++) v[width*i+b] = lane[b];
    end
    return v;
  endfunction

  // Small operand set of one lane width, edges first
  function automatic void operand_set(int width, int count, ref logic [63:0] set[$]);
    longint top;
    top = (longint'(1) << (width - 1));
    set.delete();
    set.push_back(64'd0);
    set.push_back(uniform_operand(width, top));
    set.push_back(uniform_operand(width, top - 1));
    set.push_back(uniform_operand(width, -1));
    set.push_back(uniform_operand(width, 1));
    while (set.size() < count) set.push_back(edge_operand(width));
  endfunction

  // Shift counts at the lane edges
  function automatic void count_set(int width, ref logic [63:0] set[$]);
    logic [31:0] counts[$];
    counts = '{
        0,
        1,
        width - 1,
        width,
        width + 1,
        31,
        32,
        33,
        63,
        64,
        256,
        32'h8000_0000,
        32'hFFFF_FFFF,
        32'hFFFF_FFE1
    };
    set.delete();
    foreach (counts[i]) set.push_back({$urandom, counts[i]});
    set.push_back({$urandom, 27'd0, 5'(draw(5))});
  endfunction

  // Bit-field descriptors at the position and width edges
  function automatic void field_set(ref logic [63:0] set[$]);
    logic [4:0] positions[$];
    logic [4:0] lengths  [$];
    positions = '{0, 1, 15, 31, 5'(draw(5))};
    lengths   = '{0, 7, 16, 31, 5'(draw(5))};
    set.delete();
    foreach (positions[p]) begin
      foreach (lengths[l]) begin
        set.push_back({$urandom, 22'(draw(22)), lengths[l], positions[p]});
      end
    end
  endfunction

  function automatic test_t make_test(string group, logic [31:0] instr, logic [63:0] src1,
                                      logic [63:0] src2, bit sat);
    test_t t;
    t.group = group;
    t.instr = instr;
    t.addr = {$urandom} & 32'hFFFF_FFFE;
    t.src1 = src1;
    t.src2 = src2;
    t.sat_mode = sat;
    t.pred = ($urandom_range(0, 9) != 0);
    t.kill = ($urandom_range(0, 19) == 0);
    t.has_golden = 1'b0;
    t.golden = '0;
    return t;
  endfunction

  // Queue one test on the .S unit and, unless it is .S only, one on the .L unit
  task automatic queue_both(string group, logic [7:0] op, bit pair_src1, bit pair_src2,
                            bit pair_dst, bit no_src1, logic [63:0] src1, logic [63:0] src2,
                            bit sat);
    logic [31:0] instr;
    logic [4:0] src1_field;
    logic x;
    src1_field = no_src1 ? 5'd0 : random_reg(pair_src1);
    x = 1'(draw(1));
    instr = encode(op, UNIT_S, 1'b0, random_reg(pair_dst), random_reg(pair_src2), src1_field, x);
    s_queue.push_back(make_test(group, instr, src1, src2, sat));
    instr = encode(op, UNIT_L, 1'b1, random_reg(pair_dst), random_reg(pair_src2), src1_field, x);
    l_queue.push_back(make_test(group, instr, src1, src2, sat));
  endtask

  // Scalar forms, all pairs of a small set
  task automatic queue_scalar(logic [7:0] op, string name, int count);
    logic [63:0] set[$];
    logic [63:0] firsts[$];
    case (op)
      OP_SHL, OP_SHRA, OP_SHRL: count_set(32, firsts);
      OP_EXTU, OP_EXT, OP_SET, OP_CLR: field_set(firsts);
      default: operand_set(32, count, firsts);
    endcase
    operand_set(32, count, set);
    foreach (firsts[i]) begin
      foreach (set[j]) begin
        queue_both(name, op, 1'b0, 1'b0, 1'b0, 1'b0, firsts[i], set[j], 1'(draw(1)));
      end
    end
    $display("[tb] queued %0s: %0d pairs", name, firsts.size() * set.size());
  endtask

  // Constant forms, every constant against a small set
  task automatic queue_constant(logic [7:0] op, string name, int count);
    logic [63:0] set[$];
    logic [31:0] instr;
    operand_set(32, count, set);
    for (int cst = 0; cst < 32; cst++) begin
      foreach (set[j]) begin
        instr = encode(op, UNIT_S, 1'b0, random_reg(1'b0), random_reg(1'b0), 5'(cst), 1'(draw(1)));
        s_queue.push_back(make_test(
                          name, instr, {$urandom, {{27{cst[4]}}, cst[4:0]}}, set[j], 1'(draw(1))));
        instr = encode(op, UNIT_L, 1'b1, random_reg(1'b0), random_reg(1'b0), 5'(cst), 1'(draw(1)));
        l_queue.push_back(make_test(
                          name, instr, {$urandom, {{27{cst[4]}}, cst[4:0]}}, set[j], 1'(draw(1))));
      end
    end
    $display("[tb] queued %0s: %0d cases", name, 32 * set.size());
  endtask

  // Lane forms in both lane modes
  task automatic queue_lane(logic [4:0] group, string name, int count);
    logic [63:0] set[$];
    logic [63:0] firsts[$];
    logic [7:0] op;
    int width;
    bit shift;
    shift = group == GRP_SHLV || group == GRP_SHRAV || group == GRP_SHRLV;
    for (int code = 0; code < 3; code++) begin
      op = {group, 3'(code)};
      width = 8 << code;
      operand_set(width, count, set);
      if (shift) count_set(width, firsts);
      else operand_set(width, count, firsts);
      for (int sat = 0; sat < 2; sat++) begin
        foreach (firsts[i]) begin
          foreach (set[j]) begin
            queue_both($sformatf("%0s.%0d", name, width), op, 1'b1, 1'b1, 1'b1, 1'b0, firsts[i],
                       set[j], 1'(sat));
          end
        end
      end
      $display("[tb] queued %0s with %0d-bit lanes: %0d pairs in each lane mode", name, width,
               firsts.size() * set.size());
    end
  endtask

  task automatic queue_pack(logic [7:0] op, string name, int count);
    logic [63:0] set[$];
    logic [63:0] firsts[$];
    bit no_src1;
    no_src1 = op == OP_MVD || op == OP_UNPKLU || op == OP_UNPKHU || op == OP_UNPKL ||
        op == OP_UNPKH;
    operand_set((op == OP_RSPACK || op == OP_SPACK) ? 32 : 8, count, set);
    operand_set((op == OP_RSPACK || op == OP_SPACK) ? 16 : 8, count, firsts);
    if (op == OP_RSPACK || op == OP_SPACK) begin
      set.push_back({32'h7FFF_8000, 32'h7FFF_7FFF});
      set.push_back({32'hFFFF_8000, 32'hFFFF_7FFF});
      set.push_back({32'h0000_8000, 32'hFFFF_8001});
      set.push_back({32'h8000_0000, 32'h8000_7FFF});
    end
    for (int sat = 0; sat < 2; sat++) begin
      foreach (firsts[i]) begin
        foreach (set[j]) begin
          queue_both(name, op, 1'b1, 1'b1, 1'b1, no_src1, firsts[i], set[j], 1'(sat));
        end
      end
    end
    $display("[tb] queued %0s: %0d pairs in each lane mode", name, firsts.size() * set.size());
  endtask

  // .S moves, branches and control register moves
  task automatic queue_s_only(int count);
    logic [31:0] instr;
    logic [15:0] cst;
    logic [20:0] disp;
    logic [4:0] num;
    logic [15:0] csts[$];
    logic [20:0] disps[$];
    logic [4:0] writable[$];
    logic [4:0] readable[$];

    csts = '{16'h0000, 16'h7FFF, 16'h8000, 16'hFFFF, 16'h0001, 16'(draw(16)), 16'(draw(16))};
    foreach (csts[i]) begin
      for (int k = 0; k < count; k++) begin
        cst   = csts[i];
        instr = {3'd0, 1'b0, random_reg(1'b0), cst, SFMT_MVK, UNIT_S, 1'b0, 1'b0};
        s_queue.push_back(make_test(
                          "MVK", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
        instr = {3'd0, 1'b0, random_reg(1'b0), cst, SFMT_MVKH, UNIT_S, 1'b0, 1'b0};
        s_queue.push_back(make_test(
                          "MVKH", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      end
    end

    disps = '{
        21'h000000,
        21'h0FFFFF,
        21'h100000,
        21'h1FFFFF,
        21'h000001,
        21'(draw(21)),
        21'(draw(21))
    };
    foreach (disps[i]) begin
      for (int k = 0; k < count; k++) begin
        disp  = disps[i];
        instr = {3'd0, 1'b0, disp, SFMT_BDISP, UNIT_S, 1'b0, 1'b0};
        s_queue.push_back(
            make_test("B disp", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      end
    end
    for (int k = 0; k < 8 * count; k++) begin
      instr = encode(OP_BREG, UNIT_S, 1'b0, 5'd0, random_reg(1'b0), 5'd0, 1'(draw(1)));
      s_queue.push_back(make_test(
                        "B reg", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      instr = encode(OP_BIRP, UNIT_S, 1'b0, 5'd0, 5'd0, 5'd0, 1'b0);
      s_queue.push_back(make_test(
                        "B IRP", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      instr = encode(OP_BNRP, UNIT_S, 1'b0, 5'd0, 5'd0, 5'd0, 1'b0);
      s_queue.push_back(make_test(
                        "B NRP", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
    end

    for (int n = 0; n < 32; n++) begin
      num = 5'(n);
      if (ctl_reg_writable(num)) writable.push_back(num);
      if (ctl_reg_defined(num)) readable.push_back(num);
    end
    foreach (writable[i]) begin
      for (int k = 0; k < count; k++) begin
        instr = encode(OP_MVCTO, UNIT_S, 1'b0, writable[i], random_reg(1'b0), 5'd0, 1'(draw(1)));
        s_queue.push_back(
            make_test("MVC to", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      end
    end
    foreach (readable[i]) begin
      for (int k = 0; k < count; k++) begin
        instr = encode(OP_MVCFR, UNIT_S, 1'b0, random_reg(1'b0), readable[i], 5'd0, 1'b0);
        s_queue.push_back(
            make_test("MVC from", instr, {$urandom, $urandom}, {$urandom, $urandom}, 1'(draw(1))));
      end
    end
    $display("[tb] queued .S moves, branches and MVC: %0d cases", s_queue.size());
  endtask

  // Table II of "A Versatile Computation Module for Adaptable Multimedia Processors"
  // and the examples of the lane mode description
  task automatic queue_golden();
    logic [31:0] srcs1[4];
    logic [31:0] srcs2[4];
    logic [31:0] results[4];
    bit modes[4];
    test_t t;
    srcs1   = '{32'h8081_8200, 32'h85CA_009F, 32'h0000_0080, 32'h0000_0080};
    srcs2   = '{32'h7F7F_FF7F, 32'h39ED_8166, 32'h0000_0080, 32'h0000_0080};
    results = '{32'h0100_7F7F, 32'h4249_7F05, 32'h0000_007F, 32'h0000_0000};
    modes   = '{1'b0, 1'b0, 1'b1, 1'b0};
    for (int i = 0; i < 4; i++) begin
      for (int sat = 0; sat < 2; sat++) begin
        if (i >= 2 && sat != 0) continue;
        for (int side = 0; side < 2; side++) begin
          t = make_test(
              "ABSADDV golden",
              encode(
                  {
                    GRP_ABSADDV, LANE_8
                  },
                  (side != 0) ? UNIT_L : UNIT_S,
                  1'(side),
                  random_reg(
                      1'b1
                  ),
                  random_reg(
                      1'b1
                  ),
                  random_reg(
                      1'b1
                  ),
                  1'b0
              ),
              {
                $urandom, srcs1[i]
              },
              {
                $urandom, srcs2[i]
              },
              (i >= 2) ? modes[i] : 1'(sat)
          );
          t.has_golden = 1'b1;
          t.golden = results[i];
          if (side != 0) l_queue.push_front(t);
          else s_queue.push_front(t);
        end
      end
    end
    $display("[tb] queued ABSADDV examples with published results");
  endtask

  // Build the packet and check what the units present
  function automatic uop_t make_uop(test_t t, bit valid);
    uop_t u;
    u.valid = valid;
    u.instr = t.instr;
    return u;
  endfunction

  // Target that DP adds for the .S slot
  function automatic logic [31:0] dp_target(test_t t);
    predec_t pd;
    pd = predecode(t.instr);
    return t.addr + pd.disp;
  endfunction

  function automatic packet_t make_packet(bit valid, bit l_valid, test_t l, bit s_valid, test_t s);
    packet_t p;
    p = '0;
    p.valid = valid;
    p.nop_count = 4'd1;
    p.uop[SLOT_LU] = make_uop(l, l_valid);
    p.uop[SLOT_SU] = make_uop(s, s_valid);
    p.branch_target[SLOT_SU[2]] = dp_target(s);
    return p;
  endfunction

  task automatic check_result(string unit, expect_res_t e, wres_t r);
    if (r.valid !== e.valid) begin
      errors++;
      $error("[tb] %0s result valid %0b, expected %0b", unit, r.valid, e.valid);
    end else if (e.valid && (r.reg_num !== e.reg_num || r.width !== e.width ||
                             r.data[63:0] !== e.data || r.data[127:64] !== '0)) begin
      errors++;
      $error("[tb] %0s result %0d/%0d/%h, expected %0d/%0d/%h", unit, r.reg_num, r.width, r.data,
             e.reg_num, e.width, e.data);
    end
  endtask

  // Compare the E1 outputs of one unit and work out its next result register
  task automatic check_e1(string unit, bit is_s, bit present, test_t t, bit stall, logic sat_event,
                          fdsp_pkg::br_kind_e br_kind, logic br_valid, logic [31:0] br_target,
                          logic mvc_valid, logic [4:0] mvc_num, logic [31:0] mvc_data,
                          inout expect_res_t next, inout int unsigned committed);
    predec_t pd;
    ls_expect_t m;
    bit active;
    bit commit;
    bit exp_br;
    br_kind_e exp_kind;
    logic [31:0] exp_target;

    pd = predecode(t.instr);
    active = present && e1_pkt_valid && t.pred;
    commit = active && !stall && !issue.e1_kill;
    m = model_ls(t.instr, t.src1, t.src2, sat_mode, ctl_value(pd.ctl_num));

    if (present && pd.undef) begin
      errors++;
      $error("[tb] %0s test %0s encodes an undefined instruction %h", unit, t.group, t.instr);
    end

    // The saturation event is registered with the result of the last unstalled cycle
    if (sat_event !== next.sat) begin
      errors++;
      $error("[tb] %0s sat_event %0b, expected %0b (instr %h of the last issue cycle)", unit,
             sat_event, next.sat, next.sat_instr);
    end

    // Branch and MVC outputs
    exp_br = is_s && active && pd.branch != BRK_NONE;
    exp_kind = (pd.branch == BRK_IRP) ? BR_IRP : (pd.branch == BRK_NRP) ? BR_NRP : BR_NORMAL;
    exp_target = (pd.branch == BRK_REG) ? {t.src2[31:1], 1'b0} :
        t.addr + {{10{t.instr[27]}}, t.instr[27:7], 1'b0};
    if (br_valid !== exp_br) begin
      errors++;
      $error("[tb] %0s %0s br_valid %0b, expected %0b", unit, t.group, br_valid, exp_br);
    end
    if (exp_br && br_kind !== exp_kind) begin
      errors++;
      $error("[tb] %0s %0s br_kind %0d, expected %0d", unit, t.group, br_kind, exp_kind);
    end
    if (exp_br && exp_kind == BR_NORMAL && br_target !== exp_target) begin
      errors++;
      $error("[tb] %0s %0s br_target %h, expected %h", unit, t.group, br_target, exp_target);
    end
    if (mvc_valid !== (is_s && active && pd.mvc_to)) begin
      errors++;
      $error("[tb] %0s %0s mvc_valid %0b", unit, t.group, mvc_valid);
    end
    if (is_s && active && pd.mvc_to && (mvc_num !== t.instr[27:23] ||
                                        mvc_data !== t.src2[31:0])) begin
      errors++;
      $error("[tb] %0s MVC to %0d = %h, expected %0d = %h", unit, mvc_num, mvc_data,
             t.instr[27:23], t.src2[31:0]);
    end

    // Result register after the edge
    if (!stall) begin
      next.valid = commit && pd.wr.en;
      next.sat = commit && m.saturated;
      next.sat_instr = t.instr;
      if (commit && pd.wr.en) begin
        next.reg_num = t.instr[27:23];
        next.width = m.wide ? W64 : W32;
        next.data = m.value;
        committed++;
        if (m.saturated) saturations++;
        if (t.has_golden) begin
          golden_checks++;
          if (m.value[31:0] !== t.golden) begin
            errors++;
            $error("[tb] model gives %h for %0s, published %h", m.value[31:0], t.group, t.golden);
          end
          next.data[31:0] = t.golden;
        end
      end
    end
  endtask

  // Expected DC decode of one register read or write
  typedef struct packed {
    logic en;
    logic [4:0] reg_num;
    width_e width;
    logic xpath;
  } want_read_t;

  function automatic want_read_t want_reg(logic [4:0] num, width_e width, logic xpath);
    return '{en: 1'b1, reg_num: num, width: width, xpath: xpath};
  endfunction

  function automatic bit read_differs(rd_spec_t got, want_read_t want);
    return got.en !== want.en ||
        (want.en && (got.reg_num !== want.reg_num || got.width !== want.width ||
                     got.xpath !== want.xpath));
  endfunction

  // DC decode of every defined .L and .S register-format opcode and of the .S formats.
  // The classes follow the opcode tables of the instruction set, in hex.
  task automatic check_decode();
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic [15:0] cst16;
    logic x;
    logic [31:0] instr;
    want_read_t want_rd1;
    want_read_t want_rd2;
    want_read_t want_wr;
    logic [2:0] want_lat;
    logic want_cst_en;
    logic [31:0] want_cst;
    branch_e want_branch;
    logic want_mvc_to;
    logic want_mvc_from;
    logic [4:0] want_ctl;
    bit defined;
    bit ignore_rd1;
    bit pair1;
    bit pair2;
    bit pair_dst;
    int checked;
    dec_t got;
    logic [4:0] control_regs[] = '{CR_CSR, CR_IER, CR_AMR, CR_FPCR, CR_LMR};

    checked = 0;
    for (int is_s = 0; is_s < 2; is_s++) begin
      for (int code = 0; code < 256; code++) begin
        op = 8'(code);
        for (int n = 0; n < 4; n++) begin
          want_rd1 = '0;
          want_rd2 = '0;
          want_wr = '0;
          want_lat = 3'd1;
          want_cst_en = 1'b0;
          want_cst = '0;
          want_branch = BRK_NONE;
          want_mvc_to = 1'b0;
          want_mvc_from = 1'b0;
          want_ctl = '0;
          defined = 1'b1;
          ignore_rd1 = 1'b0;
          pair1 = 1'b0;
          pair2 = 1'b0;
          pair_dst = 1'b0;
          dst = 5'(draw(5));
          src2 = 5'(draw(5));
          src1 = 5'(draw(5));
          cst16 = 16'(draw(16));
          x = 1'(draw(1));

          if (is_s && op[2:0] >= 3'd5) begin
            // .S formats
            x = 1'b0;
            if (op[2:0] == 3'd6) begin
              want_wr = want_reg(dst, W32, 1'b0);
              want_cst = {{16{cst16[15]}}, cst16};
            end else if (op[2:0] == 3'd5) begin
              want_rd2 = want_reg(dst, W32, 1'b0);
              want_wr = want_reg(dst, W32, 1'b0);
              want_cst = {cst16, 16'd0};
            end else begin
              want_branch = BRK_DISP;
            end
          end else if (op inside {8'h08, 8'h0A, 8'h10, 8'h12, 8'h14, 8'h18, 8'h20, 8'h22, 8'h28,
                                  8'h30, 8'h32, 8'h38, 8'h3A, 8'h3C, 8'h40, 8'h41, 8'h42, 8'h43,
                                  8'h48, 8'h50, 8'h51, 8'h52, 8'h53}) begin
            // Scalar, register src1
            want_rd1 = want_reg(src1, W32, 1'b0);
            ignore_rd1 = op == 8'h48;
            want_rd2 = want_reg(src2, W32, x);
            want_wr = want_reg(dst, W32, 1'b0);
          end else if (op inside {8'h09, 8'h0B, 8'h11, 8'h13, 8'h19, 8'h21, 8'h23, 8'h29, 8'h31,
                                  8'h33, 8'h39, 8'h3B}) begin
            // Scalar K forms
            want_cst_en = 1'b1;
            want_cst = {{27{src1[4]}}, src1};
            want_rd2 = want_reg(src2, W32, x);
            want_wr = want_reg(dst, W32, 1'b0);
          end else if (op >= 8'h60 && op <= 8'hCA && op[2:0] <= 3'd2) begin
            // Lane forms, the shifts with a single count register
            pair1 = !(op[7:3] inside {5'h17, 5'h18, 5'h19});
            if (!pair1) want_rd1 = want_reg(src1, W32, 1'b0);
            pair2 = 1'b1;
            pair_dst = 1'b1;
          end else if (op inside {8'h49, 8'hD8, 8'hD9, 8'hDA, 8'hDB}) begin
            // Pair moves and unpacks, no src1
            src1 = '0;
            pair2 = 1'b1;
            pair_dst = 1'b1;
          end else if (op inside {8'hD0, 8'hD1, 8'hE0, 8'hE1, 8'hE8, 8'hE9}) begin
            // Packs and the binary32 pair forms
            pair1 = 1'b1;
            pair2 = 1'b1;
            pair_dst = 1'b1;
            if (op[3]) want_lat = 3'd4;
          end else if (op inside {8'hEA, 8'hEB}) begin
            // Binary32 conversions
            src1 = '0;
            want_rd2 = want_reg(src2, W32, x);
            want_wr = want_reg(dst, W32, 1'b0);
            want_lat = 3'd4;
          end else if (is_s && op == 8'hF0) begin
            dst = '0;
            src1 = '0;
            want_branch = BRK_REG;
            want_rd2 = want_reg(src2, W32, x);
          end else if (is_s && (op == 8'hF1 || op == 8'hF2)) begin
            dst = '0;
            src2 = '0;
            src1 = '0;
            x = 1'b0;
            want_branch = (op == 8'hF1) ? BRK_IRP : BRK_NRP;
          end else if (is_s && op == 8'hF3) begin
            dst = control_regs[draw(2)];
            src1 = '0;
            want_mvc_to = 1'b1;
            want_ctl = dst;
            want_rd2 = want_reg(src2, W32, x);
          end else if (is_s && op == 8'hF4) begin
            src2 = control_regs[draw(2)];
            src1 = '0;
            x = 1'b0;
            want_mvc_from = 1'b1;
            want_ctl = src2;
            want_wr = want_reg(dst, W32, 1'b0);
          end else begin
            defined = 1'b0;
          end
          if (!defined) break;

          // Pair operands take even registers
          if (pair1) begin
            src1[0] = 1'b0;
            want_rd1 = want_reg(src1, W64, 1'b0);
          end else if (want_rd1.en) begin
            want_rd1.reg_num = src1;
          end
          if (pair2) begin
            src2[0] = 1'b0;
            want_rd2 = want_reg(src2, W64, x);
          end else if (want_rd2.en) begin
            want_rd2.reg_num = src2;
          end
          if (pair_dst) begin
            dst[0] = 1'b0;
            want_wr = want_reg(dst, W64, 1'b0);
          end else if (want_wr.en) begin
            want_wr.reg_num = dst;
          end
          if (is_s && op[2:0] >= 3'd5) begin
            instr = {3'd0, 1'b0, dst, cst16, op[2:0], 2'(UNIT_S), 1'b0, 1'b0};
            if (op[2:0] == 3'd5) want_rd2.reg_num = dst;
          end else begin
            instr = encode(op, is_s ? UNIT_S : UNIT_L, 1'(draw(1)), dst, src2, src1, x);
          end

          probe_uop[is_s].valid = 1'b1;
          probe_uop[is_s].instr = instr;
          #1;
          got = probe_dec[is_s];
          checked++;
          if ((!ignore_rd1 && read_differs(got.rd1, want_rd1)) || read_differs(got.rd2, want_rd2) ||
              got.rd3.en !== 1'b0 || got.wr.en !== want_wr.en ||
              (want_wr.en && (got.wr.reg_num !== want_wr.reg_num ||
                              got.wr.width !== want_wr.width || got.wr.lat !== want_lat)) ||
              got.wr_base.en !== 1'b0 || got.src1_cst !== want_cst_en ||
              ((want_cst_en || (is_s && op[2:0] inside {3'd5, 3'd6})) && got.cst !== want_cst) ||
              got.branch !== want_branch || got.mvc_to !== want_mvc_to ||
              got.mvc_from !== want_mvc_from ||
              ((want_mvc_to || want_mvc_from) && got.ctl_num !== want_ctl) ||
              got.mem !== 1'b0 || got.store !== 1'b0) begin
            errors++;
            $error("[tb] %0s decode of %h (op %h): rd1 %p rd2 %p wr %p cst %0b %h branch %0d mvc %0b%0b %0d",
                   is_s ? ".S" : ".L", instr, op, got.rd1, got.rd2, got.wr, got.src1_cst, got.cst,
                   got.branch, got.mvc_to, got.mvc_from, got.ctl_num);
          end
        end
      end
    end
    probe_uop = '0;
    $display("[tb] checked the DC decode of %0d .L and .S encodings", checked);
  endtask

  task automatic check_l_quiet();
    if (ctl_l.br_valid !== 1'b0 || ctl_l.mvc_valid !== 1'b0 || ctl_l.br_target !== '0 ||
        ctl_l.mvc_num !== '0 || ctl_l.mvc_data !== '0 || ctl_l.rd_num !== '0) begin
      errors++;
      $error("[tb] .L unit drives a control output");
    end
  endtask

  // Advance the pipeline by one unstalled cycle
  task automatic advance(bit bubble);
    e1_pkt_valid = issue.dc_pkt.valid;
    l_e1 = l_dc;
    s_e1 = s_dc;
    l_e1_valid = l_dc_valid;
    s_e1_valid = s_dc_valid;
    issue.e1_pkt = issue.dc_pkt;

    l_dc_valid = 1'b0;
    s_dc_valid = 1'b0;
    if (!bubble && l_queue.size() > 0) begin
      l_dc = l_queue.pop_front();
      l_dc_valid = 1'b1;
    end
    if (!bubble && s_queue.size() > 0 && (!l_dc_valid || s_queue[0].sat_mode == l_dc.sat_mode))
        begin
      s_dc = s_queue.pop_front();
      s_dc_valid = 1'b1;
    end
    issue.dc_pkt = make_packet(!bubble, l_dc_valid, l_dc, s_dc_valid, s_dc);
  endtask

  // Tests annulled or not run go round again
  task automatic requeue();
    if (l_e1_valid && !(e1_pkt_valid && l_e1.pred && !issue.e1_kill)) begin
      l_e1.pred = ($urandom_range(0, 9) != 0);
      l_e1.kill = ($urandom_range(0, 19) == 0);
      l_queue.push_back(l_e1);
    end
    if (s_e1_valid && !(e1_pkt_valid && s_e1.pred && !issue.e1_kill)) begin
      s_e1.pred = ($urandom_range(0, 9) != 0);
      s_e1.kill = ($urandom_range(0, 19) == 0);
      s_queue.push_back(s_e1);
    end
  endtask

  // Drive the E1 inputs of the current packet
  task automatic drive_e1();
    sat_mode = l_e1_valid ? l_e1.sat_mode : s_e1.sat_mode;
    opnd_l.src1 = {$urandom, $urandom, l_e1.src1};
    opnd_l.src2 = {$urandom, $urandom, l_e1.src2};
    opnd_l.src3 = {$urandom, $urandom};
    opnd_s.src1 = {$urandom, $urandom, s_e1.src1};
    opnd_s.src2 = {$urandom, $urandom, s_e1.src2};
    opnd_s.src3 = {$urandom, $urandom};
    issue.e1_pred = '0;
    issue.e1_pred[SLOT_LU] = l_e1_valid && l_e1.pred;
    issue.e1_pred[SLOT_SU] = s_e1_valid && s_e1.pred;
    issue.e1_kill = (l_e1_valid && l_e1.kill) || (s_e1_valid && s_e1.kill);
  endtask

  initial begin
    int count;
    int stall_percent;
    bit stall;
    bit bubble;
    bit last_stall;
    logic [7:0] scalar_ops[$];
    string scalar_names[$];
    logic [7:0] constant_ops[$];
    string constant_names[$];
    logic [4:0] lane_groups[$];
    string lane_names[$];
    logic [7:0] pack_ops[$];
    string pack_names[$];

    if (!$value$plusargs("count=%d", count)) count = 9;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;

    errors = 0;
    committed_l = 0;
    committed_s = 0;
    saturations = 0;
    golden_checks = 0;
    cycles = 0;
    stall_cycles = 0;

    scalar_ops = '{
        OP_ADD,
        OP_SUB,
        OP_AND,
        OP_OR,
        OP_ANDN,
        OP_XOR,
        OP_SHL,
        OP_SHRA,
        OP_SHRL,
        OP_CMPEQ,
        OP_CMPGT,
        OP_CMPGTU,
        OP_CMPLT,
        OP_CMPLTU,
        OP_MIN,
        OP_MAX,
        OP_MINU,
        OP_MAXU,
        OP_MV,
        OP_EXTU,
        OP_EXT,
        OP_SET,
        OP_CLR
    };
    scalar_names = '{
        "ADD",
        "SUB",
        "AND",
        "OR",
        "ANDN",
        "XOR",
        "SHL",
        "SHRA",
        "SHRL",
        "CMPEQ",
        "CMPGT",
        "CMPGTU",
        "CMPLT",
        "CMPLTU",
        "MIN",
        "MAX",
        "MINU",
        "MAXU",
        "MV",
        "EXTU",
        "EXT",
        "SET",
        "CLR"
    };
    constant_ops = '{
        OP_ADDK,
        OP_SUBK,
        OP_ANDK,
        OP_ORK,
        OP_XORK,
        OP_SHLK,
        OP_SHRAK,
        OP_SHRLK,
        OP_CMPEQK,
        OP_CMPGTK,
        OP_CMPGTUK,
        OP_CMPLTK
    };
    constant_names = '{
        "ADDK",
        "SUBK",
        "ANDK",
        "ORK",
        "XORK",
        "SHLK",
        "SHRAK",
        "SHRLK",
        "CMPEQK",
        "CMPGTK",
        "CMPGTUK",
        "CMPLTK"
    };
    lane_groups = '{
        GRP_ADDV,
        GRP_SUBV,
        GRP_ABSADDV,
        GRP_ABSDIFV,
        GRP_MINV,
        GRP_MAXV,
        GRP_MINUV,
        GRP_MAXUV,
        GRP_CMPEQV,
        GRP_CMPGTV,
        GRP_CMPGTUV,
        GRP_SHLV,
        GRP_SHRAV,
        GRP_SHRLV
    };
    lane_names = '{
        "ADDV",
        "SUBV",
        "ABSADDV",
        "ABSDIFV",
        "MINV",
        "MAXV",
        "MINUV",
        "MAXUV",
        "CMPEQV",
        "CMPGTV",
        "CMPGTUV",
        "SHLV",
        "SHRAV",
        "SHRLV"
    };
    pack_ops = '{
        OP_MVD,
        OP_PACKL,
        OP_PACKH,
        OP_UNPKLU,
        OP_UNPKHU,
        OP_UNPKL,
        OP_UNPKH,
        OP_RSPACK,
        OP_SPACK
    };
    pack_names = '{
        "MVD",
        "PACKL",
        "PACKH",
        "UNPKLU",
        "UNPKHU",
        "UNPKL",
        "UNPKH",
        "RSPACK",
        "SPACK"
    };

    // Hold reset through the decode check, which takes simulated time
    rst_n = 1'b0;
    probe_uop = '0;
    check_decode();

    // Queue the tests
    foreach (scalar_ops[i]) queue_scalar(scalar_ops[i], scalar_names[i], count);
    foreach (constant_ops[i]) queue_constant(constant_ops[i], constant_names[i], count);
    foreach (lane_groups[i]) queue_lane(lane_groups[i], lane_names[i], count);
    foreach (pack_ops[i]) queue_pack(pack_ops[i], pack_names[i], count);
    queue_s_only(count);
    queue_golden();
    $display("[tb] %0d tests for .L, %0d for .S, stalls in %0d%% of cycles", l_queue.size(),
             s_queue.size(), stall_percent);

    // Reset with an empty pipeline
    rst_n = 1'b0;
    l_dc_valid = 1'b0;
    s_dc_valid = 1'b0;
    l_e1_valid = 1'b0;
    s_e1_valid = 1'b0;
    e1_pkt_valid = 1'b0;
    l_dc = make_test("none", 32'd0, '0, '0, 1'b0);
    s_dc = l_dc;
    l_e1 = l_dc;
    s_e1 = l_dc;
    issue.dc_pkt = '0;
    issue.e1_pkt = '0;
    issue.stall = 1'b0;
    drive_e1();
    l_expect = '{valid: 1'b0, reg_num: '0, width: W32, data: '0, sat: 1'b0, sat_instr: '0};
    s_expect = l_expect;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_stall = 1'b1;

    // Run until both queues and the pipeline are empty
    while (l_queue.size() > 0 || s_queue.size() > 0 || l_dc_valid || s_dc_valid ||
           l_e1_valid || s_e1_valid) begin
      cycles++;
      if (cycles > CYCLE_LIMIT) begin
        errors++;
        $error("[tb] watchdog: %0d cycles without finishing", CYCLE_LIMIT);
        break;
      end

      // Registered results of the last edge
      check_result(".L", l_expect, wp_l.res);
      check_result(".S", s_expect, wp_s.res);

      if (!last_stall) begin
        requeue();
        bubble = ($urandom_range(0, 29) == 0);
        advance(bubble);
      end
      stall = ($urandom_range(0, 99) < stall_percent);
      issue.stall = stall;
      drive_e1();
      #1;

      check_e1(".L", 1'b0, l_e1_valid, l_e1, stall, sat_event_l, ctl_l.br_kind, ctl_l.br_valid,
               ctl_l.br_target, ctl_l.mvc_valid, ctl_l.mvc_num, ctl_l.mvc_data, l_expect,
               committed_l);
      check_e1(".S", 1'b1, s_e1_valid, s_e1, stall, sat_event_s, ctl_s.br_kind, ctl_s.br_valid,
               ctl_s.br_target, ctl_s.mvc_valid, ctl_s.mvc_num, ctl_s.mvc_data, s_expect,
               committed_s);
      check_l_quiet();
      if (stall) stall_cycles++;
      last_stall = stall;

      if (cycles % 10000 == 0) begin
        $display("[tb] cycle %0d: %0d .L and %0d .S results checked, %0d left, %0d errors", cycles,
                 committed_l, committed_s, l_queue.size() + s_queue.size(), errors);
      end
      @(negedge clk);
    end

    // Let the last results out
    issue.stall = 1'b0;
    check_result(".L", l_expect, wp_l.res);
    check_result(".S", s_expect, wp_s.res);

    $display(
        "[tb] %0d cycles (%0d stalled), %0d .L and %0d .S results, %0d saturating, %0d published examples",
        cycles, stall_cycles, committed_l, committed_s, saturations, golden_checks);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
