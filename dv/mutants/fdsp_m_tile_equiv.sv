// .M multiplier tile with flat ports

module fdsp_m_tile_equiv
  import fdsp_pkg::*;
(
    input logic [M_TILE_BITS-1:0] a,
    input logic [M_TILE_BITS-1:0] b,
    input logic negate,
    output logic [M_PRODUCT_BITS-1:0] sum,
    output logic [M_PRODUCT_BITS-1:0] carry
);

  fdsp_m_tile u_tile (
      .a(a),
      .b(b),
      .negate(negate),
      .sum(sum),
      .carry(carry)
  );

endmodule
