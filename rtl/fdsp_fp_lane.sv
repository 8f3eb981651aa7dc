// Binary32 add and convert lane

module fdsp_fp_lane
  import fdsp_pkg::*;
#(
    parameter logic CONVERT = 1'b1
) (
    input logic clk,
    input logic stall,
    input logic [1:0] op,
    input logic [1:0] rm,
    input logic [31:0] a,
    input logic [31:0] b,
    output logic [31:0] result,
    output logic [3:0] flags
);

  localparam logic [1:0] FP_SUB = OP_FSUB2[1:0];
  localparam logic [1:0] FP_INTSP = OP_INTSP[1:0];
  localparam logic [1:0] FP_SPINT = OP_SPINT[1:0];
  localparam logic [7:0] EXP_MAX = 8'hFF;
  localparam logic [7:0] EXP_INT_TOP = 8'd157;
  localparam logic [7:0] EXP_INT_LIMIT = 8'd158;
  localparam logic [31:0] INT_MIN_FLOAT = 32'hCF00_0000;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [30:0] INFINITY = 31'h7F80_0000;
  localparam logic [30:0] MAX_FINITE = 31'h7F7F_FFFF;
  localparam logic [31:0] INT_MAX = 32'h7FFF_FFFF;
  localparam logic [31:0] INT_MIN = 32'h8000_0000;
  localparam logic [5:0] ALIGN_MAX = 6'd32;

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_NAN,
    SPECIAL_INF,
    SPECIAL_INT
  } special_e;

  function automatic logic [5:0] leading_zeros(input logic [31:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) count = 6'(31 - i);
    end
    return count;
  endfunction

  // E1: unpack both operands
  logic a_sign;
  logic b_sign;
  logic [7:0] a_exp;
  logic [7:0] b_exp;
  logic [7:0] a_eff;
  logic [7:0] b_eff;
  logic [23:0] a_sig;
  logic [23:0] b_sig;
  logic a_nan;
  logic b_nan;
  logic a_snan;
  logic b_snan;
  logic a_inf;
  logic b_inf;

  assign a_sign = a[31];
  assign b_sign = b[31] ^ (op == FP_SUB);
  assign a_exp  = a[30:23];
  assign b_exp  = b[30:23];
  assign a_eff  = (a_exp == '0) ? 8'd1 : a_exp;
  assign b_eff  = (b_exp == '0) ? 8'd1 : b_exp;
  assign a_sig  = {a_exp != '0, a[22:0]};
  assign b_sig  = {b_exp != '0, b[22:0]};
  assign a_nan  = a_exp == EXP_MAX && a[22:0] != '0;
  assign b_nan  = b_exp == EXP_MAX && b[22:0] != '0;
  assign a_snan = a_nan && !a[22];
  assign b_snan = b_nan && !b[22];
  assign a_inf  = a_exp == EXP_MAX && a[22:0] == '0;
  assign b_inf  = b_exp == EXP_MAX && b[22:0] == '0;

  // E1: order the addends by magnitude
  // Only the sign waits for the full magnitude compare. The exponents alone give the larger
  // exponent and the alignment distance, and E2 swaps the significands.
  logic a_larger;
  logic a_exp_larger;
  logic big_sign;
  logic [7:0] big_eff;
  logic [7:0] exp_diff;
  logic eff_sub;
  logic add_nan;

  assign a_larger = a[30:0] >= b[30:0];
  assign a_exp_larger = a_eff >= b_eff;
  assign big_sign = a_larger ? a_sign : b_sign;
  assign big_eff = a_exp_larger ? a_eff : b_eff;
  assign exp_diff = a_exp_larger ? a_eff - b_eff : b_eff - a_eff;
  assign eff_sub = a_sign ^ b_sign;
  assign add_nan = a_nan || b_nan || (a_inf && b_inf && eff_sub);

  // E1: set up the stage registers by operation
  logic [31:0] e1_first;
  logic [31:0] e1_second;
  logic e1_swap;
  logic [5:0] e1_shift;
  logic e1_sub;
  logic [7:0] e1_exp;
  logic e1_sign;
  logic e1_zero_sign;
  logic e1_to_int;
  special_e e1_special;
  logic e1_invalid;

  always_comb begin
    e1_first = {1'b0, a_sig, 7'd0};
    e1_second = {1'b0, b_sig, 7'd0};
    e1_swap = !a_larger;
    e1_shift = (exp_diff > 8'(ALIGN_MAX)) ? ALIGN_MAX : exp_diff[5:0];
    e1_sub = eff_sub;
    e1_exp = big_eff;
    e1_sign = big_sign;
    e1_zero_sign = eff_sub ? (rm == FPCR_RM_DOWN) : big_sign;
    e1_to_int = 1'b0;
    e1_special = add_nan ? SPECIAL_NAN : (a_inf || b_inf) ? SPECIAL_INF : SPECIAL_NONE;
    e1_invalid = a_snan || b_snan || (a_inf && b_inf && eff_sub);

    if (CONVERT && op == FP_INTSP) begin
      e1_first = '0;
      e1_second = a;
      e1_swap = 1'b0;
      e1_shift = '0;
      e1_sub = a_sign;
      e1_exp = EXP_INT_TOP;
      e1_sign = a_sign;
      e1_zero_sign = 1'b0;
      e1_special = SPECIAL_NONE;
      e1_invalid = 1'b0;
    end

    // The integer sits at bit 0 after a right shift of 157 - exponent
    if (CONVERT && op == FP_SPINT) begin
      e1_first = '0;
      e1_second = {1'b0, a_sig, 7'd0};
      e1_swap = 1'b0;
      e1_shift = (a_eff < EXP_INT_TOP - 8'(ALIGN_MAX)) ? ALIGN_MAX : 6'(EXP_INT_TOP - a_eff);
      e1_sub = 1'b0;
      e1_exp = a_eff;
      e1_sign = a_sign && !a_nan;
      e1_zero_sign = 1'b0;
      e1_to_int = 1'b1;
      // Minus 2^31 is the one value at the limit that converts exactly
      e1_special = (a_exp >= EXP_INT_LIMIT) ? SPECIAL_INT : SPECIAL_NONE;
      e1_invalid = a_exp >= EXP_INT_LIMIT && a != INT_MIN_FLOAT;
    end
  end

  logic [31:0] e2_first;
  logic [31:0] e2_second;
  logic e2_swap;
  logic [5:0] e2_shift;
  logic e2_sub;
  logic [7:0] e2_exp;
  logic e2_sign;
  logic e2_zero_sign;
  logic e2_to_int;
  special_e e2_special;
  logic e2_invalid;
  logic [1:0] e2_rm;

  always_ff @(posedge clk) begin
    if (!stall) begin
      e2_first <= e1_first;
      e2_second <= e1_second;
      e2_swap <= e1_swap;
      e2_shift <= e1_shift;
      e2_sub <= e1_sub;
      e2_exp <= e1_exp;
      e2_sign <= e1_sign;
      e2_zero_sign <= e1_zero_sign;
      e2_to_int <= e1_to_int;
      e2_special <= e1_special;
      e2_invalid <= e1_invalid;
      e2_rm <= rm;
    end
  end

  // E2: put the larger addend first and align the smaller one
  logic [31:0] larger;
  logic [31:0] smaller;
  logic [63:0] aligned_wide;
  logic [31:0] aligned;
  logic aligned_guard;
  logic aligned_rest;
  logic [31:0] addend;

  assign larger = e2_swap ? e2_second : e2_first;
  assign smaller = e2_swap ? e2_first : e2_second;
  assign aligned_wide = {smaller, 32'd0} >> e2_shift;
  assign aligned = aligned_wide[63:32];
  assign aligned_guard = aligned_wide[31];
  assign aligned_rest = |aligned_wide[30:0];

  // Fold the bits shifted out into bit 0, which stays below every rounding position
  assign addend = {aligned[31:1], aligned[0] || aligned_guard || aligned_rest};

  // E2: set up one add for every operation, the larger addend first so that a sum is never
  // negative. SPINT adds its rounding increment as the carry in, and a negative result is
  // formed as the complement plus the inverted increment.
  logic int_increment;
  logic [31:0] sum_y;
  logic invert;
  logic carry_in;

  assign int_increment = round_up(e2_rm, e2_sign, aligned[0], aligned_guard, aligned_rest);
  assign sum_y = e2_to_int ? aligned : addend;
  assign invert = e2_to_int ? e2_sign : e2_sub;
  assign carry_in = e2_to_int ? e2_sign ^ int_increment : e2_sub;

  // E2: mark the top bits that must hold the leading one of a normal result, so that E3 finds
  // a subnormal result without waiting for the leading-zero count
  logic [31:0] normal_mask;

  assign normal_mask = (e2_exp >= 8'd31) ? '1 : ~(32'hFFFF_FFFF >> (e2_exp[4:0] + 5'd1));

  logic [31:0] e3_x;
  logic [31:0] e3_y;
  logic [31:0] e3_normal_mask;
  logic e3_carry_in;
  logic e3_int_inexact;
  logic [7:0] e3_exp;
  logic e3_sign;
  logic e3_zero_sign;
  logic e3_to_int;
  special_e e3_special;
  logic e3_invalid;
  logic [1:0] e3_rm;

  always_ff @(posedge clk) begin
    if (!stall) begin
      e3_x <= larger;
      e3_y <= invert ? ~sum_y : sum_y;
      e3_normal_mask <= normal_mask;
      e3_carry_in <= carry_in;
      e3_int_inexact <= aligned_guard || aligned_rest;
      e3_exp <= e2_exp;
      e3_sign <= e2_sign;
      e3_zero_sign <= e2_zero_sign;
      e3_to_int <= e2_to_int;
      e3_special <= e2_special;
      e3_invalid <= e2_invalid;
      e3_rm <= e2_rm;
    end
  end

  // E3: add and count the leading zeros of the sum
  logic [31:0] sum;
  logic [ 5:0] lead;

  assign sum  = e3_x + e3_y + 32'(e3_carry_in);
  assign lead = leading_zeros(sum);

  // E3: pick the normalizing shift
  // A sum whose leading one sits below exponent 1 is shifted by the exponent alone, which
  // leaves it in the subnormal position, so one shifter serves both cases.
  logic subnormal;
  logic [5:0] norm_shift;

  assign subnormal  = (sum & e3_normal_mask) == '0;
  assign norm_shift = subnormal ? e3_exp[5:0] : lead;

  logic [31:0] e4_sum;
  logic [5:0] e4_lead;
  logic e4_subnormal;
  logic [5:0] e4_shift;
  logic [7:0] e4_exp;
  logic e4_int_inexact;
  logic e4_sign;
  logic e4_zero_sign;
  logic e4_to_int;
  special_e e4_special;
  logic e4_invalid;
  logic [1:0] e4_rm;

  always_ff @(posedge clk) begin
    if (!stall) begin
      e4_sum <= sum;
      e4_lead <= lead;
      e4_subnormal <= subnormal;
      e4_shift <= norm_shift;
      e4_exp <= e3_exp;
      e4_int_inexact <= e3_int_inexact;
      e4_sign <= e3_sign;
      e4_zero_sign <= e3_zero_sign;
      e4_to_int <= e3_to_int;
      e4_special <= e3_special;
      e4_invalid <= e3_invalid;
      e4_rm <= e3_rm;
    end
  end

  // E4: normalize, dropping the leading one, which the exponent field stands for
  logic e4_zero;
  logic [30:0] normalized;
  logic [8:0] norm_exp;

  assign e4_zero = e4_lead == 6'd32;
  assign normalized = 31'(e4_sum << e4_shift);
  assign norm_exp = {1'b0, e4_exp} + 9'd1 - {3'b000, e4_lead};

  // E4: round to binary32, letting the carry run into the exponent field
  logic [7:0] exp_field;
  logic [22:0] fraction;
  logic guard;
  logic rest;
  logic increment;
  logic [30:0] rounded;

  assign exp_field = e4_subnormal ? 8'd0 : norm_exp[7:0];
  assign fraction = normalized[30:8];
  assign guard = normalized[7];
  assign rest = |normalized[6:0];
  assign increment = round_up(e4_rm, e4_sign, fraction[0], guard, rest);
  assign rounded = increment ? plus_one({exp_field, fraction}) : {exp_field, fraction};

  // E4: tininess after rounding, as if the exponent were unbounded
  // Only a sum one place below the normal range can round up into it, and its unbounded
  // significand is the subnormal one shifted up by one place.
  logic edge_carry;
  logic tiny;

  assign edge_carry = &normalized[30:7] &&
      round_up(e4_rm, e4_sign, normalized[7], normalized[6], |normalized[5:0]);
  assign tiny = e4_subnormal && !({3'b000, e4_lead} == {1'b0, e4_exp} + 9'd1 && edge_carry);

  // E4: overflow
  logic huge;
  logic to_infinity;
  logic [31:0] rounded_result;
  logic overflow;
  logic underflow;
  logic inexact;

  assign huge = !e4_subnormal && (norm_exp > 9'd254 || rounded[30:23] == EXP_MAX);
  assign to_infinity = e4_rm == FPCR_RM_NEAREST || (e4_rm == FPCR_RM_UP && !e4_sign) ||
      (e4_rm == FPCR_RM_DOWN && e4_sign);
  assign rounded_result = huge ? {e4_sign, to_infinity ? INFINITY : MAX_FINITE} :
      {e4_sign, rounded};
  assign overflow = huge;
  assign inexact = huge || guard || rest;
  assign underflow = tiny && (guard || rest);

  // E4: select the result and its flags {inexact, underflow, overflow, invalid}
  always_comb begin
    if (e4_special == SPECIAL_NAN) begin
      result = CANONICAL_NAN;
      flags  = {3'b000, e4_invalid};
    end else if (e4_special == SPECIAL_INF) begin
      result = {e4_sign, INFINITY};
      flags  = 4'b0000;
    end else if (e4_special == SPECIAL_INT) begin
      result = e4_sign ? INT_MIN : INT_MAX;
      flags  = {3'b000, e4_invalid};
    end else if (e4_to_int) begin
      result = e4_sum;
      flags  = {e4_int_inexact, 3'b000};
    end else if (e4_zero) begin
      result = {e4_zero_sign, 31'd0};
      flags  = 4'b0000;
    end else begin
      result = rounded_result;
      flags  = {inexact, underflow, overflow, 1'b0};
    end
  end

endmodule
