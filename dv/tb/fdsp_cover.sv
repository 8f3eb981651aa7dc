// Test plan cover points

module fdsp_cover
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue stage
    input logic stall,
    input packet_t e1_pkt,
    input dec_t [PACKET_UNITS-1:0] e1_dec,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic e1_kill,

    // Packet that DP registers into DC, with the address of each routed slot
    input logic dp_load,
    input logic [PACKET_UNITS-1:0] dp_routed,
    input logic [PACKET_UNITS-1:0][31:0] dp_slot_addr,

    // Register-file write ports, side A then side B
    input wres_t [NUM_WPORTS-1:0] write_a,
    input wres_t [NUM_WPORTS-1:0] write_b,

    // Data ports
    input logic l1d_stall,
    input logic da_req,
    input logic da_gnt,
    input logic [31:3] da_addr,
    input logic [7:0] da_be,
    input logic db_req,
    input logic db_gnt,
    input logic [31:3] db_addr,
    input logic [7:0] db_be
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned WORDS = 4;
  localparam int unsigned LANE_BITS = 16;
  localparam logic [LANE_BITS-1:0] MOST_NEGATIVE = 16'h8000;
  localparam logic [FPCR_RM_W-1:0] RM_DOWN = 2'd2;
  localparam int unsigned VEC_FIELD_LO = 5;
  localparam int unsigned VEC_FIELD_W = 4;

  typedef logic [WORDS-1:0][XLEN-1:0] quad_t;

  logic [SIDES-1:0][NUM_REGS-1:0][XLEN-1:0] shadow_q;
  logic [SIDES-1:0][NUM_REGS-1:0][XLEN-1:0] shadow_view;
  logic sat_q;
  logic [FPCR_RM_W-1:0] rm_q;

  logic commit;
  logic entry;
  logic [PACKET_UNITS-1:0] fires;
  logic taken_now;
  logic return_now;
  logic mul_now;
  logic [DELAY_SLOTS-1:0] branch_hist_q;
  logic [DELAY_SLOTS-1:0] return_hist_q;
  logic [LAT_MUL-2:0] mul_hist_q;

  // Entry waiting for its vector
  logic pend_q;
  cause_e pend_cause_q;
  logic pend_slot_q;
  logic pend_mul_q;
  logic pend_return_q;
  logic resolve;
  logic [VEC_FIELD_W-1:0] vector;
  logic vector_exact;
  logic exc_seen;
  logic int_seen;

  logic span_compact;
  logic sat_min_product;
  logic cancel_down;

  // Data port history within one E2 packet
  logic [SIDES-1:0] xfer;
  logic [SIDES-1:0][31:3] xfer_addr;
  logic [SIDES-1:0][7:0] xfer_be;
  logic [SIDES-1:0] held_q;
  logic [SIDES-1:0][31:3] held_addr_q;
  logic [SIDES-1:0][7:0] held_be_q;
  logic [SIDES-1:0] split;
  logic [SIDES-1:0] circular_straddle;

  // Read a register quad as a unit saw it in E1
  function automatic quad_t read_quad(input logic side, input logic [4:0] reg_num);
    quad_t value;
    for (int w = 0; w < WORDS; w++) begin
      value[w] = shadow_view[side][5'(reg_num+5'(w))];
    end
    return value;
  endfunction

  function automatic logic side_of(input int unsigned slot, input rd_spec_t spec);
    return (slot >= UNITS_PER_SIDE) ^ spec.xpath;
  endfunction

  function automatic int words_of(input width_e width);
    case (width)
      W64: return 2;
      W128: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned ones(input logic [7:0] value);
    int unsigned count = 0;
    for (int b = 0; b < 8; b++) count += int'(value[b]);
    return count;
  endfunction

  // Mirror the register files from the write ports
  always_comb begin
    shadow_view = shadow_q;
    for (int p = 0; p < NUM_WPORTS; p++) begin
      for (int w = 0; w < WORDS; w++) begin
        if (write_a[p].valid && w < words_of(write_a[p].width)) begin
          shadow_view[0][5'(write_a[p].reg_num+5'(w))] = write_a[p].data[XLEN*w+:XLEN];
        end
        if (write_b[p].valid && w < words_of(write_b[p].width)) begin
          shadow_view[1][5'(write_b[p].reg_num+5'(w))] = write_b[p].data[XLEN*w+:XLEN];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (!stall) begin
      shadow_q <= shadow_view;
    end
  end

  // Classify the packet in E1
  assign commit = !stall && e1_pkt.valid && !e1_kill;
  assign entry  = !stall && e1_pkt.valid && e1_kill;

  always_comb begin
    for (int s = 0; s < PACKET_UNITS; s++) begin
      fires[s] = e1_pkt.uop[s].valid && e1_pred[s];
    end
    taken_now = (fires[SLOT_S1] && e1_dec[SLOT_S1].branch != BRK_NONE) ||
        (fires[SLOT_S2] && e1_dec[SLOT_S2].branch != BRK_NONE);
    return_now = (fires[SLOT_S1] && e1_dec[SLOT_S1].branch inside {BRK_IRP, BRK_NRP}) ||
        (fires[SLOT_S2] && e1_dec[SLOT_S2].branch inside {BRK_IRP, BRK_NRP});
    mul_now = fires[SLOT_M1] || fires[SLOT_M2];
  end

  // Track control bits written by MVC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_q <= 1'b0;
      rm_q  <= '0;
    end else if (commit) begin
      for (int s = 0; s < PACKET_UNITS; s++) begin
        if (fires[s] && e1_dec[s].mvc_to) begin
          if (e1_dec[s].ctl_num == CR_LMR) begin
            sat_q <= shadow_view[side_of(s, e1_dec[s].rd2)][
                e1_dec[s].rd2.reg_num][LMR_SAT];
          end
          if (e1_dec[s].ctl_num == CR_FPCR) begin
            rm_q <= shadow_view[side_of(s, e1_dec[s].rd2)][
                e1_dec[s].rd2.reg_num][FPCR_RM_LO+:FPCR_RM_W];
          end
        end
      end
    end
  end

  // Count issue cycles since branches, returns and multiplies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      branch_hist_q <= '0;
      return_hist_q <= '0;
      mul_hist_q <= '0;
    end else if (entry) begin
      branch_hist_q <= '0;
      return_hist_q <= '0;
      mul_hist_q <= {mul_hist_q[LAT_MUL-3:0], 1'b0};
    end else if (!stall) begin
      branch_hist_q <= {branch_hist_q[DELAY_SLOTS-2:0], commit && taken_now};
      return_hist_q <= {return_hist_q[DELAY_SLOTS-2:0], commit && return_now};
      mul_hist_q <= {mul_hist_q[LAT_MUL-3:0], commit && mul_now};
    end
  end

  // Hold an entry until the first packet at its vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_cause_q <= CAUSE_NONE;
      pend_slot_q <= 1'b0;
      pend_mul_q <= 1'b0;
      pend_return_q <= 1'b0;
    end else if (entry) begin
      pend_q <= 1'b1;
      pend_cause_q <= e1_pkt.cause;
      pend_slot_q <= branch_hist_q != '0;
      pend_mul_q <= mul_hist_q != '0;
      pend_return_q <= taken_now && return_hist_q != '0;
    end else if (resolve) begin
      pend_q <= 1'b0;
    end
  end

  assign resolve = pend_q && e1_pkt.valid;
  assign vector = e1_pkt.addr[VEC_FIELD_LO+:VEC_FIELD_W];
  assign vector_exact = e1_pkt.addr[VEC_FIELD_LO-1:0] == '0;
  assign exc_seen = resolve && vector_exact && vector == VEC_FIELD_W'(VEC_EXC);
  assign int_seen = resolve && vector_exact &&
      (vector == VEC_FIELD_W'(VEC_NMI) || vector >= VEC_FIELD_W'(VEC_INT_FIRST));

  // Find a packet that continues into the next fetch packet after compact slots
  logic dp_span;
  logic dc_span_q;
  logic e1_span_q;

  always_comb begin
    logic crosses;
    logic compact;
    crosses = 1'b0;
    compact = dp_slot_addr[0][1];
    for (int s = 0; s < PACKET_UNITS; s++) begin
      if (dp_routed[s]) begin
        if (dp_slot_addr[s][31:5] != dp_slot_addr[0][31:5]) crosses = 1'b1;
        else if (dp_slot_addr[s][1]) compact = 1'b1;
      end
    end
    dp_span = crosses && compact;
  end

  // Follow the packet into E1 as DP and the pipeline control move it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_span_q <= 1'b0;
      e1_span_q <= 1'b0;
    end else if (!stall) begin
      dc_span_q <= dp_load && dp_span;
      e1_span_q <= dc_span_q && !e1_kill;
    end
  end

  assign span_compact = commit && e1_span_q;

  // Find -32768 times -32768 in a saturating complex multiply
  always_comb begin
    quad_t src1;
    quad_t src2;
    logic [7:0] op;
    int lanes;
    sat_min_product = 1'b0;
    for (int s = 0; s < PACKET_UNITS; s++) begin
      op = e1_pkt.uop[s].instr[F_OP_LO+:8];
      src1 = read_quad(side_of(s, e1_dec[s].rd1), e1_dec[s].rd1.reg_num);
      src2 = read_quad(side_of(s, e1_dec[s].rd2), e1_dec[s].rd2.reg_num);
      lanes = (op == OP_CMPY2) ? 2 : 4;
      if (commit && sat_q && fires[s] && unit_e'(s % UNITS_PER_SIDE) == UNIT_M && op inside {OP_CMPY2, OP_CMPYR4, OP_CMPYR4C}) begin
        for (int i = 0; i < lanes; i++) begin
          if ((src1[i][15:0] == MOST_NEGATIVE || src1[i][31:16] == MOST_NEGATIVE) &&
              (src2[i][15:0] == MOST_NEGATIVE || src2[i][31:16] == MOST_NEGATIVE)) begin
            sat_min_product = 1'b1;
          end
        end
      end
    end
  end

  // Find an exact binary32 cancellation in round toward negative
  always_comb begin
    quad_t src1;
    quad_t src2;
    logic [7:0] op;
    logic [XLEN-1:0] addend;
    addend = '0;
    cancel_down = 1'b0;
    for (int s = 0; s < PACKET_UNITS; s++) begin
      op   = e1_pkt.uop[s].instr[F_OP_LO+:8];
      src1 = read_quad(side_of(s, e1_dec[s].rd1), e1_dec[s].rd1.reg_num);
      src2 = read_quad(side_of(s, e1_dec[s].rd2), e1_dec[s].rd2.reg_num);
      if (commit && rm_q == RM_DOWN && fires[s] && unit_e'(s % UNITS_PER_SIDE) inside {UNIT_L, UNIT_S} &&
          op inside {OP_FADD2, OP_FSUB2}) begin
        for (int i = 0; i < 2; i++) begin
          addend = (op == OP_FSUB2) ? {~src1[i][31], src1[i][30:0]} : src1[i];
          if (addend == {~src2[i][31], src2[i][30:0]} && src2[i][30:0] != '0 &&
              src2[i][30:23] != '1) begin
            cancel_down = 1'b1;
          end
        end
      end
    end
  end

  // Follow each port's transfers within one E2 packet
  assign xfer = {db_req && db_gnt, da_req && da_gnt};
  assign xfer_addr = {db_addr, da_addr};
  assign xfer_be = {db_be, da_be};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      held_addr_q <= '0;
      held_be_q <= '0;
    end else begin
      for (int p = 0; p < SIDES; p++) begin
        if (xfer[p]) begin
          held_q[p] <= stall;
          held_addr_q[p] <= xfer_addr[p];
          held_be_q[p] <= xfer_be[p];
        end else if (!stall) begin
          held_q[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < SIDES; p++) begin
      split[p] = xfer[p] && held_q[p];
      circular_straddle[p] = split[p] && ones(xfer_be[p]) + ones(held_be_q[p]) == 8 &&
          xfer_addr[p] != held_addr_q[p] + 1'b1;
    end
  end

  // Corner cases of the requirements
  cp_span_compact :
  cover property (@(posedge clk) disable iff (!rst_n) span_compact);
  cp_irq_delay_slot_mul :
  cover property (@(posedge clk) disable iff (!rst_n) int_seen && pend_slot_q && pend_mul_q);
  cp_circular_straddle_64 :
  cover property (@(posedge clk) disable iff (!rst_n) |circular_straddle);
  cp_stall_load_mul_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      stall && (write_a[WP_LD].valid || write_b[WP_LD].valid) &&
      (write_a[WP_M].valid || write_b[WP_M].valid));
  cp_sat_cmpy_min :
  cover property (@(posedge clk) disable iff (!rst_n) sat_min_product);
  cp_cancel_round_down :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_down);

  // Exception causes
  cp_exc_undef :
  cover property (@(posedge clk) disable iff (!rst_n) exc_seen && pend_cause_q == CAUSE_UNDEF);
  cp_exc_unit :
  cover property (@(posedge clk) disable iff (!rst_n) exc_seen && pend_cause_q == CAUSE_UNIT);
  cp_exc_xpath :
  cover property (@(posedge clk) disable iff (!rst_n) exc_seen && pend_cause_q == CAUSE_XPATH);
  cp_exc_collision :
  cover property (@(posedge clk) disable iff (!rst_n)
      exc_seen && pend_cause_q == CAUSE_NONE && !pend_return_q);
  cp_exc_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      exc_seen && pend_cause_q == CAUSE_NONE && pend_return_q);

  // Data port cases
  cp_grant_in_stall :
  cover property (@(posedge clk) disable iff (!rst_n) l1d_stall && xfer != '0);
  cp_split_access :
  cover property (@(posedge clk) disable iff (!rst_n) split != '0);

  // Taken branch in each delay slot of another
  cp_branch_in_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) commit && taken_now && branch_hist_q[0]);
  cp_branch_in_slot_2 :
  cover property (@(posedge clk) disable iff (!rst_n) commit && taken_now && branch_hist_q[1]);
  cp_branch_in_slot_3 :
  cover property (@(posedge clk) disable iff (!rst_n) commit && taken_now && branch_hist_q[2]);
  cp_branch_in_slot_4 :
  cover property (@(posedge clk) disable iff (!rst_n) commit && taken_now && branch_hist_q[3]);
  cp_branch_in_slot_5 :
  cover property (@(posedge clk) disable iff (!rst_n) commit && taken_now && branch_hist_q[4]);

  // Events of the reference model. The monitor hands them over at the rising edge,
  // so they are taken at the falling edge and covered at the next rising edge.
  logic [fdsp_ref_pkg::EV_COUNT-1:0] model_events;
  always_ff @(negedge clk) model_events <= fdsp_ref_pkg::fdsp_check::events;

  // Interrupts against each pipeline state, maskable and NMI
  cp_irq_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 0]);
  cp_nmi_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 1]);
  cp_irq_slot_2 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 2]);
  cp_nmi_slot_2 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 3]);
  cp_irq_slot_3 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 4]);
  cp_nmi_slot_3 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 5]);
  cp_irq_slot_4 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 6]);
  cp_nmi_slot_4 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 7]);
  cp_irq_slot_5 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 8]);
  cp_nmi_slot_5 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_SLOT_FIRST + 9]);
  cp_irq_nop :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_NOP]);
  cp_nmi_nop :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_NOP + 1]);
  cp_irq_return_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_RETURN]);
  cp_nmi_return_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_RETURN + 1]);
  cp_irq_stall :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_STALL]);
  cp_nmi_stall :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_STALL + 1]);
  cp_irq_at_return_target :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_TARGET]);
  cp_nmi_at_return_target :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_TARGET + 1]);
  cp_irq_at_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_ILLEGAL]);
  cp_nmi_at_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_ILLEGAL + 1]);

  // Nested exceptions, returns and reset in mid-run
  cp_exc_nested :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_NESTED]);
  cp_exc_bnrp_slot :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_EXC_BNRP_SLOT]);
  cp_exc_in_nmi_handler :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_EXC_IN_NMI]);
  cp_nmi_after_exception :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_NMI_AFTER_EXC]);
  cp_conflict_bnrp :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_CONFLICT_BNRP]);
  cp_conflict_birp :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_CONFLICT_BIRP]);
  cp_reset_stores_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_RESET_STORES]);
  cp_reset_loads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_RESET_LOADS]);

  // .M and binary32 instruction groups
  cp_m_mpy4 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST]);
  cp_m_mpy8 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 1]);
  cp_m_dotp :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 2]);
  cp_m_firs :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 3]);
  cp_m_complex :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 4]);
  cp_m_matrix :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 5]);
  cp_m_mpy32 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 6]);
  cp_m_float :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_FIRST + 7]);
  cp_m_accumulate :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_M_ACCUMULATE]);
  cp_fp_add :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_FP_ADD]);
  cp_fp_intsp :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_FP_INTSP]);
  cp_fp_spint :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_FP_SPINT]);

  // Each interrupt taken
  cp_vector_nmi :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST]);
  cp_vector_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 1]);
  cp_vector_int5 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 2]);
  cp_vector_int6 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 3]);
  cp_vector_int7 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 4]);
  cp_vector_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 5]);
  cp_vector_int9 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 6]);
  cp_vector_int10 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 7]);
  cp_vector_int11 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 8]);
  cp_vector_int12 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 9]);
  cp_vector_int13 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 10]);
  cp_vector_int14 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 11]);
  cp_vector_int15 :
  cover property (@(posedge clk) disable iff (!rst_n) model_events[fdsp_ref_pkg::EV_VECTOR_FIRST + 12]);

endmodule

bind fdsp_cluster fdsp_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .e1_pkt(issue.e1_pkt),
    .e1_dec(issue.e1_dec),
    .e1_pred(issue.e1_pred),
    .e1_kill(issue.e1_kill),
    .dp_load(!issue.stall && !dpctl.flush && !dpctl.hold && !u_dispatch.continuing &&
             u_dispatch.available),
    .dp_routed(u_dispatch.is_instr),
    .dp_slot_addr(u_dispatch.slot_addr),
    .write_a({
      wp_a_ld.res, wp_a_d.res, wp_a_m.res, wp_a_sf.res, wp_a_lf.res, wp_a_s.res, wp_a_l.res
    }),
    .write_b({
      wp_b_ld.res, wp_b_d.res, wp_b_m.res, wp_b_sf.res, wp_b_lf.res, wp_b_s.res, wp_b_l.res
    }),
    .l1d_stall(l1d_stall),
    .da_req(da_req),
    .da_gnt(da_gnt),
    .da_addr(da_addr),
    .da_be(da_be),
    .db_req(db_req),
    .db_gnt(db_gnt),
    .db_addr(db_addr),
    .db_be(db_be)
);
