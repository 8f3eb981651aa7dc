// .M 17x17 multiplier tile

module fdsp_m_tile
  import fdsp_pkg::*;
(
    input logic [M_TILE_BITS-1:0] a,
    input logic [M_TILE_BITS-1:0] b,
    input logic negate,
    output logic [M_PRODUCT_BITS-1:0] sum,
    output logic [M_PRODUCT_BITS-1:0] carry
);

  localparam int unsigned ROWS = (M_TILE_BITS + 1) / 2;
  localparam int unsigned ROW_BITS = M_TILE_BITS + 1;
  localparam int unsigned WIDTH = M_PRODUCT_BITS;

  typedef logic [WIDTH-1:0] vector_t;

  // Compress three rows to two. The carry out of the top column is dropped, which is safe because
  // every bit of the tree has a positive weight and the rows always add to less than 2^34.
  function automatic vector_t compress_sum(input vector_t x, input vector_t y, input vector_t z);
    return x ^ y ^ z;
  endfunction

  function automatic vector_t compress_carry(input vector_t x, input vector_t y, input vector_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Multiples of a
  logic [ROW_BITS-1:0] single;
  logic [ROW_BITS-1:0] double;
  logic [ROW_BITS:0] recode;

  assign single = {a[M_TILE_BITS-1], a};
  assign double = {a, 1'b0};
  assign recode = {b[M_TILE_BITS-1], b, 1'b0};

  // Form the radix-4 Booth rows. Each row's sign bit enters inverted and the 2^17 that this adds
  // at the row's weight is left in, so the vectors add to the product plus the sum of 2^(17+2i)
  // over the rows. E3 takes that sum off with its constant for the result, because a constant
  // inside the tile would make the vectors wrap. A negated product flips the sign of every digit.
  vector_t [ROWS:0] term;
  vector_t signs;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [2:0] window;
    logic take_single;
    logic take_double;
    logic row_negative;
    logic [ROW_BITS-1:0] multiple;
    logic [ROW_BITS-1:0] bits;

    assign window = recode[2*row+:3];
    assign take_single = window[1] ^ window[0];
    assign take_double = (window == 3'b100) || (window == 3'b011);
    assign row_negative = window[2] ^ negate;

    always_comb begin
      multiple = '0;
      if (take_single) multiple = single;
      if (take_double) multiple = double;
    end

    assign bits = multiple ^ {ROW_BITS{row_negative}};
    assign term[row] = vector_t'({~bits[ROW_BITS-1], bits[ROW_BITS-2:0]}) << (2 * row);
    assign signs[2*row] = row_negative;
    if (row < ROWS - 1) begin : g_gap
      assign signs[2*row+1] = 1'b0;
    end
  end

  assign signs[WIDTH-1:2*ROWS-1] = '0;
  assign term[ROWS] = signs;

  // Wallace tree of 3:2 compressors, ten rows to two
  vector_t [6:0] level1;
  vector_t [4:0] level2;
  vector_t [3:0] level3;
  vector_t [2:0] level4;

  for (genvar group = 0; group < 3; group++) begin : g_level1
    assign level1[2*group] = compress_sum(term[3*group], term[3*group+1], term[3*group+2]);
    assign level1[2*group+1] = compress_carry(term[3*group], term[3*group+1], term[3*group+2]);
  end
  assign level1[6] = term[9];

  for (genvar group = 0; group < 2; group++) begin : g_level2
    assign level2[2*group] = compress_sum(level1[3*group], level1[3*group+1], level1[3*group+2]);
    assign level2[2*group+1] = compress_carry(level1[3*group], level1[3*group+1],
                                              level1[3*group+2]);
  end
  assign level2[4] = level1[6];

  assign level3[0] = compress_sum(level2[0], level2[1], level2[2]);
  assign level3[1] = compress_carry(level2[0], level2[1], level2[2]);
  assign level3[2] = level2[3];
  assign level3[3] = level2[4];

  assign level4[0] = compress_sum(level3[0], level3[1], level3[2]);
  assign level4[1] = compress_carry(level3[0], level3[1], level3[2]);
  assign level4[2] = level3[3];

  assign sum = compress_sum(level4[0], level4[1], level4[2]);
  assign carry = compress_carry(level4[0], level4[1], level4[2]);

endmodule
