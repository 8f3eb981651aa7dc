// Register file and operand routing testbench

module fdsp_rf_tb;
  import fdsp_pkg::*;
  import fdsp_rf_tb_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200000;

  logic clk;
  logic rst_n;
  logic [1:0] internal_error;

  fdsp_issue_if issue ();
  fdsp_rfrd_if rfrd_a ();
  fdsp_rfrd_if rfrd_b ();

  fdsp_opnd_if opnd_l1 ();
  fdsp_opnd_if opnd_s1 ();
  fdsp_opnd_if opnd_m1 ();
  fdsp_opnd_if opnd_d1 ();
  fdsp_opnd_if opnd_l2 ();
  fdsp_opnd_if opnd_s2 ();
  fdsp_opnd_if opnd_m2 ();
  fdsp_opnd_if opnd_d2 ();

  fdsp_acc_if acc_m1 ();
  fdsp_acc_if acc_m2 ();

  fdsp_wport_if wp_a_l ();
  fdsp_wport_if wp_a_s ();
  fdsp_wport_if wp_a_lf ();
  fdsp_wport_if wp_a_sf ();
  fdsp_wport_if wp_a_m ();
  fdsp_wport_if wp_a_d ();
  fdsp_wport_if wp_a_ld ();
  fdsp_wport_if wp_b_l ();
  fdsp_wport_if wp_b_s ();
  fdsp_wport_if wp_b_lf ();
  fdsp_wport_if wp_b_sf ();
  fdsp_wport_if wp_b_m ();
  fdsp_wport_if wp_b_d ();
  fdsp_wport_if wp_b_ld ();

  wres_t [SIDES-1:0][NUM_WPORTS-1:0] port_res;
  logic [PACKET_UNITS-1:0][127:0] got_src1;
  logic [PACKET_UNITS-1:0][127:0] got_src2;
  logic [PACKET_UNITS-1:0][63:0] got_src3;
  logic [SIDES-1:0][127:0] got_acc;

  // Result registers driven by the testbench
  assign wp_a_l.res = port_res[0][WP_L];
  assign wp_a_s.res = port_res[0][WP_S];
  assign wp_a_lf.res = port_res[0][WP_LF];
  assign wp_a_sf.res = port_res[0][WP_SF];
  assign wp_a_m.res = port_res[0][WP_M];
  assign wp_a_d.res = port_res[0][WP_D];
  assign wp_a_ld.res = port_res[0][WP_LD];
  assign wp_b_l.res = port_res[1][WP_L];
  assign wp_b_s.res = port_res[1][WP_S];
  assign wp_b_lf.res = port_res[1][WP_LF];
  assign wp_b_sf.res = port_res[1][WP_SF];
  assign wp_b_m.res = port_res[1][WP_M];
  assign wp_b_d.res = port_res[1][WP_D];
  assign wp_b_ld.res = port_res[1][WP_LD];

  // Accumulator reads stand in for the .M units
  assign got_acc = {acc_m2.data, acc_m1.data};

  // Operands in slot order
  assign got_src1 = {
    opnd_d2.src1,
    opnd_m2.src1,
    opnd_s2.src1,
    opnd_l2.src1,
    opnd_d1.src1,
    opnd_m1.src1,
    opnd_s1.src1,
    opnd_l1.src1
  };
  assign got_src2 = {
    opnd_d2.src2,
    opnd_m2.src2,
    opnd_s2.src2,
    opnd_l2.src2,
    opnd_d1.src2,
    opnd_m1.src2,
    opnd_s1.src2,
    opnd_l1.src2
  };
  assign got_src3 = {
    opnd_d2.src3,
    opnd_m2.src3,
    opnd_s2.src3,
    opnd_l2.src3,
    opnd_d1.src3,
    opnd_m1.src3,
    opnd_s1.src3,
    opnd_l1.src3
  };

  fdsp_regfile u_regfile_a (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .wp_l(wp_a_l.dst),
      .wp_s(wp_a_s.dst),
      .wp_lf(wp_a_lf.dst),
      .wp_sf(wp_a_sf.dst),
      .wp_m(wp_a_m.dst),
      .wp_d(wp_a_d.dst),
      .wp_ld(wp_a_ld.dst),
      .rd(rfrd_a.rf),
      .internal_error(internal_error[0])
  );

  fdsp_regfile u_regfile_b (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .wp_l(wp_b_l.dst),
      .wp_s(wp_b_s.dst),
      .wp_lf(wp_b_lf.dst),
      .wp_sf(wp_b_sf.dst),
      .wp_m(wp_b_m.dst),
      .wp_d(wp_b_d.dst),
      .wp_ld(wp_b_ld.dst),
      .rd(rfrd_b.rf),
      .internal_error(internal_error[1])
  );

  fdsp_operand_route u_route (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.route),
      .rf_a(rfrd_a.route),
      .rf_b(rfrd_b.route),
      .wp_a_l(wp_a_l.dst),
      .wp_a_s(wp_a_s.dst),
      .wp_a_lf(wp_a_lf.dst),
      .wp_a_sf(wp_a_sf.dst),
      .wp_a_m(wp_a_m.dst),
      .wp_a_d(wp_a_d.dst),
      .wp_a_ld(wp_a_ld.dst),
      .wp_b_l(wp_b_l.dst),
      .wp_b_s(wp_b_s.dst),
      .wp_b_lf(wp_b_lf.dst),
      .wp_b_sf(wp_b_sf.dst),
      .wp_b_m(wp_b_m.dst),
      .wp_b_d(wp_b_d.dst),
      .wp_b_ld(wp_b_ld.dst),
      .op_l1(opnd_l1.route),
      .op_s1(opnd_s1.route),
      .op_m1(opnd_m1.route),
      .op_d1(opnd_d1.route),
      .op_l2(opnd_l2.route),
      .op_s2(opnd_s2.route),
      .op_m2(opnd_m2.route),
      .op_d2(opnd_d2.route),
      .acc_m1(acc_m1.route),
      .acc_m2(acc_m2.route)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fdsp_rf_env env;

  // Apply the next cycle's inputs
  task automatic drive();
    port_res = env.port_next;
    issue.dc_pkt = dut_packet(env.dc_cur.pkt);
    issue.e1_pkt = dut_packet(env.e1_cur.pkt);
    issue.dc_dec = dut_decode(env.dc_cur.pkt);
    issue.e1_dec = dut_decode(env.e1_cur.pkt);
    issue.e1_kill = env.e1_kill;
    acc_m1.req = env.e1_cur.acc_req[0];
    acc_m1.reg_num = env.e1_cur.acc_num[0];
    acc_m2.req = env.e1_cur.acc_req[1];
    acc_m2.reg_num = env.e1_cur.acc_num[1];
  endtask

  // Reset, with the reference cleared to match
  task automatic apply_reset(int unsigned cycles);
    $display("[rf] reset for %0d cycles at cycle %0d", cycles, env.cycle);
    @(negedge clk);
    rst_n = 1'b0;
    env.reset_model();
    port_res = env.port_next;
    issue.dc_pkt = '0;
    issue.e1_pkt = '0;
    issue.dc_dec = '0;
    issue.e1_dec = '0;
    issue.e1_kill = 1'b0;
    acc_m1.req = 1'b0;
    acc_m1.reg_num = '0;
    acc_m2.req = 1'b0;
    acc_m2.reg_num = '0;
    for (int i = 0; i < cycles; i++) begin
      issue.stall = env.chance(50);
      @(negedge clk);
      env.cycle++;
    end

    // The first cycle after reset already has a packet in DC
    rst_n = 1'b1;
    issue.stall = 1'b0;
    drive();
  endtask

  // Run cycles: check E1, then advance the pipeline if the cycle is unstalled
  task automatic run(int unsigned cycles, bit drain);
    for (int unsigned n = 0; n < cycles || (drain && env.program_queue.size() != 0); n++) begin
      #1;
      env.check_outputs(issue.e1_pred, got_src1, got_src2, got_src3, internal_error);
      env.check_acc(got_acc);
      if (!issue.stall) env.advance();
      else env.note_stall();
      @(negedge clk);
      issue.stall = env.chance(env.stall_percent);
      drive();
      env.cycle++;
      if (env.cycle >= CYCLE_LIMIT) $fatal(1, "cycle limit reached");
      if (env.cycle % 2000 == 0) begin
        $display("[rf] cycle %0d: %0d packets issued, %0d annulled, %0d checks, %0d errors",
                 env.cycle, env.issued, env.killed, env.checks, env.errors);
      end
    end
  endtask

  // Two ports writing one register must set the sticky internal_error
  task automatic collision_test();
    $display("[rf] write collision on each side");
    for (int side = 0; side < SIDES; side++) begin
      apply_reset(2);
      @(negedge clk);
      port_res[side][WP_L] = '{valid: 1'b1, reg_num: 5'd6, width: W64, data: env.rand128()};
      port_res[side][WP_LD] = '{valid: 1'b1, reg_num: 5'd7, width: W32, data: env.rand128()};
      issue.stall = 1'b1;
      @(negedge clk);
      if (internal_error !== 2'b00) begin
        env.errors++;
        $error("internal_error %b set by a collision in a stalled cycle", internal_error);
      end
      issue.stall = 1'b0;
      @(negedge clk);
      port_res[side][WP_L].valid  = 1'b0;
      port_res[side][WP_LD].valid = 1'b0;
      for (int i = 0; i < 3; i++) begin
        if (internal_error[side] !== 1'b1 || internal_error[1-side] !== 1'b0) begin
          env.errors++;
          $error("internal_error %b after a collision on side %0d", internal_error, side);
        end
        @(negedge clk);
      end
    end
    apply_reset(2);
    if (internal_error !== 2'b00) begin
      env.errors++;
      $error("internal_error %b not cleared by reset", internal_error);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned packets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 6000;
    env = new(seed);
    rst_n = 1'b0;
    issue.stall = 1'b0;
    issue.e1_kill = 1'b0;
    acc_m1.req = 1'b0;
    acc_m1.reg_num = '0;
    acc_m2.req = 1'b0;
    acc_m2.reg_num = '0;
    port_res = '0;

    // The bound checkers flag a collision, so this test runs in a build without them
    if ($test$plusargs("collision")) begin
      collision_test();
      if (env.errors != 0) $fatal(1, "%0d errors", env.errors);
      $display("PASS: register file write collision, seed %0d", seed);
      $finish;
    end

    $display("[rf] register file and operand routing test, seed %0d, %0d random packets", seed,
             packets);
    $display("[rf] directed: every port at distances 1 to %0d, operands and accumulator",
             MAX_DISTANCE);
    for (int variant = 0; variant < 4; variant++) begin
      for (int side = 0; side < SIDES; side++) begin
        for (int port = 0; port < NUM_WPORTS; port++) begin
          env.queue_distance_test(side, wport_e'(port), variant);
        end
      end
    end
    env.stall_percent = 30;
    env.kill_percent  = 0;
    apply_reset(3);
    run(8, 1'b1);

    $display("[rf] random packets with stalls and annulment");
    env.kill_percent = 3;
    for (int phase = 0; phase < 2; phase++) begin
      env.stall_percent = (phase == 0) ? 20 : 50;
      apply_reset(2 + phase);
      run(packets / 2, 1'b0);
    end

    $display("[rf] %0d packets issued, %0d annulled (%0d by collision), %0d flushed from DC",
             env.issued, env.killed, env.collided, env.flushed);
    $display("[rf] %0d stall cycles, %0d accumulator checks", env.stall_cycles, env.acc_checks);
    env.report_coverage();
    if (env.errors != 0) $fatal(1, "%0d errors", env.errors);
    $display("PASS: register files and operand routing, seed %0d, %0d cycles, %0d checks", seed,
             env.cycle, env.checks);
    $finish;
  end

endmodule
