// Pre-decode for unit testbenches

package fdsp_predecode_pkg;
  import fdsp_pkg::*;

  // Pre-decoded instruction
  typedef struct packed {
    logic is_nop;
    logic [3:0] nop_count;
    unit_e unit;
    logic side;
    logic undef;
    logic src1_cst;
    rd_spec_t rd1;
    rd_spec_t rd2;
    rd_spec_t rd3;
    wr_spec_t wr;
    wr_spec_t wr_base;
    branch_e branch;
    logic [31:0] disp;
    logic mvc_to;
    logic mvc_from;
    logic [4:0] ctl_num;
    logic mem;
    logic store;
  } predec_t;

  // Operands and result of the .L and .S binary32 opcodes, true for an undefined encoding
  function automatic logic predecode_fp_ls(input logic [31:0] instr, inout predec_t pd);
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic x;

    op = instr[11:4];
    dst = instr[F_DST_LO+:5];
    src2 = instr[22:18];
    src1 = instr[17:13];
    x = instr[F_X];

    if (op == OP_FADD2 || op == OP_FSUB2) begin
      pd.rd1 = rd_reg(src1, W64, 1'b0);
      pd.rd2 = rd_reg(src2, W64, x);
      pd.wr = wr_reg(dst, W64, 3'(LAT_FP));
      return 1'b0;
    end

    pd.rd2 = rd_reg(src2, W32, x);
    pd.wr = wr_reg(dst, W32, 3'(LAT_FP));
    return src1 != '0;
  endfunction

  // Operands and result of the .M opcodes, true for an undefined encoding
  function automatic logic predecode_m(input logic [31:0] instr, inout predec_t pd);
    logic undef;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic x;
    width_e src1_width;
    width_e src2_width;
    width_e dst_width;

    dst = instr[F_DST_LO+:5];
    src2 = instr[22:18];
    src1 = instr[17:13];
    x = instr[F_X];
    undef = 1'b0;
    src1_width = W128;
    src2_width = W128;
    dst_width = W128;

    case (instr[11:4])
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
      default: undef = 1'b1;
    endcase

    if (!undef) begin
      pd.rd1 = rd_reg(src1, src1_width, 1'b0);
      pd.rd2 = rd_reg(src2, src2_width, (src2_width == W64) && x);
      pd.wr = wr_reg(dst, dst_width, 3'(LAT_MUL));
    end

    // The FIR window is the whole quad that holds the pair src2, too wide for the cross path
    if (instr[11:4] == OP_FIRS4 || instr[11:4] == OP_FIRS4A) begin
      pd.rd2 = rd_reg({src2[4:2], 2'b00}, W128, 1'b0);
      if (src2[0]) undef = 1'b1;
    end

    return undef;
  endfunction

  // Pre-decode of one canonical instruction
  function automatic predec_t predecode(input logic [31:0] instr);
    predec_t pd;
    logic [2:0] creg;
    logic z;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic x;
    logic [7:0] op;
    logic side;
    logic undef;
    width_e lane_width;
    mem_type_e mtype;
    addr_mode_e mode;
    width_e data_width;

    creg = instr[31:29];
    z = instr[F_Z];
    dst = instr[F_DST_LO+:5];
    src2 = instr[22:18];
    src1 = instr[17:13];
    op = instr[11:4];
    side = instr[F_SIDE];
    undef = 1'b0;

    pd = '0;
    pd.unit = unit_e'(instr[F_UNIT_LO+:2]);
    pd.side = side;

    // The x bit exists only in the register format
    x = instr[F_X] && !(pd.unit == UNIT_S && op[2:0] >= SFMT_MVKH);

    // Predicate field
    if (creg == CREG_RSVD || (creg == CREG_NONE && z)) undef = 1'b1;

    case (pd.unit)
      UNIT_L, UNIT_S: begin
        if (pd.unit == UNIT_S && op[2:0] == SFMT_MVK) begin
          pd.wr = wr_reg(dst, W32, 3'd1);
        end else if (pd.unit == UNIT_S && op[2:0] == SFMT_MVKH) begin
          pd.rd2 = rd_reg(dst, W32, 1'b0);
          pd.wr = wr_reg(dst, W32, 3'd1);
        end else if (pd.unit == UNIT_S && op[2:0] == SFMT_BDISP) begin
          pd.branch = BRK_DISP;
          pd.disp = {{10{instr[27]}}, instr[27:7], 1'b0};
        end else if (pd.unit == UNIT_L && op == OP_NOP) begin
          pd.is_nop = 1'b1;
          pd.nop_count = instr[16:13];
          if (instr[16:13] == 4'd0 || instr[16:13] > 4'(MAX_NOP)) undef = 1'b1;
          if (instr[31:17] != '0 || instr[12:4] != '0 || side) undef = 1'b1;
        end else if (ls_is_scalar_op(op)) begin
          if (ls_src1_is_cst(op)) begin
            pd.src1_cst = 1'b1;
          end else begin
            pd.rd1 = rd_reg(src1, W32, 1'b0);
          end
          pd.rd2 = rd_reg(src2, W32, x);
          pd.wr = wr_reg(dst, W32, 3'd1);
        end else if (ls_is_lane_op(op)) begin
          lane_width = W64;
          if (op[7:3] == GRP_SHLV || op[7:3] == GRP_SHRAV || op[7:3] == GRP_SHRLV) begin
            pd.rd1 = rd_reg(src1, W32, 1'b0);
          end else begin
            pd.rd1 = rd_reg(src1, lane_width, 1'b0);
          end
          pd.rd2 = rd_reg(src2, lane_width, x);
          pd.wr = wr_reg(dst, lane_width, 3'd1);
        end else if (ls_is_pack_op(op)) begin
          if (op == OP_MVD || op == OP_UNPKLU || op == OP_UNPKHU || op == OP_UNPKL ||
              op == OP_UNPKH) begin
            if (src1 != '0) undef = 1'b1;
          end else begin
            pd.rd1 = rd_reg(src1, W64, 1'b0);
          end
          pd.rd2 = rd_reg(src2, W64, x);
          pd.wr = wr_reg(dst, W64, 3'd1);
        end else if (ls_is_fp_op(op)) begin
          if (predecode_fp_ls(instr, pd)) undef = 1'b1;
        end else if (pd.unit == UNIT_S && op == OP_BREG) begin
          pd.branch = BRK_REG;
          pd.rd2 = rd_reg(src2, W32, x);
          if (dst != '0 || src1 != '0) undef = 1'b1;
        end else if (pd.unit == UNIT_S && (op == OP_BIRP || op == OP_BNRP)) begin
          pd.branch = (op == OP_BIRP) ? BRK_IRP : BRK_NRP;
          if (dst != '0 || src1 != '0 || src2 != '0 || x) undef = 1'b1;
        end else if (pd.unit == UNIT_S && op == OP_MVCTO) begin
          pd.mvc_to = 1'b1;
          pd.ctl_num = dst;
          pd.rd2 = rd_reg(src2, W32, x);
          if (!ctl_reg_writable(dst) || src1 != '0) undef = 1'b1;
        end else if (pd.unit == UNIT_S && op == OP_MVCFR) begin
          pd.mvc_from = 1'b1;
          pd.ctl_num = src2;
          pd.wr = wr_reg(dst, W32, 3'd1);
          if (!ctl_reg_defined(src2) || src1 != '0 || x) undef = 1'b1;
        end else begin
          undef = 1'b1;
        end
      end

      UNIT_D: begin
        if (op[7]) begin
          pd.mem = 1'b1;
          pd.store = op[6];
          mtype = mem_type_e'(op[5:3]);
          mode = addr_mode_e'(op[2:0]);
          data_width = (mtype == LD_DW || mtype == LD_NDW) ? W64 : W32;
          if (op[2:0] == 3'd3 || op[2:0] == 3'd7) undef = 1'b1;
          if (op[2]) begin
            pd.src1_cst = 1'b1;
          end else begin
            pd.rd1 = rd_reg(src1, W32, 1'b0);
          end
          pd.rd2 = rd_reg(src2, W32, 1'b0);
          if (mode == AM_PRE_REG || mode == AM_POST_REG || mode == AM_PRE_CST ||
              mode == AM_POST_CST) begin
            pd.wr_base = wr_reg(src2, W32, 3'd1);
          end
          if (op[6]) begin
            if (mtype == LD_BU || mtype == LD_HU) undef = 1'b1;
            pd.rd3 = rd_reg(dst, data_width, x);
          end else begin
            if (x) undef = 1'b1;
            pd.wr = wr_reg(dst, data_width, 3'd5);
          end
          if (!reg_aligned(dst, data_width)) undef = 1'b1;
        end else begin
          case (op)
            OP_DADD, OP_DSUB: begin
              pd.rd1 = rd_reg(src1, W32, 1'b0);
              pd.rd2 = rd_reg(src2, W32, 1'b0);
            end
            OP_DADDK, OP_DSUBK: begin
              pd.src1_cst = 1'b1;
              pd.rd2 = rd_reg(src2, W32, 1'b0);
            end
            OP_DMV: begin
              pd.rd2 = rd_reg(src2, W32, 1'b0);
              if (src1 != '0) undef = 1'b1;
            end
            default: undef = 1'b1;
          endcase
          pd.wr = wr_reg(dst, W32, 3'd1);
          if (x) undef = 1'b1;
        end
      end

      default: begin
        if (predecode_m(instr, pd)) undef = 1'b1;
      end
    endcase

    // Operand alignment and cross-path width
    if (pd.rd1.en && !reg_aligned(pd.rd1.reg_num, pd.rd1.width)) undef = 1'b1;
    if (pd.rd2.en && !reg_aligned(pd.rd2.reg_num, pd.rd2.width)) undef = 1'b1;
    if (pd.wr.en && !reg_aligned(pd.wr.reg_num, pd.wr.width)) undef = 1'b1;
    if (x && !pd.rd2.xpath && !pd.rd3.xpath) undef = 1'b1;

    pd.undef = undef;
    return pd;
  endfunction

endpackage
