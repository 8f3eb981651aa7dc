// Binary32 pipe testbench

module fdsp_fp_tb;
  import fdsp_pkg::*;
  import fdsp_fp_vectors_pkg::*;

  localparam int unsigned UNITS = 2;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned PROGRESS_STEP = 2000;
  localparam slot_e SLOTS[UNITS] = '{SLOT_L1, SLOT_S2};

  typedef struct {
    string group;
    bit fp;
    logic [7:0] op;
    logic [1:0] rm;
    logic [63:0] src1;
    logic [63:0] src2;
    logic [63:0] result;
    logic [3:0] flags;
  } job_t;

  typedef struct {
    int unsigned due;
    string group;
    logic [4:0] reg_num;
    width_e width;
    logic [63:0] data;
    logic [3:0] flags;
    logic [63:0] src1;
    logic [63:0] src2;
    logic [1:0] rm;
  } expect_t;

  logic clk;
  logic rst_n;
  logic [1:0] fpcr_rm[UNITS];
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
  fdsp_opnd_if opnd[UNITS] ();
  fdsp_wport_if wp[UNITS] ();

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_dut
    fdsp_fp_unit #(
        .SLOT(SLOTS[unit])
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .issue(issue.unit),
        .opnd(opnd[unit].unit),
        .wp_fp(wp[unit].src),
        .fpcr_rm(fpcr_rm[unit]),
        .fp_flags(fp_flags[unit])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  job_t queue[UNITS][$];
  job_t e1_job[UNITS];
  bit e1_has_job[UNITS];
  bit e1_pred[UNITS];
  expect_t pending[UNITS][$];
  wres_t res_seen[UNITS];
  logic [3:0] flags_seen[UNITS];
  int unsigned issue_count;
  int unsigned cycles;
  int unsigned stall_cycles;
  int unsigned errors;
  int unsigned checked[UNITS];
  int unsigned annulled[UNITS];
  int unsigned foreign[UNITS];
  int unsigned jobs_total[UNITS];
  bit stall;
  bit kill;
  bit packet_valid;

  function automatic logic [31:0] draw(int bits);
    return $urandom & ((32'd1 << bits) - 32'd1);
  endfunction

  function automatic job_t make_job(string group, logic [7:0] op, logic [1:0] rm, logic [63:0] src1,
                                    logic [63:0] src2, logic [63:0] result, logic [3:0] flags);
    job_t job;
    job.group = group;
    job.fp = 1'b1;
    job.op = op;
    job.rm = rm;
    job.src1 = src1;
    job.src2 = src2;
    job.result = result;
    job.flags = flags;
    return job;
  endfunction

  // Queue one job on every unit
  task automatic queue_all(job_t job);
    for (int unit = 0; unit < UNITS; unit++) queue[unit].push_back(job);
  endtask

  // Pair vectors of one rounding mode into FADD2 or FSUB2 jobs, each vector once in each lane
  task automatic queue_pairs(string group, logic [7:0] op, fp_operation_e operation);
    fp_vector_t vectors[$];
    fp_vector_t by_mode[4][$];
    fp_vector_t low;
    fp_vector_t high;
    int count;
    int size;
    count = fp_vectors_read(operation, vectors);
    foreach (vectors[i]) by_mode[vectors[i].mode].push_back(vectors[i]);
    for (int mode = 0; mode < 4; mode++) begin
      size = by_mode[mode].size();
      for (int i = 0; i < size; i++) begin
        low  = by_mode[mode][i];
        high = by_mode[mode][(i+1)%size];
        queue_all(make_job(
                  group,
                  op,
                  2'(mode),
                  {
                    high.b[31:0], low.b[31:0]
                  },
                  {
                    high.a[31:0], low.a[31:0]
                  },
                  {
                    high.result[31:0], low.result[31:0]
                  },
                  low.flags | high.flags
                  ));
      end
    end
    $display("[tb] queued %0s: %0d vectors from %0s as %0d pairs", group, count, fp_vectors_file(
             operation), count);
  endtask

  // Single-register jobs, the unused halves random
  task automatic queue_singles(string group, logic [7:0] op, fp_operation_e operation);
    fp_vector_t vectors[$];
    int count;
    count = fp_vectors_read(operation, vectors);
    foreach (vectors[i]) begin
      queue_all(make_job(
                group,
                op,
                vectors[i].mode,
                {
                  $urandom, $urandom
                },
                {
                  $urandom, vectors[i].a[31:0]
                },
                {
                  32'd0, vectors[i].result[31:0]
                },
                vectors[i].flags
                ));
    end
    $display("[tb] queued %0s: %0d vectors from %0s", group, count, fp_vectors_file(operation));
  endtask

  // Hand-worked cases, flags {inexact, underflow, overflow, invalid}
  task automatic queue_hand(logic [7:0] op, logic [1:0] rm, logic [31:0] a, logic [31:0] b,
                            logic [31:0] result, logic [3:0] flags);
    if (op == OP_FADD2 || op == OP_FSUB2) begin
      queue_all(make_job("hand", op, rm, {b, b}, {a, a}, {result, result}, flags));
    end else begin
      queue_all(make_job("hand", op, rm, {$urandom, $urandom}, {$urandom, a}, {32'd0, result}, flags
                ));
    end
  endtask

  task automatic queue_hand_cases();
    // Exact cancellation
    queue_hand(OP_FADD2, 2'd2, 32'h3F80_0000, 32'hBF80_0000, 32'h8000_0000, 4'h0);
    queue_hand(OP_FADD2, 2'd0, 32'h3F80_0000, 32'hBF80_0000, 32'h0000_0000, 4'h0);
    queue_hand(OP_FSUB2, 2'd3, 32'h3F80_0000, 32'h3F80_0000, 32'h0000_0000, 4'h0);
    queue_hand(OP_FSUB2, 2'd2, 32'h3F80_0000, 32'h3F80_0000, 32'h8000_0000, 4'h0);
    queue_hand(OP_FADD2, 2'd1, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 4'h0);

    // Smallest subnormals, exact
    queue_hand(OP_FADD2, 2'd0, 32'h0000_0001, 32'h0000_0001, 32'h0000_0002, 4'h0);
    queue_hand(OP_FSUB2, 2'd0, 32'h0000_0001, 32'h0000_0001, 32'h0000_0000, 4'h0);
    queue_hand(OP_FSUB2, 2'd2, 32'h0000_0001, 32'h0000_0001, 32'h8000_0000, 4'h0);
    queue_hand(OP_FADD2, 2'd0, 32'h8000_0001, 32'h8000_0000, 32'h8000_0001, 4'h0);
    queue_hand(OP_FADD2, 2'd0, 32'h0080_0000, 32'h8000_0001, 32'h007F_FFFF, 4'h0);
    queue_hand(OP_FADD2, 2'd0, 32'h007F_FFFF, 32'h0000_0001, 32'h0080_0000, 4'h0);

    // Rounding of a tie and of one ulp
    queue_hand(OP_FADD2, 2'd0, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000, 4'h8);
    queue_hand(OP_FADD2, 2'd3, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0001, 4'h8);
    queue_hand(OP_FSUB2, 2'd1, 32'h3F80_0000, 32'h3300_0000, 32'h3F7F_FFFF, 4'h8);

    // Overflow and invalid
    queue_hand(OP_FADD2, 2'd0, 32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'h7F80_0000, 4'hA);
    queue_hand(OP_FADD2, 2'd1, 32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'h7F7F_FFFF, 4'hA);
    queue_hand(OP_FADD2, 2'd0, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 4'h1);
    queue_hand(OP_FADD2, 2'd0, 32'h7F80_0001, 32'h3F80_0000, 32'h7FC0_0000, 4'h1);
    queue_hand(OP_FADD2, 2'd0, 32'hFFC0_1234, 32'h3F80_0000, 32'h7FC0_0000, 4'h0);

    // Conversions
    queue_hand(OP_INTSP, 2'd0, 32'h0000_0001, 32'h0, 32'h3F80_0000, 4'h0);
    queue_hand(OP_INTSP, 2'd0, 32'h8000_0000, 32'h0, 32'hCF00_0000, 4'h0);
    queue_hand(OP_INTSP, 2'd0, 32'h7FFF_FFFF, 32'h0, 32'h4F00_0000, 4'h8);
    queue_hand(OP_INTSP, 2'd1, 32'h7FFF_FFFF, 32'h0, 32'h4EFF_FFFF, 4'h8);
    queue_hand(OP_INTSP, 2'd2, 32'h0000_0000, 32'h0, 32'h0000_0000, 4'h0);
    queue_hand(OP_SPINT, 2'd0, 32'h3F00_0000, 32'h0, 32'h0000_0000, 4'h8);
    queue_hand(OP_SPINT, 2'd3, 32'h3F00_0000, 32'h0, 32'h0000_0001, 4'h8);
    queue_hand(OP_SPINT, 2'd2, 32'hBF00_0000, 32'h0, 32'hFFFF_FFFF, 4'h8);
    queue_hand(OP_SPINT, 2'd0, 32'h7FC0_0000, 32'h0, 32'h7FFF_FFFF, 4'h1);
    queue_hand(OP_SPINT, 2'd0, 32'hFFC0_0000, 32'h0, 32'h7FFF_FFFF, 4'h1);
    queue_hand(OP_SPINT, 2'd0, 32'hCF00_0000, 32'h0, 32'h8000_0000, 4'h0);
    queue_hand(OP_SPINT, 2'd0, 32'h4F00_0000, 32'h0, 32'h7FFF_FFFF, 4'h1);
    queue_hand(OP_SPINT, 2'd0, 32'hFF80_0000, 32'h0, 32'h8000_0000, 4'h1);
    $display("[tb] queued hand-worked cases: %0d", queue[0].size());
  endtask

  // Integer and move uops in the same slot, which the pipe must ignore
  function automatic job_t foreign_job();
    job_t job;
    logic [7:0] ops[4];
    ops = '{OP_ADD, OP_MV, OP_RSPACK, OP_SPINT + 8'd1};
    job.group = "foreign";
    job.fp = 1'b0;
    job.op = ops[$urandom_range(0, 3)];
    job.rm = 2'(draw(2));
    job.src1 = {$urandom, $urandom};
    job.src2 = {$urandom, $urandom};
    job.result = '0;
    job.flags = '0;
    return job;
  endfunction

  // Shuffle each unit's jobs on its own
  task automatic shuffle_queues();
    for (int unit = 0; unit < UNITS; unit++) begin
      queue[unit].shuffle();
      jobs_total[unit] = queue[unit].size();
    end
  endtask

  function automatic uop_t make_uop(int unit, job_t job, output logic [4:0] dst,
                                    output width_e width);
    uop_t uop;
    logic [4:0] src1;
    logic [4:0] src2;
    unit_e kind;
    width = (job.op == OP_FADD2 || job.op == OP_FSUB2) ? W64 : W32;
    dst   = 5'(draw(5));
    src2  = 5'(draw(5));
    src1  = 5'(draw(5));
    if (width == W64) begin
      dst[0]  = 1'b0;
      src2[0] = 1'b0;
      src1[0] = 1'b0;
    end else begin
      src1 = '0;
    end
    kind = (SLOTS[unit] == SLOT_L1 || SLOTS[unit] == SLOT_L2) ? UNIT_L : UNIT_S;
    uop = '0;
    uop.valid = 1'b1;
    uop.instr = canon(3'd1, 1'(draw(1)), dst, src2, src1, 1'(draw(1)), job.op, kind,
                      SLOTS[unit] >= SLOT_L2);
    return uop;
  endfunction

  // Load E1 with the next packet, or keep it through a stall
  packet_t packet;
  logic [4:0] e1_dst[UNITS];
  width_e e1_width[UNITS];

  task automatic load_e1();
    packet = '0;
    packet_valid = ($urandom_range(0, 19) != 0);
    packet.valid = packet_valid;
    packet.addr = {$urandom} & 32'hFFFF_FFFE;
    packet.nop_count = 4'd1;
    for (int unit = 0; unit < UNITS; unit++) begin
      e1_has_job[unit] = 1'b0;
      if (!packet_valid) continue;
      if ($urandom_range(0, 9) == 0) begin
        e1_job[unit] = foreign_job();
      end else if (queue[unit].size() != 0) begin
        e1_job[unit] = queue[unit].pop_front();
      end else begin
        continue;
      end
      e1_has_job[unit] = 1'b1;
      e1_pred[unit] = ($urandom_range(0, 9) != 0);
      packet.uop[SLOTS[unit]] = make_uop(unit, e1_job[unit], e1_dst[unit], e1_width[unit]);
    end

    // Another slot carries a binary32 uop too, which neither unit may take
    packet.uop[SLOT_L2].valid = packet_valid;
    packet.uop[SLOT_L2].instr = canon(3'd0, 1'b0, 5'd2, 5'd4, 5'd6, 1'b0, OP_FADD2, UNIT_L, 1'b1);
  endtask

  // Drive the E1 inputs of this cycle
  task automatic drive();
    issue.stall   = stall;
    issue.e1_kill = kill;
    issue.e1_pkt  = packet;
    issue.dc_pkt  = '0;
    issue.e1_pred = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      issue.e1_pred[SLOTS[unit]] = e1_has_job[unit] && e1_pred[unit];
    end
    issue.e1_pred[SLOT_L2] = 1'b1;
  endtask

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_operands
    always @(negedge clk) begin
      if (e1_has_job[unit]) begin
        opnd[unit].src1 <= {64'd0, e1_job[unit].src1};
        opnd[unit].src2 <= {64'd0, e1_job[unit].src2};
        fpcr_rm[unit]   <= e1_job[unit].rm;
      end else begin
        opnd[unit].src1 <= {$urandom, $urandom, $urandom, $urandom};
        opnd[unit].src2 <= {$urandom, $urandom, $urandom, $urandom};
        fpcr_rm[unit]   <= 2'(draw(2));
      end
      opnd[unit].src3 <= {$urandom, $urandom};
    end

    assign res_seen[unit]   = wp[unit].res;
    assign flags_seen[unit] = fp_flags[unit];
  end

  function automatic bit commits(int unit);
    return !stall && packet_valid && e1_has_job[unit] && e1_pred[unit] && !kill && e1_job[unit].fp;
  endfunction

  // Compare the outputs of one unit in this cycle
  task automatic check_unit(int unit);
    expect_t head;
    bit head_due;
    logic [3:0] want_flags;

    head_due = pending[unit].size() != 0 && pending[unit][0].due == issue_count;
    if (head_due) begin
      head = pending[unit][0];
      if (res_seen[unit].valid !== 1'b1 || res_seen[unit].reg_num !== head.reg_num ||
          res_seen[unit].width !== head.width || res_seen[unit].data !== {64'd0, head.data}) begin
        errors++;
        $error(
            "[tb] unit %0d %0s rm %0d src2 %h src1 %h: result valid %b reg %0d width %0d %h, want reg %0d width %0d %h",
            unit, head.group, head.rm, head.src2, head.src1, res_seen[unit].valid,
            res_seen[unit].reg_num, res_seen[unit].width, res_seen[unit].data[63:0], head.reg_num,
            head.width, head.data);
      end
    end else if (res_seen[unit].valid !== 1'b0) begin
      errors++;
      $error("[tb] unit %0d: result register valid in cycle %0d with nothing due", unit, cycles);
    end

    // Flag events are registered beside the result and held with it
    want_flags = head_due ? head.flags : 4'h0;
    if (flags_seen[unit] !== want_flags) begin
      errors++;
      $error("[tb] unit %0d cycle %0d: flags %b, want %b", unit, cycles, flags_seen[unit],
             want_flags);
    end
  endtask

  // Account for the cycle that just ended
  task automatic account(int unit);
    expect_t entry;
    if (commits(unit)) begin
      entry.due = issue_count + LAT_FP;
      entry.group = e1_job[unit].group;
      entry.reg_num = e1_dst[unit];
      entry.width = e1_width[unit];
      entry.data = e1_job[unit].result;
      entry.flags = e1_job[unit].flags;
      entry.src1 = e1_job[unit].src1;
      entry.src2 = e1_job[unit].src2;
      entry.rm = e1_job[unit].rm;
      pending[unit].push_back(entry);
    end else if (e1_has_job[unit] && e1_job[unit].fp && !stall) begin
      annulled[unit]++;
      queue[unit].push_back(e1_job[unit]);
    end
    if (e1_has_job[unit] && !e1_job[unit].fp && !stall) foreign[unit]++;
    if (!stall && pending[unit].size() != 0 && pending[unit][0].due == issue_count) begin
      void'(pending[unit].pop_front());
      checked[unit]++;
      if (checked[unit] % PROGRESS_STEP == 0) begin
        $display("[tb] unit %0d: %0d results checked", unit, checked[unit]);
      end
    end
  endtask

  function automatic bit done();
    for (int unit = 0; unit < UNITS; unit++) begin
      if (queue[unit].size() != 0 || pending[unit].size() != 0 || e1_has_job[unit]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    issue_count = 0;
    cycles = 0;
    stall_cycles = 0;
    stall = 1'b0;
    kill = 1'b0;
    packet = '0;
    packet_valid = 1'b0;
    for (int unit = 0; unit < UNITS; unit++) begin
      e1_has_job[unit] = 1'b0;
      checked[unit] = 0;
      annulled[unit] = 0;
      foreign[unit] = 0;
    end

    queue_hand_cases();
    queue_pairs("FADD2", OP_FADD2, FP_FADD);
    queue_pairs("FSUB2", OP_FSUB2, FP_FSUB);
    queue_singles("INTSP", OP_INTSP, FP_INTSP);
    queue_singles("SPINT", OP_SPINT, FP_SPINT);
    shuffle_queues();

    // Reset with random operands in flight
    rst_n = 1'b0;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("[tb] reset released, %0d jobs per unit", jobs_total[0]);

    load_e1();
    drive();
    while (!done()) begin
      @(negedge clk);
      for (int unit = 0; unit < UNITS; unit++) check_unit(unit);
      @(posedge clk);
      for (int unit = 0; unit < UNITS; unit++) account(unit);
      cycles++;
      if (stall) stall_cycles++;
      else issue_count++;
      if (cycles >= CYCLE_LIMIT) begin
        $fatal(1, "[tb] watchdog: %0d cycles, %0d jobs left on unit 0", cycles, queue[0].size());
      end
      #1;
      if (!stall) load_e1();
      stall = ($urandom_range(0, 3) == 0);
      kill  = ($urandom_range(0, 19) == 0);
      drive();
    end

    // Let the last result leave
    repeat (2) begin
      @(negedge clk);
      for (int unit = 0; unit < UNITS; unit++) check_unit(unit);
      @(posedge clk);
    end

    for (int unit = 0; unit < UNITS; unit++) begin
      $display("[tb] unit %0d: %0d results checked, %0d annulled and repeated, %0d foreign uops",
               unit, checked[unit], annulled[unit], foreign[unit]);
      if (checked[unit] != jobs_total[unit]) begin
        errors++;
        $error("[tb] unit %0d checked %0d results of %0d jobs", unit, checked[unit],
               jobs_total[unit]);
      end
    end
    $display("[tb] %0d cycles, %0d stalled", cycles, stall_cycles);
    if (errors != 0) $fatal(1, "[tb] FAIL: %0d errors", errors);
    $display("PASS: binary32 pipe");
    $finish;
  end

endmodule
