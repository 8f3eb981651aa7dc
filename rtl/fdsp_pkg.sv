// Francolin-DSP shared definitions

package fdsp_pkg;

  // Sizes
  localparam int unsigned XLEN = 32;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned FETCH_WORDS = 8;
  localparam int unsigned FETCH_BITS = 256;
  localparam int unsigned MAX_SLOTS = 14;
  localparam int unsigned PACKET_UNITS = 8;
  localparam int unsigned SIDES = 2;
  localparam int unsigned UNITS_PER_SIDE = PACKET_UNITS / SIDES;
  localparam int unsigned DELAY_SLOTS = 5;
  localparam int unsigned BQ_DEPTH = DELAY_SLOTS;
  localparam int unsigned MAX_NOP = 8;
  localparam int unsigned LAT_INT = 1;
  localparam int unsigned LAT_MUL = 4;
  localparam int unsigned LAT_FP = 4;
  localparam int unsigned LAT_LOAD = 5;
  localparam int unsigned TRACK_DEPTH = 5;
  localparam int unsigned NUM_IRQ = 12;

  // Canonical instruction fields
  localparam int unsigned F_SIDE = 1;
  localparam int unsigned F_UNIT_LO = 2;
  localparam int unsigned F_OP_LO = 4;
  localparam int unsigned F_X = 12;
  localparam int unsigned F_SRC1_LO = 13;
  localparam int unsigned F_SRC2_LO = 18;
  localparam int unsigned F_DST_LO = 23;
  localparam int unsigned F_Z = 28;
  localparam int unsigned F_CREG_LO = 29;

  // Header word
  localparam logic [3:0] HEADER_SIG = 4'b1110;

  typedef enum logic [1:0] {
    UNIT_L = 2'd0,
    UNIT_S = 2'd1,
    UNIT_M = 2'd2,
    UNIT_D = 2'd3
  } unit_e;

  // Packet slot index: side A then side B
  typedef enum logic [2:0] {
    SLOT_L1 = 3'd0,
    SLOT_S1 = 3'd1,
    SLOT_M1 = 3'd2,
    SLOT_D1 = 3'd3,
    SLOT_L2 = 3'd4,
    SLOT_S2 = 3'd5,
    SLOT_M2 = 3'd6,
    SLOT_D2 = 3'd7
  } slot_e;

  // Predicate register field
  typedef enum logic [2:0] {
    CREG_NONE = 3'd0,
    CREG_A0 = 3'd1,
    CREG_A1 = 3'd2,
    CREG_A2 = 3'd3,
    CREG_B0 = 3'd4,
    CREG_B1 = 3'd5,
    CREG_B2 = 3'd6,
    CREG_RSVD = 3'd7
  } creg_e;

  // .L and .S opcodes (op[2:0] stays below 5 so .S keeps its K and B formats)
  localparam logic [7:0] OP_NOP = 8'h00;
  localparam logic [7:0] OP_ADD = 8'h08;
  localparam logic [7:0] OP_ADDK = 8'h09;
  localparam logic [7:0] OP_SUB = 8'h0A;
  localparam logic [7:0] OP_SUBK = 8'h0B;
  localparam logic [7:0] OP_AND = 8'h10;
  localparam logic [7:0] OP_ANDK = 8'h11;
  localparam logic [7:0] OP_OR = 8'h12;
  localparam logic [7:0] OP_ORK = 8'h13;
  localparam logic [7:0] OP_ANDN = 8'h14;
  localparam logic [7:0] OP_XOR = 8'h18;
  localparam logic [7:0] OP_XORK = 8'h19;
  localparam logic [7:0] OP_SHL = 8'h20;
  localparam logic [7:0] OP_SHLK = 8'h21;
  localparam logic [7:0] OP_SHRA = 8'h22;
  localparam logic [7:0] OP_SHRAK = 8'h23;
  localparam logic [7:0] OP_SHRL = 8'h28;
  localparam logic [7:0] OP_SHRLK = 8'h29;
  localparam logic [7:0] OP_CMPEQ = 8'h30;
  localparam logic [7:0] OP_CMPEQK = 8'h31;
  localparam logic [7:0] OP_CMPGT = 8'h32;
  localparam logic [7:0] OP_CMPGTK = 8'h33;
  localparam logic [7:0] OP_CMPGTU = 8'h38;
  localparam logic [7:0] OP_CMPGTUK = 8'h39;
  localparam logic [7:0] OP_CMPLT = 8'h3A;
  localparam logic [7:0] OP_CMPLTK = 8'h3B;
  localparam logic [7:0] OP_CMPLTU = 8'h3C;
  localparam logic [7:0] OP_MIN = 8'h40;
  localparam logic [7:0] OP_MAX = 8'h41;
  localparam logic [7:0] OP_MINU = 8'h42;
  localparam logic [7:0] OP_MAXU = 8'h43;
  localparam logic [7:0] OP_MV = 8'h48;
  localparam logic [7:0] OP_MVD = 8'h49;
  localparam logic [7:0] OP_EXTU = 8'h50;
  localparam logic [7:0] OP_EXT = 8'h51;
  localparam logic [7:0] OP_SET = 8'h52;
  localparam logic [7:0] OP_CLR = 8'h53;

  // Lane operations: op[2:0] is the lane width code
  localparam logic [4:0] GRP_ADDV = 5'h0C;
  localparam logic [4:0] GRP_SUBV = 5'h0D;
  localparam logic [4:0] GRP_ABSADDV = 5'h0E;
  localparam logic [4:0] GRP_ABSDIFV = 5'h0F;
  localparam logic [4:0] GRP_MINV = 5'h10;
  localparam logic [4:0] GRP_MAXV = 5'h11;
  localparam logic [4:0] GRP_MINUV = 5'h12;
  localparam logic [4:0] GRP_MAXUV = 5'h13;
  localparam logic [4:0] GRP_CMPEQV = 5'h14;
  localparam logic [4:0] GRP_CMPGTV = 5'h15;
  localparam logic [4:0] GRP_CMPGTUV = 5'h16;
  localparam logic [4:0] GRP_SHLV = 5'h17;
  localparam logic [4:0] GRP_SHRAV = 5'h18;
  localparam logic [4:0] GRP_SHRLV = 5'h19;

  typedef enum logic [2:0] {
    LANE_8 = 3'd0,
    LANE_16 = 3'd1,
    LANE_32 = 3'd2
  } lane_e;

  // Pack and unpack
  localparam logic [7:0] OP_PACKL = 8'hD0;
  localparam logic [7:0] OP_PACKH = 8'hD1;
  localparam logic [7:0] OP_UNPKLU = 8'hD8;
  localparam logic [7:0] OP_UNPKHU = 8'hD9;
  localparam logic [7:0] OP_UNPKL = 8'hDA;
  localparam logic [7:0] OP_UNPKH = 8'hDB;
  localparam logic [7:0] OP_RSPACK = 8'hE0;
  localparam logic [7:0] OP_SPACK = 8'hE1;

  // Binary32 pipe of .L and .S
  localparam logic [7:0] OP_FADD2 = 8'hE8;
  localparam logic [7:0] OP_FSUB2 = 8'hE9;
  localparam logic [7:0] OP_INTSP = 8'hEA;
  localparam logic [7:0] OP_SPINT = 8'hEB;

  // .S only, register format
  localparam logic [7:0] OP_BREG = 8'hF0;
  localparam logic [7:0] OP_BIRP = 8'hF1;
  localparam logic [7:0] OP_BNRP = 8'hF2;
  localparam logic [7:0] OP_MVCTO = 8'hF3;
  localparam logic [7:0] OP_MVCFR = 8'hF4;

  // .S formats selected by op[2:0]
  localparam logic [2:0] SFMT_MVKH = 3'd5;
  localparam logic [2:0] SFMT_MVK = 3'd6;
  localparam logic [2:0] SFMT_BDISP = 3'd7;

  // .D arithmetic (op[7] = 0)
  localparam logic [7:0] OP_DADD = 8'h00;
  localparam logic [7:0] OP_DSUB = 8'h01;
  localparam logic [7:0] OP_DADDK = 8'h02;
  localparam logic [7:0] OP_DSUBK = 8'h03;
  localparam logic [7:0] OP_DMV = 8'h04;

  // .D memory access (op[7] = 1): op[6] store, op[5:3] type, op[2:0] mode
  typedef enum logic [2:0] {
    LD_B = 3'd0,
    LD_BU = 3'd1,
    LD_H = 3'd2,
    LD_HU = 3'd3,
    LD_W = 3'd4,
    LD_NW = 3'd5,
    LD_DW = 3'd6,
    LD_NDW = 3'd7
  } mem_type_e;

  typedef enum logic [2:0] {
    AM_OFS_REG = 3'd0,
    AM_PRE_REG = 3'd1,
    AM_POST_REG = 3'd2,
    AM_OFS_CST = 3'd4,
    AM_PRE_CST = 3'd5,
    AM_POST_CST = 3'd6
  } addr_mode_e;

  // .M opcodes
  localparam logic [7:0] OP_MPY4 = 8'h00;
  localparam logic [7:0] OP_MPYU4 = 8'h01;
  localparam logic [7:0] OP_MPYSU4 = 8'h02;
  localparam logic [7:0] OP_MPYR8 = 8'h08;
  localparam logic [7:0] OP_MPYUR8 = 8'h09;
  localparam logic [7:0] OP_MPYL8 = 8'h0A;
  localparam logic [7:0] OP_DOTP4 = 8'h10;
  localparam logic [7:0] OP_DOTP4A = 8'h11;
  localparam logic [7:0] OP_FIRS4 = 8'h18;
  localparam logic [7:0] OP_FIRS4A = 8'h19;
  localparam logic [7:0] OP_CMPY2 = 8'h20;
  localparam logic [7:0] OP_CMPYR4 = 8'h21;
  localparam logic [7:0] OP_CMPYR4C = 8'h22;
  localparam logic [7:0] OP_CMATMPY = 8'h28;
  localparam logic [7:0] OP_CMATMPYA = 8'h29;
  localparam logic [7:0] OP_CMATMPYR = 8'h2A;
  localparam logic [7:0] OP_MPY32L4 = 8'h30;
  localparam logic [7:0] OP_MPY32RH4 = 8'h31;
  localparam logic [7:0] OP_MPY32F2 = 8'h32;
  localparam logic [7:0] OP_MPY32UF2 = 8'h33;
  localparam logic [7:0] OP_FMPY4 = 8'h38;
  localparam logic [7:0] OP_FCMPY = 8'h39;

  // .M multiplier array
  localparam int unsigned M_TILES = 16;
  localparam int unsigned M_TILE_BITS = 17;
  localparam int unsigned M_PRODUCT_BITS = 2 * M_TILE_BITS;

  // Control registers
  typedef enum logic [4:0] {
    CR_CSR = 5'd0,
    CR_IER = 5'd1,
    CR_IFR = 5'd2,
    CR_ISR = 5'd3,
    CR_ICR = 5'd4,
    CR_VTB = 5'd5,
    CR_IRP = 5'd6,
    CR_NRP = 5'd7,
    CR_EFR = 5'd8,
    CR_LMR = 5'd9,
    CR_AMR = 5'd10,
    CR_FPCR = 5'd11,
    CR_IRQS = 5'd16,
    CR_IRQT0 = 5'd17,
    CR_IRQT1 = 5'd18,
    CR_IRQT2 = 5'd19,
    CR_IRQT3 = 5'd20,
    CR_IRQT4 = 5'd21,
    CR_NRQS = 5'd24,
    CR_NRQT0 = 5'd25,
    CR_NRQT1 = 5'd26,
    CR_NRQT2 = 5'd27,
    CR_NRQT3 = 5'd28,
    CR_NRQT4 = 5'd29
  } ctl_reg_e;

  // CSR bits
  localparam int unsigned CSR_GIE = 0;
  localparam int unsigned CSR_PGIE = 1;
  localparam int unsigned CSR_NMIE = 2;

  // LMR bits
  localparam int unsigned LMR_SAT = 0;
  localparam int unsigned LMR_SATF = 1;

  // AMR fields
  localparam int unsigned AMR_BK0_LO = 16;
  localparam int unsigned AMR_BK1_LO = 21;
  localparam int unsigned AMR_BK_W = 5;
  localparam int unsigned AMR_BITS = 26;

  typedef enum logic [1:0] {
    AMR_LINEAR = 2'd0,
    AMR_CIRC_BK0 = 2'd1,
    AMR_CIRC_BK1 = 2'd2,
    AMR_LINEAR_ALT = 2'd3
  } amr_mode_e;

  // FPCR fields, flags ordered {inexact, underflow, overflow, invalid}
  localparam int unsigned FPCR_RM_LO = 0;
  localparam int unsigned FPCR_RM_W = 2;
  localparam int unsigned FPCR_FLAGS_LO = 4;
  localparam int unsigned FP_FLAGS_W = 4;

  // FPCR rounding modes
  localparam logic [FPCR_RM_W-1:0] FPCR_RM_NEAREST = 2'd0;
  localparam logic [FPCR_RM_W-1:0] FPCR_RM_DOWN = 2'd2;
  localparam logic [FPCR_RM_W-1:0] FPCR_RM_UP = 2'd3;

  // Interrupt flag bit of NMI in IFR, ISR and ICR
  localparam int unsigned IFR_NMI = 1;

  // Exception causes (EFR bits)
  localparam int unsigned EFR_UNDEF = 0;
  localparam int unsigned EFR_UNIT = 1;
  localparam int unsigned EFR_XPATH = 2;
  localparam int unsigned EFR_COLL = 3;
  localparam int unsigned EFR_RET = 4;
  localparam int unsigned EFR_NEST = 30;
  localparam int unsigned EFR_IERR = 31;

  typedef enum logic [2:0] {
    CAUSE_NONE = 3'd0,
    CAUSE_UNDEF = 3'd1,
    CAUSE_UNIT = 3'd2,
    CAUSE_XPATH = 3'd3,
    CAUSE_COLL = 3'd4,
    CAUSE_RET = 3'd5
  } cause_e;

  // Vectors
  localparam int unsigned VEC_NMI = 1;
  localparam int unsigned VEC_EXC = 2;
  localparam int unsigned VEC_INT_FIRST = 4;

  // Branch queue entry kinds
  typedef enum logic [1:0] {
    BR_NORMAL = 2'd0,
    BR_IRP = 2'd1,
    BR_NRP = 2'd2
  } br_kind_e;

  // Register width codes
  typedef enum logic [1:0] {
    W32 = 2'd0,
    W64 = 2'd1,
    W128 = 2'd2
  } width_e;

  // Write port classes
  typedef enum logic [2:0] {
    WP_L = 3'd0,
    WP_S = 3'd1,
    WP_LF = 3'd2,
    WP_SF = 3'd3,
    WP_M = 3'd4,
    WP_D = 3'd5,
    WP_LD = 3'd6
  } wport_e;

  localparam int unsigned NUM_WPORTS = 7;

  typedef struct packed {
    logic en;
    logic [4:0] reg_num;
    width_e width;
    logic xpath;
  } rd_spec_t;

  typedef struct packed {
    logic en;
    logic [4:0] reg_num;
    width_e width;
    logic [2:0] lat;
  } wr_spec_t;

  typedef enum logic [2:0] {
    BRK_NONE = 3'd0,
    BRK_DISP = 3'd1,
    BRK_REG = 3'd2,
    BRK_IRP = 3'd3,
    BRK_NRP = 3'd4
  } branch_e;

  // One unit's share of an execute packet, routed in DP
  typedef struct packed {
    logic valid;
    logic [31:0] instr;
  } uop_t;

  // Execute packet as built by DP
  typedef struct packed {
    logic valid;
    logic [31:0] addr;
    logic [3:0] nop_count;
    cause_e cause;
    logic [SIDES-1:0][31:0] branch_target;
    uop_t [PACKET_UNITS-1:0] uop;
  } packet_t;

  // Decode of one unit slot, made in DC and registered into E1
  typedef struct packed {
    rd_spec_t rd1;
    rd_spec_t rd2;
    rd_spec_t rd3;
    wr_spec_t wr;
    wr_spec_t wr_base;
    logic src1_cst;
    logic [XLEN-1:0] cst;
    branch_e branch;
    logic mvc_to;
    logic mvc_from;
    logic [4:0] ctl_num;
    logic mem;
    logic store;
    mem_type_e mem_type;
    addr_mode_e mode;
    logic subtract;
    logic accumulates;
  } dec_t;

  // Branch queue entry
  typedef struct packed {
    logic valid;
    br_kind_e kind;
    logic [31:0] target;
  } bq_entry_t;

  // Registered result presented to a write port
  typedef struct packed {
    logic valid;
    logic [4:0] reg_num;
    width_e width;
    logic [127:0] data;
  } wres_t;

  function automatic logic ctl_reg_defined(input logic [4:0] num);
    case (num)
      CR_CSR, CR_IER, CR_IFR, CR_ISR, CR_ICR, CR_VTB, CR_IRP, CR_NRP, CR_EFR, CR_LMR,
      CR_AMR, CR_FPCR,
      CR_IRQS, CR_IRQT0, CR_IRQT1, CR_IRQT2, CR_IRQT3, CR_IRQT4,
      CR_NRQS, CR_NRQT0, CR_NRQT1, CR_NRQT2, CR_NRQT3, CR_NRQT4: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ctl_reg_writable(input logic [4:0] num);
    return ctl_reg_defined(num) && (num != CR_IFR);
  endfunction

  // Register and lane-op classification for .L and .S
  function automatic logic ls_is_lane_op(input logic [7:0] op);
    return (op[7:3] >= GRP_ADDV) && (op[7:3] <= GRP_SHRLV) && (op[2:0] <= 3'd2);
  endfunction

  function automatic logic ls_is_scalar_op(input logic [7:0] op);
    case (op)
      OP_ADD, OP_ADDK, OP_SUB, OP_SUBK, OP_AND, OP_ANDK, OP_OR, OP_ORK, OP_ANDN,
      OP_XOR, OP_XORK, OP_SHL, OP_SHLK, OP_SHRA, OP_SHRAK, OP_SHRL, OP_SHRLK,
      OP_CMPEQ, OP_CMPEQK, OP_CMPGT, OP_CMPGTK, OP_CMPGTU, OP_CMPGTUK,
      OP_CMPLT, OP_CMPLTK, OP_CMPLTU, OP_MIN, OP_MAX, OP_MINU, OP_MAXU, OP_MV,
      OP_EXTU, OP_EXT, OP_SET, OP_CLR: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ls_src1_is_cst(input logic [7:0] op);
    case (op)
      OP_ADDK, OP_SUBK, OP_ANDK, OP_ORK, OP_XORK, OP_SHLK, OP_SHRAK, OP_SHRLK,
      OP_CMPEQK, OP_CMPGTK, OP_CMPGTUK, OP_CMPLTK: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ls_is_pack_op(input logic [7:0] op);
    case (op)
      OP_MVD, OP_PACKL, OP_PACKH, OP_UNPKLU, OP_UNPKHU, OP_UNPKL, OP_UNPKH,
      OP_RSPACK, OP_SPACK: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ls_is_fp_op(input logic [7:0] op);
    return op == OP_FADD2 || op == OP_FSUB2 || op == OP_INTSP || op == OP_SPINT;
  endfunction

  function automatic rd_spec_t rd_reg(input logic [4:0] num, input width_e width,
                                      input logic xpath);
    rd_spec_t spec;
    spec.en = 1'b1;
    spec.reg_num = num;
    spec.width = width;
    spec.xpath = xpath;
    return spec;
  endfunction

  function automatic wr_spec_t wr_reg(input logic [4:0] num, input width_e width,
                                      input logic [2:0] lat);
    wr_spec_t spec;
    spec.en = 1'b1;
    spec.reg_num = num;
    spec.width = width;
    spec.lat = lat;
    return spec;
  endfunction

  // Only the low bits of the register number matter
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic reg_aligned(input logic [4:0] num, input width_e width);
    case (width)
      W64: return num[0] == 1'b0;
      W128: return num[1:0] == 2'b00;
      default: return 1'b1;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // .M binary32 forms
  function automatic logic m_is_fp(input logic [7:0] op);
    return op == OP_FMPY4 || op == OP_FCMPY;
  endfunction

  // .M forms that add their destination quad, read in E4
  function automatic logic m_accumulates(input logic [7:0] op);
    return op == OP_DOTP4A || op == OP_FIRS4A || op == OP_CMATMPYA;
  endfunction

  // Five-bit constant of the K forms, sign-extended
  function automatic logic [XLEN-1:0] cst5(input logic [4:0] field);
    return {{(XLEN - 5) {field[4]}}, field};
  endfunction

  // Decode of a .L or .S slot
  function automatic dec_t decode_ls(input logic [31:0] instr, input logic is_s);
    dec_t dec;
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic x;
    logic [15:0] cst16;

    op = instr[F_OP_LO+:8];
    dst = instr[F_DST_LO+:5];
    src2 = instr[F_SRC2_LO+:5];
    src1 = instr[F_SRC1_LO+:5];
    cst16 = instr[22:7];
    dec = '0;

    // The x bit exists only in the register format
    x = instr[F_X] && !(is_s && op[2:0] >= SFMT_MVKH);

    if (is_s && op[2:0] == SFMT_MVK) begin
      dec.wr = wr_reg(dst, W32, 3'(LAT_INT));
      dec.cst = {{16{cst16[15]}}, cst16};
    end else if (is_s && op[2:0] == SFMT_MVKH) begin
      dec.rd2 = rd_reg(dst, W32, 1'b0);
      dec.wr = wr_reg(dst, W32, 3'(LAT_INT));
      dec.cst = {cst16, 16'd0};
    end else if (is_s && op[2:0] == SFMT_BDISP) begin
      dec.branch = BRK_DISP;
    end else if (ls_is_scalar_op(op)) begin
      if (ls_src1_is_cst(op)) begin
        dec.src1_cst = 1'b1;
        dec.cst = cst5(src1);
      end else begin
        dec.rd1 = rd_reg(src1, W32, 1'b0);
      end
      dec.rd2 = rd_reg(src2, W32, x);
      dec.wr = wr_reg(dst, W32, 3'(LAT_INT));
    end else if (ls_is_lane_op(op)) begin
      if (op[7:3] == GRP_SHLV || op[7:3] == GRP_SHRAV || op[7:3] == GRP_SHRLV) begin
        dec.rd1 = rd_reg(src1, W32, 1'b0);
      end else begin
        dec.rd1 = rd_reg(src1, W64, 1'b0);
      end
      dec.rd2 = rd_reg(src2, W64, x);
      dec.wr = wr_reg(dst, W64, 3'(LAT_INT));
    end else if (ls_is_pack_op(op)) begin
      if (!(op == OP_MVD || op == OP_UNPKLU || op == OP_UNPKHU || op == OP_UNPKL ||
            op == OP_UNPKH)) begin
        dec.rd1 = rd_reg(src1, W64, 1'b0);
      end
      dec.rd2 = rd_reg(src2, W64, x);
      dec.wr = wr_reg(dst, W64, 3'(LAT_INT));
    end else if (op == OP_FADD2 || op == OP_FSUB2) begin
      dec.rd1 = rd_reg(src1, W64, 1'b0);
      dec.rd2 = rd_reg(src2, W64, x);
      dec.wr = wr_reg(dst, W64, 3'(LAT_FP));
    end else if (op == OP_INTSP || op == OP_SPINT) begin
      dec.rd2 = rd_reg(src2, W32, x);
      dec.wr = wr_reg(dst, W32, 3'(LAT_FP));
    end else if (is_s && op == OP_BREG) begin
      dec.branch = BRK_REG;
      dec.rd2 = rd_reg(src2, W32, x);
    end else if (is_s && op == OP_BIRP) begin
      dec.branch = BRK_IRP;
    end else if (is_s && op == OP_BNRP) begin
      dec.branch = BRK_NRP;
    end else if (is_s && op == OP_MVCTO) begin
      dec.mvc_to = 1'b1;
      dec.ctl_num = dst;
      dec.rd2 = rd_reg(src2, W32, x);
    end else if (is_s && op == OP_MVCFR) begin
      dec.mvc_from = 1'b1;
      dec.ctl_num = src2;
      dec.wr = wr_reg(dst, W32, 3'(LAT_INT));
    end
    return dec;
  endfunction

  // Decode of a .M slot
  function automatic dec_t decode_m(input logic [31:0] instr);
    dec_t dec;
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic known;
    width_e src1_width;
    width_e src2_width;
    width_e dst_width;

    op = instr[F_OP_LO+:8];
    dst = instr[F_DST_LO+:5];
    src2 = instr[F_SRC2_LO+:5];
    src1 = instr[F_SRC1_LO+:5];
    dec = '0;
    known = 1'b1;
    src1_width = W128;
    src2_width = W128;
    dst_width = W128;

    case (op)
      OP_MPY4, OP_MPYU4, OP_MPYSU4, OP_FIRS4, OP_FIRS4A, OP_CMPY2, OP_MPY32F2, OP_MPY32UF2,
      OP_FCMPY: begin
        src1_width = W64;
        src2_width = W64;
      end
      OP_MPYR8, OP_MPYUR8, OP_MPYL8, OP_DOTP4, OP_DOTP4A, OP_CMPYR4, OP_CMPYR4C, OP_MPY32L4,
      OP_MPY32RH4, OP_FMPY4: ;
      OP_CMATMPY, OP_CMATMPYA: src2_width = W64;
      OP_CMATMPYR: begin
        src2_width = W64;
        dst_width = W64;
      end
      default: known = 1'b0;
    endcase

    if (known) begin
      dec.rd1 = rd_reg(src1, src1_width, 1'b0);
      dec.rd2 = rd_reg(src2, src2_width, (src2_width == W64) && instr[F_X]);
      dec.wr = wr_reg(dst, dst_width, 3'(LAT_MUL));
      dec.accumulates = m_accumulates(op);
    end

    // The FIR window is the whole quad that holds the pair src2, too wide for the cross path
    if (op == OP_FIRS4 || op == OP_FIRS4A) begin
      dec.rd2 = rd_reg({src2[4:2], 2'b00}, W128, 1'b0);
    end
    return dec;
  endfunction

  // Decode of a .D slot
  function automatic dec_t decode_d(input logic [31:0] instr);
    dec_t dec;
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    width_e data_width;

    op = instr[F_OP_LO+:8];
    dst = instr[F_DST_LO+:5];
    src2 = instr[F_SRC2_LO+:5];
    src1 = instr[F_SRC1_LO+:5];
    dec = '0;
    dec.mem_type = mem_type_e'(op[5:3]);
    dec.mode = addr_mode_e'(op[2:0]);

    if (op[7]) begin
      dec.mem = 1'b1;
      dec.store = op[6];
      data_width = (dec.mem_type == LD_DW || dec.mem_type == LD_NDW) ? W64 : W32;
      if (op[2]) begin
        dec.src1_cst = 1'b1;
        dec.cst = cst5(src1);
      end else begin
        dec.rd1 = rd_reg(src1, W32, 1'b0);
      end
      dec.rd2 = rd_reg(src2, W32, 1'b0);
      if (dec.mode == AM_PRE_REG || dec.mode == AM_POST_REG || dec.mode == AM_PRE_CST ||
          dec.mode == AM_POST_CST) begin
        dec.wr_base = wr_reg(src2, W32, 3'(LAT_INT));
      end
      if (op[6]) begin
        dec.rd3 = rd_reg(dst, data_width, instr[F_X]);
      end else begin
        dec.wr = wr_reg(dst, data_width, 3'(LAT_LOAD));
      end
    end else begin
      case (op)
        OP_DADD, OP_DSUB: dec.rd1 = rd_reg(src1, W32, 1'b0);
        OP_DADDK, OP_DSUBK: begin
          dec.src1_cst = 1'b1;
          dec.cst = cst5(src1);
        end
        default: ;
      endcase
      dec.subtract = (op == OP_DSUB) || (op == OP_DSUBK);
      dec.rd2 = rd_reg(src2, W32, 1'b0);
      dec.wr = wr_reg(dst, W32, 3'(LAT_INT));
    end
    return dec;
  endfunction

  // Compact instruction opcodes (bits [15:12])
  localparam logic [3:0] COP_ADD = 4'h0;
  localparam logic [3:0] COP_SUB = 4'h1;
  localparam logic [3:0] COP_MV = 4'h2;
  localparam logic [3:0] COP_ADDK = 4'h3;
  localparam logic [3:0] COP_MVK = 4'h4;
  localparam logic [3:0] COP_LDW = 4'h5;
  localparam logic [3:0] COP_STW = 4'h6;
  localparam logic [3:0] COP_LDDW = 4'h7;
  localparam logic [3:0] COP_STDW = 4'h8;
  localparam logic [3:0] COP_LDWINC = 4'h9;
  localparam logic [3:0] COP_STWINC = 4'hA;
  localparam logic [3:0] COP_DADDK = 4'hB;
  localparam logic [3:0] COP_B = 4'hC;
  localparam logic [3:0] COP_NOP = 4'hD;

  // Header mode field
  typedef struct packed {
    logic [3:0] sig;
    logic [6:0] layout;
    logic [13:0] pbits;
    logic [2:0] bcreg;
    logic bz;
    logic hibank;
    logic [1:0] rsvd;
  } header_t;

  function automatic logic [31:0] canon(input logic [2:0] creg, input logic z,
                                        input logic [4:0] dst, input logic [4:0] src2,
                                        input logic [4:0] src1, input logic x,
                                        input logic [7:0] op, input unit_e unit,
                                        input logic side);
    return {creg, z, dst, src2, src1, x, op, unit, side, 1'b0};
  endfunction

  // Expansion of one compact instruction; p-bit cleared, the slot carries its own. Only the
  // mode bits of the header are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [31:0] expand_compact(input logic [15:0] c, input header_t hdr);
    logic [31:0] word;
    logic [4:0] ra;
    logic [4:0] rb;
    logic side;
    unit_e ls_unit;
    logic [15:0] cst16;
    logic [20:0] disp21;

    side = c[11];
    ra = {hdr.hibank, c[10:7]};
    rb = {hdr.hibank, c[6:3]};
    ls_unit = c[2] ? UNIT_S : UNIT_L;
    // Reserved header mode bits or an unknown form expand to a reserved predicate
    word = {3'b111, 29'd0};

    case (c[15:12])
      COP_ADD: word = canon(3'd0, 1'b0, ra, ra, rb, 1'b0, OP_ADD, ls_unit, side);
      COP_SUB: word = canon(3'd0, 1'b0, ra, ra, rb, 1'b0, OP_SUB, ls_unit, side);
      COP_MV: word = canon(3'd0, 1'b0, ra, rb, 5'd0, 1'b0, OP_MV, ls_unit, side);
      COP_ADDK: word = canon(3'd0, 1'b0, ra, ra, c[6:2], 1'b0, OP_ADDK,
                             c[1] ? UNIT_S : UNIT_L, side);
      COP_MVK: begin
        cst16 = {{9{c[6]}}, c[6:0]};
        word = {3'd0, 1'b0, ra, cst16, SFMT_MVK, UNIT_S, side, 1'b0};
      end
      COP_LDW: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                            {2'b10, LD_W, AM_OFS_CST}, UNIT_D, side);
      COP_STW: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                            {2'b11, LD_W, AM_OFS_CST}, UNIT_D, side);
      COP_LDDW: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                             {2'b10, LD_DW, AM_OFS_CST}, UNIT_D, side);
      COP_STDW: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                             {2'b11, LD_DW, AM_OFS_CST}, UNIT_D, side);
      COP_LDWINC: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                               {2'b10, LD_W, AM_POST_CST}, UNIT_D, side);
      COP_STWINC: word = canon(3'd0, 1'b0, ra, rb, {2'b00, c[2:0]}, 1'b0,
                               {2'b11, LD_W, AM_POST_CST}, UNIT_D, side);
      COP_DADDK: word = canon(3'd0, 1'b0, ra, ra, c[6:2], 1'b0, OP_DADDK, UNIT_D, side);
      COP_B: begin
        disp21 = {{10{c[10]}}, c[10:0]};
        word = {hdr.bcreg, hdr.bz, disp21, SFMT_BDISP, UNIT_S, side, 1'b0};
      end
      COP_NOP: begin
        if (c[11:3] == '0) word = canon(3'd0, 1'b0, 5'd0, 5'd0, {1'b0, 1'b0, c[2:0]} + 5'd1,
                                        1'b0, OP_NOP, UNIT_L, 1'b0);
      end
      default: ;
    endcase

    if (hdr.rsvd != 2'b00) word = {3'b111, 29'd0};
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Expanded slot: the canonical word with the slot's p-bit in bit 0
  typedef struct packed {
    logic [31:0] instr;
    logic [3:0] offset;
  } slot_t;

  // Expanded fetch packet
  typedef struct packed {
    logic valid;
    logic [31:5] addr;
    logic [3:0] count;
    slot_t [MAX_SLOTS-1:0] slot;
  } xpkt_t;

  // Slot of a header whose layout marks no compact word
  localparam logic [31:0] UNDEF_SLOT = {CREG_RSVD, 28'd0, 1'b1};

  // What DP needs of one slot to route and check it
  typedef struct packed {
    logic pbit;
    logic is_nop;
    logic [3:0] nop_count;
    logic side;
    unit_e unit;
    logic xpath;
    logic disp_branch;
    logic [31:0] disp;
    logic undef;
  } route_t;

  // Register alignment of an operand of the given width
  function automatic logic misaligned(input logic [4:0] num, input width_e width);
    return !reg_aligned(num, width);
  endfunction

  // The unit checks below read only their own fields of the word
  // verilator lint_off UNUSEDSIGNAL

  // Undefined encodings of the .L and .S units
  function automatic logic ls_undefined(input logic [31:0] instr, input logic x);
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic is_s;

    op = instr[F_OP_LO+:8];
    dst = instr[F_DST_LO+:5];
    src2 = instr[F_SRC2_LO+:5];
    src1 = instr[F_SRC1_LO+:5];
    is_s = unit_e'(instr[F_UNIT_LO+:2]) == UNIT_S;

    // Constant and displacement formats of .S
    if (is_s && op[2:0] >= SFMT_MVKH) return 1'b0;

    if (!is_s && op == OP_NOP) begin
      return instr[16:13] == 4'd0 || instr[16:13] > 4'(MAX_NOP) || instr[31:17] != '0 ||
          instr[12:4] != '0 || instr[F_SIDE];
    end

    if (ls_is_scalar_op(op)) return 1'b0;

    if (ls_is_lane_op(op)) begin
      if (op[7:3] != GRP_SHLV && op[7:3] != GRP_SHRAV && op[7:3] != GRP_SHRLV &&
          misaligned(src1, W64)) begin
        return 1'b1;
      end
      return misaligned(src2, W64) || misaligned(dst, W64);
    end

    if (ls_is_pack_op(op)) begin
      if (op == OP_MVD || op == OP_UNPKLU || op == OP_UNPKHU || op == OP_UNPKL ||
          op == OP_UNPKH) begin
        if (src1 != '0) return 1'b1;
      end else if (misaligned(src1, W64)) begin
        return 1'b1;
      end
      return misaligned(src2, W64) || misaligned(dst, W64);
    end

    if (op == OP_FADD2 || op == OP_FSUB2) begin
      return misaligned(src1, W64) || misaligned(src2, W64) || misaligned(dst, W64);
    end
    if (op == OP_INTSP || op == OP_SPINT) return src1 != '0;

    if (is_s && op == OP_BREG) return dst != '0 || src1 != '0;
    if (is_s && (op == OP_BIRP || op == OP_BNRP)) return dst != '0 || src1 != '0 || src2 != '0 || x;
    if (is_s && op == OP_MVCTO) return !ctl_reg_writable(dst) || src1 != '0;
    if (is_s && op == OP_MVCFR) return !ctl_reg_defined(src2) || src1 != '0 || x;
    return 1'b1;
  endfunction

  // Undefined encodings of the .D unit
  function automatic logic d_undefined(input logic [31:0] instr, input logic x);
    logic [7:0] op;
    mem_type_e mtype;
    logic [4:0] dst;

    op = instr[F_OP_LO+:8];
    dst = instr[F_DST_LO+:5];
    mtype = mem_type_e'(op[5:3]);

    if (op[7]) begin
      if (op[2:0] == 3'd3 || op[2:0] == 3'd7) return 1'b1;
      if (op[6] && (mtype == LD_BU || mtype == LD_HU)) return 1'b1;
      if (!op[6] && x) return 1'b1;
      return (mtype == LD_DW || mtype == LD_NDW) && misaligned(dst, W64);
    end

    case (op)
      OP_DADD, OP_DSUB, OP_DADDK, OP_DSUBK: return x;
      OP_DMV: return x || instr[F_SRC1_LO+:5] != '0;
      default: return 1'b1;
    endcase
  endfunction

  // Undefined encodings of the .M unit
  function automatic logic m_undefined(input logic [31:0] instr, input logic x);
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    width_e src1_width;
    width_e src2_width;
    width_e dst_width;

    dst = instr[F_DST_LO+:5];
    src2 = instr[F_SRC2_LO+:5];
    src1 = instr[F_SRC1_LO+:5];
    src1_width = W128;
    src2_width = W128;
    dst_width = W128;

    case (instr[F_OP_LO+:8])
      OP_MPY4, OP_MPYU4, OP_MPYSU4, OP_CMPY2, OP_MPY32F2, OP_MPY32UF2, OP_FCMPY: begin
        src1_width = W64;
        src2_width = W64;
      end
      // The FIR window is the whole quad that holds the even pair src2
      OP_FIRS4, OP_FIRS4A: return misaligned(src1, W64) || src2[0] || x || misaligned(dst, W128);
      OP_MPYR8, OP_MPYUR8, OP_MPYL8, OP_DOTP4, OP_DOTP4A, OP_CMPYR4, OP_CMPYR4C, OP_MPY32L4,
      OP_MPY32RH4, OP_FMPY4: ;
      OP_CMATMPY, OP_CMATMPYA: src2_width = W64;
      OP_CMATMPYR: begin
        src2_width = W64;
        dst_width = W64;
      end
      default: return 1'b1;
    endcase

    // Only a 64-bit src2 fits the cross path
    if (x && src2_width != W64) return 1'b1;
    return misaligned(src1, src1_width) || misaligned(src2, src2_width) ||
        misaligned(dst, dst_width);
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Slot address plus a 22-bit signed displacement, in carry-selected pieces
  // Synthesis maps any sum to a ripple adder, too slow behind DP's window read, so the 17 middle
  // bits are added for both carries and the ten upper bits only step by one.
  function automatic logic [31:0] add_displacement(input logic [31:0] base,
                                                   input logic [21:0] disp);
    logic [5:0] low;
    logic [17:0] middle_plain;
    logic [17:0] middle_carried;
    logic [17:0] middle;
    logic [9:0] high;
    low = {1'b0, base[4:0]} + {1'b0, disp[4:0]};
    middle_plain = {1'b0, base[21:5]} + {1'b0, disp[21:5]};
    middle_carried = {1'b0, base[21:5]} + {1'b0, disp[21:5]} + 18'd1;
    middle = low[5] ? middle_carried : middle_plain;
    case ({middle[17], disp[21]})
      2'b10: high = base[31:22] + 1'b1;
      2'b01: high = base[31:22] - 1'b1;
      default: high = base[31:22];
    endcase
    return {high, middle[16:0], low[4:0]};
  endfunction

  // Routing decode of one canonical word
  function automatic route_t route_decode(input logic [31:0] instr);
    route_t route;
    logic [2:0] creg;
    logic [7:0] op;

    creg = instr[F_CREG_LO+:3];
    op = instr[F_OP_LO+:8];

    route = '0;
    route.pbit = instr[0];
    route.side = instr[F_SIDE];
    route.unit = unit_e'(instr[F_UNIT_LO+:2]);
    route.is_nop = route.unit == UNIT_L && op == OP_NOP;
    route.nop_count = instr[16:13];
    route.disp_branch = route.unit == UNIT_S && op[2:0] == SFMT_BDISP;
    route.disp = {{10{instr[27]}}, instr[27:7], 1'b0};

    // The x bit exists only in the register formats
    route.xpath = instr[F_X] && !(route.unit == UNIT_S && op[2:0] >= SFMT_MVKH);

    case (route.unit)
      UNIT_L, UNIT_S: route.undef = ls_undefined(instr, route.xpath);
      UNIT_D: route.undef = d_undefined(instr, route.xpath);
      default: route.undef = m_undefined(instr, route.xpath);
    endcase
    if (creg == CREG_RSVD || (creg == CREG_NONE && instr[F_Z])) route.undef = 1'b1;
    return route;
  endfunction

  // Offset shift of a .D access, the log of its size in bytes
  function automatic logic [1:0] mem_scale(input mem_type_e mem_type);
    logic [1:0] scale;
    case (mem_type)
      LD_B, LD_BU: scale = 2'd0;
      LD_H, LD_HU: scale = 2'd1;
      LD_W, LD_NW: scale = 2'd2;
      default: scale = 2'd3;
    endcase
    return scale;
  endfunction

  // Result words carried by each write port
  function automatic int unsigned wport_words(input wport_e port);
    case (port)
      WP_M: return 4;
      WP_D: return 1;
      default: return 2;
    endcase
  endfunction

  // A result to res_num of this width holds register num in data word word
  function automatic logic wres_holds(input logic [4:0] res_num, input width_e width,
                                      input logic [4:0] num, input logic [1:0] word);
    case (width)
      W32: return (res_num == num) && (word == 2'd0);
      W64: return (res_num[4:1] == num[4:1]) && (word == {1'b0, num[0]});
      W128: return (res_num[4:2] == num[4:2]) && (word == num[1:0]);
      default: return 1'b0;
    endcase
  endfunction

  // Binary32 rounding increment from the kept LSB, the guard bit and the bits below it
  function automatic logic round_up(input logic [FPCR_RM_W-1:0] mode, input logic negative,
                                    input logic odd, input logic half, input logic below);
    case (mode)
      FPCR_RM_NEAREST: return half && (below || odd);
      FPCR_RM_DOWN: return negative && (half || below);
      FPCR_RM_UP: return !negative && (half || below);
      default: return 1'b0;
    endcase
  endfunction

  // Add one with a prefix tree of carries, so that the rounding add takes five gate levels
  // instead of a ripple through the whole field
  function automatic logic [30:0] plus_one(input logic [30:0] value);
    logic [30:0] ones;
    ones = value;
    for (int span = 1; span < 31; span = 2 * span) begin
      for (int bit_index = 30; bit_index >= span; bit_index--) begin
        ones[bit_index] = ones[bit_index] & ones[bit_index-span];
      end
    end
    return value ^ {ones[29:0], 1'b1};
  endfunction

endpackage
