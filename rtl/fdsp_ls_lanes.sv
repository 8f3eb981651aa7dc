// .L/.S integer datapath

module fdsp_ls_lanes
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic dc_enable,
    input logic [7:0] dc_op,
    input logic sat_mode,
    input logic [63:0] src1,
    input logic [63:0] src2,
    output logic [63:0] result,
    output logic saturated
);

  localparam int unsigned BYTES = 8;

  typedef enum logic [3:0] {
    RES_NONE,
    RES_SUM,
    RES_ABS,
    RES_LOGIC,
    RES_CMP,
    RES_MINMAX,
    RES_SHIFT,
    RES_FIELD,
    RES_PACK
  } res_e;

  typedef enum logic [1:0] {
    LOG_AND,
    LOG_OR,
    LOG_XOR,
    LOG_ANDN
  } logic_e;

  typedef enum logic [2:0] {
    CMP_EQ,
    CMP_LT,
    CMP_LTU,
    CMP_GT,
    CMP_GTU
  } cmp_e;

  typedef enum logic [1:0] {
    SH_LEFT,
    SH_RIGHT,
    SH_RIGHT_ARITH
  } shift_e;

  typedef enum logic [1:0] {
    FLD_EXTU,
    FLD_EXT,
    FLD_SET,
    FLD_CLR
  } field_e;

  typedef enum logic [2:0] {
    PK_MOVE,
    PK_PACKL,
    PK_PACKH,
    PK_UNPACK,
    PK_RSPACK,
    PK_SPACK
  } pack_e;

  typedef struct packed {
    res_e   res;
    lane_e  lane;
    logic   scalar;
    logic   invert;
    logic   cin;
    logic   abs_add;
    logic   saturating;
    logic_e logic_op;
    cmp_e   cmp;
    logic   max;
    shift_e shift;
    field_e field;
    pack_e  pack;
    logic   unpack_high;
    logic   unpack_signed;
  } decode_t;

  decode_t dc_fields;

  // Decode the DC opcode
  always_comb begin
    dc_fields = '0;
    dc_fields.lane = LANE_32;
    dc_fields.scalar = 1'b1;

    if (dc_enable && ls_is_lane_op(dc_op)) begin
      dc_fields.lane   = lane_e'(dc_op[2:0]);
      dc_fields.scalar = 1'b0;
      case (dc_op[7:3])
        GRP_ADDV: begin
          dc_fields.res = RES_SUM;
          dc_fields.saturating = 1'b1;
        end
        GRP_SUBV: begin
          dc_fields.res = RES_SUM;
          dc_fields.saturating = 1'b1;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
        end
        GRP_ABSADDV: begin
          dc_fields.res = RES_ABS;
          dc_fields.saturating = 1'b1;
          dc_fields.abs_add = 1'b1;
        end
        GRP_ABSDIFV: begin
          dc_fields.res = RES_ABS;
          dc_fields.saturating = 1'b1;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
        end
        GRP_MINV, GRP_MAXV, GRP_MINUV, GRP_MAXUV: begin
          dc_fields.res = RES_MINMAX;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
          dc_fields.cmp = dc_op[4] ? CMP_LTU : CMP_LT;
          dc_fields.max = dc_op[3];
        end
        GRP_CMPEQV: begin
          dc_fields.res = RES_CMP;
          dc_fields.cmp = CMP_EQ;
        end
        GRP_CMPGTV, GRP_CMPGTUV: begin
          dc_fields.res = RES_CMP;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
          dc_fields.cmp = (dc_op[7:3] == GRP_CMPGTUV) ? CMP_GTU : CMP_GT;
        end
        GRP_SHLV: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_LEFT;
        end
        GRP_SHRAV: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_RIGHT_ARITH;
        end
        GRP_SHRLV: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_RIGHT;
        end
        default: ;
      endcase
    end else if (dc_enable) begin
      case (dc_op)
        OP_ADD, OP_ADDK: dc_fields.res = RES_SUM;
        OP_SUB, OP_SUBK: begin
          dc_fields.res = RES_SUM;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
        end
        OP_AND, OP_ANDK: begin
          dc_fields.res = RES_LOGIC;
          dc_fields.logic_op = LOG_AND;
        end
        OP_OR, OP_ORK: begin
          dc_fields.res = RES_LOGIC;
          dc_fields.logic_op = LOG_OR;
        end
        OP_ANDN: begin
          dc_fields.res = RES_LOGIC;
          dc_fields.logic_op = LOG_ANDN;
        end
        OP_XOR, OP_XORK: begin
          dc_fields.res = RES_LOGIC;
          dc_fields.logic_op = LOG_XOR;
        end
        OP_SHL, OP_SHLK: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_LEFT;
        end
        OP_SHRA, OP_SHRAK: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_RIGHT_ARITH;
        end
        OP_SHRL, OP_SHRLK: begin
          dc_fields.res   = RES_SHIFT;
          dc_fields.shift = SH_RIGHT;
        end
        OP_CMPEQ, OP_CMPEQK: begin
          dc_fields.res = RES_CMP;
          dc_fields.cmp = CMP_EQ;
        end
        OP_CMPGT, OP_CMPGTK, OP_CMPGTU, OP_CMPGTUK: begin
          dc_fields.res = RES_CMP;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
          dc_fields.cmp = dc_op[3] ? CMP_GTU : CMP_GT;
        end
        OP_CMPLT, OP_CMPLTK, OP_CMPLTU: begin
          dc_fields.res = RES_CMP;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
          dc_fields.cmp = dc_op[2] ? CMP_LTU : CMP_LT;
        end
        OP_MIN, OP_MAX, OP_MINU, OP_MAXU: begin
          dc_fields.res = RES_MINMAX;
          dc_fields.invert = 1'b1;
          dc_fields.cin = 1'b1;
          dc_fields.cmp = dc_op[1] ? CMP_LTU : CMP_LT;
          dc_fields.max = dc_op[0];
        end
        OP_MV: begin
          dc_fields.res  = RES_PACK;
          dc_fields.pack = PK_MOVE;
        end
        OP_EXTU, OP_EXT, OP_SET, OP_CLR: begin
          dc_fields.res   = RES_FIELD;
          dc_fields.field = field_e'(dc_op[1:0]);
        end
        OP_MVD, OP_PACKL, OP_PACKH, OP_UNPKLU, OP_UNPKHU, OP_UNPKL, OP_UNPKH, OP_RSPACK,
            OP_SPACK: begin
          dc_fields.res = RES_PACK;
          dc_fields.scalar = 1'b0;
          dc_fields.unpack_high = dc_op[0];
          dc_fields.unpack_signed = dc_op[1];
          case (dc_op)
            OP_PACKL: dc_fields.pack = PK_PACKL;
            OP_PACKH: dc_fields.pack = PK_PACKH;
            OP_UNPKLU, OP_UNPKHU, OP_UNPKL, OP_UNPKH: dc_fields.pack = PK_UNPACK;
            OP_RSPACK: dc_fields.pack = PK_RSPACK;
            OP_SPACK: dc_fields.pack = PK_SPACK;
            default: dc_fields.pack = PK_MOVE;
          endcase
        end
        default: ;
      endcase
    end
  end

  // Controls of E1, all settled in DC
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_BYTES = BYTES / HALVES;
  localparam int unsigned HALF_SEP_W = 9 * HALF_BYTES;

  typedef struct packed {
    logic sum;
    logic abs;
    logic logic_op;
    logic cmp;
    logic minmax;
    logic shift;
    logic field;
    logic pack;
  } pick_t;

  typedef struct packed {
    logic [BYTES-1:0] lane_end;
    logic [BYTES-1:0] sep_g;
    logic [BYTES-1:0] sep_p;
    logic lane_8;
    logic lane_16;
    logic lane_32;
    logic [BYTES-1:0] invert;
    logic [BYTES-1:0] abs_add;
    logic saturating;
    logic abs;
    logic cmp_eq;
    logic cmp_lt;
    logic cmp_ltu;
    logic cmp_gt;
    logic cmp_gtu;
    logic max;
    logic scalar;
    logic log_and;
    logic log_or;
    logic log_xor;
    logic log_andn;
    logic sh_left;
    logic sh_right;
    logic sh_arith;
    field_e field;
    pack_e pack;
    logic unpack_high;
    logic unpack_signed;
    pick_t pick_low;
    pick_t pick_high;
  } ctrl_t;

  ctrl_t dc_dec;
  ctrl_t dec;
  logic [BYTES-1:0] dc_start;
  logic adder_read;
  pick_t dc_pick;

  // Expand the decode into byte controls and one-hot selects
  always_comb begin
    case (dc_fields.lane)
      LANE_8:  dc_start = 8'hFF;
      LANE_16: dc_start = 8'h55;
      default: dc_start = 8'h11;
    endcase

    adder_read = dc_fields.res == RES_SUM || dc_fields.res == RES_ABS ||
        dc_fields.res == RES_CMP || dc_fields.res == RES_MINMAX;

    dc_pick = '0;
    case (dc_fields.res)
      RES_SUM: dc_pick.sum = 1'b1;
      RES_ABS: dc_pick.abs = 1'b1;
      RES_LOGIC: dc_pick.logic_op = 1'b1;
      RES_CMP: dc_pick.cmp = 1'b1;
      RES_MINMAX: dc_pick.minmax = 1'b1;
      RES_SHIFT: dc_pick.shift = 1'b1;
      RES_FIELD: dc_pick.field = 1'b1;
      RES_PACK: dc_pick.pack = 1'b1;
      default: ;
    endcase

    dc_dec = '0;
    dc_dec.lane_end = {1'b1, dc_start[BYTES-1:1]};
    dc_dec.sep_g = dc_start & {BYTES{dc_fields.cin}};
    dc_dec.sep_p = ~dc_start;
    dc_dec.lane_8 = dc_fields.lane == LANE_8;
    dc_dec.lane_16 = dc_fields.lane == LANE_16;
    dc_dec.lane_32 = dc_fields.lane != LANE_8 && dc_fields.lane != LANE_16;
    // Keep one copy of the adder input controls per byte, each with its own opcode bit where the
    // adders are not read. The copies then differ, and synthesis leaves each with its own byte.
    for (int k = 0; k < BYTES; k++) begin
      dc_dec.invert[k] = dc_fields.invert || !adder_read && dc_op[k];
      dc_dec.abs_add[k] = dc_fields.abs_add || dc_fields.res != RES_ABS && dc_op[k];
    end
    dc_dec.saturating = dc_fields.saturating;
    dc_dec.abs = dc_fields.res == RES_ABS;
    dc_dec.cmp_eq = dc_fields.cmp == CMP_EQ;
    dc_dec.cmp_lt = dc_fields.cmp == CMP_LT;
    dc_dec.cmp_ltu = dc_fields.cmp == CMP_LTU;
    dc_dec.cmp_gt = dc_fields.cmp == CMP_GT;
    dc_dec.cmp_gtu = dc_fields.cmp == CMP_GTU;
    dc_dec.max = dc_fields.max;
    dc_dec.scalar = dc_fields.scalar;
    dc_dec.log_and = dc_fields.logic_op == LOG_AND;
    dc_dec.log_or = dc_fields.logic_op == LOG_OR;
    dc_dec.log_xor = dc_fields.logic_op == LOG_XOR;
    dc_dec.log_andn = dc_fields.logic_op == LOG_ANDN;
    dc_dec.sh_left = dc_fields.shift == SH_LEFT;
    dc_dec.sh_right = dc_fields.shift == SH_RIGHT;
    dc_dec.sh_arith = dc_fields.shift == SH_RIGHT_ARITH;
    dc_dec.field = dc_fields.field;
    dc_dec.pack = dc_fields.pack;
    dc_dec.unpack_high = dc_fields.unpack_high;
    dc_dec.unpack_signed = dc_fields.unpack_signed;
    dc_dec.pick_low = dc_pick;
    dc_dec.pick_high = dc_fields.scalar ? '0 : dc_pick;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec <= '0;
    end else if (!stall) begin
      dec <= dc_dec;
    end
  end

  // Spread a flag held at each lane's top byte over the lane
  function automatic logic [BYTES-1:0] spread(input logic [BYTES-1:0] flag, input logic lane_8,
                                              input logic lane_16, input logic lane_32);
    logic [BYTES-1:0] out;
    for (int k = 0; k < BYTES; k++) begin
      out[k] = lane_8 && flag[k] || lane_16 && flag[k|1] || lane_32 && flag[k|3];
    end
    return out;
  endfunction

  function automatic logic [63:0] bytes_to_bits(input logic [BYTES-1:0] flag);
    logic [63:0] out;
    for (int k = 0; k < BYTES; k++) out[8*k+:8] = {8{flag[k]}};
    return out;
  endfunction

  // Add the lanes of one 32-bit half as a parallel-prefix adder. A separator bit below each
  // byte kills the carry at a lane start and injects the carry in there, or passes the carry
  // through inside a lane. The prefix is spelled out because synthesis built the plain sum as a
  // chain of full adders that missed E1.
  function automatic logic [HALF_SEP_W-1:0] half_carries(
      input logic [31:0] x, input logic [31:0] y, input logic [HALF_BYTES-1:0] sep_g,
      input logic [HALF_BYTES-1:0] sep_p);
    logic [HALF_SEP_W-1:0] g;
    logic [HALF_SEP_W-1:0] p;
    logic [HALF_SEP_W-1:0] g_next;
    logic [HALF_SEP_W-1:0] p_next;
    for (int k = 0; k < HALF_BYTES; k++) begin
      g[9*k] = sep_g[k];
      p[9*k] = sep_p[k];
      g[9*k+1+:8] = x[8*k+:8] & y[8*k+:8];
      p[9*k+1+:8] = x[8*k+:8] ^ y[8*k+:8];
    end
    for (int step = 1; step < HALF_SEP_W; step = 2 * step) begin
      for (int i = 0; i < HALF_SEP_W; i++) begin
        if (i >= step) begin
          g_next[i] = g[i] | p[i] & g[i-step];
          p_next[i] = p[i] & p[i-step];
        end else begin
          g_next[i] = g[i];
          p_next[i] = p[i];
        end
      end
      g = g_next;
      p = p_next;
    end
    return g;
  endfunction

  // Sum bits and byte carry-outs of a full 64-bit lane add
  function automatic logic [63+BYTES:0] lane_add(input logic [63:0] x, input logic [63:0] y,
                                                 input logic [BYTES-1:0] sep_g,
                                                 input logic [BYTES-1:0] sep_p);
    logic [63:0] sum_bits;
    logic [BYTES-1:0] carry_out;
    for (int h = 0; h < HALVES; h++) begin
      logic [HALF_SEP_W-1:0] carries;
      carries = half_carries(x[32*h+:32], y[32*h+:32], sep_g[HALF_BYTES*h+:HALF_BYTES],
                             sep_p[HALF_BYTES*h+:HALF_BYTES]);
      for (int k = 0; k < HALF_BYTES; k++) begin
        for (int j = 0; j < 8; j++) begin
          sum_bits[32*h+8*k+j] = x[32*h+8*k+j] ^ y[32*h+8*k+j] ^ carries[9*k+j];
        end
        carry_out[HALF_BYTES*h+k] = carries[9*k+8];
      end
    end
    return {carry_out, sum_bits};
  endfunction

  // Select the adder operands. The second adder forms the first sum minus one, so that a
  // negative sum is negated by inverting it. For ABSADDV it adds src1 + src2 - 1 as a
  // carry-save pair.
  logic [63:0] add_x;
  logic [63:0] add_y;
  logic [63:0] alt_x;
  logic [63:0] alt_y;
  logic [63:0] either;
  logic [63:0] start_bits;
  logic [63:0] abs_bits;

  assign add_x = src2;
  assign add_y = src1 ^ bytes_to_bits(dec.invert);
  assign either = src1 | src2;

  always_comb begin
    start_bits = '0;
    for (int k = 0; k < BYTES; k++) start_bits[8*k] = !dec.sep_p[k];
  end

  assign abs_bits = bytes_to_bits(dec.abs_add);
  assign alt_x = abs_bits & ~(src1 ^ src2) | ~abs_bits & add_x;
  assign alt_y = abs_bits & {either[62:0], 1'b0} & ~start_bits | ~abs_bits & add_y;

  // Add the lanes, then find the exact sign of each lane
  logic [63:0] sum;
  logic [63:0] alt;
  logic [BYTES-1:0] sum_carry;
  logic [BYTES-1:0] alt_carry;
  logic [BYTES-1:0] sum_top;
  logic [BYTES-1:0] alt_top;
  logic [BYTES-1:0] alt_ext_x;
  logic [BYTES-1:0] alt_ext_y;

  assign {sum_carry, sum} = lane_add(add_x, add_y, dec.sep_g, dec.sep_p);
  assign {alt_carry, alt} = lane_add(alt_x, alt_y, '0, dec.sep_p);

  // Only the carries of lane-end bytes are read, through spread()
  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      alt_ext_x[k] = dec.abs_add[k] ? !(src1[8*k+7] ^ src2[8*k+7]) : alt_x[8*k+7];
      alt_ext_y[k] = dec.abs_add[k] ? either[8*k+7] : alt_y[8*k+7];
      sum_top[k]   = add_x[8*k+7] ^ add_y[8*k+7] ^ sum_carry[k];
      alt_top[k]   = alt_ext_x[k] ^ alt_ext_y[k] ^ alt_carry[k];
    end
  end

  // Saturate sums and magnitudes
  logic [BYTES-1:0] sum_over;
  logic [BYTES-1:0] negative;
  logic [BYTES-1:0] mag_over;
  logic [BYTES-1:0] lane_over;
  logic [BYTES-1:0] sat_lane;
  logic [BYTES-1:0] sat_negative;
  logic [63:0] magnitude;
  logic [63:0] arith_raw;
  logic [63:0] sat_value;
  logic [63:0] arith_result;
  logic arith_saturated;

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      sum_over[k] = sum_top[k] ^ sum[8*k+7];
      mag_over[k] = sum_top[k] ? !(alt_top[k] && alt[8*k+7]) : sum[8*k+7];
    end
  end

  assign negative = spread(sum_top, dec.lane_8, dec.lane_16, dec.lane_32);
  assign magnitude = bytes_to_bits(negative) & ~alt | ~bytes_to_bits(negative) & sum;
  assign lane_over = dec.abs ? mag_over : sum_over;
  assign sat_lane = spread(lane_over, dec.lane_8, dec.lane_16, dec.lane_32) &
      {BYTES{sat_mode && dec.saturating}};
  assign sat_negative = dec.abs ? '0 : negative;
  assign arith_raw = dec.abs ? magnitude : sum;

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      if (dec.lane_end[k]) begin
        sat_value[8*k+:8] = sat_negative[k] ? 8'h80 : 8'h7F;
      end else begin
        sat_value[8*k+:8] = sat_negative[k] ? 8'h00 : 8'hFF;
      end
    end
  end

  assign arith_result = bytes_to_bits(sat_lane) & sat_value | ~bytes_to_bits(sat_lane) & arith_raw;
  assign arith_saturated = |(sat_lane & dec.lane_end);

  // Compare and select. Greater-than is neither less-than nor equal, which keeps one operand
  // order on the adder for every operation.
  logic [BYTES-1:0] byte_equal;
  logic [BYTES-1:0] lane_equal;
  logic [BYTES-1:0] lane_flag;
  logic [BYTES-1:0] flag_spread;
  logic [BYTES-1:0] take_src2;
  logic [63:0] cmp_result;
  logic [63:0] minmax_result;

  always_comb begin
    for (int k = 0; k < BYTES; k++) byte_equal[k] = src1[8*k+:8] == src2[8*k+:8];
  end

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      lane_equal[k] = dec.lane_8 && byte_equal[k] ||
          dec.lane_16 && (&byte_equal[(k&6)+:2]) ||
          dec.lane_32 && (&byte_equal[(k&4)+:4]);
      lane_flag[k] = dec.cmp_eq && lane_equal[k] || dec.cmp_lt && sum_top[k] ||
          dec.cmp_ltu && !sum_carry[k] || dec.cmp_gt && !sum_top[k] && !lane_equal[k] ||
          dec.cmp_gtu && sum_carry[k] && !lane_equal[k];
    end
  end

  assign flag_spread = spread(lane_flag, dec.lane_8, dec.lane_16, dec.lane_32);
  assign take_src2 = flag_spread ^ {BYTES{dec.max}};
  assign cmp_result = dec.scalar ? {63'd0, lane_flag[3]} : bytes_to_bits(flag_spread);
  assign minmax_result = bytes_to_bits(take_src2) & src2 | ~bytes_to_bits(take_src2) & src1;

  // Logic operations
  logic [63:0] logic_result;

  assign logic_result = {64{dec.log_and}} & src2 & src1 | {64{dec.log_or}} & (src2 | src1) |
      {64{dec.log_xor}} & (src2 ^ src1) | {64{dec.log_andn}} & src2 & ~src1;

  // Shift every lane by one count. A count of 8 to 31 already clears the whole mask of a
  // narrower lane, so only counts of 32 and above need their own check. The count is decoded
  // in pairs of bits first, which keeps the shifter's load off the operand that the adder also
  // reads.
  logic [4:0] count;
  logic count_over;
  logic [3:0] count_low;
  logic [3:0] count_mid;
  logic [1:0] count_high;
  logic [31:0] left_ones;
  logic [31:0] right_ones;
  logic [63:0] left_mask;
  logic [63:0] right_mask;
  logic [63:0] shifted_left;
  logic [63:0] shifted_right;
  logic [63:0] sign_fill;
  logic [63:0] right_fill;
  logic [63:0] shift_result;

  function automatic logic [3:0] one_hot(input logic [1:0] value);
    return 4'b0001 << value;
  endfunction

  function automatic logic [63:0] shift_left(input logic [63:0] value, input logic [3:0] low,
                                             input logic [3:0] mid, input logic [1:0] high);
    logic [63:0] step;
    logic [63:0] out;
    step = '0;
    for (int i = 0; i < 4; i++) step = step | {64{low[i]}} & (value << i);
    out = '0;
    for (int i = 0; i < 4; i++) out = out | {64{mid[i]}} & (step << 4 * i);
    return {64{high[0]}} & out | {64{high[1]}} & (out << 16);
  endfunction

  function automatic logic [63:0] shift_right(input logic [63:0] value, input logic [3:0] low,
                                              input logic [3:0] mid, input logic [1:0] high);
    logic [63:0] step;
    logic [63:0] out;
    step = '0;
    for (int i = 0; i < 4; i++) step = step | {64{low[i]}} & (value >> i);
    out = '0;
    for (int i = 0; i < 4; i++) out = out | {64{mid[i]}} & (step >> 4 * i);
    return {64{high[0]}} & out | {64{high[1]}} & (out >> 16);
  endfunction

  assign count = src1[4:0];
  assign count_over = |src1[31:5];
  assign count_low = one_hot(count[1:0]);
  assign count_mid = one_hot(count[3:2]);
  assign count_high = {count[4], !count[4]};
  assign left_ones = 32'(shift_left(64'hFFFF_FFFF, count_low, count_mid, count_high));
  assign right_ones = 32'(shift_right(64'hFFFF_FFFF, count_low, count_mid, count_high));
  assign shifted_left = shift_left(src2, count_low, count_mid, count_high);
  assign shifted_right = shift_right(src2, count_low, count_mid, count_high);

  always_comb begin
    left_mask  = {64{dec.lane_8}} & {8{left_ones[7:0]}} |
        {64{dec.lane_16}} & {4{left_ones[15:0]}} | {64{dec.lane_32}} & {2{left_ones}};
    right_mask = {64{dec.lane_8}} & {8{right_ones[31:24]}} |
        {64{dec.lane_16}} & {4{right_ones[31:16]}} | {64{dec.lane_32}} & {2{right_ones}};
  end

  always_comb begin
    logic [BYTES-1:0] sign;
    for (int k = 0; k < BYTES; k++) sign[k] = src2[8*k+7];
    sign_fill = bytes_to_bits(spread(sign, dec.lane_8, dec.lane_16, dec.lane_32));
  end

  assign right_fill = right_mask & {64{!count_over}};
  assign shift_result = {64{dec.sh_left}} & shifted_left & left_mask & {64{!count_over}} |
      {64{dec.sh_right}} & shifted_right & right_fill |
      {64{dec.sh_arith}} & (shifted_right & right_fill | sign_fill & ~right_fill);

  // Bit fields of a single register
  logic [31:0] field_bits;
  logic [31:0] field_ones;
  logic [31:0] field_mask;
  logic [31:0] field_placed;
  logic field_sign;
  logic [31:0] field_result;

  assign field_bits   = shifted_right[31:0] & right_ones;
  assign field_ones   = 32'hFFFF_FFFF >> ~src1[9:5];
  assign field_mask   = field_bits & field_ones;
  assign field_placed = 32'(shift_left({32'd0, field_ones}, count_low, count_mid, count_high));
  assign field_sign   = field_mask[src1[9:5]];

  always_comb begin
    case (dec.field)
      FLD_EXTU: field_result = field_mask;
      FLD_EXT:  field_result = field_mask | {32{field_sign}} & ~field_ones;
      FLD_SET:  field_result = src2[31:0] | field_placed;
      default:  field_result = src2[31:0] & ~field_placed;
    endcase
  end

  // Pack, unpack and narrowing
  logic [31:0] unpack_source;
  logic [63:0] unpack_result;
  logic [63:0] narrow_result;
  logic [3:0] narrow_over;
  logic [31:0] wide_lane[4];
  logic [63:0] pack_result;

  assign unpack_source = dec.unpack_high ? src2[63:32] : src2[31:0];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      unpack_result[16*i+:16] = {
        {8{dec.unpack_signed && unpack_source[8*i+7]}}, unpack_source[8*i+:8]
      };
    end
  end

  assign wide_lane[0] = src1[31:0];
  assign wide_lane[1] = src1[63:32];
  assign wide_lane[2] = src2[31:0];
  assign wide_lane[3] = src2[63:32];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      if (dec.pack == PK_RSPACK) begin
        narrow_over[i] = wide_lane[i][31:15] == 17'h0FFFF;
        narrow_result[16*i+:16] = narrow_over[i] ? 16'h7FFF :
            wide_lane[i][31:16] + 16'(wide_lane[i][15]);
      end else begin
        narrow_over[i] = wide_lane[i][31:15] != {17{wide_lane[i][31]}};
        narrow_result[16*i+:16] = !narrow_over[i] ? wide_lane[i][15:0] :
            wide_lane[i][31] ? 16'h8000 : 16'h7FFF;
      end
    end
  end

  always_comb begin
    case (dec.pack)
      PK_PACKL: pack_result = {src2[47:32], src1[47:32], src2[15:0], src1[15:0]};
      PK_PACKH: pack_result = {src2[63:48], src1[63:48], src2[31:16], src1[31:16]};
      PK_UNPACK: pack_result = unpack_result;
      PK_RSPACK, PK_SPACK: pack_result = narrow_result;
      default: pack_result = src2;
    endcase
  end

  // Select the result, the upper word cleared for scalar results
  function automatic logic [31:0] pick_word(input pick_t pick, input logic [31:0] arith,
                                            input logic [31:0] logic_word,
                                            input logic [31:0] cmp_word,
                                            input logic [31:0] minmax_word,
                                            input logic [31:0] shift_word,
                                            input logic [31:0] field_word,
                                            input logic [31:0] pack_word);
    return {32{pick.sum || pick.abs}} & arith | {32{pick.logic_op}} & logic_word |
        {32{pick.cmp}} & cmp_word | {32{pick.minmax}} & minmax_word |
        {32{pick.shift}} & shift_word | {32{pick.field}} & field_word |
        {32{pick.pack}} & pack_word;
  endfunction

  assign result[31:0] = pick_word(dec.pick_low, arith_result[31:0], logic_result[31:0],
                                  cmp_result[31:0], minmax_result[31:0], shift_result[31:0],
                                  field_result, pack_result[31:0]);
  assign result[63:32] = pick_word(dec.pick_high, arith_result[63:32], logic_result[63:32],
                                   cmp_result[63:32], minmax_result[63:32], shift_result[63:32],
                                   32'd0, pack_result[63:32]);

  // Flag saturated lanes
  assign saturated = (dec.pick_low.sum || dec.pick_low.abs) && arith_saturated ||
      dec.pick_low.pack && (dec.pack == PK_RSPACK || dec.pack == PK_SPACK) && |narrow_over;

endmodule
