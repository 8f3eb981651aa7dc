// .M tile testbench

module fdsp_m_tile_tb;
  import fdsp_pkg::*;

  localparam int unsigned WIDTH = M_PRODUCT_BITS;
  localparam int unsigned ROWS = 9;
  localparam longint LOW = -(longint'(1) << (M_TILE_BITS - 1));
  localparam longint HIGH = (longint'(1) << (M_TILE_BITS - 1)) - 1;

  logic [M_TILE_BITS-1:0] a;
  logic [M_TILE_BITS-1:0] b;
  logic negate;
  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;

  fdsp_m_tile u_tile (
      .a(a),
      .b(b),
      .negate(negate),
      .sum(sum),
      .carry(carry)
  );

  // The tile leaves out 2^17 for each of its nine radix-4 rows, row i at weight 4^i
  function automatic longint offset();
    longint total;
    total = 0;
    for (int row = 0; row < ROWS; row++) total += longint'(1) << (M_TILE_BITS + 2 * row);
    return total;
  endfunction

  longint unsigned checks;
  longint unsigned errors;
  longint unsigned wraps;
  longint unsigned top_bits;

  task automatic check(longint x, longint y, bit negated);
    longint product;
    longint unsigned vectors;
    longint unsigned modular;
    longint unsigned expected;
    longint unsigned mask;
    longint signed_sum;

    a = M_TILE_BITS'(x);
    b = M_TILE_BITS'(y);
    negate = negated;
    #1;
    product = negated ? -(x * y) : x * y;
    mask = (longint'(1) << WIDTH) - 1;

    // Vectors plus the correction, taken at their own width
    vectors = longint'(sum) + longint'(carry);
    modular = (vectors - longint'(offset())) & mask;
    expected = longint'(product) & mask;

    // Nothing may carry past the top column
    checks++;
    if (modular != expected || vectors != longint'(product + offset())) begin
      errors++;
      if (errors <= 10) begin
        $error("[tile] a %0d b %0d negate %0b: sum %h carry %h add to %h, expected %h", x, y,
               negated, sum, carry, vectors, product + offset());
      end
    end

    // Count vectors whose two's-complement sum overflows their width
    signed_sum = longint'($signed(sum)) + longint'($signed(carry));
    if (signed_sum >= (longint'(1) << (WIDTH - 1)) || signed_sum < -(longint'(1) << (WIDTH - 1)))
      wraps++;
    if (sum[WIDTH-1] || carry[WIDTH-1]) top_bits++;
  endtask

  initial begin
    longint corners[$];
    int count;
    int seed;

    if (!$value$plusargs("count=%d", count)) count = 200000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    wraps = 0;
    top_bits = 0;

    // Ends of the range, powers of two and alternating patterns
    corners = '{LOW, LOW + 1, -32769, -32768, -32767, -2, -1, 0, 1, 2, 3, 32767, 32768, 65534,
                HIGH, 'h0AAAA, 'h05555, -'h0AAAA, -'h05555, 'h0FF00, 'h000FF, -'h00100};
    for (int bit_index = 2; bit_index < M_TILE_BITS - 1; bit_index++) begin
      corners.push_back(longint'(1) << bit_index);
      corners.push_back(-(longint'(1) << bit_index));
      corners.push_back((longint'(1) << bit_index) - 1);
    end
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        check(corners[i], corners[j], 1'b0);
        check(corners[i], corners[j], 1'b1);
      end
    end
    $display("[tile] %0d corner products checked, %0d errors", checks, errors);

    // Every multiplier value against the ends of the multiplicand range
    for (longint y = LOW; y <= HIGH; y++) begin
      check(LOW, y, 1'(y[0]));
      check(HIGH, y, 1'(y[1]));
    end
    $display("[tile] %0d products checked after the full multiplier sweep, %0d errors", checks,
             errors);

    // Random operands
    for (int n = 0; n < count; n++) begin
      check(longint'($signed(M_TILE_BITS'($urandom))), longint'($signed(M_TILE_BITS'($urandom))),
            1'($urandom));
      if (n % 50000 == 49999) $display("[tile] %0d random products checked", n + 1);
    end

    $display("[tile] %0d products, %0d with a two's-complement overflow of the vectors, %0d with a top bit set",
             checks, wraps, top_bits);
    if (wraps == 0 || top_bits == 0) begin
      errors++;
      $error("[tile] the vectors never overflowed their width or never set a top bit");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
