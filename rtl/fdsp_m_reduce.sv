// .M product reduction

module fdsp_m_reduce
  import fdsp_pkg::*;
#(
    parameter int unsigned NARROW_BITS = 36,
    parameter int unsigned WIDE_BITS   = 64
) (
    input logic [7:0] op,
    input logic word_products,
    input logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] sum,
    input logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] carry,
    output logic [7:0][NARROW_BITS-1:0] narrow,
    output logic [3:0][WIDE_BITS-1:0] wide
);

  localparam int unsigned TILE_ROWS = (M_TILE_BITS + 1) / 2;

  typedef logic [WIDE_BITS-1:0] vector_t;

  // A tile's vectors add to its product plus one bit above each Booth row
  function automatic vector_t tile_offset();
    vector_t offset;
    offset = '0;
    for (int row = 0; row < TILE_ROWS; row++) offset[M_TILE_BITS+2*row] = 1'b1;
    return offset;
  endfunction

  localparam vector_t OFFSET = tile_offset();
  localparam vector_t PAIR_CORRECTION = -(2 * OFFSET);
  localparam vector_t GROUP_CORRECTION = -(4 * OFFSET);
  localparam vector_t WORD_CORRECTION = -(OFFSET + (OFFSET << 17) + (OFFSET << 32));

  function automatic vector_t compress_sum(input vector_t x, input vector_t y, input vector_t z);
    return x ^ y ^ z;
  endfunction

  function automatic vector_t compress_carry(input vector_t x, input vector_t y, input vector_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  vector_t narrow_constant;
  vector_t wide_constant;

  // One constant per result removes the tile offsets and adds the rounding bit
  always_comb begin
    narrow_constant = PAIR_CORRECTION;
    wide_constant   = word_products ? WORD_CORRECTION : GROUP_CORRECTION;
    case (op)
      OP_MPYR8, OP_CMPYR4, OP_CMPYR4C: narrow_constant = PAIR_CORRECTION + (vector_t'(1) << 14);
      OP_MPYUR8: narrow_constant = PAIR_CORRECTION + (vector_t'(1) << 15);
      OP_CMATMPYR: wide_constant = GROUP_CORRECTION + (vector_t'(1) << 14);
      OP_MPY32RH4: wide_constant = WORD_CORRECTION + (vector_t'(1) << 31);
      default: ;
    endcase
  end

  // Pairs of products for the 16-bit results
  for (genvar result = 0; result < 8; result++) begin : g_narrow
    vector_t [4:0] term;
    vector_t [2:0] level1;
    vector_t [2:0] level2;
    vector_t [1:0] level3;

    assign term[0] = vector_t'(sum[2*result]);
    assign term[1] = vector_t'(carry[2*result]);
    assign term[2] = vector_t'(sum[2*result+1]);
    assign term[3] = vector_t'(carry[2*result+1]);
    assign term[4] = narrow_constant;

    // Compress five terms to two
    assign level1[0] = compress_sum(term[0], term[1], term[2]);
    assign level1[1] = compress_carry(term[0], term[1], term[2]);
    assign level1[2] = term[3];
    assign level2[0] = compress_sum(level1[0], level1[1], level1[2]);
    assign level2[1] = compress_carry(level1[0], level1[1], level1[2]);
    assign level2[2] = term[4];
    assign level3[0] = compress_sum(level2[0], level2[1], level2[2]);
    assign level3[1] = compress_carry(level2[0], level2[1], level2[2]);

    assign narrow[result] = level3[0][NARROW_BITS-1:0] + level3[1][NARROW_BITS-1:0];
  end

  // Groups of four products for the 32-bit and 64-bit results
  for (genvar result = 0; result < 4; result++) begin : g_wide
    vector_t [8:0] term;
    vector_t [5:0] level1;
    vector_t [3:0] level2;
    vector_t [2:0] level3;
    vector_t [1:0] level4;

    // A word product is high x high above low x low, with both cross products at bit 16
    always_comb begin
      for (int tile = 0; tile < 4; tile++) begin
        term[2*tile]   = vector_t'(sum[4*result+tile]);
        term[2*tile+1] = vector_t'(carry[4*result+tile]);
      end
      if (word_products) begin
        term[2] = term[2] << 32;
        term[3] = term[3] << 32;
        term[4] = term[4] << 16;
        term[5] = term[5] << 16;
        term[6] = term[6] << 16;
        term[7] = term[7] << 16;
      end
      term[8] = wide_constant;
    end

    // Compress nine terms to two
    for (genvar group = 0; group < 3; group++) begin : g_level1
      assign level1[2*group] = compress_sum(term[3*group], term[3*group+1], term[3*group+2]);
      assign level1[2*group+1] = compress_carry(term[3*group], term[3*group+1], term[3*group+2]);
    end

    for (genvar group = 0; group < 2; group++) begin : g_level2
      assign level2[2*group] = compress_sum(level1[3*group], level1[3*group+1], level1[3*group+2]);
      assign level2[2*group+1] = compress_carry(level1[3*group], level1[3*group+1],
                                                level1[3*group+2]);
    end

    assign level3[0] = compress_sum(level2[0], level2[1], level2[2]);
    assign level3[1] = compress_carry(level2[0], level2[1], level2[2]);
    assign level3[2] = level2[3];
    assign level4[0] = compress_sum(level3[0], level3[1], level3[2]);
    assign level4[1] = compress_carry(level3[0], level3[1], level3[2]);

    assign wide[result] = level4[0] + level4[1];
  end

endmodule
