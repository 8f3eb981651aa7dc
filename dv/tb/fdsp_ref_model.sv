// Instruction-set reference model

package fdsp_ref_pkg;
  import fdsp_asm_pkg::*;

  // Instruction classes
  typedef enum int {
    CL_NOP,
    CL_SCALAR,
    CL_LANE,
    CL_PACK,
    CL_MVK,
    CL_MVKH,
    CL_BDISP,
    CL_BREG,
    CL_BIRP,
    CL_BNRP,
    CL_MVCTO,
    CL_MVCFROM,
    CL_DARITH,
    CL_MEM,
    CL_FP,
    CL_MUL
  } iclass_e;

  // What the model does in an issue cycle
  typedef enum int {
    EXP_WAIT,
    EXP_ISSUE,
    EXP_ILLEGAL,
    EXP_NOP
  } expect_e;

  // Exception causes, by EFR bit
  localparam int EXC_NONE = -1;
  localparam int EXC_UNDEF = 0;
  localparam int EXC_UNIT = 1;
  localparam int EXC_CROSS = 2;
  localparam int EXC_COLLISION = 3;
  localparam int EXC_RETURN = 4;

  localparam int KIND_BRANCH = 0;
  localparam int KIND_IRP = 1;
  localparam int KIND_NRP = 2;

  // Events for the cover points, one bit each. Interrupt events come as a pair,
  // maskable first and NMI at the next index.
  localparam int EV_SLOT_FIRST = 0;  // delay slots 1 to 5, pairs 0 to 9
  localparam int EV_NOP = 10;  // held by a multi-cycle NOP
  localparam int EV_RETURN = 12;  // held by a return in flight
  localparam int EV_STALL = 14;  // stall cycles before the boundary
  localparam int EV_TARGET = 16;  // at a return's target packet
  localparam int EV_ILLEGAL = 18;  // at an illegal packet
  localparam int EV_NESTED = 20;
  localparam int EV_EXC_BNRP_SLOT = 21;
  localparam int EV_EXC_IN_NMI = 22;
  localparam int EV_NMI_AFTER_EXC = 23;
  localparam int EV_CONFLICT_BNRP = 24;
  localparam int EV_CONFLICT_BIRP = 25;
  localparam int EV_RESET_STORES = 26;
  localparam int EV_RESET_LOADS = 27;
  localparam int EV_M_FIRST = 28;  // .M groups, 28 to 35
  localparam int EV_M_ACCUMULATE = 36;
  localparam int EV_FP_ADD = 37;
  localparam int EV_FP_INTSP = 38;
  localparam int EV_FP_SPINT = 39;
  localparam int EV_VECTOR_FIRST = 40;  // NMI, then INT4 to INT15
  localparam int EV_COUNT = 53;

  // Hardware updates of CSR held in the control queue
  localparam int HW_GIE_RESTORE = 100;
  localparam int HW_NMIE_SET = 101;

  // Flags of LMR.SATF and FPCR are queued with the cycle their result lands and are
  // ORed into the register this many issue cycles later
  localparam int FLAG_LAG = 1;

  localparam int WIDTH_32 = 0;
  localparam int WIDTH_64 = 1;
  localparam int WIDTH_128 = 2;

  // One register-file write
  typedef struct {
    int land;
    bit side;
    int reg_num;
    int width;
    bit [127:0] data;
    bit either;
    bit [127:0] other;
    int either_id;
    int reset_id;
  } reg_write_t;

  // A load of the packet being checked and the bytes it reads
  typedef struct {
    int write_index;
    int side;
    int size;
    int typ;
    bit [31:0] addr[8];
  } load_access_t;

  // A load in flight that may return either of two values
  typedef struct {
    int id;
    int size;
    bit [31:0] addr[8];
  } either_load_t;

  // One more value that a byte may hold after a reset, besides the model's
  typedef struct {
    bit [31:0] addr;
    bit [7:0]  value;
  } free_byte_t;

  // A load in flight that read bytes left free by a reset, and the values each byte may return
  typedef struct {
    int id;
    int size;
    int typ;
    bit [31:0] addr[8];
    bit free[8];
    bit [255:0] allowed[8];
  } reset_load_t;

  // One port transfer of a store
  typedef struct {
    bit [31:3] addr;
    bit [7:0]  be;
    bit [63:0] data;
    bit [63:0] old;
    int        order;
  } store_xfer_t;

  // One control-register update
  typedef struct {
    int land;
    int num;
    bit [31:0] value;
  } ctl_write_t;

  // One branch in flight
  typedef struct {
    int due;
    int kind;
    bit [31:0] target;
  } branch_t;

  // One slot of a fetch packet after expansion
  typedef struct {
    bit [31:0] addr;
    bit [31:0] instr;
    bit pbit;
    bit undef;
    int size;
  } fetch_slot_t;

  // Decoded instruction
  typedef struct {
    bit [31:0] instr;
    bit [31:0] addr;
    bit undef;
    iclass_e cls;
    int creg;
    bit z;
    int unit;
    int side;
    bit x;
    int op;
    int dst;
    int src2;
    int src1;
    bit reads_cross;
  } decoded_t;

  `include "fdsp_ref_fp.svh"
  `include "fdsp_ref_mul.svh"

  // ---------------------------------------------------------------------------
  // Value helpers
  // ---------------------------------------------------------------------------

  function automatic bit [31:0] sext(bit [31:0] value, int bits);
    bit [31:0] shifted;
    shifted = value << (32 - bits);
    return $signed(shifted) >>> (32 - bits);
  endfunction

  function automatic bit [63:0] lane_mask(int width);
    return (width == 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << width) - 64'd1);
  endfunction

  function automatic longint lane_unsigned(bit [63:0] value, int width, int index);
    return longint'((value >> (width * index)) & lane_mask(width));
  endfunction

  function automatic longint lane_signed(bit [63:0] value, int width, int index);
    longint u;
    u = lane_unsigned(value, width, index);
    if (u >= (longint'(1) << (width - 1))) u -= (longint'(1) << width);
    return u;
  endfunction

  function automatic bit is_pair_reg(int num);
    return (num % 2) == 0;
  endfunction

  function automatic bit ctl_defined(int num);
    return (num <= CTL_FPCR) || (num >= 16 && num <= 21) || (num >= 24 && num <= 29);
  endfunction

  // ---------------------------------------------------------------------------
  // Decoder of one 32-bit instruction
  // ---------------------------------------------------------------------------

  function automatic bit scalar_op(int op);
    case (op)
      'h08, 'h09, 'h0A, 'h0B, 'h10, 'h11, 'h12, 'h13, 'h14, 'h18, 'h19, 'h20, 'h21, 'h22, 'h23,
      'h28, 'h29, 'h30, 'h31, 'h32, 'h33, 'h38, 'h39, 'h3A, 'h3B, 'h3C, 'h40, 'h41, 'h42, 'h43,
      'h48, 'h50, 'h51, 'h52, 'h53:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit scalar_k(int op);
    case (op)
      'h09, 'h0B, 'h11, 'h13, 'h19, 'h21, 'h23, 'h29, 'h31, 'h33, 'h39, 'h3B: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit lane_op(int op);
    if ((op & 7) > 2) return 0;
    case (op & 'hF8)
      'h60, 'h68, 'h70, 'h78, 'h80, 'h88, 'h90, 'h98, 'hA0, 'hA8, 'hB0, 'hB8, 'hC0, 'hC8: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit lane_shift(int op);
    return lane_op(op) && ((op & 'hF8) == 'hB8 || (op & 'hF8) == 'hC0 || (op & 'hF8) == 'hC8);
  endfunction

  function automatic bit pack_op(int op);
    case (op)
      'h49, 'hD0, 'hD1, 'hD8, 'hD9, 'hDA, 'hDB, 'hE0, 'hE1: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic decoded_t decode(bit [31:0] w, bit [31:0] addr, bit undef_in);
    decoded_t d;
    bit bad;
    d.instr = w;
    d.addr = addr;
    d.creg = w[31:29];
    d.z = w[28];
    d.dst = w[27:23];
    d.src2 = w[22:18];
    d.src1 = w[17:13];
    d.x = w[12];
    d.op = w[11:4];
    d.unit = w[3:2];
    d.side = w[1];
    d.reads_cross = 0;
    d.cls = CL_NOP;
    bad = undef_in;

    // Predicate field
    if (d.creg == 7 || (d.creg == 0 && d.z)) bad = 1;

    case (d.unit)
      // .L and .S
      0, 1: begin
        if (d.unit == 1 && (d.op & 7) >= 5) begin
          d.x = 0;
          case (d.op & 7)
            5: d.cls = CL_MVKH;
            6: d.cls = CL_MVK;
            default: d.cls = CL_BDISP;
          endcase
        end else if (d.unit == 0 && d.op == 0) begin
          d.cls = CL_NOP;
          if (w[31:18] != 0 || w[12] || d.side != 0 || d.src1 < 1 || d.src1 > 8) bad = 1;
        end else if (scalar_op(d.op)) begin
          d.cls = CL_SCALAR;
          d.reads_cross = d.x;
        end else if (lane_op(d.op)) begin
          d.cls = CL_LANE;
          d.reads_cross = d.x;
          if (!is_pair_reg(d.dst) || !is_pair_reg(d.src2)) bad = 1;
          if (!lane_shift(d.op) && !is_pair_reg(d.src1)) bad = 1;
        end else if (pack_op(d.op)) begin
          d.cls = CL_PACK;
          d.reads_cross = d.x;
          if (!is_pair_reg(d.dst) || !is_pair_reg(d.src2)) bad = 1;
          if (d.op == 'h49 || (d.op >= 'hD8 && d.op <= 'hDB)) begin
            if (d.src1 != 0) bad = 1;
          end else if (!is_pair_reg(d.src1)) bad = 1;
        end else if (d.unit == 1 && d.op == 'hF0) begin
          d.cls = CL_BREG;
          d.reads_cross = d.x;
          if (d.dst != 0 || d.src1 != 0) bad = 1;
        end else if (d.unit == 1 && (d.op == 'hF1 || d.op == 'hF2)) begin
          d.cls = (d.op == 'hF1) ? CL_BIRP : CL_BNRP;
          if (d.dst != 0 || d.src2 != 0 || d.src1 != 0 || d.x) bad = 1;
        end else if (d.unit == 1 && d.op == 'hF3) begin
          d.cls = CL_MVCTO;
          d.reads_cross = d.x;
          if (d.src1 != 0 || !ctl_defined(d.dst) || d.dst == CTL_IFR) bad = 1;
        end else if (d.unit == 1 && d.op == 'hF4) begin
          d.cls = CL_MVCFROM;
          if (d.src1 != 0 || d.x || !ctl_defined(d.src2)) bad = 1;
        end else if (fp_ls_op(d.op)) begin
          d.cls = CL_FP;
          d.reads_cross = d.x;
          if (fp_ls_undefined(d.op, d.dst, d.src2, d.src1)) bad = 1;
        end else bad = 1;
      end

      // .M
      2: m_decode(d, bad);

      // .D
      default: begin
        if (d.op[7] == 0) begin
          d.cls = CL_DARITH;
          if (d.op > 4 || d.x) bad = 1;
          if (d.op == 4 && d.src1 != 0) bad = 1;
        end else begin
          d.cls = CL_MEM;
          if ((d.op & 3) == 3) bad = 1;
          if (d.op[6] && (((d.op >> 3) & 7) == 1 || ((d.op >> 3) & 7) == 3)) bad = 1;
          if (!d.op[6] && d.x) bad = 1;
          if (((d.op >> 3) & 7) >= 6 && !is_pair_reg(d.dst)) bad = 1;
          d.reads_cross = d.op[6] && d.x;
        end
      end
    endcase
    d.undef = bad;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Compact expansion: returns the 32-bit instruction, sets undef
  // ---------------------------------------------------------------------------

  function automatic bit [31:0] expand(bit [15:0] c, bit [31:0] hdr, ref bit undef);
    int form, side, ra, rb, unit_sel;
    bit [31:0] w;
    form = c[15:12];
    side = c[11];
    ra = {hdr[2], c[10:7]};
    rb = {hdr[2], c[6:3]};
    undef = (hdr[1:0] != 0);
    unit_sel = side * 4;
    w = 0;
    case (form)
      CF_ADD: w = raw(C_NONE, ra, ra, rb, 0, OPC_ADD, c[2], side);
      CF_SUB: w = raw(C_NONE, ra, ra, rb, 0, OPC_SUB, c[2], side);
      CF_MV: w = raw(C_NONE, ra, rb, 0, 0, OPC_MV, c[2], side);
      CF_ADDK: w = raw(C_NONE, ra, ra, c[6:2], 0, OPC_ADDK, c[1], side);
      CF_MVK: w = mvk(unit_sel + 1, sext(c[6:0], 7), ra);
      CF_LDW: w = ld(LS_W, AM_CST, unit_sel + 3, c[2:0], rb, ra);
      CF_STW: w = st(LS_W, AM_CST, unit_sel + 3, c[2:0], rb, ra);
      CF_LDDW: w = ld(LS_DW, AM_CST, unit_sel + 3, c[2:0], rb, ra);
      CF_STDW: w = st(LS_DW, AM_CST, unit_sel + 3, c[2:0], rb, ra);
      CF_LDW_POST: w = ld(LS_W, AM_CST_POST, unit_sel + 3, c[2:0], rb, ra);
      CF_STW_POST: w = st(LS_W, AM_CST_POST, unit_sel + 3, c[2:0], rb, ra);
      CF_DADDK: w = raw(C_NONE, ra, ra, c[6:2], 0, OPC_DADDK, 3, side);
      CF_B: w = bdisp(unit_sel + 1, sext(c[10:0], 11), hdr[6:3]);
      CF_NOP: begin
        w = nop(c[2:0] + 1);
        if (c[11:3] != 0) undef = 1;
      end
      default: undef = 1;
    endcase
    return w;
  endfunction

  // Cover event of an .M or binary32 instruction group, -1 for none
  function automatic int group_event(decoded_t d);
    if (d.cls == CL_FP) begin
      if (d.op == OP_INTSP) return EV_FP_INTSP;
      if (d.op == OP_SPINT) return EV_FP_SPINT;
      return EV_FP_ADD;
    end
    if (d.cls != CL_MUL) return -1;
    case (d.op >> 3)
      0: return EV_M_FIRST;  // MPY4, MPYU4, MPYSU4
      1: return EV_M_FIRST + 1;  // MPYR8, MPYUR8, MPYL8
      2: return EV_M_FIRST + 2;  // DOTP4, DOTP4A
      3: return EV_M_FIRST + 3;  // FIRS4, FIRS4A
      4: return EV_M_FIRST + 4;  // CMPY2, CMPYR4, CMPYR4C
      5: return EV_M_FIRST + 5;  // CMATMPY, CMATMPYA, CMATMPYR
      6: return EV_M_FIRST + 6;  // MPY32L4, MPY32RH4, MPY32F2, MPY32UF2
      default: return EV_M_FIRST + 7;  // FMPY4, FCMPY
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // The model
  // ---------------------------------------------------------------------------

  class fdsp_ref_model;
    fdsp_image prog;
    fdsp_image dmem;
    bit [31:9] boot_addr;

    // Architectural state
    bit [31:0] regs[2][32];
    bit [31:0] csr, ier, ifr, vtb, irp, nrp, efr, lmr, amr, fpcr, irqs, nrqs;
    bit [31:0] irqt[5];
    bit [31:0] nrqt[5];

    // In flight
    reg_write_t pending[$];
    ctl_write_t pending_ctl[$];
    ctl_write_t pending_hw[$];
    branch_t queue[$];
    store_xfer_t stores[2][$];
    int store_order;
    bit [31:0] edge_flags;

    // Sequencing
    int cycle;
    bit waiting;
    int settle;
    int nop_left;
    bit [31:0] dp_fp;
    int dp_index;

    // Result of begin_cycle()
    expect_e expected;
    bit [31:0] expected_addr;
    int expected_cause;
    reg_write_t landed[$];
    bit internal_error;
    int internal_error_from;

    // Packet of this cycle
    fetch_slot_t pkt_slots[$];
    decoded_t pkt[$];
    bit pkt_chain9;
    bit [31:0] pkt_next_fp;
    int pkt_next_index;
    int restore_kind;

    // Return state at the start of each of the last three cycles
    bit [31:0] past_irqs[3];
    bit [31:0] past_nrqs[3];
    bit [31:0] past_irqt[3][5];
    bit [31:0] past_nrqt[3][5];

    // Statistics
    int packets;
    int exceptions;
    int last_cause;
    int stores_dropped;

    // Cover events since the monitor last took them, and the state behind them
    bit [EV_COUNT-1:0] events;
    bit [EV_COUNT-1:0] fx_events;
    bit stalled;
    bit held_by_nop[2];
    bit held_by_return[2];
    int nrp_owner;
    int restored_owner;
    int load_lands[$];
    int fx_loads;
    bit trace;
    fdsp_ref_mul mul = new();

    function new(fdsp_image program_image, fdsp_image data_image, bit [31:9] boot);
      prog = program_image;
      dmem = data_image;
      boot_addr = boot;
      trace = 0;
      reset();
    endfunction

    // Reset state; the data image is kept
    function void reset();
      foreach (regs[s, r]) regs[s][r] = 0;
      csr  = 0;
      ier  = 0;
      ifr  = 0;
      vtb  = {boot_addr, 9'd0};
      irp  = 0;
      nrp  = 0;
      efr  = 0;
      internal_error_from = -1;
      lmr  = 0;
      amr  = 0;
      fpcr = 0;
      irqs = 0;
      nrqs = 0;
      foreach (irqt[i]) irqt[i] = 0;
      foreach (nrqt[i]) nrqt[i] = 0;
      foreach (past_irqs[i]) begin
        past_irqs[i] = 0;
        past_nrqs[i] = 0;
        past_irqt[i] = irqt;
        past_nrqt[i] = nrqt;
      end
      pending.delete();
      pending_ctl.delete();
      pending_hw.delete();
      queue.delete();
      stores[0].delete();
      stores[1].delete();
      store_order = 0;
      stalled = 0;
      held_by_nop = '{0, 0};
      held_by_return = '{0, 0};
      nrp_owner = 0;
      restored_owner = 0;
      load_lands.delete();
      either_loads.delete();
      reset_loads.delete();
      reset_settled.delete();
      carried_choices.delete();
      carried_order.delete();
      edge_flags = 0;
      cycle = 0;
      waiting = 1;
      settle = 0;
      nop_left = 0;
      point_at({boot_addr, 9'd0});
      packets = 0;
      exceptions = 0;
      last_cause = EXC_NONE;
      mul.reset();

      // Keep the interrupt log of the current run only, as the handlers' log restarts too
      irq_log_vector.delete();
      irq_log_addr.delete();
      foreach (irq_count[vector]) irq_count[vector] = 0;
      irq_taken_at_target = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Fetch side
    // -------------------------------------------------------------------------

    function void fetch_slots(bit [31:0] fp, ref fetch_slot_t slots[$]);
      bit [31:0] hdr, w;
      fetch_slot_t s;
      bit undef;
      slots.delete();
      hdr = prog.read32(fp + 28);

      // A header that marks no compact word gives eight undefined slots
      if (hdr[31:28] == 4'b1110 && hdr[27:21] == 7'd0) begin
        for (int i = 0; i < 8; i++) begin
          s.addr  = fp + 4 * i;
          s.size  = 4;
          s.instr = prog.read32(fp + 4 * i);
          s.undef = 1;
          s.pbit  = 1;
          slots.push_back(s);
        end
      end else if (hdr[31:28] == 4'b1110) begin
        for (int i = 0; i < 7; i++) begin
          w = prog.read32(fp + 4 * i);
          if (hdr[21+i]) begin
            s.addr  = fp + 4 * i;
            s.size  = 2;
            s.instr = expand(w[15:0], hdr, undef);
            s.undef = undef;
            s.pbit  = hdr[7+2*i];
            slots.push_back(s);
            s.addr  = fp + 4 * i + 2;
            s.instr = expand(w[31:16], hdr, undef);
            s.undef = undef;
            s.pbit  = hdr[8+2*i];
            slots.push_back(s);
          end else begin
            s.addr  = fp + 4 * i;
            s.size  = 4;
            s.instr = w;
            s.undef = 0;
            s.pbit  = w[0];
            slots.push_back(s);
          end
        end
      end else begin
        for (int i = 0; i < 8; i++) begin
          w = prog.read32(fp + 4 * i);
          s.addr = fp + 4 * i;
          s.size = 4;
          s.instr = w;
          s.undef = 0;
          s.pbit = w[0];
          slots.push_back(s);
        end
      end
    endfunction

    // Point dispatch at the slot that holds a target address
    function void point_at(bit [31:0] target);
      fetch_slot_t slots[$];
      dp_fp = {target[31:5], 5'd0};
      fetch_slots(dp_fp, slots);
      dp_index = slots.size();
      foreach (slots[i]) begin
        if (slots[i].addr + slots[i].size > target) begin
          dp_index = i;
          break;
        end
      end
      if (dp_index >= slots.size()) begin
        dp_fp += 32;
        dp_index = 0;
      end
    endfunction

    // Gather the execute packet at the dispatch pointer
    function void gather();
      fetch_slot_t slots[$];
      bit [31:0] fp;
      int index;
      fp = dp_fp;
      index = dp_index;
      fetch_slots(fp, slots);
      pkt_slots.delete();
      pkt_chain9 = 1;
      while (pkt_slots.size() < 8) begin
        if (index >= slots.size()) begin
          fp += 32;
          index = 0;
          fetch_slots(fp, slots);
        end
        pkt_slots.push_back(slots[index]);
        index++;
        if (!slots[index-1].pbit) begin
          pkt_chain9 = 0;
          break;
        end
      end
      if (index >= slots.size()) begin
        fp += 32;
        index = 0;
      end
      pkt_next_fp = fp;
      pkt_next_index = index;
      pkt.delete();
      foreach (pkt_slots[i])
      pkt.push_back(decode(pkt_slots[i].instr, pkt_slots[i].addr, pkt_slots[i].undef));
    endfunction

    // -------------------------------------------------------------------------
    // Control registers
    // -------------------------------------------------------------------------

    function bit [31:0] read_ctl(int num);
      case (num)
        CTL_CSR:  return csr;
        CTL_IER:  return ier;
        CTL_IFR:  return ifr;
        CTL_VTB:  return vtb;
        CTL_IRP:  return irp;
        CTL_NRP:  return nrp;
        CTL_EFR:  return efr;
        CTL_LMR:  return lmr;
        CTL_AMR:  return amr;
        CTL_FPCR: return fpcr;
        CTL_IRQS: return irqs;
        CTL_NRQS: return nrqs;
        default: begin
          if (num >= 17 && num <= 21) return irqt[num-17];
          if (num >= 25 && num <= 29) return nrqt[num-25];
          return 0;
        end
      endcase
    endfunction

    function void write_ctl(int num, bit [31:0] value);
      case (num)
        CTL_CSR:  csr = value & 32'h7;
        CTL_IER:  ier = value & 32'hFFF0;
        CTL_ISR:  ifr |= value & 32'hFFF0;
        CTL_ICR:  ifr &= ~(value & 32'hFFF2);
        CTL_VTB:  vtb = value & 32'hFFFF_FE00;
        CTL_IRP:  irp = value & 32'hFFFF_FFFE;
        CTL_NRP:  nrp = value & 32'hFFFF_FFFE;
        CTL_EFR:  efr = value & 32'hC000_001F;
        CTL_LMR:  lmr = value & 32'h3;
        CTL_AMR:  amr = value & 32'h03FF_FFFF;
        CTL_FPCR: fpcr = value & 32'hF3;
        CTL_IRQS: irqs = value & 32'h7FFF;
        CTL_NRQS: nrqs = value & 32'h7FFF;
        default: begin
          if (num >= 17 && num <= 21) irqt[num-17] = value & 32'hFFFF_FFFE;
          if (num >= 25 && num <= 29) nrqt[num-25] = value & 32'hFFFF_FFFE;
        end
      endcase
    endfunction

    // Interrupt edges seen in one clock cycle
    function void irq_edges(bit [31:0] flags);
      edge_flags |= flags;
    endfunction

    // -------------------------------------------------------------------------
    // Issue cycle, first half: land writes and decide what happens
    // -------------------------------------------------------------------------

    function void begin_cycle();
      reg_write_t keep[$];
      ctl_write_t keep_ctl[$];
      int due_index;

      // Land register writes
      landed.delete();
      foreach (pending[i]) begin
        if (pending[i].land == cycle) landed.push_back(pending[i]);
        else keep.push_back(pending[i]);
      end
      pending = keep;
      foreach (landed[i]) begin
        for (int r = 0; r < (1 << landed[i].width); r++)
        regs[landed[i].side][landed[i].reg_num+r] = landed[i].data[32*r+:32];
      end
      internal_error = 0;
      foreach (landed[i])
      for (int j = i + 1; j < landed.size(); j++)
      if (writes_overlap(landed[i], landed[j])) internal_error = 1;

      // Land control writes: ICR first so that ISR of the same flag wins
      foreach (pending_ctl[i])
      if (pending_ctl[i].land == cycle && pending_ctl[i].num == CTL_ICR)
        write_ctl(CTL_ICR, pending_ctl[i].value);
      foreach (pending_ctl[i])
      if (pending_ctl[i].land == cycle && pending_ctl[i].num != CTL_ICR)
        write_ctl(pending_ctl[i].num, pending_ctl[i].value);
      foreach (pending_ctl[i]) if (pending_ctl[i].land != cycle) keep_ctl.push_back(pending_ctl[i]);
      pending_ctl = keep_ctl;

      // Record the return state of this cycle
      past_irqs[cycle%3] = irqs;
      past_nrqs[cycle%3] = nrqs;
      past_irqt[cycle%3] = irqt;
      past_nrqt[cycle%3] = nrqt;

      // Hardware updates win over MVC and OR into sticky bits
      keep_ctl.delete();
      foreach (pending_hw[i]) begin
        if (pending_hw[i].land + (pending_hw[i].num inside {CTL_LMR, CTL_FPCR} ? FLAG_LAG : 0) ==
            cycle) begin
          if (pending_hw[i].num == CTL_LMR) lmr |= pending_hw[i].value;
          else if (pending_hw[i].num == CTL_FPCR) fpcr |= pending_hw[i].value;
          else if (pending_hw[i].num == HW_GIE_RESTORE) csr[0] = pending_hw[i].value[0];
          else if (pending_hw[i].num == HW_NMIE_SET) csr[2] = 1'b1;
        end else keep_ctl.push_back(pending_hw[i]);
      end
      pending_hw = keep_ctl;

      // Two writes to one register set EFR bit 31 two cycles later and raise no exception.
      // The register files hold their flag until reset, so an MVC write cannot clear the bit.
      if (internal_error && internal_error_from < 0) internal_error_from = cycle + 2;
      if (internal_error_from >= 0 && cycle >= internal_error_from) efr[31] = 1'b1;
      mul.begin_cycle(this);
      ifr |= edge_flags;
      edge_flags = 0;

      // Branch target due in this cycle
      due_index  = -1;
      foreach (queue[i]) if (queue[i].due == cycle) due_index = i;
      restore_kind = -1;
      if (due_index >= 0) begin
        point_at(queue[due_index].target);
        nop_left = 0;
        if (queue[due_index].kind != KIND_BRANCH) restore_kind = queue[due_index].kind;
        queue.delete(due_index);
      end

      // Return: the saved entries take the place of the return. They are read when the
      // target is dispatched, two cycles before it issues, so MVC writes issued in the last
      // two delay slots of the return are not used.
      if (restore_kind == KIND_IRP) begin
        restore_queue(past_irqs[(cycle+1)%3], past_irqt[(cycle+1)%3]);
        pending_hw.push_back('{cycle + 1, HW_GIE_RESTORE, {31'd0, csr[1]}});
      end else if (restore_kind == KIND_NRP) begin
        restored_owner = nrp_owner;
        nrp_owner = 0;
        restore_queue(past_nrqs[(cycle+1)%3], past_nrqt[(cycle+1)%3]);
        pending_hw.push_back('{cycle + 1, HW_NMIE_SET, 32'd1});
      end

      if (nop_left > 0) begin
        expected = EXP_NOP;
        irq_hold(held_by_nop);
        return;
      end

      gather();
      expected_addr  = pkt_slots[0].addr;
      expected_cause = check_packet();
      if (waiting) expected = EXP_WAIT;
      else expected = (expected_cause == EXC_NONE) ? EXP_ISSUE : EXP_ILLEGAL;
      irq_recognize();
    endfunction

    function void restore_queue(bit [31:0] status, bit [31:0] targets[5]);
      branch_t b;
      for (int k = 1; k <= 5; k++) begin
        if (status[k-1]) begin
          b.due = cycle + k;
          b.kind = (status >> (2 * k + 3)) & 3;
          b.target = targets[k-1];
          queue.push_back(b);
        end
      end
    endfunction

    // In the wait after reset or an exception, true once the handler may issue
    function bit may_leave_wait();
      foreach (pending[i]) if (pending[i].land > cycle) return 0;
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Packet checks that do not need operand values
    // -------------------------------------------------------------------------

    function int static_cause();
      int unit_count[8];
      int nops, cross_a, cross_b;
      foreach (pkt[i]) if (pkt[i].undef) return EXC_UNDEF;
      foreach (unit_count[i]) unit_count[i] = 0;
      nops = 0;
      foreach (pkt[i]) begin
        if (pkt[i].cls == CL_NOP) nops++;
        else unit_count[pkt[i].side*4+pkt[i].unit]++;
      end
      if (pkt_chain9 || nops > 1) return EXC_UNIT;
      foreach (unit_count[i]) if (unit_count[i] > 1) return EXC_UNIT;
      cross_a = 0;
      cross_b = 0;
      foreach (pkt[i]) begin
        if (pkt[i].reads_cross && pkt[i].side == 0) cross_a++;
        if (pkt[i].reads_cross && pkt[i].side == 1) cross_b++;
      end
      if (cross_a > 1 || cross_b > 1) return EXC_CROSS;
      return EXC_NONE;
    endfunction

    // -------------------------------------------------------------------------
    // Execution into effects
    // -------------------------------------------------------------------------

    reg_write_t fx_writes[$];
    ctl_write_t fx_ctl[$];
    branch_t fx_branches[$];
    store_xfer_t fx_stores[2][$];
    bit [31:0] fx_mem_addr[$];
    bit [7:0] fx_mem_byte[$];
    int fx_mem_side[$];
    load_access_t fx_load_access[$];
    either_load_t fx_either[$];

    // Order of A and B accesses of one packet: bytes both sides stored keep the other
    // side's byte, and loads that may see either outcome wait for the design's choice
    bit [7:0] free_bytes[bit [31:0]];
    either_load_t either_loads[$];
    int either_next_id = 0;
    int either_issued = 0;
    int either_other_seen = 0;

    // Bytes of stores that a reset may or may not have let reach memory, filled only by a
    // testbench whose memory may lose them. A load may return the model's byte or any value
    // listed for it, and the first load to land settles the byte.
    free_byte_t reset_choices[$];
    free_byte_t carried_choices[$];
    int carried_order[$];
    reset_load_t fx_reset_loads[$];
    reset_load_t reset_loads[$];
    bit [7:0] reset_settled[bit [31:0]];
    int reset_next_id = 0;
    int reset_bytes_freed = 0;
    int reset_loads_checked = 0;
    int reset_loads_old = 0;
    bit fx_satf;
    bit [3:0] fx_fp_flags;
    int fx_nop;

    function bit predicate(decoded_t d);
      bit [31:0] value;
      case (d.creg)
        0: return 1;
        1: value = regs[0][0];
        2: value = regs[0][1];
        3: value = regs[0][2];
        4: value = regs[1][0];
        5: value = regs[1][1];
        default: value = regs[1][2];
      endcase
      return d.z ? (value == 0) : (value != 0);
    endfunction

    function bit [63:0] read_pair(int side, int num);
      return {regs[side][(num|1)], regs[side][num&30]};
    endfunction

    function void add_write(int land, int side, int num, int width, bit [127:0] data);
      reg_write_t w;
      w.land = land;
      w.side = side;
      w.reg_num = num;
      w.width = width;
      w.data = data;
      w.either = 0;
      w.other = 0;
      w.either_id = -1;
      w.reset_id = -1;
      fx_writes.push_back(w);
    endfunction

    function longint saturate(longint value, int width, bit sat);
      longint top, bottom;
      top = (longint'(1) << (width - 1)) - 1;
      bottom = -(longint'(1) << (width - 1));
      if (!sat) return value;
      if (value > top) begin
        fx_satf = 1;
        return top;
      end
      if (value < bottom) begin
        fx_satf = 1;
        return bottom;
      end
      return value;
    endfunction

    function bit [31:0] shift_right_arith(bit [31:0] value, bit [31:0] count);
      bit signed [31:0] signed_value;
      signed_value = value;
      return signed_value >>> count;
    endfunction

    function bit [31:0] scalar_result(int op, bit [31:0] a, bit [31:0] b);
      bit [31:0] m, t;
      int p, w;
      case (op & 'hFE)
        'h08: return b + a;
        'h0A: return b - a;
        'h10: return b & a;
        'h12: return b | a;
        'h14: return b & ~a;
        'h18: return b ^ a;
        'h20: return (a >= 32) ? 0 : b << a;
        'h22: return (a >= 32) ? {32{b[31]}} : shift_right_arith(b, a);
        'h28: return (a >= 32) ? 0 : b >> a;
        'h30: return (b == a) ? 1 : 0;
        'h32: return ($signed(b) > $signed(a)) ? 1 : 0;
        'h38: return (b > a) ? 1 : 0;
        'h3A: return ($signed(b) < $signed(a)) ? 1 : 0;
        'h3C: return (b < a) ? 1 : 0;
        'h40:
        return (op == 'h40) ? (($signed(
            b
        ) < $signed(
            a
        )) ? b : a) : (($signed(
            b
        ) > $signed(
            a
        )) ? b : a);
        'h42: return (op == 'h42) ? ((b < a) ? b : a) : ((b > a) ? b : a);
        'h48: return b;
        'h50, 'h52: begin
          p = a[4:0];
          w = a[9:5] + 1;
          m = (w == 32) ? 32'hFFFF_FFFF : ((32'd1 << w) - 1);
          t = (b >> p) & m;
          case (op)
            'h50: return t;
            'h51: return sext(t, w);
            'h52: return b | (m << p);
            default: return b & ~(m << p);
          endcase
        end
        default: return 0;
      endcase
    endfunction

    function bit [63:0] lane_result(int op, bit [63:0] a, bit [63:0] b, bit [31:0] n);
      int width, count;
      longint sa, sb, ua, ub, r;
      bit [63:0] result;
      bit sat;
      width = 8 << (op & 7);
      count = 64 / width;
      sat = lmr[0];
      result = 0;
      for (int i = 0; i < count; i++) begin
        sa = lane_signed(a, width, i);
        sb = lane_signed(b, width, i);
        ua = lane_unsigned(a, width, i);
        ub = lane_unsigned(b, width, i);
        case (op & 'hF8)
          'h60: r = saturate(sb + sa, width, sat);
          'h68: r = saturate(sb - sa, width, sat);
          'h70: r = saturate((sb + sa < 0) ? -(sb + sa) : sb + sa, width, sat);
          'h78: r = saturate((sb - sa < 0) ? -(sb - sa) : sb - sa, width, sat);
          'h80: r = (sb < sa) ? sb : sa;
          'h88: r = (sb > sa) ? sb : sa;
          'h90: r = (ub < ua) ? ub : ua;
          'h98: r = (ub > ua) ? ub : ua;
          'hA0: r = (ub == ua) ? -1 : 0;
          'hA8: r = (sb > sa) ? -1 : 0;
          'hB0: r = (ub > ua) ? -1 : 0;
          'hB8: r = (n >= width) ? 0 : (ub << n);
          'hC0: r = (n >= width) ? ((sb < 0) ? -1 : 0) : (sb >>> n);
          default: r = (n >= width) ? 0 : (ub >> n);
        endcase
        result |= (64'(r) & lane_mask(width)) << (width * i);
      end
      return result;
    endfunction

    function bit [63:0] pack_result(int op, bit [63:0] a, bit [63:0] b);
      bit [63:0] r;
      longint x[4];
      longint v;
      r = 0;
      case (op)
        'h49: r = b;
        'hD0: r = {b[47:32], a[47:32], b[15:0], a[15:0]};
        'hD1: r = {b[63:48], a[63:48], b[31:16], a[31:16]};
        'hD8, 'hD9, 'hDA, 'hDB: begin
          for (int i = 0; i < 4; i++) begin
            if (op == 'hD8 || op == 'hDA) v = lane_unsigned(b, 8, i);
            else v = lane_unsigned(b, 8, i + 4);
            if ((op == 'hDA || op == 'hDB) && v >= 128) v -= 256;
            r |= (64'(v) & 64'hFFFF) << (16 * i);
          end
        end
        default: begin
          x[0] = lane_signed(a, 32, 0);
          x[1] = lane_signed(a, 32, 1);
          x[2] = lane_signed(b, 32, 0);
          x[3] = lane_signed(b, 32, 1);
          for (int i = 0; i < 4; i++) begin
            // Keep the rounding constant signed so that the shift stays arithmetic
            v = x[i];
            if (op == 'hE0) v = (v + longint'(32768)) >>> 16;
            v = saturate(v, 16, 1);
            r |= (64'(v) & 64'hFFFF) << (16 * i);
          end
        end
      endcase
      return r;
    endfunction

    // Memory access of one .D instruction
    // Offset bits that wrap: the block of a circular base register, every
    // bit for a linear one
    function bit [31:0] block_mask(int side, int num);
      int mode, field;
      if (num < 4 || num > 7) return 32'hFFFF_FFFF;
      mode = (amr >> (8 * side + 2 * (num - 4))) & 3;
      if (mode == 1) field = amr[20:16];
      else if (mode == 2) field = amr[25:21];
      else return 32'hFFFF_FFFF;
      if (field < 2) field = 2;
      return 32'((64'd1 << (field + 1)) - 1);
    endfunction

    // Keep the base's bits above the block and take the rest from the sum
    function bit [31:0] wrap(bit [31:0] base, bit [31:0] sum, bit [31:0] mask);
      return (base & ~mask) | (sum & mask);
    endfunction

    function void mem_access(decoded_t d);
      int typ, size, shift;
      bit store;
      bit [31:0] base, offset, addr, ea, next_base, mask;
      bit [63:0] data, value;
      bit [7:0] be;
      int data_side;
      store_xfer_t xfer;
      typ = (d.op >> 3) & 7;
      store = d.op[6];
      shift = typ >> 1;
      size = 1 << shift;
      base = regs[d.side][d.src2];
      offset = (d.op & 4) ? sext(d.src1, 5) : regs[d.side][d.src1];
      offset = offset << shift;
      mask = block_mask(d.side, d.src2);
      case (d.op & 3)
        0: begin
          addr = wrap(base, base + offset, mask);
          next_base = base;
        end
        1: begin
          addr = wrap(base, base + offset, mask);
          next_base = addr;
        end
        default: begin
          addr = base;
          next_base = wrap(base, base + offset, mask);
        end
      endcase
      if ((d.op & 3) != 0) add_write(cycle + 1, d.side, d.src2, WIDTH_32, next_base);
      ea = (typ == LS_NW || typ == LS_NDW) ? addr : (addr & ~(size - 1));

      if (store) begin
        data_side = d.x ? 1 - d.side : d.side;
        data = (size == 8) ? read_pair(data_side, d.dst) : regs[data_side][d.dst];
        for (int i = 0; i < size; i++) begin
          fx_mem_addr.push_back(wrap(ea, ea + i, mask));
          fx_mem_byte.push_back(data[8*i+:8]);
          fx_mem_side.push_back(d.side);
        end
        // Port transfers in byte order, so a wrapped access starts at the block end.
        // A wrap starts a second transfer even inside one doubleword (an 8-byte block).
        be = 0;
        xfer.addr = ea[31:3];
        xfer.data = 0;
        for (int i = 0; i < size; i++) begin
          bit [31:0] a;
          a = wrap(ea, ea + i, mask);
          if (a[31:3] != xfer.addr || (i > 0 && a != wrap(ea, ea + i - 1, mask) + 1)) begin
            xfer.be = be;
            fx_stores[d.side].push_back(xfer);
            xfer.addr = a[31:3];
            xfer.data = 0;
            be = 0;
          end
          be[a[2:0]] = 1'b1;
          xfer.data[8*a[2:0]+:8] = data[8*i+:8];
        end
        xfer.be = be;
        fx_stores[d.side].push_back(xfer);
      end else begin
        load_access_t access;
        access.write_index = fx_writes.size();
        access.side = d.side;
        access.size = size;
        access.typ = typ;
        foreach (access.addr[i]) access.addr[i] = 0;
        for (int i = 0; i < size; i++) access.addr[i] = wrap(ea, ea + i, mask);
        fx_load_access.push_back(access);
        value = 0;
        for (int i = 0; i < size; i++) value[8*i+:8] = dmem.read8(wrap(ea, ea + i, mask));
        case (typ)
          LS_B: value = sext(value[7:0], 8);
          LS_H: value = sext(value[15:0], 16);
          default: ;
        endcase
        add_write(cycle + 5, d.side, d.dst, (size == 8) ? WIDTH_64 : WIDTH_32, value);
        if (reset_choices.size() > 0) note_reset_load(access);
        fx_loads++;
      end
    endfunction

    function void execute(decoded_t d);
      bit [31:0] a32, b32;
      bit [63:0] a64, b64;
      int src_side;
      branch_t br;
      src_side = d.x ? 1 - d.side : d.side;
      case (d.cls)
        CL_NOP: fx_nop = d.src1;
        CL_SCALAR: begin
          a32 = scalar_k(d.op) ? sext(d.src1, 5) : regs[d.side][d.src1];
          b32 = regs[src_side][d.src2];
          add_write(cycle + 1, d.side, d.dst, WIDTH_32, scalar_result(d.op, a32, b32));
        end
        CL_LANE: begin
          a64 = read_pair(d.side, d.src1);
          b64 = read_pair(src_side, d.src2);
          add_write(cycle + 1, d.side, d.dst, WIDTH_64, lane_result(
                    d.op, a64, b64, regs[d.side][d.src1]));
        end
        CL_PACK: begin
          a64 = read_pair(d.side, d.src1);
          b64 = read_pair(src_side, d.src2);
          add_write(cycle + 1, d.side, d.dst, WIDTH_64, pack_result(d.op, a64, b64));
        end
        CL_MVK: add_write(cycle + 1, d.side, d.dst, WIDTH_32, sext(d.instr[22:7], 16));
        CL_MVKH:
        add_write(cycle + 1, d.side, d.dst, WIDTH_32, {d.instr[22:7], regs[d.side][d.dst][15:0]});
        CL_BDISP: begin
          br.due = cycle + 6;
          br.kind = KIND_BRANCH;
          br.target = d.addr + (sext(d.instr[27:7], 21) << 1);
          fx_branches.push_back(br);
        end
        CL_BREG, CL_BIRP, CL_BNRP: begin
          br.due = cycle + 6;
          br.kind = (d.cls == CL_BREG) ? KIND_BRANCH : (d.cls == CL_BIRP) ? KIND_IRP : KIND_NRP;
          br.target = (d.cls == CL_BREG) ? regs[src_side][d.src2] : (d.cls == CL_BIRP) ? irp : nrp;
          br.target[0] = 1'b0;
          fx_branches.push_back(br);
        end
        CL_FP: begin
          a64 = read_pair(d.side, d.src1);
          b64 = (d.op == OP_FADD2 || d.op == OP_FSUB2) ? read_pair(src_side, d.src2) :
              64'(regs[src_side][d.src2]);
          add_write(cycle + 4, d.side, d.dst, (d.op == OP_FADD2 || d.op == OP_FSUB2) ? WIDTH_64 :
                    WIDTH_32, fp_ls_result(d.op, a64, b64, fpcr[1:0], fx_fp_flags));
        end
        CL_MVCTO: fx_ctl.push_back('{cycle + 1, d.dst, regs[src_side][d.src2]});
        CL_MVCFROM: add_write(cycle + 1, d.side, d.dst, WIDTH_32, read_ctl(d.src2));
        CL_DARITH: begin
          a32 = (d.op == 2 || d.op == 3) ? sext(d.src1, 5) : regs[d.side][d.src1];
          b32 = regs[d.side][d.src2];
          case (d.op)
            0, 2: add_write(cycle + 1, d.side, d.dst, WIDTH_32, b32 + a32);
            1, 3: add_write(cycle + 1, d.side, d.dst, WIDTH_32, b32 - a32);
            default: add_write(cycle + 1, d.side, d.dst, WIDTH_32, b32);
          endcase
        end
        CL_MUL: mul.issue(this, d);
        default: mem_access(d);
      endcase
      if (group_event(d) >= 0) fx_events[group_event(d)] = 1'b1;
      if (d.cls == CL_MUL && m_accumulates(d.op)) fx_events[EV_M_ACCUMULATE] = 1'b1;
    endfunction

    // Full check of the packet of this cycle; effects are left in fx_*
    function int check_packet();
      int cause;
      int count;
      fx_writes.delete();
      fx_ctl.delete();
      fx_branches.delete();
      fx_stores[0].delete();
      fx_stores[1].delete();
      fx_mem_addr.delete();
      fx_mem_byte.delete();
      fx_mem_side.delete();
      fx_load_access.delete();
      fx_either.delete();
      fx_reset_loads.delete();
      fx_satf = 0;
      fx_fp_flags = 0;
      fx_nop  = 1;
      fx_events = 0;
      fx_loads = 0;

      cause   = static_cause();
      if (cause != EXC_NONE) return cause;
      foreach (pkt[i]) if (predicate(pkt[i])) execute(pkt[i]);
      order_free_loads();

      // Write collisions: registers, program counter, control registers
      if (fx_branches.size() > 1) return EXC_COLLISION;
      foreach (fx_ctl[i])
      for (int j = i + 1; j < fx_ctl.size(); j++)
      if (fx_ctl[i].num == fx_ctl[j].num) return EXC_COLLISION;
      foreach (fx_writes[i]) begin
        for (int j = i + 1; j < fx_writes.size(); j++)
        if (writes_overlap(fx_writes[i], fx_writes[j])) return EXC_COLLISION;
        foreach (pending[j]) if (writes_overlap(fx_writes[i], pending[j])) return EXC_COLLISION;
      end

      if (mul.collision(this)) return EXC_COLLISION;

      // Return conflict
      if (fx_branches.size() > 0)
        foreach (queue[i])
        if (queue[i].kind != KIND_BRANCH && queue[i].due > cycle) return EXC_RETURN;
      return EXC_NONE;
    endfunction

    function bit writes_overlap(reg_write_t p, reg_write_t q);
      if (p.land != q.land || p.side != q.side) return 0;
      return (p.reg_num < q.reg_num + (1 << q.width)) && (q.reg_num < p.reg_num + (1 << p.width));
    endfunction

    // -------------------------------------------------------------------------
    // Issue cycle, second half
    // -------------------------------------------------------------------------

    // The packet found by begin_cycle() issues, or takes its exception
    function void run_packet();
      waiting = 0;
      if (expected_cause != EXC_NONE) take_exception(expected_cause);
      else commit();
      cycle++;
    endfunction

    // An empty issue cycle while waiting
    function void run_empty();
      cycle++;
    endfunction

    // One of the empty packets of a multi-cycle NOP
    function void run_nop();
      nop_left--;
      cycle++;
    endfunction

    // The other outcome of each load of this packet: bytes stored by the other side in
    // the same packet, and bytes that an earlier packet stored from both sides
    function void order_free_loads();
      bit [63:0] other;
      bit [7:0] other_byte;
      bit found;
      either_load_t record;
      foreach (fx_load_access[i]) begin
        other = 0;
        for (int b = 0; b < fx_load_access[i].size; b++) begin
          found = 0;
          foreach (fx_mem_addr[j]) begin
            if (fx_mem_side[j] != fx_load_access[i].side && fx_mem_addr[j] == fx_load_access[i].addr[b]) begin
              other_byte = fx_mem_byte[j];
              found = 1;
            end
          end
          if (!found && free_bytes.exists(fx_load_access[i].addr[b])) begin
            other_byte = free_bytes[fx_load_access[i].addr[b]];
            found = 1;
          end
          if (!found) other_byte = dmem.read8(fx_load_access[i].addr[b]);
          other[8*b+:8] = other_byte;
        end
        case (fx_load_access[i].typ)
          LS_B: other = sext(other[7:0], 8);
          LS_H: other = sext(other[15:0], 16);
          default: ;
        endcase
        if (128'(other) != fx_writes[fx_load_access[i].write_index].data) begin
          fx_writes[fx_load_access[i].write_index].either = 1;
          fx_writes[fx_load_access[i].write_index].other = 128'(other);
          fx_writes[fx_load_access[i].write_index].either_id = either_next_id;
          record.id = either_next_id++;
          record.size = fx_load_access[i].size;
          record.addr = fx_load_access[i].addr;
          fx_either.push_back(record);
        end
      end
    endfunction

    // After the packet's bytes are written in slot order, note the other side's byte
    // wherever both sides stored
    function void order_free_stores();
      int last_side;
      bit found;
      bit [7:0] other_byte;
      foreach (fx_mem_addr[i]) if (free_bytes.exists(fx_mem_addr[i])) free_bytes.delete(fx_mem_addr[i]);
      foreach (fx_mem_addr[i]) begin
        last_side = -1;
        foreach (fx_mem_addr[j]) if (fx_mem_addr[j] == fx_mem_addr[i]) last_side = fx_mem_side[j];
        found = 0;
        foreach (fx_mem_addr[j]) begin
          if (fx_mem_addr[j] == fx_mem_addr[i] && fx_mem_side[j] != last_side) begin
            other_byte = fx_mem_byte[j];
            found = 1;
          end
        end
        if (found) free_bytes[fx_mem_addr[i]] = other_byte;
      end
    endfunction

    // The design's write seen lands a load that may return either outcome. Follow the
    // design's choice, and let bytes left to either order take the outcome the memory chose.
    function void either_choose(reg_write_t seen);
      bit [127:0] mask;
      bit took_other;
      int index;
      bit [31:0] addr;
      mask = seen.width == WIDTH_32 ? 128'hFFFF_FFFF :
          seen.width == WIDTH_64 ? 128'hFFFF_FFFF_FFFF_FFFF : '1;
      if (reset_loads.size() > 0) reset_choose(seen, mask);
      foreach (pending[i]) begin
        if (pending[i].land != cycle || !pending[i].either || pending[i].side != seen.side ||
            pending[i].reg_num != seen.reg_num || pending[i].width != seen.width)
          continue;
        took_other = (pending[i].data & mask) != (seen.data & mask) &&
            (pending[i].other & mask) == (seen.data & mask);
        index = -1;
        foreach (either_loads[j]) if (either_loads[j].id == pending[i].either_id) index = j;
        if (index >= 0) begin
          for (int b = 0; b < either_loads[index].size; b++) begin
            addr = either_loads[index].addr[b];
            if (free_bytes.exists(addr)) begin
              if (took_other) dmem.write8(addr, free_bytes[addr]);
              free_bytes.delete(addr);
            end
          end
          either_loads.delete(index);
        end
        if (took_other) begin
          pending[i].data = pending[i].other;
          either_other_seen++;
        end
        pending[i].either = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stores left free by a reset
    // -------------------------------------------------------------------------

    // A reset may or may not have let this transfer reach memory: its bytes may still hold
    // the values they had before it
    function void leave_free(store_xfer_t xfer);
      bit [31:0] addr;
      for (int b = 0; b < 8; b++) begin
        if (!xfer.be[b]) continue;
        addr = {xfer.addr, 3'(b)};
        if (!listed(addr, xfer.old[8*b+:8])) begin
          free_byte_t choice;
          choice.addr = addr;
          choice.value = xfer.old[8*b+:8];
          reset_choices.push_back(choice);
        end
        reset_bytes_freed++;
      end
      return_choices(xfer);
    endfunction

    // A store over a free byte takes the byte's choices along, because a reset may lose the
    // store as well, and then the byte may still hold any of them
    function void carry_choices(store_xfer_t xfer);
      bit [31:0] addr;
      for (int b = 0; b < 8; b++) begin
        if (!xfer.be[b]) continue;
        addr = {xfer.addr, 3'(b)};
        foreach (reset_choices[i]) begin
          if (reset_choices[i].addr == addr) begin
            carried_choices.push_back(reset_choices[i]);
            carried_order.push_back(xfer.order);
          end
        end
        drop_choices(addr);
      end
    endfunction

    // Give back the choices a store carried, when it never reached its port or a reset left it free
    function void return_choices(store_xfer_t xfer);
      foreach (carried_order[i]) begin
        if (carried_order[i] == xfer.order && !listed(carried_choices[i].addr, carried_choices[i].value))
          reset_choices.push_back(carried_choices[i]);
      end
    endfunction

    function bit has_choices(bit [31:0] addr);
      foreach (reset_choices[i]) if (reset_choices[i].addr == addr) return 1;
      return 0;
    endfunction

    function bit listed(bit [31:0] addr, bit [7:0] value);
      foreach (reset_choices[i]) if (reset_choices[i].addr == addr && reset_choices[i].value == value) return 1;
      return 0;
    endfunction

    // The byte is the model's or one that a reset left free
    function bit may_hold(bit [31:0] addr, bit [7:0] value);
      return dmem.read8(addr) == value || listed(addr, value);
    endfunction

    function void drop_choices(bit [31:0] addr);
      for (int i = reset_choices.size() - 1; i >= 0; i--)
      if (reset_choices[i].addr == addr) reset_choices.delete(i);
    endfunction

    // Note the values each byte of a load may return, if any of them was left free
    function void note_reset_load(load_access_t access);
      reset_load_t record;
      bit any;
      any = 0;
      record.size = access.size;
      record.typ = access.typ;
      for (int b = 0; b < 8; b++) begin
        record.addr[b] = access.addr[b];
        record.free[b] = 0;
        record.allowed[b] = 0;
        if (b >= access.size) continue;
        record.allowed[b][dmem.read8(access.addr[b])] = 1'b1;
        foreach (reset_choices[i]) begin
          if (reset_choices[i].addr == access.addr[b]) begin
            record.allowed[b][reset_choices[i].value] = 1'b1;
            record.free[b] = 1;
            any = 1;
          end
        end
      end
      if (!any) return;
      record.id = reset_next_id++;
      fx_writes[access.write_index].reset_id = record.id;
      fx_reset_loads.push_back(record);
    endfunction

    // The design's write lands a load of free bytes. Accept it when every byte is one the
    // memory may hold and matches what earlier loads settled, and settle the bytes still free.
    // Otherwise the model's value stays, and the write check reports the difference.
    function void reset_choose(reg_write_t seen, bit [127:0] mask);
      int index;
      bit fits;
      bit [63:0] value;
      bit [7:0] seen_byte;
      reset_load_t record;
      foreach (pending[i]) begin
        if (pending[i].land != cycle || pending[i].reset_id < 0 || pending[i].side != seen.side ||
            pending[i].reg_num != seen.reg_num || pending[i].width != seen.width)
          continue;
        index = -1;
        foreach (reset_loads[j]) if (reset_loads[j].id == pending[i].reset_id) index = j;
        pending[i].reset_id = -1;
        if (index < 0) continue;
        record = reset_loads[index];
        reset_loads.delete(index);
        reset_loads_checked++;

        // Check each byte and the extension
        fits = 1;
        value = 0;
        for (int b = 0; b < record.size; b++) begin
          seen_byte = seen.data[8*b+:8];
          if (pending[i].either) record.allowed[b][pending[i].other[8*b+:8]] = 1'b1;
          if (!record.allowed[b][seen_byte]) fits = 0;
          if (record.free[b] && !has_choices(record.addr[b]) && reset_settled.exists(record.addr[b]) &&
              reset_settled[record.addr[b]] != seen_byte)
            fits = 0;
          value[8*b+:8] = seen_byte;
        end
        case (record.typ)
          LS_B: value = sext(value[7:0], 8);
          LS_H: value = sext(value[15:0], 16);
          default: ;
        endcase
        if ((128'(value) & mask) != (seen.data & mask)) fits = 0;
        if (!fits) continue;

        // Settle the bytes that are still free
        for (int b = 0; b < record.size; b++) begin
          if (!record.free[b] || !has_choices(record.addr[b])) continue;
          dmem.write8(record.addr[b], seen.data[8*b+:8]);
          drop_choices(record.addr[b]);
          reset_settled[record.addr[b]] = seen.data[8*b+:8];
        end
        if ((pending[i].data & mask) != (seen.data & mask)) reset_loads_old++;
        pending[i].data = seen.data;
      end
    endfunction

    function void commit();
      foreach (fx_writes[i]) pending.push_back(fx_writes[i]);
      foreach (fx_ctl[i]) pending_ctl.push_back(fx_ctl[i]);
      foreach (fx_branches[i]) queue.push_back(fx_branches[i]);
      // Keep the bytes each transfer replaces, so that a reset can take back a
      // store that never reached the port
      for (int side = 0; side < 2; side++) begin
        for (int i = 0; i < fx_stores[side].size(); i++) begin
          fx_stores[side][i].old = 0;
          for (int b = 0; b < 8; b++)
          if (fx_stores[side][i].be[b])
            fx_stores[side][i].old[8*b+:8] = dmem.read8({fx_stores[side][i].addr, 3'(b)});
          fx_stores[side][i].order = store_order++;
          if (reset_choices.size() > 0) carry_choices(fx_stores[side][i]);
        end
      end
      foreach (fx_mem_addr[i]) dmem.write8(fx_mem_addr[i], fx_mem_byte[i]);
      if (reset_choices.size() > 0) foreach (fx_mem_addr[i]) drop_choices(fx_mem_addr[i]);
      order_free_stores();
      foreach (fx_either[i]) either_loads.push_back(fx_either[i]);
      foreach (fx_reset_loads[i]) reset_loads.push_back(fx_reset_loads[i]);
      either_issued += fx_either.size();
      for (int i = 0; i < fx_stores[0].size(); i++) stores[0].push_back(fx_stores[0][i]);
      for (int i = 0; i < fx_stores[1].size(); i++) stores[1].push_back(fx_stores[1][i]);
      if (fx_satf) pending_hw.push_back('{cycle + 1, CTL_LMR, 32'h2});
      mul.commit(this);
      events |= fx_events;
      while (load_lands.size() > 0 && load_lands[0] <= cycle) void'(load_lands.pop_front());
      repeat (fx_loads) load_lands.push_back(cycle + 5);
      held_by_nop = '{0, 0};
      if (fx_fp_flags != 0) pending_hw.push_back('{cycle + 4, CTL_FPCR, {24'd0, fx_fp_flags, 4'd0}});
      nop_left = fx_nop - 1;
      dp_fp = pkt_next_fp;
      dp_index = pkt_next_index;
      packets++;
      if (trace) begin
        $display("model: cycle %0d packet %h", cycle, pkt_slots[0].addr);
        foreach (pkt_slots[i]) $display("model:   %h %h", pkt_slots[i].addr, pkt_slots[i].instr);
        foreach (fx_writes[i])
        $display(
            "model:   write %s%0d at cycle %0d: %h",
            fx_writes[i].side ? "B" : "A",
            fx_writes[i].reg_num,
            fx_writes[i].land,
            fx_writes[i].data[63:0]
        );
      end
    endfunction

    function void take_exception(int cause);
      int k;
      bit nmie;
      ctl_write_t keep_hw[$];

      // Apply a return landing at this packet first
      if (restore_kind == KIND_IRP) csr[0] = csr[1];
      if (restore_kind == KIND_NRP) csr[2] = 1'b1;
      foreach (pending_hw[i])
      if (pending_hw[i].num != HW_GIE_RESTORE && pending_hw[i].num != HW_NMIE_SET)
        keep_hw.push_back(pending_hw[i]);
      pending_hw = keep_hw;

      nmie = csr[2];
      efr[cause] = 1'b1;
      if (!nmie) efr[30] = 1'b1;
      if (!nmie) events[EV_NESTED] = 1'b1;
      if (nrp_owner == 1) events[EV_EXC_IN_NMI] = 1'b1;
      foreach (queue[i]) begin
        if (queue[i].due > cycle && queue[i].kind == KIND_NRP) begin
          events[EV_EXC_BNRP_SLOT] = 1'b1;
          if (cause == EXC_RETURN) events[EV_CONFLICT_BNRP] = 1'b1;
        end
        if (queue[i].due > cycle && queue[i].kind == KIND_IRP && cause == EXC_RETURN)
          events[EV_CONFLICT_BIRP] = 1'b1;
      end
      nrp_owner = 2;
      held_by_nop = '{0, 0};
      held_by_return = '{0, 0};
      nrp  = pkt_slots[0].addr & 32'hFFFF_FFFE;
      nrqs = 0;
      foreach (nrqt[i]) nrqt[i] = 0;
      foreach (queue[i]) begin
        k = queue[i].due - cycle;
        if (k >= 1 && k <= 5) begin
          nrqs[k-1] = 1'b1;
          nrqs[2*k+3+:2] = queue[i].kind[1:0];
          nrqt[k-1] = queue[i].target & 32'hFFFF_FFFE;
        end
      end
      queue.delete();
      csr[2]   = 1'b0;
      nop_left = 0;
      waiting  = 1;
      point_at(vtb + 64);
      exceptions++;
      last_cause = cause;
      if (trace) $display("model: cycle %0d exception cause %0d at %h", cycle, cause, nrp);
    endfunction

    // -------------------------------------------------------------------------
    // Reset in mid-run
    // -------------------------------------------------------------------------

    // Take back every store transfer not yet seen on its port, newest first. The
    // memory must never see them, because no request transfers once reset is low.
    function int drop_stores();
      store_xfer_t left[$];
      int dropped;
      left = {stores[0], stores[1]};
      left.rsort(x) with (x.order);
      foreach (left[i]) begin
        for (int b = 0; b < 8; b++)
        if (left[i].be[b]) dmem.write8({left[i].addr, 3'(b)}, left[i].old[8*b+:8]);
        if (carried_order.size() > 0) return_choices(left[i]);
      end
      dropped = left.size();
      stores_dropped += dropped;
      if (dropped > 0) events[EV_RESET_STORES] = 1'b1;
      foreach (load_lands[i]) if (load_lands[i] > cycle) events[EV_RESET_LOADS] = 1'b1;
      stores[0].delete();
      stores[1].delete();
      if (trace && dropped > 0) $display("model: %0d store transfers dropped by reset", dropped);
      return dropped;
    endfunction

    // -------------------------------------------------------------------------
    // Free-running use without a design: issue as early as allowed
    // -------------------------------------------------------------------------

    function void step();
      begin_cycle();
      if (irq_boundary() && irq_vector >= 0) begin
        run_interrupt(irq_vector);
        return;
      end
      case (expected)
        EXP_NOP:  run_nop();
        EXP_WAIT: if (may_leave_wait()) run_packet();
 else run_empty();
        default:  run_packet();
      endcase
    endfunction

    function void run(int cycles);
      repeat (cycles) step();
    endfunction

    `include "fdsp_ref_irq.svh"

    // Register value, side 0 for A and 1 for B
    function bit [31:0] get(int side, int num);
      return regs[side][num];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Hand-over between the testbench and the bound monitor
  //   program, data: images the testbench also loads into its memories
  //   settled(): nothing in flight in the model
  //   report(): call at the end of a test, returns the number of problems
  // ---------------------------------------------------------------------------

  class fdsp_check;
    static fdsp_image program_image;
    static fdsp_image data_image;
    static fdsp_ref_model model;
    static int mismatches = 0;
    static int writes_checked = 0;
    static int stores_checked = 0;
    static int packets_checked = 0;
    // Cover events of the last clock, for the cover points
    static bit [EV_COUNT-1:0] events = 0;
    // Set by a test that plants a fault: mismatches are printed, not raised
    static bit planted = 0;

    // True when the model has nothing in flight, so a test may end
    static function bit settled();
      if (model == null) return 0;
      return model.pending.size() == 0 && model.stores[0].size() == 0 &&
          model.stores[1].size() == 0;
    endfunction

    static function int report();
      int problems;
      int in_flight;
      problems = mismatches;
      $display("monitor: %0d packets, %0d register writes, %0d store transfers checked",
               packets_checked, writes_checked, stores_checked);
      if (model == null) begin
        $error("monitor: no model ran (no program handed over)");
        return problems + 1;
      end
      $display("monitor: model %0d exceptions, EFR %h", model.exceptions, model.efr);
      if (writes_checked == 0) begin
        $error("monitor: no register write was checked");
        problems++;
      end
      in_flight = model.pending.size();
      if (in_flight != 0) begin
        $error("monitor: %0d model register writes left unmatched in flight", in_flight);
        problems++;
      end
      for (int s = 0; s < 2; s++) begin
        if (model.stores[s].size() != 0) begin
          $error("monitor: %0d model store transfers of side %s never seen",
                 model.stores[s].size(), s ? "B" : "A");
          problems++;
        end
      end
      if (mismatches != 0) $error("monitor: %0d mismatches", mismatches);
      return problems;
    endfunction
  endclass

endpackage
