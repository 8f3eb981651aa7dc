// Pipeline control

module fdsp_pipe_ctrl
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,
    fdsp_issue_if.ctrl issue,
    fdsp_dpctl_if.ctrl dpctl,
    fdsp_ctl_if.ctrl ctl_s1,
    fdsp_ctl_if.ctrl ctl_s2,
    output logic sat_mode,
    input logic [3:0] sat_event,
    input logic [1:0] m_sat_event,
    output logic [XLEN-1:0] amr,
    output logic [FPCR_RM_W-1:0] fpcr_rm,
    input logic [5:0][FP_FLAGS_W-1:0] fp_flags,
    input logic [1:0] lsq_stall,
    input logic l1d_stall,
    input logic [1:0] rf_internal_error,
    input logic [NUM_IRQ-1:0] irq,
    input logic nmi
);

  localparam int unsigned NUM_WRITES = 2 * PACKET_UNITS;
  localparam int unsigned NUM_TRACKED = 2 * NUM_REGS;
  localparam int unsigned TRACK_BITS = $clog2(NUM_TRACKED);
  // Queue positions hold the DP counters -1 to 5
  localparam int unsigned BQ_SLOTS = BQ_DEPTH + 2;
  localparam int unsigned BQ_TAKE = 1;
  localparam int unsigned BQ_PUSH = 4;
  localparam int unsigned DRAIN_FROM = 3;
  localparam int unsigned INT_FIRST = VEC_INT_FIRST;
  localparam int unsigned INT_LAST = VEC_INT_FIRST + NUM_IRQ - 1;
  localparam int unsigned VEC_BITS = 4;
  localparam int unsigned QS_KIND_LO = BQ_DEPTH;

  typedef struct packed {
    logic en;
    logic side;
    logic [4:0] num;
    width_e width;
    logic [2:0] lat;
  } write_t;

  typedef logic [NUM_TRACKED-1:0] reg_mask_t;

  // The helpers take whole structs and read only some of their fields
  // verilator lint_off UNUSEDSIGNAL

  // Register write description
  function automatic write_t packet_write(input packet_t pkt, input dec_t [PACKET_UNITS-1:0] dec,
                                         input int unsigned index);
    write_t   write;
    wr_spec_t spec;
    spec = index[0] ? dec[index>>1].wr_base : dec[index>>1].wr;
    write.en = pkt.valid && pkt.uop[index>>1].valid && spec.en;
    write.side = (index >> 1) >= (PACKET_UNITS >> 1);
    write.num = spec.reg_num;
    write.width = spec.width;
    write.lat = spec.lat;
    return write;
  endfunction

  function automatic reg_mask_t write_mask(input write_t write);
    reg_mask_t mask;
    logic [TRACK_BITS-1:0] index;
    mask = '0;
    for (int r = 0; r < NUM_TRACKED; r++) begin
      index = TRACK_BITS'(r);
      if (write.en && index[TRACK_BITS-1] == write.side) begin
        case (write.width)
          W64: mask[r] = index[4:1] == write.num[4:1];
          W128: mask[r] = index[4:2] == write.num[4:2];
          default: mask[r] = index[4:0] == write.num;
        endcase
      end
    end
    return mask;
  endfunction

  function automatic logic writes_overlap(input write_t a, input write_t b);
    if (!a.en || !b.en || a.side != b.side) return 1'b0;
    if (a.width == W128 || b.width == W128) return a.num[4:2] == b.num[4:2];
    if (a.width == W64 || b.width == W64) return a.num[4:1] == b.num[4:1];
    return a.num == b.num;
  endfunction

  function automatic logic [EFR_RET:EFR_UNDEF] efr_bit(input cause_e cause);
    logic [EFR_RET:EFR_UNDEF] bits;
    bits = '0;
    case (cause)
      CAUSE_UNDEF: bits[EFR_UNDEF] = 1'b1;
      CAUSE_UNIT: bits[EFR_UNIT] = 1'b1;
      CAUSE_XPATH: bits[EFR_XPATH] = 1'b1;
      CAUSE_COLL: bits[EFR_COLL] = 1'b1;
      CAUSE_RET: bits[EFR_RET] = 1'b1;
      default: ;
    endcase
    return bits;
  endfunction

  // Branch queue entry of a saved return state
  function automatic bq_entry_t saved_entry(input logic [31:0] status, input logic [31:0] target,
                                            input int unsigned k);
    bq_entry_t saved;
    saved.valid  = status[k];
    saved.kind   = br_kind_e'(status[QS_KIND_LO+2*k+:2]);
    saved.target = {target[31:1], 1'b0};
    return saved;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  logic stall;
  logic kill;
  logic entry;
  logic take_interrupt;
  logic take_exception;
  logic boundary;
  logic packet_commits;
  logic [PACKET_UNITS-1:0] commit;
  cause_e fault_cause;
  logic collision;
  logic return_conflict;
  logic taken_branch;

  // DC check results, registered into E1
  write_t [NUM_WRITES-1:0] dc_write;
  write_t [NUM_WRITES-1:0] e1_write;
  reg_mask_t [NUM_WRITES-1:0] dc_mask;
  reg_mask_t [NUM_WRITES-1:0] e1_mask;
  logic [NUM_WRITES-1:0][2:0] e1_lat;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] pair_next;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] pair_q;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] behind_next;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] behind_q;
  logic [NUM_WRITES-1:0] tracked_next;
  logic [NUM_WRITES-1:0] tracked_q;
  logic [NUM_WRITES-1:0] recorded;
  logic [NUM_WRITES-1:0] recorded_q;
  logic pc_pair_next;
  logic pc_pair_q;
  logic ctl_pair_next;
  logic ctl_pair_q;

  // Accumulating .M destinations: the E1 one and the one committed in the last issue cycle
  logic [1:0] acc_e1;
  logic [1:0][2:0] acc_e1_quad;
  logic [1:0] acc_last_q;
  logic [1:0][2:0] acc_last_quad_q;
  logic [NUM_WRITES-1:0] acc_near_next;
  logic [NUM_WRITES-1:0] acc_near_q;
  logic [NUM_WRITES-1:0] acc_far_next;
  logic [NUM_WRITES-1:0] acc_far_q;

  // Latency tracker: bit k of a register lands for the packet issued k cycles on
  logic [NUM_TRACKED-1:0][TRACK_DEPTH-1:0] track_q;
  logic [NUM_TRACKED-1:0][TRACK_DEPTH-1:0] track_landing;
  logic drain_ready;

  // Branch queue
  bq_entry_t [BQ_SLOTS-1:0] bq_q;
  bq_entry_t [BQ_SLOTS-1:0] bq_next;
  bq_entry_t push_entry;
  logic return_in_flight;
  logic [BQ_DEPTH:1] save_valid;
  logic install;
  logic [1:0] return_land_q;

  // Drain and redirect
  logic drain_q;
  logic redirect_q;
  logic [31:0] redirect_addr_q;
  logic [VEC_BITS-1:0] vector;

  // Control registers
  logic gie_q;
  logic pgie_q;
  logic nmie_q;
  logic gie_now;
  logic nmie_now;
  logic [INT_LAST:INT_FIRST] ier_q;
  logic [INT_LAST:INT_FIRST] ifr_q;
  logic nmi_flag_q;
  logic [31:9] vtb_q;
  logic [31:1] irp_q;
  logic [31:1] nrp_q;
  logic [EFR_RET:EFR_UNDEF] efr_cause_q;
  logic efr_nest_q;
  logic efr_ierr_q;
  logic lmr_sat_q;
  logic lmr_satf_q;
  logic [AMR_BITS-1:0] amr_q;
  logic [FPCR_RM_W-1:0] fpcr_rm_q;
  logic [FP_FLAGS_W-1:0] fpcr_flags_q;
  logic [FP_FLAGS_W-1:0] fp_flags_landing;
  logic [QS_KIND_LO+2*BQ_DEPTH-1:0] irqs_q;
  logic [QS_KIND_LO+2*BQ_DEPTH-1:0] nrqs_q;
  logic [BQ_DEPTH-1:0][31:1] irqt_q;
  logic [BQ_DEPTH-1:0][31:1] nrqt_q;

  // Interrupt lines
  logic [NUM_IRQ-1:0] irq_q;
  logic nmi_q;
  logic [INT_LAST:INT_FIRST] int_edge;
  logic nmi_edge;
  logic [INT_LAST:INT_FIRST] int_pending;
  logic nmi_pending;
  logic [INT_LAST:INT_FIRST] int_taken;
  logic nmi_taken;

  // MVC writes
  logic [31:0] mvc_write_en;
  logic [31:0][31:0] mvc_value;
  logic [31:0][31:0] ctl_view;
  logic [INT_LAST:INT_FIRST] int_clear;
  logic [INT_LAST:INT_FIRST] int_set;
  logic nmi_clear;

  // Build the stall
  assign stall = l1d_stall || lsq_stall[0] || lsq_stall[1] || (dpctl.starved && !drain_q);
  assign issue.stall = stall;

  // List the writes in DC and E1
  always_comb begin
    for (int a = 0; a < NUM_WRITES; a++) begin
      dc_write[a] = packet_write(issue.dc_pkt, issue.dc_dec, a);
      e1_write[a] = packet_write(issue.e1_pkt, issue.e1_dec, a);
      dc_mask[a]  = write_mask(dc_write[a]);
      e1_mask[a]  = write_mask(e1_write[a]);
      e1_lat[a]   = e1_write[a].lat;
    end
  end

  // Check DC writes against each other, the E1 packet and the tracker
  always_comb begin
    pair_next = '0;
    behind_next = '0;
    tracked_next = '0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      for (int b = a + 1; b < NUM_WRITES; b++) begin
        pair_next[a][b] = writes_overlap(dc_write[a], dc_write[b]) &&
            dc_write[a].lat == dc_write[b].lat;
      end
      for (int b = 0; b < NUM_WRITES; b++) begin
        behind_next[a][b] = writes_overlap(dc_write[a], e1_write[b]) &&
            e1_write[b].lat == dc_write[a].lat + 3'd1;
      end
      for (int r = 0; r < NUM_TRACKED; r++) begin
        for (int k = 1; k < TRACK_DEPTH; k++) begin
          if (dc_mask[a][r] && track_q[r][k] && dc_write[a].lat == 3'(k - 1)) begin
            tracked_next[a] = 1'b1;
          end
        end
      end
    end
    pc_pair_next = issue.dc_pkt.uop[SLOT_S1].valid && issue.dc_pkt.uop[SLOT_S2].valid &&
        issue.dc_dec[SLOT_S1].branch != BRK_NONE &&
        issue.dc_dec[SLOT_S2].branch != BRK_NONE;
    ctl_pair_next = issue.dc_pkt.uop[SLOT_S1].valid && issue.dc_pkt.uop[SLOT_S2].valid &&
        issue.dc_dec[SLOT_S1].mvc_to && issue.dc_dec[SLOT_S2].mvc_to &&
        issue.dc_dec[SLOT_S1].ctl_num == issue.dc_dec[SLOT_S2].ctl_num;
  end

  // Find the accumulating .M uops in E1
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      int unsigned m;
      m = s * (PACKET_UNITS / 2) + int'(UNIT_M);
      acc_e1[s] = issue.e1_pkt.valid && issue.e1_pkt.uop[m].valid &&
          issue.e1_dec[m].wr.en && issue.e1_dec[m].accumulates;
      acc_e1_quad[s] = issue.e1_dec[m].wr.reg_num[4:2];
    end
  end

  // Check DC latency-1 writes against the accumulator quads of the two packets before
  always_comb begin
    for (int a = 0; a < NUM_WRITES; a++) begin
      logic short_write;
      short_write = dc_write[a].en && dc_write[a].lat == 3'(LAT_INT);
      acc_near_next[a] = short_write && acc_e1[dc_write[a].side] &&
          dc_write[a].num[4:2] == acc_e1_quad[dc_write[a].side];
      acc_far_next[a] = short_write && acc_last_q[dc_write[a].side] &&
          dc_write[a].num[4:2] == acc_last_quad_q[dc_write[a].side];
    end
  end

  // Move DC into E1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue.e1_pkt <= '0;
      pair_q <= '0;
      behind_q <= '0;
      tracked_q <= '0;
      recorded_q <= '0;
      pc_pair_q <= 1'b0;
      ctl_pair_q <= 1'b0;
      acc_near_q <= '0;
      acc_far_q <= '0;
    end else if (!stall) begin
      issue.e1_pkt <= entry ? '0 : issue.dc_pkt;
      pair_q <= pair_next;
      behind_q <= behind_next;
      tracked_q <= tracked_next;
      recorded_q <= recorded;
      pc_pair_q <= pc_pair_next;
      ctl_pair_q <= ctl_pair_next;
      acc_near_q <= acc_near_next;
      acc_far_q <= acc_far_next;
    end
  end

  // Apply the predicates in E1
  always_comb begin
    collision = 1'b0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      if (issue.e1_pred[a>>1]) begin
        if (tracked_q[a]) collision = 1'b1;
        if (acc_far_q[a] || (acc_near_q[a] && acc_last_q[e1_write[a].side])) collision = 1'b1;
        for (int b = 0; b < NUM_WRITES; b++) begin
          if (behind_q[a][b] && recorded_q[b]) collision = 1'b1;
          if (pair_q[a][b] && issue.e1_pred[b>>1]) collision = 1'b1;
        end
      end
    end
    if (pc_pair_q && issue.e1_pred[SLOT_S1] && issue.e1_pred[SLOT_S2]) collision = 1'b1;
    if (ctl_pair_q && issue.e1_pred[SLOT_S1] && issue.e1_pred[SLOT_S2]) collision = 1'b1;
  end

  assign taken_branch = (issue.e1_pkt.uop[SLOT_S1].valid && issue.e1_pred[SLOT_S1] &&
                         issue.e1_dec[SLOT_S1].branch != BRK_NONE) ||
      (issue.e1_pkt.uop[SLOT_S2].valid && issue.e1_pred[SLOT_S2] &&
       issue.e1_dec[SLOT_S2].branch != BRK_NONE);

  always_comb begin
    return_in_flight = 1'b0;
    for (int i = 0; i < BQ_SLOTS; i++) begin
      if (bq_q[i].valid && bq_q[i].kind != BR_NORMAL) return_in_flight = 1'b1;
    end
  end

  assign return_conflict = taken_branch && return_in_flight;

  always_comb begin
    if (issue.e1_pkt.cause != CAUSE_NONE) begin
      fault_cause = issue.e1_pkt.cause;
    end else if (collision) begin
      fault_cause = CAUSE_COLL;
    end else if (return_conflict) begin
      fault_cause = CAUSE_RET;
    end else begin
      fault_cause = CAUSE_NONE;
    end
  end

  // Recognize interrupts at a packet boundary
  assign gie_now = (return_land_q == BR_IRP) ? pgie_q : gie_q;
  assign nmie_now = (return_land_q == BR_NRP) ? 1'b1 : nmie_q;
  assign boundary = issue.e1_pkt.valid && issue.e1_pkt.nop_count != '0;
  assign nmi_pending = nmi_flag_q && nmie_now;
  assign int_pending = ifr_q & ier_q & {NUM_IRQ{gie_now && nmie_now}};
  assign take_interrupt = boundary && !return_in_flight && (nmi_pending || |int_pending);
  assign take_exception = issue.e1_pkt.valid && fault_cause != CAUSE_NONE;

  always_comb begin
    int_taken = '0;
    nmi_taken = 1'b0;
    vector = VEC_BITS'(VEC_EXC);
    if (take_interrupt) begin
      if (nmi_pending) begin
        nmi_taken = 1'b1;
        vector = VEC_BITS'(VEC_NMI);
      end else begin
        for (int i = INT_LAST; i >= INT_FIRST; i--) begin
          if (int_pending[i]) begin
            int_taken = '0;
            int_taken[i] = 1'b1;
            vector = VEC_BITS'(i);
          end
        end
      end
    end
  end

  assign kill = take_interrupt || take_exception;
  assign entry = kill && !stall;
  assign issue.e1_kill = kill;
  assign packet_commits = !stall && issue.e1_pkt.valid && !kill;

  always_comb begin
    for (int s = 0; s < PACKET_UNITS; s++) begin
      commit[s] = packet_commits && issue.e1_pkt.uop[s].valid && issue.e1_pred[s];
    end
    for (int a = 0; a < NUM_WRITES; a++) begin
      recorded[a] = commit[a>>1] && e1_write[a].en;
    end
  end

  // Record the committed writes
  always_comb begin
    track_landing = '0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      for (int r = 0; r < NUM_TRACKED; r++) begin
        for (int k = 0; k < TRACK_DEPTH; k++) begin
          if (recorded[a] && e1_mask[a][r] && e1_lat[a] == 3'(k + 1)) begin
            track_landing[r][k] = 1'b1;
          end
        end
      end
    end
  end

  // Record the accumulating destinations that commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_last_q <= '0;
    end else if (!stall) begin
      for (int s = 0; s < 2; s++) begin
        acc_last_q[s] <= acc_e1[s] && commit[s*(PACKET_UNITS/2)+int'(UNIT_M)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) acc_last_quad_q <= acc_e1_quad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= '0;
    end else if (!stall) begin
      for (int r = 0; r < NUM_TRACKED; r++) begin
        track_q[r] <= (track_q[r] >> 1) | track_landing[r];
      end
    end
  end

  always_comb begin
    drain_ready = 1'b1;
    for (int r = 0; r < NUM_TRACKED; r++) begin
      for (int k = DRAIN_FROM; k < TRACK_DEPTH; k++) begin
        if (track_q[r][k]) drain_ready = 1'b0;
      end
    end
  end

  // Returns take their target at issue, so a later MVC to IRP or NRP does not move them
  function automatic logic [31:0] e1_target(input br_kind_e kind, input logic [31:0] unit_target,
                                            input logic [31:1] irp, input logic [31:1] nrp);
    case (kind)
      BR_IRP:  return {irp, 1'b0};
      BR_NRP:  return {nrp, 1'b0};
      default: return unit_target & ~32'd1;
    endcase
  endfunction

  // Push a taken branch
  always_comb begin
    push_entry = '0;
    if (packet_commits && ctl_s1.br_valid) begin
      push_entry.valid  = 1'b1;
      push_entry.kind   = ctl_s1.br_kind;
      push_entry.target = e1_target(ctl_s1.br_kind, ctl_s1.br_target, irp_q, nrp_q);
    end else if (packet_commits && ctl_s2.br_valid) begin
      push_entry.valid  = 1'b1;
      push_entry.kind   = ctl_s2.br_kind;
      push_entry.target = e1_target(ctl_s2.br_kind, ctl_s2.br_target, irp_q, nrp_q);
    end
  end

  // Save the branches in flight at the boundary
  always_comb begin
    logic behind_return;
    behind_return = 1'b0;
    for (int k = 1; k <= BQ_DEPTH; k++) begin
      // Entries installed by a return still in flight are saved by that return itself
      save_valid[k] = bq_q[k-1].valid && !behind_return;
      if (bq_q[k-1].valid && bq_q[k-1].kind != BR_NORMAL) behind_return = 1'b1;
    end
  end

  assign install = bq_q[BQ_TAKE].valid && bq_q[BQ_TAKE].kind != BR_NORMAL;

  // Age the branch queue
  always_comb begin
    for (int i = 0; i < BQ_SLOTS - 1; i++) begin
      bq_next[i] = bq_q[i+1];
    end
    bq_next[BQ_SLOTS-1] = '0;
    if (push_entry.valid) bq_next[BQ_PUSH] = push_entry;
    if (install) begin
      for (int k = 1; k <= BQ_DEPTH; k++) begin
        if (bq_q[BQ_TAKE].kind == BR_IRP) begin
          bq_next[k] = saved_entry({17'd0, irqs_q}, {irqt_q[k-1], 1'b0}, k - 1);
        end else begin
          bq_next[k] = saved_entry({17'd0, nrqs_q}, {nrqt_q[k-1], 1'b0}, k - 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_q <= '0;
      return_land_q <= '0;
    end else if (!stall) begin
      bq_q <= entry ? '0 : bq_next;
      if (!entry && bq_q[0].valid && bq_q[0].kind != BR_NORMAL) begin
        return_land_q <= bq_q[0].kind;
      end else begin
        return_land_q <= '0;
      end
    end
  end

  // Request the oldest pending target, with the packets DP builds before it
  always_comb begin
    dpctl.req_valid = 1'b0;
    dpctl.req_addr  = '0;
    dpctl.req_left  = 3'(BQ_PUSH);
    if (ctl_s2.br_valid) begin
      dpctl.req_valid = 1'b1;
      dpctl.req_addr  = e1_target(ctl_s2.br_kind, ctl_s2.br_target, irp_q, nrp_q);
    end
    if (ctl_s1.br_valid) begin
      dpctl.req_valid = 1'b1;
      dpctl.req_addr  = e1_target(ctl_s1.br_kind, ctl_s1.br_target, irp_q, nrp_q);
    end
    for (int i = BQ_PUSH; i >= BQ_TAKE; i--) begin
      if (bq_q[i].valid) begin
        dpctl.req_valid = 1'b1;
        dpctl.req_addr  = bq_q[i].target;
        dpctl.req_left  = 3'(i - BQ_TAKE);
      end
    end
  end

  assign dpctl.tgt_due = bq_q[BQ_TAKE].valid;

  // Drain after an entry and redirect fetch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b1;
      redirect_q <= 1'b0;
      redirect_addr_q <= '0;
    end else begin
      redirect_q <= entry;
      if (entry) begin
        drain_q <= 1'b1;
        redirect_addr_q <= {vtb_q, 9'd0} + {23'd0, vector, 5'd0};
      end else if (!stall && dpctl.built) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign dpctl.hold = drain_q && (redirect_q || !drain_ready);
  assign dpctl.flush = entry;
  assign dpctl.redirect = redirect_q;
  assign dpctl.redirect_addr = redirect_addr_q;

  // Detect interrupt edges
  // These flops load the line level in reset too, so a line held high raises nothing.
  always_ff @(posedge clk) begin
    irq_q <= irq;
    nmi_q <= nmi;
  end

  assign int_edge = irq & ~irq_q;
  assign nmi_edge = nmi && !nmi_q;

  // Decode MVC writes
  always_comb begin
    mvc_write_en = '0;
    for (int n = 0; n < 32; n++) begin
      mvc_value[n] = (ctl_s1.mvc_valid && ctl_s1.mvc_num == 5'(n)) ? ctl_s1.mvc_data :
          ctl_s2.mvc_data;
    end
    if (packet_commits && ctl_s2.mvc_valid) mvc_write_en[ctl_s2.mvc_num] = 1'b1;
    if (packet_commits && ctl_s1.mvc_valid) mvc_write_en[ctl_s1.mvc_num] = 1'b1;
  end

  // Combine flag sources, where a set wins over a clear
  always_comb begin
    int_set   = int_edge;
    int_clear = entry ? int_taken : '0;
    nmi_clear = entry && nmi_taken;
    if (mvc_write_en[CR_ISR]) int_set = int_set | mvc_value[CR_ISR][INT_LAST:INT_FIRST];
    if (mvc_write_en[CR_ICR]) begin
      int_clear = int_clear | mvc_value[CR_ICR][INT_LAST:INT_FIRST];
      nmi_clear = nmi_clear || mvc_value[CR_ICR][IFR_NMI];
    end
  end

  // Merge the flags of the six floating-point sources
  always_comb begin
    fp_flags_landing = '0;
    for (int i = 0; i < $size(fp_flags); i++) begin
      fp_flags_landing = fp_flags_landing | fp_flags[i];
    end
  end

  // Update the control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gie_q <= 1'b0;
      pgie_q <= 1'b0;
      nmie_q <= 1'b0;
      ier_q <= '0;
      ifr_q <= '0;
      nmi_flag_q <= 1'b0;
      vtb_q <= boot_addr;
      irp_q <= '0;
      nrp_q <= '0;
      efr_cause_q <= '0;
      efr_nest_q <= 1'b0;
      efr_ierr_q <= 1'b0;
      lmr_sat_q <= 1'b0;
      lmr_satf_q <= 1'b0;
      amr_q <= '0;
      fpcr_rm_q <= '0;
      fpcr_flags_q <= '0;
      irqs_q <= '0;
      nrqs_q <= '0;
      irqt_q <= '0;
      nrqt_q <= '0;
    end else begin
      // Flags set by edges in any cycle
      ifr_q <= (ifr_q & ~int_clear) | int_set;
      nmi_flag_q <= (nmi_flag_q && !nmi_clear) || nmi_edge;

      if (!stall) begin
        // Register-file collision flag
        efr_ierr_q <= (mvc_write_en[CR_EFR] ? mvc_value[CR_EFR][EFR_IERR] : efr_ierr_q) ||
            (|rf_internal_error);

        // Plain MVC writes
        if (mvc_write_en[CR_IER]) ier_q <= mvc_value[CR_IER][INT_LAST:INT_FIRST];
        if (mvc_write_en[CR_VTB]) vtb_q <= mvc_value[CR_VTB][31:9];
        if (mvc_write_en[CR_IRP]) irp_q <= mvc_value[CR_IRP][31:1];
        if (mvc_write_en[CR_NRP]) nrp_q <= mvc_value[CR_NRP][31:1];
        if (mvc_write_en[CR_LMR]) lmr_sat_q <= mvc_value[CR_LMR][LMR_SAT];
        // Flag inputs come from the units' event flops, so a flag lands one cycle after its result
        lmr_satf_q <= (mvc_write_en[CR_LMR] ? mvc_value[CR_LMR][LMR_SATF] : lmr_satf_q) ||
            (|sat_event) || (|m_sat_event);
        if (mvc_write_en[CR_AMR]) amr_q <= mvc_value[CR_AMR][AMR_BITS-1:0];
        if (mvc_write_en[CR_FPCR]) fpcr_rm_q <= mvc_value[CR_FPCR][FPCR_RM_LO+:FPCR_RM_W];
        fpcr_flags_q <= (mvc_write_en[CR_FPCR] ? mvc_value[CR_FPCR][FPCR_FLAGS_LO+:FP_FLAGS_W] :
            fpcr_flags_q) | fp_flags_landing;
        if (mvc_write_en[CR_IRQS]) irqs_q <= mvc_value[CR_IRQS][$bits(irqs_q)-1:0];
        if (mvc_write_en[CR_NRQS]) nrqs_q <= mvc_value[CR_NRQS][$bits(nrqs_q)-1:0];
        for (int k = 0; k < BQ_DEPTH; k++) begin
          if (mvc_write_en[32'(CR_IRQT0)+k]) irqt_q[k] <= mvc_value[32'(CR_IRQT0)+k][31:1];
          if (mvc_write_en[32'(CR_NRQT0)+k]) nrqt_q[k] <= mvc_value[32'(CR_NRQT0)+k][31:1];
        end

        // Let return and entry updates of CSR win over MVC
        if (mvc_write_en[CR_CSR]) begin
          gie_q  <= mvc_value[CR_CSR][CSR_GIE];
          pgie_q <= mvc_value[CR_CSR][CSR_PGIE];
          nmie_q <= mvc_value[CR_CSR][CSR_NMIE];
        end
        if (return_land_q == BR_IRP) gie_q <= pgie_q;
        if (return_land_q == BR_NRP) nmie_q <= 1'b1;

        // Write EFR
        if (mvc_write_en[CR_EFR]) begin
          efr_cause_q <= mvc_value[CR_EFR][EFR_RET:EFR_UNDEF];
          efr_nest_q  <= mvc_value[CR_EFR][EFR_NEST];
        end

        if (entry && |int_taken) begin
          irp_q  <= issue.e1_pkt.addr[31:1];
          pgie_q <= gie_now;
          gie_q  <= 1'b0;
          for (int k = 1; k <= BQ_DEPTH; k++) begin
            irqs_q[k-1] <= save_valid[k];
            irqs_q[QS_KIND_LO+2*(k-1)+:2] <= save_valid[k] ? bq_q[k-1].kind : BR_NORMAL;
            irqt_q[k-1] <= save_valid[k] ? bq_q[k-1].target[31:1] : '0;
          end
        end else if (entry) begin
          nrp_q  <= issue.e1_pkt.addr[31:1];
          nmie_q <= 1'b0;
          for (int k = 1; k <= BQ_DEPTH; k++) begin
            nrqs_q[k-1] <= save_valid[k];
            nrqs_q[QS_KIND_LO+2*(k-1)+:2] <= save_valid[k] ? bq_q[k-1].kind : BR_NORMAL;
            nrqt_q[k-1] <= save_valid[k] ? bq_q[k-1].target[31:1] : '0;
          end
          if (!nmi_taken) begin
            efr_cause_q <= efr_cause_q | efr_bit(fault_cause);
            if (!nmie_now) efr_nest_q <= 1'b1;
          end
        end
      end
    end
  end

  assign sat_mode = lmr_sat_q;
  assign amr = XLEN'(amr_q);
  assign fpcr_rm = fpcr_rm_q;

  // Read a control register
  always_comb begin
    ctl_view = '0;
    ctl_view[CR_CSR][CSR_NMIE:CSR_GIE] = {nmie_q, pgie_q, gie_q};
    ctl_view[CR_IER][INT_LAST:INT_FIRST] = ier_q;
    ctl_view[CR_IFR][INT_LAST:INT_FIRST] = ifr_q;
    ctl_view[CR_IFR][IFR_NMI] = nmi_flag_q;
    ctl_view[CR_VTB][31:9] = vtb_q;
    ctl_view[CR_IRP][31:1] = irp_q;
    ctl_view[CR_NRP][31:1] = nrp_q;
    ctl_view[CR_EFR][EFR_RET:EFR_UNDEF] = efr_cause_q;
    ctl_view[CR_EFR][EFR_NEST] = efr_nest_q;
    ctl_view[CR_EFR][EFR_IERR] = efr_ierr_q;
    ctl_view[CR_LMR][LMR_SATF:LMR_SAT] = {lmr_satf_q, lmr_sat_q};
    ctl_view[CR_AMR][AMR_BITS-1:0] = amr_q;
    ctl_view[CR_FPCR][FPCR_RM_LO+:FPCR_RM_W] = fpcr_rm_q;
    ctl_view[CR_FPCR][FPCR_FLAGS_LO+:FP_FLAGS_W] = fpcr_flags_q;
    ctl_view[CR_IRQS][$bits(irqs_q)-1:0] = irqs_q;
    ctl_view[CR_NRQS][$bits(nrqs_q)-1:0] = nrqs_q;
    for (int k = 0; k < BQ_DEPTH; k++) begin
      ctl_view[32'(CR_IRQT0)+k][31:1] = irqt_q[k];
      ctl_view[32'(CR_NRQT0)+k][31:1] = nrqt_q[k];
    end
  end

  assign ctl_s1.rd_data = ctl_view[ctl_s1.rd_num];
  assign ctl_s2.rd_data = ctl_view[ctl_s2.rd_num];

endmodule
