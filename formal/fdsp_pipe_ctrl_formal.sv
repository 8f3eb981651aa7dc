// Pipeline control harness

module fdsp_pipe_ctrl_formal
  import fdsp_pkg::*;
#(
    // Proof run by this instance: entries and branches, stall, control registers, collisions
    parameter bit CHECK_ENTRY = 1'b0,
    parameter bit CHECK_STALL = 1'b0,
    parameter bit CHECK_REGISTERS = 1'b0,
    parameter bit CHECK_COLLISION = 1'b0,
    parameter bit CHECK_INTERNAL_ERROR = 1'b0,
    // Units that hold instructions and the register numbers they write
    parameter logic [PACKET_UNITS-1:0] UNITS = 8'b1010_0111,
    parameter int unsigned REG_BITS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,
    input packet_t dc_free,
    input dec_t [PACKET_UNITS-1:0] dc_dec_free,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic starved,
    input logic built,
    input logic [1:0][31:0] br_target,
    input logic [1:0][31:0] mvc_data,
    input logic [1:0][4:0] rd_num,
    input logic [3:0] sat_event,
    input logic [1:0] m_sat_event,
    input logic [5:0][FP_FLAGS_W-1:0] fp_flags,
    input logic [1:0] lsq_stall,
    input logic l1d_stall,
    input logic [1:0] rf_internal_error,
    input logic [NUM_IRQ-1:0] irq,
    input logic nmi,
    input logic watch_side,
    input logic [4:0] watch_num
);

  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();
  fdsp_ctl_if ctl_s1 ();
  fdsp_ctl_if ctl_s2 ();
  logic sat_mode;
  logic [XLEN-1:0] amr;
  logic [FPCR_RM_W-1:0] fpcr_rm;
  packet_t dc_pkt;
  dec_t [PACKET_UNITS-1:0] dc_dec;
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic decoded;
  logic started;
  logic reset_q;
  logic stall_q;
  logic [1:0] rf_internal_error_q;
  logic watch_side_q;
  logic [4:0] watch_num_q;

  // Build DC packets and their decode from the chosen units and low register numbers
  always_comb begin
    dc_pkt = dc_free;
    dc_dec = dc_dec_free;
    for (int s = 0; s < PACKET_UNITS; s++) begin
      if (!UNITS[s]) dc_pkt.uop[s] = '0;
      if (!dc_pkt.uop[s].valid) dc_dec[s] = '0;
      dc_dec[s].wr.reg_num[4:REG_BITS] = '0;
      dc_dec[s].wr_base.reg_num[4:REG_BITS] = '0;
    end
  end

  // Move the decode into E1 beside the packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_dec <= '0;
    end else if (!issue.stall) begin
      e1_dec <= issue.e1_kill ? '0 : dc_dec;
    end
  end

  assign issue.dc_pkt = dc_pkt;
  assign issue.dc_dec = dc_dec;
  assign issue.e1_dec = e1_dec;
  assign issue.e1_pred = e1_pred;
  assign dpctl.starved = starved;
  assign dpctl.built = built;

  // Drive branches and MVC writes as the .S units do
  fdsp_formal_s_port #(
      .SLOT(SLOT_S1)
  ) u_s1_port (
      .e1_pkt(issue.e1_pkt),
      .e1_dec(e1_dec[SLOT_S1]),
      .e1_pred(e1_pred),
      .br_target(br_target[0]),
      .mvc_data(mvc_data[0]),
      .rd_num(rd_num[0]),
      .ctl(ctl_s1.sunit)
  );

  fdsp_formal_s_port #(
      .SLOT(SLOT_S2)
  ) u_s2_port (
      .e1_pkt(issue.e1_pkt),
      .e1_dec(e1_dec[SLOT_S2]),
      .e1_pred(e1_pred),
      .br_target(br_target[1]),
      .mvc_data(mvc_data[1]),
      .rd_num(rd_num[1]),
      .ctl(ctl_s2.sunit)
  );

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_pipe_ctrl u_pipe_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .issue(issue.ctrl),
      .dpctl(dpctl.ctrl),
      .ctl_s1(ctl_s1.ctrl),
      .ctl_s2(ctl_s2.ctrl),
      .sat_mode(sat_mode),
      .sat_event(sat_event),
      .m_sat_event(m_sat_event),
      .amr(amr),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags),
      .lsq_stall(lsq_stall),
      .l1d_stall(l1d_stall),
      .rf_internal_error(rf_internal_error),
      .irq(irq),
      .nmi(nmi)
  );

  // Take the decoder's widths and latencies
  always_comb begin
    decoded = 1'b1;
    for (int s = 0; s < PACKET_UNITS; s++) begin
      if (dc_dec[s].wr.en && (dc_dec[s].wr.width == 2'd3 || dc_dec[s].wr.lat == '0 ||
          dc_dec[s].wr.lat > 3'(TRACK_DEPTH))) begin
        decoded = 1'b0;
      end
      if (dc_dec[s].wr_base.en && (dc_dec[s].wr_base.width == 2'd3 || dc_dec[s].wr_base.lat == '0 ||
          dc_dec[s].wr_base.lat > 3'(TRACK_DEPTH))) begin
        decoded = 1'b0;
      end
    end
  end

  decoded_writes :
  assume property (@(posedge clk) decoded);

  // DP either builds a packet or is starved
  built_or_starved :
  assume property (@(posedge clk) !(built && starved));

  // The register files clear their error flag in reset and set it only at the end of an issue cycle
  always_ff @(posedge clk) begin
    started <= 1'b1;
    reset_q <= !rst_n;
    stall_q <= issue.stall;
    rf_internal_error_q <= rf_internal_error;
    watch_side_q <= watch_side;
    watch_num_q <= watch_num;
  end

  error_after_issue :
  assume property (@(posedge clk) !started ||
      (reset_q ? rf_internal_error == '0 : stall_q ? rf_internal_error == rf_internal_error_q :
      (rf_internal_error & rf_internal_error_q) == rf_internal_error_q));

  watch_fixed :
  assume property (@(posedge clk) !started || watch_side == watch_side_q && watch_num == watch_num_q);

  if (CHECK_ENTRY) begin : g_entry
    fdsp_entry_checker u_entry (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .kill(issue.e1_kill),
        .e1_pkt(issue.e1_pkt),
        .br_valid({ctl_s2.br_valid, ctl_s1.br_valid}),
        .br_kind({ctl_s2.br_kind, ctl_s1.br_kind}),
        .tgt_due(dpctl.tgt_due),
        .flush(dpctl.flush),
        .redirect(dpctl.redirect),
        .redirect_addr(dpctl.redirect_addr),
        .irq_state(ctl_s1.rd_data),
        .nmi_state(ctl_s2.rd_data)
    );

    // Read the saved return state of both levels
    read_return_state :
    assume property (@(posedge clk) rd_num[0] == CR_IRQS && rd_num[1] == CR_NRQS);
  end

  if (CHECK_STALL) begin : g_stall
    fdsp_stall_checker u_stall (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .e1_pkt(issue.e1_pkt),
        .tgt_due(dpctl.tgt_due)
    );
  end

  if (CHECK_REGISTERS || CHECK_INTERNAL_ERROR) begin : g_registers
    fdsp_control_checker #(
        .CHECK_HOLD_AND_ANNUL(CHECK_REGISTERS),
        .CHECK_INTERNAL_ERROR(CHECK_INTERNAL_ERROR)
    ) u_control (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .kill(issue.e1_kill),
        .redirect(dpctl.redirect),
        .redirect_addr(dpctl.redirect_addr),
        .e1_addr(issue.e1_pkt.addr),
        .rd_num(rd_num[0]),
        .rd_data(ctl_s1.rd_data)
    );
  end

  if (CHECK_COLLISION) begin : g_collision
    fdsp_collision_checker u_collision (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .kill(issue.e1_kill),
        .dc_pkt(dc_pkt),
        .e1_pkt(issue.e1_pkt),
        .dc_dec(dc_dec),
        .e1_dec(e1_dec),
        .e1_pred(e1_pred),
        .watch_side(watch_side),
        .watch_num(watch_num)
    );
  end

endmodule
