// .M binary32 multiplies

module fdsp_m_fp
  import fdsp_pkg::*;
#(
    parameter int unsigned WIDE_BITS = 64
) (
    input logic clk,
    // E1: operands and the tile significands
    input logic [7:0] op,
    input logic [FPCR_RM_W-1:0] rm,
    input logic [127:0] src1,
    input logic [127:0] src2,
    output logic [3:0][23:0] sig_a,
    output logic [3:0][23:0] sig_b,
    // Stage register loads, each one for an instruction that moves on
    input logic load_e2,
    input logic load_e3,
    input logic load_e4,
    // E3: exact significand products from the tiles
    input logic [3:0][WIDE_BITS-1:0] product,
    // E4
    output logic [127:0] result,
    output logic [FP_FLAGS_W-1:0] flags
);

  localparam int unsigned LANES = 4;
  localparam int unsigned SIG_BITS = 32;
  localparam logic signed [9:0] BIAS = 10'sd127;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [30:0] INFINITY = 31'h7F80_0000;
  localparam logic [30:0] MAX_FINITE = 31'h7F7F_FFFF;
  localparam int unsigned MANT_BITS = 24;
  localparam int unsigned DENORM_MAX = 26;
  localparam int unsigned SHIFTED_BITS = SIG_BITS + DENORM_MAX;

  typedef enum logic [1:0] {
    KIND_FINITE,
    KIND_ZERO,
    KIND_INF,
    KIND_NAN
  } kind_e;

  typedef struct packed {
    logic sign;
    kind_e kind;
    logic invalid;
  } lane_t;

  // Exponent of the leading one and the right shift that a subnormal result takes
  typedef struct packed {
    logic signed [9:0] exp;
    logic subnormal;
    logic [4:0] shift;
  } scale_t;

  // E1 keeps both exponents, whose sum would not fit behind the pre-normalize
  typedef struct packed {
    logic sign;
    logic signed [9:0] a_exp;
    logic signed [9:0] b_exp;
    kind_e kind;
    logic invalid;
  } unpacked_t;

  // E1: pick the lane operands, FCMPY as re re, re im, im -im, im re
  logic [LANES-1:0][31:0] a_value;
  logic [LANES-1:0][31:0] b_value;
  logic [LANES-1:0] b_negate;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      a_value[lane]  = src1[32*lane+:32];
      b_value[lane]  = src2[32*lane+:32];
      b_negate[lane] = 1'b0;
    end
    if (op == OP_FCMPY) begin
      a_value  = {src1[63:32], src1[63:32], src1[31:0], src1[31:0]};
      b_value  = {src2[31:0], src2[63:32], src2[63:32], src2[31:0]};
      b_negate = 4'b0100;
    end
  end

  // E1: unpack and classify each product
  unpacked_t [LANES-1:0] e1_lane;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unpack
    logic a_sign;
    logic b_sign;
    logic signed [9:0] a_exp;
    logic signed [9:0] b_exp;
    logic a_zero;
    logic b_zero;
    logic a_inf;
    logic b_inf;
    logic a_nan;
    logic b_nan;
    logic a_snan;
    logic b_snan;
    logic zero_times_inf;

    fdsp_m_fp_unpack u_unpack_a (
        .value(a_value[lane]),
        .negate(1'b0),
        .sign(a_sign),
        .exp(a_exp),
        .sig(sig_a[lane]),
        .zero(a_zero),
        .infinity(a_inf),
        .nan(a_nan),
        .signaling(a_snan)
    );

    fdsp_m_fp_unpack u_unpack_b (
        .value(b_value[lane]),
        .negate(b_negate[lane]),
        .sign(b_sign),
        .exp(b_exp),
        .sig(sig_b[lane]),
        .zero(b_zero),
        .infinity(b_inf),
        .nan(b_nan),
        .signaling(b_snan)
    );

    assign zero_times_inf = (a_zero && b_inf) || (a_inf && b_zero);

    always_comb begin
      e1_lane[lane].sign = a_sign ^ b_sign;
      e1_lane[lane].a_exp = a_exp;
      e1_lane[lane].b_exp = b_exp;
      e1_lane[lane].invalid = a_snan || b_snan || zero_times_inf;
      if (a_nan || b_nan || zero_times_inf) e1_lane[lane].kind = KIND_NAN;
      else if (a_inf || b_inf) e1_lane[lane].kind = KIND_INF;
      else if (a_zero || b_zero) e1_lane[lane].kind = KIND_ZERO;
      else e1_lane[lane].kind = KIND_FINITE;
    end
  end

  // Find the right shift of a result whose leading one has this exponent
  function automatic scale_t scale(input logic signed [9:0] exp);
    logic signed [9:0] below;
    below = 10'sd1 - exp;
    if (exp >= 10'sd1) return '{exp: exp, subnormal: 1'b0, shift: 5'd0};
    if (below > $signed(10'(DENORM_MAX))) return '{exp: exp, subnormal: 1'b1, shift: 5'(DENORM_MAX)};
    return '{exp: exp, subnormal: 1'b1, shift: below[4:0]};
  endfunction

  // E2 and E3 carry the lane state beside the tiles
  unpacked_t [LANES-1:0] e2_lane;
  lane_t [LANES-1:0] e2_class;
  scale_t [LANES-1:0][1:0] e2_scale;
  lane_t [LANES-1:0] e3_lane;
  scale_t [LANES-1:0][1:0] e3_scale;
  logic [FPCR_RM_W-1:0] e2_rm;
  logic [FPCR_RM_W-1:0] e3_rm;

  always_ff @(posedge clk) begin
    if (load_e2) begin
      e2_lane <= e1_lane;
      e2_rm   <= rm;
    end
  end

  // E2: exponent of product bit 46, and of bit 47 should the product reach it, with the
  // subnormal shift of each, so that E3 only picks one
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [9:0] exp;
      exp = e2_lane[lane].a_exp + e2_lane[lane].b_exp - BIAS;
      e2_class[lane].sign = e2_lane[lane].sign;
      e2_class[lane].kind = e2_lane[lane].kind;
      e2_class[lane].invalid = e2_lane[lane].invalid;
      e2_scale[lane][0] = scale(exp);
      e2_scale[lane][1] = scale(exp + 10'sd1);
    end
  end

  always_ff @(posedge clk) begin
    if (load_e3) begin
      e3_lane  <= e2_class;
      e3_scale <= e2_scale;
      e3_rm    <= e2_rm;
    end
  end

  // E3: the product's top bits, and whether any below them is set
  logic [LANES-1:0][SIG_BITS:0] e4_top;
  logic [LANES-1:0] e4_sticky;
  lane_t [LANES-1:0] e4_lane;
  scale_t [LANES-1:0][1:0] e4_scale;
  logic [FPCR_RM_W-1:0] e4_rm;

  always_ff @(posedge clk) begin
    if (load_e4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        e4_top[lane]    <= product[lane][47-:SIG_BITS+1];
        e4_sticky[lane] <= |product[lane][46-SIG_BITS:0];
      end
      e4_lane  <= e3_lane;
      e4_scale <= e3_scale;
      e4_rm    <= e3_rm;
    end
  end

  // E4: round, then put in the special results
  logic [LANES-1:0][FP_FLAGS_W-1:0] lane_flags;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_round
    logic sign;
    logic high;
    logic [SIG_BITS-1:0] sig;
    logic sticky;
    scale_t pick;
    logic signed [9:0] exp;
    logic [SHIFTED_BITS-1:0] shifted;
    logic [MANT_BITS-2:0] fraction;
    logic guard;
    logic rest;
    logic increment;
    logic [30:0] truncated;
    logic [30:0] rounded;
    logic normal_carry;
    logic tiny;
    logic huge;
    logic to_infinity;
    logic [31:0] finite;
    logic overflow;
    logic underflow;
    logic inexact;

    assign sign = e4_lane[lane].sign;

    // Normalize by one place, keeping the leading one on top. The top product bit arrives last
    // from E3's adder, so this select waits for E4.
    assign high = e4_top[lane][SIG_BITS];
    assign sig = high ? e4_top[lane][SIG_BITS:1] : e4_top[lane][SIG_BITS-1:0];
    assign sticky = e4_sticky[lane] || (high && e4_top[lane][0]);
    assign pick = e4_scale[lane][high];
    assign exp = pick.exp;

    // Move a result below the normal range into the subnormal position
    assign shifted = {sig, {DENORM_MAX{1'b0}}} >> pick.shift;

    // Pick the kept bits, guard and sticky
    assign fraction = shifted[SHIFTED_BITS-2-:MANT_BITS-1];
    assign guard = shifted[SHIFTED_BITS-1-MANT_BITS];
    assign rest = |shifted[SHIFTED_BITS-2-MANT_BITS:0] || sticky;
    assign increment = round_up(e4_rm, sign, fraction[0], guard, rest);

    // Round, letting the carry run into the exponent field
    assign truncated = {pick.subnormal ? 8'd0 : exp[7:0], fraction};
    assign rounded = increment ? plus_one(truncated) : truncated;

    // Tininess after rounding, as if the exponent were unbounded
    assign normal_carry = &sig[SIG_BITS-1-:MANT_BITS] && round_up(
        e4_rm,
        sign,
        sig[SIG_BITS-MANT_BITS],
        sig[SIG_BITS-1-MANT_BITS],
        |sig[SIG_BITS-2-MANT_BITS:0] || sticky
    );
    assign tiny = pick.subnormal && !(exp == 10'sd0 && normal_carry);

    // Overflow and the final pattern
    assign huge = exp > 10'sd254 || (!pick.subnormal && rounded[30:23] == 8'hFF);
    assign to_infinity = e4_rm == FPCR_RM_NEAREST || (e4_rm == FPCR_RM_UP && !sign) ||
        (e4_rm == FPCR_RM_DOWN && sign);
    assign finite = huge ? {sign, to_infinity ? INFINITY : MAX_FINITE} : {sign, rounded};
    assign overflow = huge;
    assign inexact = huge || guard || rest;
    assign underflow = tiny && (guard || rest);

    // Flags {inexact, underflow, overflow, invalid}
    always_comb begin
      case (e4_lane[lane].kind)
        KIND_NAN: begin
          result[32*lane+:32] = CANONICAL_NAN;
          lane_flags[lane] = {3'b000, e4_lane[lane].invalid};
        end
        KIND_INF: begin
          result[32*lane+:32] = {e4_lane[lane].sign, INFINITY};
          lane_flags[lane] = 4'b0000;
        end
        KIND_ZERO: begin
          result[32*lane+:32] = {e4_lane[lane].sign, 31'd0};
          lane_flags[lane] = 4'b0000;
        end
        default: begin
          result[32*lane+:32] = finite;
          lane_flags[lane] = {inexact, underflow, overflow, 1'b0};
        end
      endcase
    end
  end

  assign flags = lane_flags[0] | lane_flags[1] | lane_flags[2] | lane_flags[3];

endmodule
