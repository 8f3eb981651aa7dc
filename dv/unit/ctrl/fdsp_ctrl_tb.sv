// Dispatch and pipeline control testbench

module fdsp_ctrl_tb;
  import fdsp_pkg::*;
  import fdsp_predecode_pkg::*;
  import fdsp_ctrl_tb_pkg::*;

  localparam logic [31:9] BOOT = 23'h8;
  localparam logic [31:0] VECTORS = {BOOT, 9'd0};
  localparam logic [31:0] HANDLER = 32'h0000_3000;
  localparam logic [31:0] MAIN = 32'h0000_4000;
  localparam logic [31:0] FINISH = 32'h0000_7000;
  localparam logic [31:0] NMI_MARK = 32'h0000_6000;
  localparam int unsigned NUM_TRACKED = 2 * NUM_REGS;
  localparam int unsigned MAX_CYCLES = 40000;
  localparam logic [4:0] RESUME_REG = 5'd4;
  localparam logic [4:0] TARGET_REG = 5'd5;
  localparam logic [4:0] RETURN_REG = 5'd6;

  typedef struct {
    br_kind_e kind;
    logic [31:0] target;
    int remaining;
    longint pushed_at;
  } model_branch_t;

  typedef struct {
    int unsigned reg_index;
    longint lands;
  } model_write_t;

  // Destination quad of an accumulating .M instruction
  typedef struct {
    logic [5:0] quad_reg;
    longint issued;
  } model_acc_t;

  logic clk;
  logic rst_n;
  logic l1d_stall;
  logic [1:0] lsq_stall;
  logic [NUM_IRQ-1:0] irq;
  logic nmi;
  logic sat_mode;
  logic [3:0] sat_event;
  logic [1:0] m_sat_event;
  logic [31:0] amr;
  logic [1:0] fpcr_rm;
  logic [5:0][3:0] fp_flags;
  logic [1:0] rf_internal_error;

  fdsp_fe_if fe ();
  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();
  fdsp_ctl_if ctl_s1 ();
  fdsp_ctl_if ctl_s2 ();

  // Program and assembler
  logic [31:0] program_words[logic [31:0]];
  logic [31:0] asm_pc;

  // Settings
  int unsigned stall_percent;
  int unsigned fetch_random;
  int unsigned flag_percent;

  // Front end model
  logic [31:0] cur_ptr;
  int unsigned cur_avail;
  logic tgt_active;
  logic [31:0] tgt_addr;
  int unsigned tgt_avail;
  int unsigned tgt_wait;

  // Reference model
  logic [31:0] m_regs[NUM_TRACKED];
  logic [31:0] m_regs_view[NUM_TRACKED];
  model_branch_t m_queue[$];
  model_write_t m_writes[$];
  model_acc_t m_accs[$];
  logic [31:0] m_pc;
  int unsigned m_nop_left;
  logic [31:0] m_nop_addr;
  longint m_index;
  longint issue_cycle;
  logic m_drain;
  logic m_gie;
  logic m_pgie;
  logic m_nmie;
  logic [31:0] m_ier;
  logic [31:0] m_ifr;
  logic [31:0] m_vtb;
  logic [31:0] m_irp;
  logic [31:0] m_nrp;
  logic [31:0] m_efr;
  logic [31:0] m_lmr;
  logic [31:0] m_amr;
  logic [31:0] m_fpcr;
  logic [31:0] m_irqs;
  logic [31:0] m_nrqs;
  logic [31:0] m_irqt[BQ_DEPTH];
  logic [31:0] m_nrqt[BQ_DEPTH];
  logic m_finished;
  longint m_nmi_from;
  int nmi_taken;

  int errors;
  int packets_seen;
  int exceptions_seen;
  int continuations_seen;
  int targets_checked;
  int restored_targets;
  int cause_seen[8];
  int acc_rule_seen;
  longint cycle;

  // Control register writes of the packet just issued, for the sticky-bit coverage
  logic fpcr_written;
  logic [31:0] fpcr_written_value;
  logic lmr_written;
  logic [31:0] lmr_written_value;
  longint amr_write_cycle;
  int sticky_fpcr_seen;
  int sticky_satf_seen;
  int amr_dependent_seen;
  int amr_same_packet_seen;

  // Register-file internal errors, raised while a marked packet is in E1
  logic [31:0] ierr_mark[2];
  int ierr_cycles[2];
  int ierr_reads;

  // Devices under test
  fdsp_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fe(fe.dp),
      .issue(issue.dp),
      .dpctl(dpctl.dp)
  );

  dec_t [PACKET_UNITS-1:0] dc_dec;
  dec_t [PACKET_UNITS-1:0] e1_dec;

  for (genvar i = 0; i < PACKET_UNITS; i++) begin : g_decode
    fdsp_decode #(
        .SLOT(slot_e'(i))
    ) u_decode (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .kill(issue.e1_kill),
        .uop(issue.dc_pkt.uop[i]),
        .dc_dec(dc_dec[i]),
        .e1_dec(e1_dec[i])
    );
  end

  assign issue.dc_dec = dc_dec;
  assign issue.e1_dec = e1_dec;

  fdsp_pipe_ctrl u_pipe_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(BOOT),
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

  for (genvar side = 0; side < 2; side++) begin : g_ierr
    assign rf_internal_error[side] = rst_n && issue.e1_pkt.valid &&
        issue.e1_pkt.addr == ierr_mark[side];
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Program memory read, a legal NOP where nothing was placed
  function automatic logic [31:0] fetch_word(input logic [31:0] addr);
    if (program_words.exists(addr)) return program_words[addr];
    return nop(1);
  endfunction

  // One fetch packet of eight 32-bit slots
  function automatic xpkt_t make_packet(input logic [31:5] addr, input logic valid);
    xpkt_t packet;
    packet = '0;
    packet.valid = valid;
    packet.addr = addr;
    packet.count = 4'd8;
    for (int j = 0; j < 8; j++) begin
      packet.slot[j].instr = fetch_word({addr, 3'(j), 2'b00});
      packet.slot[j].offset = {3'(j), 1'b0};
    end
    return packet;
  endfunction

  // Window position of the next slot after a take, as a word address
  function automatic logic [31:0] taken_to(input logic [31:0] ptr);
    return {ptr[31:5] + 27'(fe.take_retire), 5'd0} + {26'd0, fe.take_ptr, 2'b00};
  endfunction

  // Assemble one execute packet at asm_pc
  task automatic emit(input logic [31:0] words[$]);
    foreach (words[i]) begin
      program_words[asm_pc] = {words[i][31:1], i != words.size() - 1};
      asm_pc = asm_pc + 32'd4;
    end
  endtask

  // Load a 32-bit constant into a register of side B
  task automatic load_b(input logic [4:0] num, input logic [31:0] value);
    emit('{mvk(ALWAYS, 1'b1, num, value[15:0])});
    emit('{mvkh(1'b1, num, value[31:16])});
  endtask

  // Place an illegal packet and set the handler to resume after it
  task automatic illegal(input logic [31:0] words[$]);
    load_b(RESUME_REG, asm_pc + 32'd8 + 32'(4 * words.size()));
    emit(words);
  endtask

  // Place one-word packets and then an illegal packet, and resume after it
  task automatic illegal_after(input logic [31:0] leading[$], input logic [31:0] words[$]);
    load_b(RESUME_REG, asm_pc + 32'd8 + 32'(4 * (leading.size() + words.size())));
    foreach (leading[i]) emit('{leading[i]});
    emit(words);
  endtask

  // Scripted front end: the current stream as stream 0, the target as stream 1, each as
  // the fetch packet at its pointer and the next, present as far as the slots available reach
  always_comb begin
    fe.cur_sid = 1'b0;
    fe.first_pos = '0;
    fe.slot_ptr[0] = {1'b0, cur_ptr[4:2]};
    fe.slot_ptr[1] = {1'b0, tgt_addr[4:2]};
    fe.xpkt[0][0] = make_packet(cur_ptr[31:5], cur_avail != 0);
    fe.xpkt[0][1] = make_packet(cur_ptr[31:5] + 1'b1, cur_avail > 32'(8 - cur_ptr[4:2]));
    fe.xpkt[1][0] = make_packet(tgt_addr[31:5], tgt_active && tgt_avail != 0);
    fe.xpkt[1][1] = make_packet(tgt_addr[31:5] + 1'b1,
                                tgt_active && tgt_avail > 32'(8 - tgt_addr[4:2]));
  end

  function automatic int unsigned refill(input int unsigned avail);
    int unsigned next;
    next = fetch_random != 0 ? avail + ($urandom % 4) : PACKET_UNITS;
    return next > PACKET_UNITS ? PACKET_UNITS : next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_ptr <= {BOOT, 9'd0};
      cur_avail <= 0;
      tgt_active <= 1'b0;
      tgt_addr <= '0;
      tgt_avail <= 0;
      tgt_wait <= 0;
    end else if (fe.redirect) begin
      cur_ptr <= fe.redirect_addr;
      cur_avail <= 0;
      tgt_active <= 1'b0;
    end else begin
      if (fe.take && fe.take_tgt) begin
        cur_ptr <= taken_to(tgt_addr);
        cur_avail <= refill(tgt_avail - ((taken_to(tgt_addr) - tgt_addr) >> 2));
        tgt_active <= 1'b0;
      end else begin
        if (fe.take) begin
          cur_ptr   <= taken_to(cur_ptr);
          cur_avail <= refill(cur_avail - ((taken_to(cur_ptr) - cur_ptr) >> 2));
        end else begin
          cur_avail <= refill(cur_avail);
        end
        if (!fe.tgt_req_valid) begin
          tgt_active <= 1'b0;
        end else if (!tgt_active || fe.tgt_req_addr != tgt_addr) begin
          tgt_active <= 1'b1;
          tgt_addr   <= fe.tgt_req_addr;
          tgt_avail  <= 0;
          tgt_wait   <= fetch_random != 0 ? 1 + $urandom % 4 : 1;
        end else if (tgt_wait != 0) begin
          tgt_wait <= tgt_wait - 1;
        end else begin
          tgt_avail <= refill(tgt_avail);
        end
      end
    end
  end

  // Stand-in for the datapath: predicates and .S unit outputs from the model registers
  typedef struct packed {
    logic br_valid;
    br_kind_e br_kind;
    logic [31:0] br_target;
    logic mvc_valid;
    logic [4:0] mvc_num;
    logic [31:0] mvc_data;
    logic [4:0] rd_num;
  } s_drive_t;

  logic [5:0][31:0] pred_regs;
  logic [31:0] s1_src2;
  logic [31:0] s2_src2;
  s_drive_t s1_drive;
  s_drive_t s2_drive;

  function automatic logic predicate(input logic [31:0] instr, input logic [5:0][31:0] regs);
    logic [31:0] value;
    case (creg_e'(instr[31:29]))
      CREG_A0: value = regs[0];
      CREG_A1: value = regs[1];
      CREG_A2: value = regs[2];
      CREG_B0: value = regs[3];
      CREG_B1: value = regs[4];
      CREG_B2: value = regs[5];
      default: return 1'b1;
    endcase
    return instr[F_Z] ? value == 0 : value != 0;
  endfunction

  function automatic s_drive_t s_unit(input uop_t uop, input logic [31:0] target,
                                      input logic pred, input logic [31:0] src2);
    s_drive_t drive;
    predec_t pd;
    logic taken;
    pd = predecode(uop.instr);
    taken = uop.valid && pred;
    drive.br_valid = taken && pd.branch != BRK_NONE;
    case (pd.branch)
      BRK_IRP: drive.br_kind = BR_IRP;
      BRK_NRP: drive.br_kind = BR_NRP;
      default: drive.br_kind = BR_NORMAL;
    endcase
    drive.br_target = pd.branch == BRK_REG ? src2 & ~32'd1 : target;
    drive.mvc_valid = taken && pd.mvc_to;
    drive.mvc_num = pd.ctl_num;
    drive.mvc_data = src2;
    drive.rd_num = pd.mvc_from ? pd.ctl_num : 5'd0;
    return drive;
  endfunction

  assign pred_regs = {
    m_regs_view[NUM_REGS+2],
    m_regs_view[NUM_REGS+1],
    m_regs_view[NUM_REGS],
    m_regs_view[2],
    m_regs_view[1],
    m_regs_view[0]
  };

  for (genvar s = 0; s < PACKET_UNITS; s++) begin : g_pred
    assign issue.e1_pred[s] = issue.e1_pkt.uop[s].valid && predicate(
        issue.e1_pkt.uop[s].instr, pred_regs
    );
  end

  assign s1_src2 = m_regs_view[{
    issue.e1_pkt.uop[SLOT_S1].instr[F_SIDE]^issue.e1_pkt.uop[SLOT_S1].instr[F_X],
    issue.e1_pkt.uop[SLOT_S1].instr[22:18]
  }];
  assign s2_src2 = m_regs_view[{
    issue.e1_pkt.uop[SLOT_S2].instr[F_SIDE]^issue.e1_pkt.uop[SLOT_S2].instr[F_X],
    issue.e1_pkt.uop[SLOT_S2].instr[22:18]
  }];
  assign s1_drive = s_unit(issue.e1_pkt.uop[SLOT_S1], issue.e1_pkt.branch_target[0],
                           issue.e1_pred[SLOT_S1], s1_src2);
  assign s2_drive = s_unit(issue.e1_pkt.uop[SLOT_S2], issue.e1_pkt.branch_target[1],
                           issue.e1_pred[SLOT_S2], s2_src2);

  assign ctl_s1.br_valid = s1_drive.br_valid;
  assign ctl_s1.br_kind = s1_drive.br_kind;
  assign ctl_s1.br_target = s1_drive.br_target;
  assign ctl_s1.mvc_valid = s1_drive.mvc_valid;
  assign ctl_s1.mvc_num = s1_drive.mvc_num;
  assign ctl_s1.mvc_data = s1_drive.mvc_data;
  assign ctl_s1.rd_num = s1_drive.rd_num;
  assign ctl_s2.br_valid = s2_drive.br_valid;
  assign ctl_s2.br_kind = s2_drive.br_kind;
  assign ctl_s2.br_target = s2_drive.br_target;
  assign ctl_s2.mvc_valid = s2_drive.mvc_valid;
  assign ctl_s2.mvc_num = s2_drive.mvc_num;
  assign ctl_s2.mvc_data = s2_drive.mvc_data;
  assign ctl_s2.rd_num = s2_drive.rd_num;

  // Reference model of the control registers
  function automatic logic [31:0] model_ctl_read(input logic [4:0] num);
    case (num)
      CR_CSR: return {29'd0, m_nmie, m_pgie, m_gie};
      CR_IER: return m_ier;
      CR_IFR: return m_ifr;
      CR_VTB: return m_vtb;
      CR_IRP: return m_irp;
      CR_NRP: return m_nrp;
      CR_EFR: return m_efr;
      CR_LMR: return m_lmr;
      CR_AMR: return m_amr;
      CR_FPCR: return m_fpcr;
      CR_IRQS: return m_irqs;
      CR_NRQS: return m_nrqs;
      CR_IRQT0, CR_IRQT1, CR_IRQT2, CR_IRQT3, CR_IRQT4: return m_irqt[num-CR_IRQT0];
      CR_NRQT0, CR_NRQT1, CR_NRQT2, CR_NRQT3, CR_NRQT4: return m_nrqt[num-CR_NRQT0];
      default: return 32'd0;
    endcase
  endfunction

  task automatic model_ctl_write(input logic [4:0] num, input logic [31:0] value);
    case (num)
      CR_CSR: {m_nmie, m_pgie, m_gie} = value[2:0];
      CR_IER: m_ier = value & 32'h0000_FFF0;
      CR_ISR: m_ifr = m_ifr | (value & 32'h0000_FFF0);
      CR_ICR: m_ifr = m_ifr & ~(value & 32'h0000_FFF2);
      CR_VTB: m_vtb = value & 32'hFFFF_FE00;
      CR_IRP: m_irp = value & ~32'd1;
      CR_NRP: m_nrp = value & ~32'd1;
      CR_EFR: m_efr = value & 32'hC000_001F;
      CR_LMR: m_lmr = value & 32'd3;
      CR_AMR: m_amr = value & 32'h03FF_FFFF;
      CR_FPCR: m_fpcr = value & 32'h0000_00F3;
      CR_IRQS: m_irqs = value & 32'h0000_7FFF;
      CR_NRQS: m_nrqs = value & 32'h0000_7FFF;
      CR_IRQT0, CR_IRQT1, CR_IRQT2, CR_IRQT3, CR_IRQT4: m_irqt[num-CR_IRQT0] = value & ~32'd1;
      CR_NRQT0, CR_NRQT1, CR_NRQT2, CR_NRQT3, CR_NRQT4: m_nrqt[num-CR_NRQT0] = value & ~32'd1;
      default: ;
    endcase
  endtask

  function automatic logic model_predicate(input logic [31:0] instr);
    logic [31:0] value;
    case (creg_e'(instr[31:29]))
      CREG_A0: value = m_regs[0];
      CREG_A1: value = m_regs[1];
      CREG_A2: value = m_regs[2];
      CREG_B0: value = m_regs[NUM_REGS];
      CREG_B1: value = m_regs[NUM_REGS+1];
      CREG_B2: value = m_regs[NUM_REGS+2];
      default: return 1'b1;
    endcase
    return instr[F_Z] ? value == 0 : value != 0;
  endfunction

  // Registers covered by a write
  function automatic int unsigned width_regs(input width_e width);
    case (width)
      W64: return 2;
      W128: return 4;
      default: return 1;
    endcase
  endfunction

  task automatic error(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Install a saved return state as queue entries
  task automatic model_install(input logic [31:0] status, input logic [31:0] targets[BQ_DEPTH]);
    model_branch_t entry;
    for (int k = 1; k <= BQ_DEPTH; k++) begin
      if (status[k-1]) begin
        entry.kind = br_kind_e'(status[2*k+3+:2]);
        entry.target = targets[k-1];
        entry.remaining = k;
        entry.pushed_at = -1;
        m_queue.push_back(entry);
      end
    end
  endtask

  // One unstalled cycle with a valid packet in E1: predict it and compare
  task automatic model_issue(input packet_t pkt, input logic killed);
    logic [31:0] addr;
    logic [31:0] words[$];
    predec_t pd[$];
    logic [PACKET_UNITS-1:0] taken_units;
    logic pred[$];
    cause_e cause;
    int due;
    br_kind_e landing;
    logic nine;
    int count_nop;
    int cross_a;
    int cross_b;
    int taken_branches;
    logic [31:0] mvc_num[$];
    model_write_t new_writes[$];
    logic return_flight;
    logic [31:0] reg_updates[int unsigned];
    logic [31:0] ctl_updates[int unsigned];
    model_branch_t pushed[$];
    model_branch_t entry;

    // Take a due target
    due = -1;
    landing = BR_NORMAL;
    foreach (m_queue[i]) if (m_queue[i].remaining == 0) due = i;
    if (due >= 0) begin
      entry = m_queue[due];
      m_queue.delete(due);
      m_pc = entry.target;
      m_nop_left = 0;
      landing = entry.kind;
      if (entry.pushed_at >= 0) begin
        targets_checked++;
        if (issue_cycle != entry.pushed_at + 6) begin
          error($sformatf(
                "target %08h issues %0d cycles after its branch",
                entry.target,
                issue_cycle - entry.pushed_at
                ));
        end
      end else begin
        restored_targets++;
      end
      if (entry.kind == BR_IRP) model_install(m_irqs, m_irqt);
      if (entry.kind == BR_NRP) model_install(m_nrqs, m_nrqt);
    end

    // Continue a multi-cycle NOP
    if (m_nop_left != 0) begin
      continuations_seen++;
      if (killed || pkt.nop_count != 0 || pkt.addr != m_nop_addr) begin
        error($sformatf(
              "expected an empty NOP cycle of %08h, got %08h count %0d kill %0b",
              m_nop_addr,
              pkt.addr,
              pkt.nop_count,
              killed
              ));
      end
      m_nop_left--;
      foreach (m_queue[i]) m_queue[i].remaining--;
      m_index++;
      return;
    end

    // Return effects land at the boundary
    if (landing == BR_IRP) m_gie = m_pgie;
    if (landing == BR_NRP) m_nmie = 1'b1;

    // Take a pending NMI at this boundary
    return_flight = 1'b0;
    foreach (m_queue[i]) if (m_queue[i].kind != BR_NORMAL) return_flight = 1'b1;
    if (m_ifr[IFR_NMI] && m_nmie && cycle >= m_nmi_from && !return_flight) begin
      nmi_taken++;
      if (!killed || pkt.addr != m_pc) begin
        error($sformatf("expected NMI entry at %08h, got %08h kill %0b", m_pc, pkt.addr, killed));
      end
      m_nrp  = m_pc;
      m_nrqs = '0;
      foreach (m_nrqt[k]) m_nrqt[k] = '0;
      foreach (m_queue[i]) begin
        m_nrqs[m_queue[i].remaining-1] = 1'b1;
        m_nrqs[2*m_queue[i].remaining+3+:2] = m_queue[i].kind;
        m_nrqt[m_queue[i].remaining-1] = m_queue[i].target;
      end
      m_queue.delete();
      m_nmie = 1'b0;
      m_ifr[IFR_NMI] = 1'b0;
      m_pc = m_vtb + 32'd32;
      m_nop_left = 0;
      m_writes.delete();
      m_accs.delete();
      m_drain = 1'b1;
      return;
    end

    // Collect the packet
    addr = m_pc;
    nine = 1'b1;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      words.push_back(fetch_word(addr + 32'(4 * i)));
      pd.push_back(predecode(words[i]));
      if (!words[i][0]) begin
        nine = 1'b0;
        break;
      end
    end
    if (m_finished == 1'b0 && addr == FINISH) m_finished = 1'b1;

    // Raise NMI when the marker packet issues
    if (addr == NMI_MARK && !killed) begin
      nmi <= 1'b1;
      m_ifr[IFR_NMI] = 1'b1;
      m_nmi_from = cycle + 2;
    end

    // Static checks
    cause = CAUSE_NONE;
    taken_units = '0;
    count_nop = 0;
    cross_a = 0;
    cross_b = 0;
    foreach (pd[i]) begin
      if (pd[i].undef) cause = CAUSE_UNDEF;
    end
    if (cause == CAUSE_NONE) begin
      if (nine) cause = CAUSE_UNIT;
      foreach (pd[i]) begin
        if (pd[i].is_nop) begin
          count_nop++;
        end else begin
          if (taken_units[{pd[i].side, pd[i].unit}]) cause = CAUSE_UNIT;
          taken_units[{pd[i].side, pd[i].unit}] = 1'b1;
          if (pd[i].rd2.xpath || pd[i].rd3.xpath) begin
            if (pd[i].side) cross_b++;
            else cross_a++;
          end
        end
      end
      if (count_nop > 1) cause = CAUSE_UNIT;
    end
    if (cause == CAUSE_NONE && (cross_a > 1 || cross_b > 1)) cause = CAUSE_XPATH;

    // Predicated checks
    taken_branches = 0;
    foreach (pd[i]) begin
      pred.push_back(!pd[i].is_nop && model_predicate(words[i]));
      if (pred[i]) begin
        wr_spec_t specs[2];
        specs[0] = pd[i].wr;
        specs[1] = pd[i].wr_base;
        foreach (specs[w]) begin
          if (specs[w].en) begin
            for (int r = 0; r < width_regs(specs[w].width); r++) begin
              model_write_t write;
              write.reg_index = {pd[i].side, specs[w].reg_num} + r;
              write.lands = m_index + specs[w].lat;
              foreach (m_writes[j]) begin
                if (m_writes[j].reg_index == write.reg_index && m_writes[j].lands == write.lands &&
                    cause == CAUSE_NONE) begin
                  cause = CAUSE_COLL;
                end
              end
              foreach (new_writes[j]) begin
                if (new_writes[j].reg_index == write.reg_index &&
                    new_writes[j].lands == write.lands && cause == CAUSE_NONE) begin
                  cause = CAUSE_COLL;
                end
              end

              // Latency-1 write of the quad of either of the two accumulating packets before
              foreach (m_accs[j]) begin
                if (specs[w].lat == 3'(LAT_INT) &&
                    m_accs[j].quad_reg == (6'(write.reg_index) & 6'h3C) &&
                    m_index - m_accs[j].issued <= 2 && cause == CAUSE_NONE) begin
                  cause = CAUSE_COLL;
                  acc_rule_seen++;
                end
              end
              new_writes.push_back(write);
            end
          end
        end
        if (pd[i].branch != BRK_NONE) taken_branches++;
        if (pd[i].mvc_to) begin
          foreach (mvc_num[j])
          if (mvc_num[j] == pd[i].ctl_num && cause == CAUSE_NONE) cause = CAUSE_COLL;
          mvc_num.push_back(pd[i].ctl_num);
        end
      end
    end
    if (taken_branches > 1 && cause == CAUSE_NONE) cause = CAUSE_COLL;
    if (taken_branches > 0 && return_flight && cause == CAUSE_NONE) cause = CAUSE_RET;

    // Compare the outcome
    if (pkt.addr != addr || pkt.nop_count == 0 || killed != (cause != CAUSE_NONE)) begin
      error($sformatf(
            "expected packet %08h cause %0d, got %08h count %0d kill %0b",
            addr,
            cause,
            pkt.addr,
            pkt.nop_count,
            killed
            ));
    end

    // Enter the exception
    if (cause != CAUSE_NONE) begin
      exceptions_seen++;
      cause_seen[cause]++;
      m_nrp  = addr;
      m_nrqs = '0;
      foreach (m_nrqt[k]) m_nrqt[k] = '0;
      foreach (m_queue[i]) begin
        int k;
        k = m_queue[i].remaining;
        if (k < 1 || k > BQ_DEPTH) begin
          error($sformatf("model queue entry %08h at distance %0d", m_queue[i].target, k));
        end else begin
          m_nrqs[k-1] = 1'b1;
          m_nrqs[2*k+3+:2] = m_queue[i].kind;
          m_nrqt[k-1] = m_queue[i].target;
        end
      end
      m_queue.delete();
      m_efr[cause-1] = 1'b1;
      if (!m_nmie) m_efr[EFR_NEST] = 1'b1;
      m_nmie = 1'b0;
      m_pc = m_vtb + 32'd64;
      m_nop_left = 0;
      m_writes.delete();
      m_accs.delete();
      m_drain = 1'b1;
      return;
    end

    // Execute the packet
    packets_seen++;
    foreach (pd[i]) begin
      logic side;
      logic [4:0] dst;
      side = pd[i].side;
      dst  = words[i][27:23];
      if (pd[i].is_nop) begin
        m_nop_left = pd[i].nop_count - 1;
        m_nop_addr = addr;
      end
      if (!pred[i]) continue;
      if (pd[i].unit == UNIT_S && words[i][6:4] == SFMT_MVK) begin
        reg_updates[{side, dst}] = {{16{words[i][22]}}, words[i][22:7]};
      end
      if (pd[i].unit == UNIT_S && words[i][6:4] == SFMT_MVKH) begin
        reg_updates[{side, dst}] = {words[i][22:7], m_regs[{side, dst}][15:0]};
      end
      if (pd[i].mvc_from) reg_updates[{side, dst}] = model_ctl_read(pd[i].ctl_num);
      if (pd[i].mvc_to) begin
        ctl_updates[pd[i].ctl_num] = m_regs[{side^words[i][F_X], words[i][22:18]}];
      end
      if (pd[i].branch != BRK_NONE) begin
        entry.remaining = DELAY_SLOTS;
        entry.pushed_at = issue_cycle;
        case (pd[i].branch)
          BRK_IRP: begin
            entry.kind   = BR_IRP;
            entry.target = m_irp;
          end
          BRK_NRP: begin
            entry.kind   = BR_NRP;
            entry.target = m_nrp;
          end
          BRK_REG: begin
            entry.kind   = BR_NORMAL;
            entry.target = m_regs[{side^words[i][F_X], words[i][22:18]}] & ~32'd1;
          end
          default: begin
            entry.kind   = BR_NORMAL;
            entry.target = addr + 32'(4 * i) + pd[i].disp;

            // Dispatch adds the displacement for the .S unit of the branch's side
            if (pkt.branch_target[side] !== entry.target) begin
              error($sformatf("branch at %08h: side %0d target %08h from dispatch, expected %08h",
                              addr + 32'(4 * i), side, pkt.branch_target[side], entry.target));
            end
          end
        endcase
        pushed.push_back(entry);
      end
    end

    // Check MVC reads against the model registers
    for (int s = 0; s < 2; s++) begin
      slot_e slot;
      logic [31:0] got;
      predec_t spd;
      slot = s == 0 ? SLOT_S1 : SLOT_S2;
      got  = s == 0 ? ctl_s1.rd_data : ctl_s2.rd_data;
      spd  = predecode(pkt.uop[slot].instr);
      if (pkt.uop[slot].valid && spd.mvc_from && issue.e1_pred[slot] &&
          got != model_ctl_read(
              spd.ctl_num
          )) begin
        error($sformatf(
              "MVC read of control register %0d gives %08h, expected %08h",
              spd.ctl_num,
              got,
              model_ctl_read(
                  spd.ctl_num
              )
              ));
      end
    end

    // Count EFR reads that expect the internal-error bit
    for (int s = 0; s < 2; s++) begin
      slot_e slot;
      predec_t spd;
      slot = s == 0 ? SLOT_S1 : SLOT_S2;
      spd  = predecode(pkt.uop[slot].instr);
      if (pkt.uop[slot].valid && spd.mvc_from && issue.e1_pred[slot] &&
          spd.ctl_num == CR_EFR && m_efr[EFR_IERR]) begin
        ierr_reads++;
      end
    end

    // Count accesses that meet a fresh AMR
    foreach (pd[i]) begin
      if (pd[i].mem && pred[i]) begin
        if (issue_cycle == amr_write_cycle + 1) amr_dependent_seen++;
        if (ctl_updates.exists(32'(CR_AMR))) amr_same_packet_seen++;
      end
    end

    // Note the sticky registers written, then apply the effects for the next packet
    if (ctl_updates.exists(32'(CR_FPCR))) begin
      fpcr_written = 1'b1;
      fpcr_written_value = ctl_updates[32'(CR_FPCR)];
    end
    if (ctl_updates.exists(32'(CR_LMR))) begin
      lmr_written = 1'b1;
      lmr_written_value = ctl_updates[32'(CR_LMR)];
    end
    if (ctl_updates.exists(32'(CR_AMR))) amr_write_cycle = issue_cycle;
    foreach (reg_updates[r]) m_regs[r] = reg_updates[r];
    // ICR goes first so that ISR of the same flag in this packet leaves it set
    if (ctl_updates.exists(CR_ICR)) model_ctl_write(CR_ICR, ctl_updates[CR_ICR]);
    foreach (ctl_updates[n]) if (n != CR_ICR) model_ctl_write(5'(n), ctl_updates[n]);
    if (landing == BR_IRP) m_gie = m_pgie;
    if (landing == BR_NRP) m_nmie = 1'b1;
    foreach (m_queue[i]) m_queue[i].remaining--;
    foreach (pushed[i]) m_queue.push_back(pushed[i]);
    foreach (new_writes[i]) m_writes.push_back(new_writes[i]);
    foreach (pd[i]) begin
      model_acc_t acc;
      if (pred[i] && pd[i].unit == UNIT_M && pd[i].wr.en && m_accumulates(words[i][11:4])) begin
        acc.quad_reg = {pd[i].side, pd[i].wr.reg_num[4:2], 2'b00};
        acc.issued = m_index;
        m_accs.push_back(acc);
      end
    end
    m_index++;
    for (int i = m_accs.size() - 1; i >= 0; i--) begin
      if (m_index - m_accs[i].issued > 2) m_accs.delete(i);
    end
    for (int i = m_writes.size() - 1; i >= 0; i--) begin
      if (m_writes[i].lands <= m_index) m_writes.delete(i);
    end
    m_pc = addr + 32'(4 * words.size());
    m_drain = 1'b0;
  endtask

  // Flags of an unstalled cycle join the sticky bits after any MVC of that cycle
  task automatic model_flags();
    logic [3:0] landing;
    logic saturated;
    landing = '0;
    foreach (fp_flags[i]) landing = landing | fp_flags[i];
    saturated = (|sat_event) || (|m_sat_event);
    if (fpcr_written && (landing & ~fpcr_written_value[7:4]) != '0) sticky_fpcr_seen++;
    if (lmr_written && !lmr_written_value[1] && saturated) sticky_satf_seen++;
    m_fpcr[7:4] = m_fpcr[7:4] | landing;
    if (saturated) m_lmr[1] = 1'b1;
  endtask

  // Monitor E1 and advance the model
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (!issue.stall) begin
        if (amr != m_amr || fpcr_rm != m_fpcr[1:0]) begin
          error($sformatf(
                "E1 sees AMR %08h and rounding mode %0d, expected %08h and %0d",
                amr,
                fpcr_rm,
                m_amr,
                m_fpcr[1:0]
                ));
        end
        fpcr_written = 1'b0;
        lmr_written  = 1'b0;
        if (issue.e1_pkt.valid) begin
          model_issue(issue.e1_pkt, issue.e1_kill);
        end else if (!m_drain) begin
          error("empty issue cycle outside reset and exception entry");
        end
        model_flags();
        issue_cycle++;

        // Join the internal-error flag after any MVC of the cycle
        for (int side = 0; side < 2; side++) begin
          if (rf_internal_error[side]) begin
            ierr_cycles[side]++;
            m_efr[EFR_IERR] = 1'b1;
          end
        end
      end
      m_regs_view <= m_regs;
      if (nmi) nmi <= 1'b0;
    end
  end

  // Random saturation and floating-point flags
  always_ff @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      fp_flags[i] <= (rst_n && ($urandom % 100) < flag_percent) ? 4'($urandom) : 4'd0;
    end
    for (int i = 0; i < 4; i++) sat_event[i] <= rst_n && ($urandom % 100) < flag_percent;
    for (int i = 0; i < 2; i++) m_sat_event[i] <= rst_n && ($urandom % 100) < flag_percent;
  end

  // Random stalls
  always_ff @(posedge clk) begin
    l1d_stall <= rst_n && ($urandom % 100) < stall_percent;
    lsq_stall <= {
      rst_n && ($urandom % 100) < stall_percent / 2, rst_n && ($urandom % 100) < stall_percent / 2
    };
  end

  // Build the test program
  task automatic build_program();
    logic [31:0] at;
    logic [31:0] target;
    logic [31:0] target2;
    logic [31:0] target3;
    unit_e unit_list[6];
    logic side_list[6];
    logic [31:0] words[$];

    unit_list = '{UNIT_L, UNIT_S, UNIT_D, UNIT_L, UNIT_S, UNIT_D};
    side_list = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};

    // Reset and exception vectors
    asm_pc = VECTORS;
    emit('{branch(ALWAYS, 1'b0, asm_pc, MAIN)});
    emit('{nop(5)});
    asm_pc = VECTORS + 32'd32;
    emit('{mvc_from(1'b0, 5'd14, CR_NRQS), mvc_from(1'b1, 5'd14, CR_NRP)});
    emit('{branch_ret(ALWAYS, 1'b0, 1'b1)});
    emit('{nop(5)});
    asm_pc = VECTORS + 32'd64;
    emit('{branch(ALWAYS, 1'b0, asm_pc, HANDLER)});
    emit('{nop(5)});

    // Handler: report, fix B0, clear EFR, set NMIE, then resume or return
    asm_pc = HANDLER;
    emit('{mvc_from(1'b0, 5'd10, CR_EFR), mvc_from(1'b1, 5'd10, CR_NRP)});
    emit('{mvc_from(1'b0, 5'd11, CR_NRQS), mvc_from(1'b1, 5'd11, CR_NRQT2)});
    emit('{mvc_from(1'b0, 5'd13, CR_NRQT3), mvc_from(1'b1, 5'd13, CR_NRQT4)});
    emit('{mvk(ALWAYS, 1'b0, 5'd12, 16'd0), mvk(ALWAYS, 1'b1, 5'd0, 16'd1)});
    emit('{mvc_to(1'b0, CR_EFR, 5'd12), mvk(ALWAYS, 1'b1, 5'd12, 16'd4)});
    emit('{mvc_to(1'b1, CR_CSR, 5'd12)});
    emit('{branch_reg(when(CREG_B1, 1'b0), 1'b1, RESUME_REG),
         branch_ret(when(CREG_B1, 1'b1), 1'b0, 1'b1)});
    emit('{nop(5)});

    // Read the control registers before any interrupt or exception entry
    asm_pc = MAIN;
    emit('{mvc_from(1'b0, 5'd16, CR_CSR), mvc_from(1'b1, 5'd16, CR_IER)});
    emit('{mvc_from(1'b0, 5'd16, CR_VTB), mvc_from(1'b1, 5'd16, CR_IRP)});
    emit('{mvc_from(1'b0, 5'd16, CR_NRP), mvc_from(1'b1, 5'd16, CR_EFR)});
    emit('{mvc_from(1'b0, 5'd16, CR_LMR), mvc_from(1'b1, 5'd16, CR_AMR)});
    emit('{mvc_from(1'b0, 5'd16, CR_FPCR), mvc_from(1'b1, 5'd16, CR_IRQS)});
    emit('{mvc_from(1'b0, 5'd16, CR_NRQS), mvc_from(1'b1, 5'd16, CR_NRQT0)});

    // Set up predicates: A0 = 0, A1 = 1, B0 = 0, B1 = 1
    emit('{mvk(ALWAYS, 1'b0, 5'd0, 16'd0), mvk(ALWAYS, 1'b1, 5'd0, 16'd0)});
    emit('{mvk(ALWAYS, 1'b0, 5'd1, 16'd1), mvk(ALWAYS, 1'b1, 5'd1, 16'd1)});

    // Packets of one to seven slots, crossing fetch packets
    for (int round = 0; round < 3; round++) begin
      for (int size = 1; size <= 7; size++) begin
        words.delete();
        for (int i = 0; i < size && i < 6; i++) begin
          words.push_back(
              add(ALWAYS, unit_list[(i+round)%6], side_list[(i+round)%6], 5'(16 + i), 5'd20, 5'd21
              ));
        end
        if (size == 7) words.push_back(nop(1));
        emit(words);
      end
    end

    // Multi-cycle NOPs, alone and with an instruction
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18), nop(3)});
    emit('{nop(2)});
    emit('{add(ALWAYS, UNIT_S, 1'b1, 5'd16, 5'd17, 5'd18)});

    // Branch with five delay slots, one of them a NOP 2
    at = asm_pc;
    target = at + 32'h100;
    emit('{branch(ALWAYS, 1'b0, at, target), add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_L, 1'b1, 5'd17, 5'd17, 5'd18)});
    emit('{nop(2)});
    emit('{add(ALWAYS, UNIT_D, 1'b1, 5'd18, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_S, 1'b1, 5'd19, 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target;

    // A target due during NOP 8 cuts it short
    at = asm_pc;
    target = at + 32'h40;
    emit('{branch(ALWAYS, 1'b1, at, target)});
    emit('{nop(8)});
    asm_pc = target;

    // Branches in consecutive packets and one in a later delay slot
    at = asm_pc;
    target = at + 32'h200;
    target2 = at + 32'h300;
    target3 = at + 32'h400;
    emit('{branch(ALWAYS, 1'b0, asm_pc, target)});
    emit('{branch(ALWAYS, 1'b1, asm_pc, target2)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{branch(ALWAYS, 1'b0, asm_pc, target3), add(ALWAYS, UNIT_L, 1'b0, 5'd17, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd18, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd19, 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target;
    emit('{add(ALWAYS, UNIT_S, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target2;
    emit('{add(ALWAYS, UNIT_S, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_S, 1'b0, 5'd17, 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target3;

    // Predicated branches: false, and a complementary pair
    at = asm_pc;
    target = at + 32'h80;
    emit('{branch(when(CREG_A0, 1'b0), 1'b0, at, at + 32'h40)});
    emit('{branch(when(CREG_A1, 1'b0), 1'b0, asm_pc, target),
         branch(when(CREG_A1, 1'b1), 1'b1, asm_pc, at + 32'h40)});
    for (int i = 0; i < 5; i++) emit('{add(ALWAYS, UNIT_D, 1'b0, 5'(16 + i), 5'd17, 5'd18)});
    asm_pc = target;

    // Register branch
    at = asm_pc;
    target = at + 32'h60;
    load_b(TARGET_REG, target);
    emit('{branch_reg(ALWAYS, 1'b1, TARGET_REG)});
    emit('{nop(5)});
    emit('{undefined_add()});
    asm_pc = target;

    // Complementary writes, in a packet and against a load in flight
    emit('{add(when(CREG_A1, 1'b0), UNIT_L, 1'b0, 5'd20, 5'd17, 5'd18),
         add(when(CREG_A1, 1'b1), UNIT_S, 1'b0, 5'd20, 5'd17, 5'd18)});
    emit('{ldw(when(CREG_A0, 1'b0), 1'b0, 5'd24, 5'd25)});
    emit('{nop(3)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd24, 5'd17, 5'd18)});

    // Illegal packets, each resumed after
    illegal('{undefined_add()});
    illegal('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18),
            add(ALWAYS, UNIT_L, 1'b0, 5'd19, 5'd17, 5'd18)});
    illegal('{nop(2), nop(3)});
    words.delete();
    for (int i = 0; i < PACKET_UNITS + 1; i++) words.push_back(nop(1));
    illegal(words);
    illegal('{add_cross(UNIT_L, 1'b0, 5'd16, 5'd3), add_cross(UNIT_S, 1'b0, 5'd17, 5'd3)});
    illegal('{add(ALWAYS, UNIT_L, 1'b1, 5'd20, 5'd17, 5'd18),
            add(ALWAYS, UNIT_D, 1'b1, 5'd20, 5'd17, 5'd18)});
    illegal('{add(ALWAYS, UNIT_L, 1'b0, 5'd23, 5'd17, 5'd18), addv16(UNIT_S, 1'b0, 5'd22)});
    load_b(RESUME_REG, asm_pc + 32'd20);
    emit('{ldw(ALWAYS, 1'b0, 5'd24, 5'd25)});
    emit('{nop(3)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd24, 5'd17, 5'd18)});
    illegal('{branch(ALWAYS, 1'b0, asm_pc + 32'd8, MAIN),
            branch(ALWAYS, 1'b1, asm_pc + 32'd12, MAIN)});
    load_b(5'd16, 32'h0000_1234);
    illegal('{mvc_to(1'b0, CR_IRP, 5'd16), mvc_to(1'b1, CR_IRP, 5'd16)});

    // Latency-1 writes into the quad of an accumulating .M instruction, A0 = 0 and A1 = 1
    illegal_after('{mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16)},
                  '{add(ALWAYS, UNIT_L, 1'b0, 5'd29, 5'd17, 5'd18)});
    illegal_after('{mul(ALWAYS, 1'b1, OP_FIRS4A, 5'd28, 5'd20, 5'd16), nop(1)},
                  '{ldw_inc(1'b1, 5'd24, 5'd30)});
    illegal_after('{mul(ALWAYS, 1'b0, OP_CMATMPYA, 5'd28, 5'd20, 5'd16),
                    add(ALWAYS, UNIT_D, 1'b0, 5'd16, 5'd17, 5'd18)},
                  '{addv16(UNIT_S, 1'b0, 5'd30)});
    illegal_after('{mul(ALWAYS, 1'b1, OP_DOTP4A, 5'd28, 5'd20, 5'd16)},
                  '{mvc_from(1'b1, 5'd31, CR_AMR)});
    illegal_after('{mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16),
                    mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16)},
                  '{mvk(ALWAYS, 1'b0, 5'd28, 16'd7)});

    // Writes the rule leaves alone: the same packet, a false predicate, another side, a chain,
    // another quad, a false accumulating instruction, a plain DOTP4 and distance 4
    emit('{mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16),
         add(ALWAYS, UNIT_L, 1'b0, 5'd29, 5'd17, 5'd18)});
    emit('{mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16),
         add(when(CREG_A0, 1'b0), UNIT_S, 1'b0, 5'd30, 5'd17, 5'd18),
         add(ALWAYS, UNIT_L, 1'b1, 5'd29, 5'd17, 5'd18)});
    emit('{mul(ALWAYS, 1'b0, OP_DOTP4A, 5'd28, 5'd20, 5'd16)});
    emit('{add(ALWAYS, UNIT_D, 1'b0, 5'd24, 5'd17, 5'd18)});
    emit('{mul(when(CREG_A0, 1'b0), 1'b0, OP_DOTP4A, 5'd24, 5'd20, 5'd16)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd25, 5'd17, 5'd18)});
    emit('{mul(ALWAYS, 1'b1, OP_DOTP4, 5'd24, 5'd20, 5'd16)});
    emit('{mvk(ALWAYS, 1'b1, 5'd25, 16'd3)});
    emit('{mul(ALWAYS, 1'b0, OP_FIRS4A, 5'd24, 5'd20, 5'd16)});
    emit('{nop(3)});
    emit('{mvk(ALWAYS, 1'b0, 5'd26, 16'd3)});

    // Return conflict: a taken branch in a delay slot of B NRP
    at = asm_pc;
    load_b(RETURN_REG, MAIN);
    emit('{mvc_to(1'b1, CR_NRP, RETURN_REG)});
    load_b(RESUME_REG, asm_pc + 32'd20);
    emit('{branch_ret(ALWAYS, 1'b0, 1'b1)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{branch(ALWAYS, 1'b1, asm_pc, MAIN)});

    // Recoverable collision in the second delay slot, returned with B NRP
    emit('{mvk(ALWAYS, 1'b1, 5'd1, 16'd0), mvk(ALWAYS, 1'b0, 5'd2, 16'd0)});
    emit('{mvk(ALWAYS, 1'b1, 5'd0, 16'd0)});
    at = asm_pc;
    target = at + 32'h100;
    emit('{branch(ALWAYS, 1'b0, at, target)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{add(when(CREG_B0, 1'b1), UNIT_L, 1'b0, 5'd20, 5'd17, 5'd18),
         add(ALWAYS, UNIT_S, 1'b0, 5'd20, 5'd17, 5'd18)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd17, 5'd17, 5'd18)});
    emit('{nop(2)});
    emit('{undefined_add()});
    asm_pc = target;

    // Two branches in flight at a recoverable collision
    emit('{mvk(ALWAYS, 1'b1, 5'd0, 16'd0)});
    at = asm_pc;
    target = at + 32'h100;
    target2 = at + 32'h200;
    emit('{branch(ALWAYS, 1'b0, at, target)});
    emit('{branch(ALWAYS, 1'b1, asm_pc, target2)});
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
    emit('{add(when(CREG_B0, 1'b1), UNIT_L, 1'b0, 5'd20, 5'd17, 5'd18),
         add(ALWAYS, UNIT_S, 1'b0, 5'd20, 5'd17, 5'd18)});
    emit('{nop(2)});
    emit('{undefined_add()});
    asm_pc = target;
    emit('{add(ALWAYS, UNIT_S, 1'b1, 5'd16, 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target2;

    // NMI inside the delay slots of a branch
    at = asm_pc;
    target = at + 32'h100;
    emit('{branch(ALWAYS, 1'b0, at, NMI_MARK)});
    emit('{nop(5)});
    asm_pc = NMI_MARK;
    emit('{branch(ALWAYS, 1'b0, asm_pc, target)});
    for (int i = 0; i < 5; i++) emit('{add(ALWAYS, UNIT_L, 1'b0, 5'(16 + i), 5'd17, 5'd18)});
    emit('{undefined_add()});
    asm_pc = target;

    // Flags set by an edge, ICR and ISR
    emit('{mvc_from(1'b0, 5'd16, CR_IFR)});
    load_b(5'd17, 32'h0000_0080);
    emit('{mvc_to(1'b1, CR_ICR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_IFR)});
    load_b(5'd17, 32'h0000_0020);
    emit('{mvc_to(1'b1, CR_ISR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_IFR), mvc_from(1'b1, 5'd16, CR_CSR)});
    emit('{mvk(ALWAYS, 1'b0, 5'd17, 16'h0040), mvk(ALWAYS, 1'b1, 5'd17, 16'h0040)});
    emit('{mvc_to(1'b0, CR_ICR, 5'd17), mvc_to(1'b1, CR_ISR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_IFR)});
    emit('{mvc_to(1'b0, CR_ICR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_IFR)});

    // AMR and FPCR: set every bit and read back
    load_b(5'd17, 32'hFFFF_FFFF);
    emit('{mvc_to(1'b1, CR_AMR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_AMR), mvc_from(1'b1, 5'd16, CR_FPCR)});
    emit('{mvc_to(1'b1, CR_FPCR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_FPCR)});

    // Clear the sticky bits again and again while flags land
    load_b(5'd18, 32'h0000_0002);
    load_b(5'd19, 32'h0000_0001);
    for (int i = 0; i < 32; i++) begin
      emit('{mvc_to(1'b1, CR_FPCR, 5'd18)});
      emit('{mvc_from(1'b0, 5'd16, CR_FPCR), mvc_to(1'b1, CR_LMR, 5'd19)});
      emit('{mvc_from(1'b0, 5'd16, CR_LMR), mvc_from(1'b1, 5'd16, CR_FPCR)});
    end

    // A new AMR in the packet before an access, and in the same packet as one
    load_b(5'd18, 32'h0043_0051);
    load_b(5'd19, 32'h0000_0000);
    emit('{mvc_to(1'b1, CR_AMR, 5'd18)});
    emit('{ldw(ALWAYS, 1'b0, 5'd24, 5'd4)});
    emit('{mvc_to(1'b1, CR_AMR, 5'd19), ldw(ALWAYS, 1'b0, 5'd25, 5'd5)});
    emit('{ldw(ALWAYS, 1'b1, 5'd24, 5'd4)});
    emit('{mvc_to(1'b1, CR_AMR, 5'd18)});
    emit('{ldw(ALWAYS, 1'b1, 5'd25, 5'd5), mvc_from(1'b0, 5'd16, CR_AMR)});
    emit('{nop(5)});

    // Set and clear the internal-error bit of EFR by MVC
    load_b(5'd17, 32'h8000_0000);
    load_b(5'd19, 32'h0000_0000);
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});
    emit('{mvc_to(1'b1, CR_EFR, 5'd17)});
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});
    emit('{mvc_to(1'b1, CR_EFR, 5'd19)});
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});

    // Internal errors: one alone, one beside an MVC clear, which must not win
    ierr_mark[1] = asm_pc;
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd20, 5'd17, 5'd18)});
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});
    ierr_mark[0] = asm_pc;
    emit('{mvc_to(1'b1, CR_EFR, 5'd19)});
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});
    emit('{mvc_to(1'b1, CR_EFR, 5'd19)});
    emit('{mvc_from(1'b0, 5'd16, CR_EFR)});
    emit('{branch(ALWAYS, 1'b0, asm_pc, FINISH)});
    emit('{nop(5)});

    asm_pc = FINISH;
    emit('{add(ALWAYS, UNIT_L, 1'b0, 5'd16, 5'd17, 5'd18)});
  endtask

  // Stimulus and end of test
  initial begin
    errors = 0;
    cycle = 0;
    issue_cycle = 0;
    packets_seen = 0;
    exceptions_seen = 0;
    continuations_seen = 0;
    targets_checked = 0;
    restored_targets = 0;
    foreach (cause_seen[i]) cause_seen[i] = 0;
    acc_rule_seen = 0;
    if (!$value$plusargs("stall_percent=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("fetch_random=%d", fetch_random)) fetch_random = 1;
    if (!$value$plusargs("flag_percent=%d", flag_percent)) flag_percent = 6;
    $display("ctrl: stall %0d%%, random fetch %0d, flags %0d%% a source", stall_percent,
             fetch_random, flag_percent);

    foreach (m_regs[i]) m_regs[i] = '0;
    m_regs_view = m_regs;
    m_queue.delete();
    m_writes.delete();
    m_pc = {BOOT, 9'd0};
    m_nop_left = 0;
    m_nop_addr = '0;
    m_index = 0;
    m_drain = 1'b1;
    {m_gie, m_pgie, m_nmie} = '0;
    m_ier = '0;
    m_ifr = '0;
    m_vtb = {BOOT, 9'd0};
    m_irp = '0;
    m_nrp = '0;
    m_efr = '0;
    m_lmr = '0;
    m_amr = '0;
    m_fpcr = '0;
    fpcr_written = 1'b0;
    lmr_written = 1'b0;
    amr_write_cycle = -10;
    sticky_fpcr_seen = 0;
    sticky_satf_seen = 0;
    amr_dependent_seen = 0;
    amr_same_packet_seen = 0;
    ierr_mark = '{default: '1};
    ierr_cycles = '{default: 0};
    ierr_reads = 0;
    m_irqs = '0;
    m_nrqs = '0;
    foreach (m_irqt[k]) m_irqt[k] = '0;
    foreach (m_nrqt[k]) m_nrqt[k] = '0;
    m_finished = 1'b0;
    m_nmi_from = 0;
    nmi_taken  = 0;

    build_program();
    $display("ctrl: program of %0d words built", program_words.size());

    // INT4 is held high through reset and must raise nothing
    irq = '0;
    irq[0] = 1'b1;
    nmi = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // INT7 edge
    repeat (30) @(posedge clk);
    irq[3] <= 1'b1;
    m_ifr[7] = 1'b1;
    @(posedge clk);
    irq[3] <= 1'b0;

    while (!m_finished && cycle < MAX_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);

    $display("ctrl: %0d cycles, %0d packets, %0d empty NOP cycles, %0d exceptions", cycle,
             packets_seen, continuations_seen, exceptions_seen);
    $display("ctrl: causes undef %0d unit %0d xpath %0d coll %0d ret %0d", cause_seen[CAUSE_UNDEF],
             cause_seen[CAUSE_UNIT], cause_seen[CAUSE_XPATH], cause_seen[CAUSE_COLL],
             cause_seen[CAUSE_RET]);
    $display("ctrl: %0d branch targets timed, %0d restored targets, %0d NMI", targets_checked,
             restored_targets, nmi_taken);
    if (!m_finished) error("program did not reach its end");
    if (cause_seen[CAUSE_UNDEF] == 0 || cause_seen[CAUSE_UNIT] < 3 ||
        cause_seen[CAUSE_XPATH] == 0 || cause_seen[CAUSE_COLL] < 6 || cause_seen[CAUSE_RET] == 0) begin
      error("not every exception cause was exercised");
    end
    if (restored_targets < 4) error("fewer restored targets than placed");
    $display("ctrl: %0d write collisions with an accumulator quad", acc_rule_seen);
    if (acc_rule_seen < 5) error("fewer accumulator quad collisions than placed");
    if (nmi_taken != 1) error("the NMI was not taken exactly once");
    $display(
        "ctrl: %0d FPCR and %0d LMR writes met a landing flag, %0d accesses after an AMR write, %0d beside one",
        sticky_fpcr_seen, sticky_satf_seen, amr_dependent_seen, amr_same_packet_seen);
    if (sticky_fpcr_seen == 0 || sticky_satf_seen == 0) begin
      error("no MVC write of FPCR or LMR met a flag landing in its cycle");
    end
    if (amr_dependent_seen < 3 || amr_same_packet_seen < 1) begin
      error("the accesses placed after and beside AMR writes did not all issue");
    end
    $display("ctrl: internal error raised for %0d and %0d cycles, %0d EFR reads expect it",
             ierr_cycles[0], ierr_cycles[1], ierr_reads);
    if (ierr_cycles[0] == 0 || ierr_cycles[1] == 0 || ierr_reads < 3) begin
      error("the internal-error cases did not all run");
    end
    if (errors == 0) begin
      $display("PASS: dispatch and pipeline control");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
