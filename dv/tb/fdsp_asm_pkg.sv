// Instruction encoder and program builder

package fdsp_asm_pkg;

  typedef bit [31:0] word_t;
  typedef bit [15:0] half_t;

  // Unit selectors
  localparam int U_L1 = 0;
  localparam int U_S1 = 1;
  localparam int U_M1 = 2;
  localparam int U_D1 = 3;
  localparam int U_L2 = 4;
  localparam int U_S2 = 5;
  localparam int U_M2 = 6;
  localparam int U_D2 = 7;

  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;

  // Predicates as {creg, z}
  localparam int C_NONE = 'h0;
  localparam int C_A0 = 'h2;
  localparam int C_NA0 = 'h3;
  localparam int C_A1 = 'h4;
  localparam int C_NA1 = 'h5;
  localparam int C_A2 = 'h6;
  localparam int C_NA2 = 'h7;
  localparam int C_B0 = 'h8;
  localparam int C_NB0 = 'h9;
  localparam int C_B1 = 'hA;
  localparam int C_NB1 = 'hB;
  localparam int C_B2 = 'hC;
  localparam int C_NB2 = 'hD;

  // Scalar .L and .S opcodes
  localparam int OPC_ADD = 'h08;
  localparam int OPC_ADDK = 'h09;
  localparam int OPC_SUB = 'h0A;
  localparam int OPC_SUBK = 'h0B;
  localparam int OPC_AND = 'h10;
  localparam int OPC_ANDK = 'h11;
  localparam int OPC_OR = 'h12;
  localparam int OPC_ORK = 'h13;
  localparam int OPC_ANDN = 'h14;
  localparam int OPC_XOR = 'h18;
  localparam int OPC_XORK = 'h19;
  localparam int OPC_SHL = 'h20;
  localparam int OPC_SHLK = 'h21;
  localparam int OPC_SHRA = 'h22;
  localparam int OPC_SHRAK = 'h23;
  localparam int OPC_SHRL = 'h28;
  localparam int OPC_SHRLK = 'h29;
  localparam int OPC_CMPEQ = 'h30;
  localparam int OPC_CMPEQK = 'h31;
  localparam int OPC_CMPGT = 'h32;
  localparam int OPC_CMPGTK = 'h33;
  localparam int OPC_CMPGTU = 'h38;
  localparam int OPC_CMPGTUK = 'h39;
  localparam int OPC_CMPLT = 'h3A;
  localparam int OPC_CMPLTK = 'h3B;
  localparam int OPC_CMPLTU = 'h3C;
  localparam int OPC_MIN = 'h40;
  localparam int OPC_MAX = 'h41;
  localparam int OPC_MINU = 'h42;
  localparam int OPC_MAXU = 'h43;
  localparam int OPC_MV = 'h48;
  localparam int OPC_EXTU = 'h50;
  localparam int OPC_EXT = 'h51;
  localparam int OPC_SET = 'h52;
  localparam int OPC_CLR = 'h53;

  // Lane opcode bases, width added by lane()
  localparam int OPC_ADDV = 'h60;
  localparam int OPC_SUBV = 'h68;
  localparam int OPC_ABSADDV = 'h70;
  localparam int OPC_ABSDIFV = 'h78;
  localparam int OPC_MINV = 'h80;
  localparam int OPC_MAXV = 'h88;
  localparam int OPC_MINUV = 'h90;
  localparam int OPC_MAXUV = 'h98;
  localparam int OPC_CMPEQV = 'hA0;
  localparam int OPC_CMPGTV = 'hA8;
  localparam int OPC_CMPGTUV = 'hB0;
  localparam int OPC_SHLV = 'hB8;
  localparam int OPC_SHRAV = 'hC0;
  localparam int OPC_SHRLV = 'hC8;

  // Pack opcodes
  localparam int OPC_MVD = 'h49;
  localparam int OPC_PACKL = 'hD0;
  localparam int OPC_PACKH = 'hD1;
  localparam int OPC_UNPKLU = 'hD8;
  localparam int OPC_UNPKHU = 'hD9;
  localparam int OPC_UNPKL = 'hDA;
  localparam int OPC_UNPKH = 'hDB;
  localparam int OPC_RSPACK = 'hE0;
  localparam int OPC_SPACK = 'hE1;

  // Integer .M opcodes
  localparam int OPC_MPY4 = 'h00;
  localparam int OPC_MPYU4 = 'h01;
  localparam int OPC_MPYSU4 = 'h02;
  localparam int OPC_MPYR8 = 'h08;
  localparam int OPC_MPYUR8 = 'h09;
  localparam int OPC_MPYL8 = 'h0A;
  localparam int OPC_DOTP4 = 'h10;
  localparam int OPC_DOTP4A = 'h11;
  localparam int OPC_FIRS4 = 'h18;
  localparam int OPC_FIRS4A = 'h19;
  localparam int OPC_CMPY2 = 'h20;
  localparam int OPC_CMPYR4 = 'h21;
  localparam int OPC_CMPYR4C = 'h22;
  localparam int OPC_CMATMPY = 'h28;
  localparam int OPC_CMATMPYA = 'h29;
  localparam int OPC_CMATMPYR = 'h2A;
  localparam int OPC_MPY32L4 = 'h30;
  localparam int OPC_MPY32RH4 = 'h31;
  localparam int OPC_MPY32F2 = 'h32;
  localparam int OPC_MPY32UF2 = 'h33;

  // Binary32 opcodes of .L and .S, then .M
  localparam int OPC_FADD2 = 'hE8;
  localparam int OPC_FSUB2 = 'hE9;
  localparam int OPC_INTSP = 'hEA;
  localparam int OPC_SPINT = 'hEB;
  localparam int OPC_FMPY4 = 'h38;
  localparam int OPC_FCMPY = 'h39;

  // .S register-format control opcodes
  localparam int OPC_BREG = 'hF0;
  localparam int OPC_BIRP = 'hF1;
  localparam int OPC_BNRP = 'hF2;
  localparam int OPC_MVCTO = 'hF3;
  localparam int OPC_MVCFROM = 'hF4;

  // .S formats in op bits 2:0
  localparam int FMT_MVKH = 5;
  localparam int FMT_MVK = 6;
  localparam int FMT_BDISP = 7;

  // .D arithmetic opcodes
  localparam int OPC_DADD = 'h00;
  localparam int OPC_DSUB = 'h01;
  localparam int OPC_DADDK = 'h02;
  localparam int OPC_DSUBK = 'h03;
  localparam int OPC_DMV = 'h04;

  // Load and store types
  localparam int LS_B = 0;
  localparam int LS_BU = 1;
  localparam int LS_H = 2;
  localparam int LS_HU = 3;
  localparam int LS_W = 4;
  localparam int LS_NW = 5;
  localparam int LS_DW = 6;
  localparam int LS_NDW = 7;

  // Addressing modes
  localparam int AM_REG = 0;
  localparam int AM_REG_PRE = 1;
  localparam int AM_REG_POST = 2;
  localparam int AM_CST = 4;
  localparam int AM_CST_PRE = 5;
  localparam int AM_CST_POST = 6;

  // Control register numbers
  localparam int CTL_CSR = 0;
  localparam int CTL_IER = 1;
  localparam int CTL_IFR = 2;
  localparam int CTL_ISR = 3;
  localparam int CTL_ICR = 4;
  localparam int CTL_VTB = 5;
  localparam int CTL_IRP = 6;
  localparam int CTL_NRP = 7;
  localparam int CTL_EFR = 8;
  localparam int CTL_LMR = 9;
  localparam int CTL_AMR = 10;
  localparam int CTL_FPCR = 11;
  localparam int CTL_IRQS = 16;
  localparam int CTL_IRQT0 = 17;
  localparam int CTL_NRQS = 24;
  localparam int CTL_NRQT0 = 25;

  // Compact forms
  localparam int CF_ADD = 0;
  localparam int CF_SUB = 1;
  localparam int CF_MV = 2;
  localparam int CF_ADDK = 3;
  localparam int CF_MVK = 4;
  localparam int CF_LDW = 5;
  localparam int CF_STW = 6;
  localparam int CF_LDDW = 7;
  localparam int CF_STDW = 8;
  localparam int CF_LDW_POST = 9;
  localparam int CF_STW_POST = 10;
  localparam int CF_DADDK = 11;
  localparam int CF_B = 12;
  localparam int CF_NOP = 13;

  // Marks an unused argument of fdsp_prog::pkt
  localparam word_t NO_INSTR = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Register format
  //   raw(cond, dst, src2, src1, x, op, unit, side): every field given
  //   rr(op, u, src1, src2, dst, x, cond): register form on unit selector u
  //   rk(op, u, cst5, src2, dst, x, cond): K form, cst5 from -16 to 15
  //   lane(op_base, bits, u, src1, src2, dst, x, cond): bits 8, 16 or 32
  // Register numbers are 0 to 31 within a file. The unit decides the side, and
  // x = 1 reads src2 (or store data) from the other file.
  // ---------------------------------------------------------------------------

  function automatic word_t raw(int cond, int dst, int src2, int src1, bit x, int op, int unit,
                                int side);
    word_t w;
    w[31:28] = cond[3:0];
    w[27:23] = dst[4:0];
    w[22:18] = src2[4:0];
    w[17:13] = src1[4:0];
    w[12] = x;
    w[11:4] = op[7:0];
    w[3:2] = unit[1:0];
    w[1] = side[0];
    w[0] = 1'b0;
    return w;
  endfunction

  function automatic word_t rr(int op, int u, int src1, int src2, int dst, bit x = 0,
                               int cond = C_NONE);
    return raw(cond, dst, src2, src1, x, op, u % 4, u / 4);
  endfunction

  function automatic word_t rk(int op, int u, int cst5, int src2, int dst, bit x = 0,
                               int cond = C_NONE);
    return raw(cond, dst, src2, cst5 & 31, x, op, u % 4, u / 4);
  endfunction

  function automatic word_t lane(int op_base, int bits, int u, int src1, int src2, int dst,
                                 bit x = 0, int cond = C_NONE);
    int code;
    code = (bits == 8) ? 0 : (bits == 16) ? 1 : 2;
    return raw(cond, dst, src2, src1, x, op_base + code, u % 4, u / 4);
  endfunction

  // ---------------------------------------------------------------------------
  // Integer .M instructions, one encoder each, named after the mnemonic
  //   mpy4(u, src1, src2, dst, x, cond) and so on: register numbers of the
  //   first register of each pair or quad; for FIRS4 and FIRS4A src2 names
  //   the pair of the window quad that holds x0 to x3
  // ---------------------------------------------------------------------------

  function automatic word_t mpy4(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_MPY4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpyu4(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_MPYU4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpysu4(int u, int src1, int src2, int dst, bit x = 0,
                                   int cond = C_NONE);
    return rr(OPC_MPYSU4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpyr8(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_MPYR8, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpyur8(int u, int src1, int src2, int dst, bit x = 0,
                                   int cond = C_NONE);
    return rr(OPC_MPYUR8, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpyl8(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_MPYL8, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t dotp4(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_DOTP4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t dotp4a(int u, int src1, int src2, int dst, bit x = 0,
                                   int cond = C_NONE);
    return rr(OPC_DOTP4A, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t firs4(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_FIRS4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t firs4a(int u, int src1, int src2, int dst, bit x = 0,
                                   int cond = C_NONE);
    return rr(OPC_FIRS4A, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmpy2(int u, int src1, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_CMPY2, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmpyr4(int u, int src1, int src2, int dst, bit x = 0,
                                   int cond = C_NONE);
    return rr(OPC_CMPYR4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmpyr4c(int u, int src1, int src2, int dst, bit x = 0,
                                    int cond = C_NONE);
    return rr(OPC_CMPYR4C, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmatmpy(int u, int src1, int src2, int dst, bit x = 0,
                                    int cond = C_NONE);
    return rr(OPC_CMATMPY, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmatmpya(int u, int src1, int src2, int dst, bit x = 0,
                                     int cond = C_NONE);
    return rr(OPC_CMATMPYA, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t cmatmpyr(int u, int src1, int src2, int dst, bit x = 0,
                                     int cond = C_NONE);
    return rr(OPC_CMATMPYR, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpy32l4(int u, int src1, int src2, int dst, bit x = 0,
                                    int cond = C_NONE);
    return rr(OPC_MPY32L4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpy32rh4(int u, int src1, int src2, int dst, bit x = 0,
                                     int cond = C_NONE);
    return rr(OPC_MPY32RH4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpy32f2(int u, int src1, int src2, int dst, bit x = 0,
                                    int cond = C_NONE);
    return rr(OPC_MPY32F2, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t mpy32uf2(int u, int src1, int src2, int dst, bit x = 0,
                                     int cond = C_NONE);
    return rr(OPC_MPY32UF2, u, src1, src2, dst, x, cond);
  endfunction

  // ---------------------------------------------------------------------------
  // Binary32
  //   fadd2/fsub2(u, src1, src2, dst, x, cond): pairs on .L or .S
  //   intsp/spint(u, src2, dst, x, cond): single registers on .L or .S
  //   fmpy4/fcmpy(u, src1, src2, dst, x, cond): .M, quad result
  // ---------------------------------------------------------------------------

  function automatic word_t fadd2(int u, int src1, int src2, int dst, bit x = 0,
                                  int cond = C_NONE);
    return rr(OPC_FADD2, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t fsub2(int u, int src1, int src2, int dst, bit x = 0,
                                  int cond = C_NONE);
    return rr(OPC_FSUB2, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t intsp(int u, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_INTSP, u, 0, src2, dst, x, cond);
  endfunction

  function automatic word_t spint(int u, int src2, int dst, bit x = 0, int cond = C_NONE);
    return rr(OPC_SPINT, u, 0, src2, dst, x, cond);
  endfunction

  function automatic word_t fmpy4(int u, int src1, int src2, int dst, bit x = 0,
                                  int cond = C_NONE);
    return rr(OPC_FMPY4, u, src1, src2, dst, x, cond);
  endfunction

  function automatic word_t fcmpy(int u, int src1, int src2, int dst, bit x = 0,
                                  int cond = C_NONE);
    return rr(OPC_FCMPY, u, src1, src2, dst, x, cond);
  endfunction

  // ---------------------------------------------------------------------------
  // Constants, branches and control moves (.S)
  //   mvk(u, cst16, dst, cond), mvkh(u, cst16, dst, cond)
  //   bdisp(u, disp21, cond): displacement in halfwords
  //   breg(u, src2, x, cond), birp(u, cond), bnrp(u, cond)
  //   mvc_to(u, ctl, src2, x, cond), mvc_from(u, ctl, dst, cond)
  // ---------------------------------------------------------------------------

  function automatic word_t cst_format(int fmt, int u, int cst16, int dst, int cond);
    word_t w;
    w[31:28] = cond[3:0];
    w[27:23] = dst[4:0];
    w[22:7] = cst16[15:0];
    w[6:4] = fmt[2:0];
    w[3:2] = u % 4;
    w[1] = (u / 4) != 0;
    w[0] = 1'b0;
    return w;
  endfunction

  function automatic word_t mvk(int u, int cst16, int dst, int cond = C_NONE);
    return cst_format(FMT_MVK, u, cst16, dst, cond);
  endfunction

  function automatic word_t mvkh(int u, int cst16, int dst, int cond = C_NONE);
    return cst_format(FMT_MVKH, u, cst16, dst, cond);
  endfunction

  function automatic word_t bdisp(int u, int disp21, int cond = C_NONE);
    word_t w;
    w[31:28] = cond[3:0];
    w[27:7] = disp21[20:0];
    w[6:4] = FMT_BDISP;
    w[3:2] = u % 4;
    w[1] = (u / 4) != 0;
    w[0] = 1'b0;
    return w;
  endfunction

  function automatic word_t breg(int u, int src2, bit x = 0, int cond = C_NONE);
    return rr(OPC_BREG, u, 0, src2, 0, x, cond);
  endfunction

  function automatic word_t birp(int u, int cond = C_NONE);
    return rr(OPC_BIRP, u, 0, 0, 0, 0, cond);
  endfunction

  function automatic word_t bnrp(int u, int cond = C_NONE);
    return rr(OPC_BNRP, u, 0, 0, 0, 0, cond);
  endfunction

  function automatic word_t mvc_to(int u, int ctl, int src2, bit x = 0, int cond = C_NONE);
    return rr(OPC_MVCTO, u, 0, src2, ctl, x, cond);
  endfunction

  function automatic word_t mvc_from(int u, int ctl, int dst, int cond = C_NONE);
    return rr(OPC_MVCFROM, u, 0, ctl, dst, 0, cond);
  endfunction

  // ---------------------------------------------------------------------------
  // .D loads, stores and NOP
  //   ld(type, mode, u, offset, base, dst, cond): offset is a register number
  //     for AM_REG*, a constant from -16 to 15 for AM_CST*
  //   st(type, mode, u, offset, base, data, x, cond)
  //   .D arithmetic uses rr() and rk() with OPC_D*
  //   nop(n), n from 1 to 8
  // ---------------------------------------------------------------------------

  function automatic word_t ld(int typ, int mode, int u, int offset, int base, int dst,
                               int cond = C_NONE);
    return raw(cond, dst, base, offset & 31, 0, 'h80 | (typ << 3) | mode, u % 4, u / 4);
  endfunction

  function automatic word_t st(int typ, int mode, int u, int offset, int base, int data, bit x = 0,
                               int cond = C_NONE);
    return raw(cond, data, base, offset & 31, x, 'hC0 | (typ << 3) | mode, u % 4, u / 4);
  endfunction

  function automatic word_t nop(int n);
    return raw(C_NONE, 0, 0, n, 0, 'h00, 0, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Compact instructions and headers
  //   ra and rb are four bits, the header's hibank selects registers 16 to 31
  //   c_add/c_sub/c_mv(side, on_s, ra, rb), c_addk(side, on_s, ra, scst5)
  //   c_mvk(side, ra, scst7), c_daddk(side, ra, scst5)
  //   c_ldw/c_stw/c_lddw/c_stdw/c_ldw_post/c_stw_post(side, ra, rb, ucst3)
  //   c_b(side, scst11), c_nop(n), c_raw(form, bits 11:0)
  //   header(layout, pbits, bcreg, bz, hibank, reserved)
  // ---------------------------------------------------------------------------

  function automatic half_t c_raw(int form, int low12);
    half_t h;
    h[15:12] = form[3:0];
    h[11:0]  = low12[11:0];
    return h;
  endfunction

  function automatic half_t c_regs(int form, int side, int ra, int rb, int low3);
    return c_raw(form, (side << 11) | ((ra & 15) << 7) | ((rb & 15) << 3) | (low3 & 7));
  endfunction

  function automatic half_t c_add(int side, bit on_s, int ra, int rb);
    return c_regs(CF_ADD, side, ra, rb, on_s << 2);
  endfunction

  function automatic half_t c_sub(int side, bit on_s, int ra, int rb);
    return c_regs(CF_SUB, side, ra, rb, on_s << 2);
  endfunction

  function automatic half_t c_mv(int side, bit on_s, int ra, int rb);
    return c_regs(CF_MV, side, ra, rb, on_s << 2);
  endfunction

  function automatic half_t c_addk(int side, bit on_s, int ra, int scst5);
    return c_raw(CF_ADDK, (side << 11) | ((ra & 15) << 7) | ((scst5 & 31) << 2) | (on_s << 1));
  endfunction

  function automatic half_t c_mvk(int side, int ra, int scst7);
    return c_raw(CF_MVK, (side << 11) | ((ra & 15) << 7) | (scst7 & 127));
  endfunction

  function automatic half_t c_daddk(int side, int ra, int scst5);
    return c_raw(CF_DADDK, (side << 11) | ((ra & 15) << 7) | ((scst5 & 31) << 2));
  endfunction

  function automatic half_t c_ldw(int side, int ra, int rb, int ucst3);
    return c_regs(CF_LDW, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_stw(int side, int ra, int rb, int ucst3);
    return c_regs(CF_STW, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_lddw(int side, int ra, int rb, int ucst3);
    return c_regs(CF_LDDW, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_stdw(int side, int ra, int rb, int ucst3);
    return c_regs(CF_STDW, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_ldw_post(int side, int ra, int rb, int ucst3);
    return c_regs(CF_LDW_POST, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_stw_post(int side, int ra, int rb, int ucst3);
    return c_regs(CF_STW_POST, side, ra, rb, ucst3);
  endfunction

  function automatic half_t c_b(int side, int scst11);
    return c_raw(CF_B, (side << 11) | (scst11 & 'h7FF));
  endfunction

  function automatic half_t c_nop(int n);
    return c_raw(CF_NOP, (n - 1) & 7);
  endfunction

  function automatic word_t header(int layout, int pbits, int bcreg = 0, bit bz = 0, bit hibank = 0,
                                   int reserved = 0);
    word_t w;
    w[31:28] = 4'b1110;
    w[27:21] = layout[6:0];
    w[20:7] = pbits[13:0];
    w[6:4] = bcreg[2:0];
    w[3] = bz;
    w[2] = hibank;
    w[1:0] = reserved[1:0];
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Byte-addressed memory image, stored by word
  //   write8/16/32/64(addr, data), read8/32/64(addr), read_fp(addr)
  //   words[] may be walked with foreach to load a memory model
  // ---------------------------------------------------------------------------

  class fdsp_image;
    bit [31:0] words[bit [29:0]];

    function void write8(bit [31:0] addr, bit [7:0] data);
      bit [31:0] w;
      w = read32({addr[31:2], 2'b00});
      w[8*addr[1:0]+:8] = data;
      words[addr[31:2]] = w;
    endfunction

    function void write16(bit [31:0] addr, bit [15:0] data);
      write8(addr, data[7:0]);
      write8(addr + 1, data[15:8]);
    endfunction

    function void write32(bit [31:0] addr, bit [31:0] data);
      if (addr[1:0] == 2'b00) words[addr[31:2]] = data;
      else for (int i = 0; i < 4; i++) write8(addr + i, data[8*i+:8]);
    endfunction

    function void write64(bit [31:0] addr, bit [63:0] data);
      write32(addr, data[31:0]);
      write32(addr + 4, data[63:32]);
    endfunction

    function bit [31:0] read32(bit [31:0] addr);
      bit [31:0] w0, w1;
      w0 = words.exists(addr[31:2]) ? words[addr[31:2]] : 32'h0;
      if (addr[1:0] == 2'b00) return w0;
      w1 = words.exists(addr[31:2] + 30'd1) ? words[addr[31:2]+30'd1] : 32'h0;
      return 32'({w1, w0} >> (8 * addr[1:0]));
    endfunction

    function bit [7:0] read8(bit [31:0] addr);
      bit [31:0] w;
      w = read32({addr[31:2], 2'b00});
      return w[8*addr[1:0]+:8];
    endfunction

    function bit [63:0] read64(bit [31:0] addr);
      return {read32(addr + 4), read32(addr)};
    endfunction

    function bit [255:0] read_fp(bit [31:0] addr);
      bit [255:0] fp;
      for (int i = 0; i < 8; i++) fp[32*i+:32] = read32({addr[31:5], 5'd0} + 4 * i);
      return fp;
    endfunction

    function fdsp_image clone();
      fdsp_image c;
      c = new();
      foreach (words[a]) c.words[a] = words[a];
      return c;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Program builder
  //   org(addr), here(), label(name), label_at(name, addr), addr(name)
  //   add(w), add_b(u, name, cond), endp(): build one execute packet, laid
  //     from here() with p-bits chained; pkt(w0 .. w7) does the same at once
  //   fp_begin(hibank, bcreg, bz, reserved), fp_word(w),
  //     fp_pair(lo, p_lo, hi, p_hi, lo_label, hi_label), fp_end(): one fetch
  //     packet with a header, filled word by word; p-bits are given, and a
  //     label on a half makes it a compact branch to that label
  //   align_fp(): one-slot NOP 1 packets up to the next fetch packet
  //   finish(): resolve branch labels, call before the image is used
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [31:0] addr;
    string name;
    int kind;  // 0 32-bit branch, 1 compact branch
  } fixup_t;

  class fdsp_prog;
    fdsp_image img;
    bit [31:0] pc;
    bit [31:0] labels[string];
    fixup_t fixups[$];
    word_t open_words[$];
    string open_labels[$];

    // Header fetch packet under construction
    bit [31:0] fp_base;
    int fp_next;
    bit [6:0] fp_layout;
    bit [13:0] fp_pbits;
    bit [6:0] fp_tail;
    bit fp_open;

    function new(fdsp_image image = null);
      if (image == null) img = new();
      else img = image;
      pc = 0;
      fp_open = 0;
    endfunction

    function void org(bit [31:0] addr);
      if (open_words.size() != 0) $error("fdsp_prog: org with an open packet");
      pc = addr;
    endfunction

    function bit [31:0] here();
      return pc;
    endfunction

    // Inside a header fetch packet a label names the next body word
    function void label(string name);
      label_at(name, fp_open ? fp_base + 4 * fp_next : pc);
    endfunction

    function void label_at(string name, bit [31:0] where);
      if (labels.exists(name)) $error("fdsp_prog: label %s defined twice", name);
      labels[name] = where;
    endfunction

    function bit [31:0] addr(string name);
      if (!labels.exists(name)) begin
        $error("fdsp_prog: label %s not defined", name);
        return 0;
      end
      return labels[name];
    endfunction

    // Plain execute packets
    function void add(word_t w);
      open_words.push_back(w);
      open_labels.push_back("");
    endfunction

    function void add_b(int u, string name, int cond = C_NONE);
      open_words.push_back(bdisp(u, 0, cond));
      open_labels.push_back(name);
    endfunction

    function bit [31:0] endp();
      bit [31:0] start;
      word_t w;
      if (fp_open) $error("fdsp_prog: endp inside a header fetch packet");
      if (pc[1:0] != 2'b00) $error("fdsp_prog: packet at %h is not word aligned", pc);
      start = pc;
      foreach (open_words[i]) begin
        w = open_words[i];
        w[0] = (i != open_words.size() - 1);
        if (pc[4:2] == 3'd7 && w[31:28] == 4'b1110)
          $warning("fdsp_prog: word at %h reads as a header", pc);
        if (img.words.exists(pc[31:2]))
          $fatal(1, "fdsp_prog: packet at %h overwrites code placed before", start);
        img.write32(pc, w);
        if (open_labels[i] != "") fixups.push_back('{pc, open_labels[i], 0});
        pc += 4;
      end
      open_words.delete();
      open_labels.delete();
      return start;
    endfunction

    function bit [31:0] pkt(word_t w0, word_t w1 = NO_INSTR, word_t w2 = NO_INSTR,
                            word_t w3 = NO_INSTR, word_t w4 = NO_INSTR, word_t w5 = NO_INSTR,
                            word_t w6 = NO_INSTR, word_t w7 = NO_INSTR);
      word_t all[8];
      all = '{w0, w1, w2, w3, w4, w5, w6, w7};
      foreach (all[i]) if (all[i] != NO_INSTR) add(all[i]);
      return endp();
    endfunction

    function void align_fp();
      while (pc[4:0] != 5'd0) void'(pkt(nop(1)));
    endfunction

    // Fetch packets with a header
    function void fp_begin(bit hibank = 0, int bcreg = 0, bit bz = 0, int reserved = 0);
      if (open_words.size() != 0) $error("fdsp_prog: fp_begin with an open packet");
      if (pc[4:0] != 5'd0) $error("fdsp_prog: header fetch packet at %h not aligned", pc);
      fp_base   = {pc[31:5], 5'd0};
      fp_next   = 0;
      fp_layout = 0;
      fp_pbits  = 0;
      fp_tail   = {bcreg[2:0], bz, hibank, reserved[1:0]};
      fp_open   = 1;
    endfunction

    function bit [31:0] fp_word(word_t w);
      bit [31:0] a;
      if (!fp_open || fp_next > 6) begin
        $error("fdsp_prog: no free body word");
        return 0;
      end
      a = fp_base + 4 * fp_next;
      img.write32(a, w);
      fp_next++;
      return a;
    endfunction

    function bit [31:0] fp_pair(half_t lo, bit p_lo, half_t hi, bit p_hi, string lo_label = "",
                                string hi_label = "");
      bit [31:0] a;
      if (!fp_open || fp_next > 6) begin
        $error("fdsp_prog: no free body word");
        return 0;
      end
      a = fp_base + 4 * fp_next;
      img.write32(a, {hi, lo});
      fp_layout[fp_next] = 1'b1;
      fp_pbits[2*fp_next] = p_lo;
      fp_pbits[2*fp_next+1] = p_hi;
      if (lo_label != "") fixups.push_back('{a, lo_label, 1});
      if (hi_label != "") fixups.push_back('{a + 2, hi_label, 1});
      fp_next++;
      return a;
    endfunction

    // Unused body words become one-slot NOP 1 packets
    function void fp_end();
      while (fp_next < 7) void'(fp_word(nop(1)));
      img.write32(fp_base + 28, {4'b1110, fp_layout, fp_pbits, fp_tail});
      fp_open = 0;
      pc = fp_base + 32;
    endfunction

    // Branch displacements
    function void finish();
      bit [31:0] target;
      int disp;
      word_t w;
      bit [15:0] h;
      foreach (fixups[i]) begin
        target = addr(fixups[i].name);
        disp   = int'(target - fixups[i].addr) >>> 1;
        if (fixups[i].kind == 0) begin
          w = img.read32(fixups[i].addr);
          w[27:7] = disp[20:0];
          img.write32(fixups[i].addr, w);
        end else begin
          if (disp < -1024 || disp > 1023)
            $error("fdsp_prog: compact branch to %s out of range", fixups[i].name);
          h = {img.read8(fixups[i].addr + 1), img.read8(fixups[i].addr)};
          h[10:0] = disp[10:0];
          img.write16(fixups[i].addr, h);
        end
      end
      fixups.delete();
    endfunction
  endclass

endpackage
