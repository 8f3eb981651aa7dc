// .M tile input steering

module fdsp_m_steer
  import fdsp_pkg::*;
(
    input logic [7:0] op,
    input logic window_swap,
    input logic [127:0] src1,
    input logic [127:0] src2,
    input logic [3:0][23:0] sig_a,
    input logic [3:0][23:0] sig_b,
    output logic [M_TILES-1:0][M_TILE_BITS-1:0] tile_a,
    output logic [M_TILES-1:0][M_TILE_BITS-1:0] tile_b,
    output logic [M_TILES-1:0] tile_negate
);

  localparam int unsigned HALVES = 8;

  logic [HALVES-1:0][15:0] a16;
  logic [HALVES-1:0][15:0] b16;
  logic [HALVES-1:0][15:0] window;

  assign a16 = src1;
  assign b16 = src2;

  // Take the FIR samples from the named pair first
  assign window = window_swap ? {src2[63:0], src2[127:64]} : src2;

  function automatic logic [M_TILE_BITS-1:0] extend(input logic [15:0] half, input logic signed_in);
    return {signed_in && half[15], half};
  endfunction

  // A word splits into a high tile input and an unsigned low one. A binary32 significand,
  // zero-extended to a word, splits the same way into its 8-bit and 16-bit parts.
  function automatic logic [M_TILE_BITS-1:0] low_part(input logic [15:0] half);
    return {1'b0, half};
  endfunction

  // Products that enter their sum negated
  always_comb begin
    tile_negate = '0;
    case (op)
      OP_CMPY2: tile_negate = 16'h0202;
      OP_CMPYR4: tile_negate = 16'h2222;
      OP_CMPYR4C: tile_negate = 16'h4444;
      OP_CMATMPY, OP_CMATMPYA, OP_CMATMPYR: tile_negate = 16'h0A0A;
      default: ;
    endcase
  end

  always_comb begin
    tile_a = '0;
    tile_b = '0;

    case (op)
      // One product per 32-bit lane
      OP_MPY4, OP_MPYU4, OP_MPYSU4: begin
        for (int lane = 0; lane < 4; lane++) begin
          tile_a[4*lane] = extend(a16[lane], op != OP_MPYU4);
          tile_b[4*lane] = extend(b16[lane], op == OP_MPY4);
        end
      end

      // One product per 16-bit lane
      OP_MPYR8, OP_MPYUR8, OP_MPYL8: begin
        for (int lane = 0; lane < 8; lane++) begin
          tile_a[2*lane] = extend(a16[lane], op != OP_MPYUR8);
          tile_b[2*lane] = extend(b16[lane], op != OP_MPYUR8);
        end
      end

      OP_DOTP4, OP_DOTP4A: begin
        for (int lane = 0; lane < 4; lane++) begin
          tile_a[4*lane]   = extend(a16[2*lane], 1'b1);
          tile_b[4*lane]   = extend(b16[2*lane], 1'b1);
          tile_a[4*lane+1] = extend(a16[2*lane+1], 1'b1);
          tile_b[4*lane+1] = extend(b16[2*lane+1], 1'b1);
        end
      end

      // Output j takes taps k against samples j+k
      OP_FIRS4, OP_FIRS4A: begin
        for (int lane = 0; lane < 4; lane++) begin
          for (int tap = 0; tap < 4; tap++) begin
            tile_a[4*lane+tap] = extend(a16[tap], 1'b1);
            tile_b[4*lane+tap] = extend(window[lane+tap], 1'b1);
          end
        end
      end

      // Real part on tiles 8i and 8i+1, imaginary part on 8i+4 and 8i+5
      OP_CMPY2: begin
        for (int lane = 0; lane < 2; lane++) begin
          tile_a[8*lane]   = extend(a16[2*lane], 1'b1);
          tile_b[8*lane]   = extend(b16[2*lane], 1'b1);
          tile_a[8*lane+1] = extend(a16[2*lane+1], 1'b1);
          tile_b[8*lane+1] = extend(b16[2*lane+1], 1'b1);
          tile_a[8*lane+4] = extend(a16[2*lane], 1'b1);
          tile_b[8*lane+4] = extend(b16[2*lane+1], 1'b1);
          tile_a[8*lane+5] = extend(a16[2*lane+1], 1'b1);
          tile_b[8*lane+5] = extend(b16[2*lane], 1'b1);
        end
      end

      // Real part on tiles 4i and 4i+1, imaginary part on 4i+2 and 4i+3
      OP_CMPYR4, OP_CMPYR4C: begin
        for (int lane = 0; lane < 4; lane++) begin
          tile_a[4*lane]   = extend(a16[2*lane], 1'b1);
          tile_b[4*lane]   = extend(b16[2*lane], 1'b1);
          tile_a[4*lane+1] = extend(a16[2*lane+1], 1'b1);
          tile_b[4*lane+1] = extend(b16[2*lane+1], 1'b1);
          tile_a[4*lane+2] = extend(a16[2*lane], 1'b1);
          tile_b[4*lane+2] = extend(b16[2*lane+1], 1'b1);
          tile_a[4*lane+3] = extend(a16[2*lane+1], 1'b1);
          tile_b[4*lane+3] = extend(b16[2*lane], 1'b1);
        end
      end

      // Column c of the matrix: y_c.re on tiles 8c to 8c+3, y_c.im on 8c+4 to 8c+7
      OP_CMATMPY, OP_CMATMPYA, OP_CMATMPYR: begin
        for (int col = 0; col < 2; col++) begin
          for (int row = 0; row < 2; row++) begin
            tile_a[8*col+2*row]   = extend(a16[4*row+2*col], 1'b1);
            tile_b[8*col+2*row]   = extend(b16[2*row], 1'b1);
            tile_a[8*col+2*row+1] = extend(a16[4*row+2*col+1], 1'b1);
            tile_b[8*col+2*row+1] = extend(b16[2*row+1], 1'b1);
            tile_a[8*col+2*row+4] = extend(a16[4*row+2*col+1], 1'b1);
            tile_b[8*col+2*row+4] = extend(b16[2*row], 1'b1);
            tile_a[8*col+2*row+5] = extend(a16[4*row+2*col], 1'b1);
            tile_b[8*col+2*row+5] = extend(b16[2*row+1], 1'b1);
          end
        end
      end

      // Four tiles per word product: low x low, high x high, high x low, low x high
      OP_MPY32L4, OP_MPY32RH4, OP_MPY32F2, OP_MPY32UF2: begin
        for (int lane = 0; lane < 4; lane++) begin
          if (lane < 2 || op == OP_MPY32L4 || op == OP_MPY32RH4) begin
            tile_a[4*lane]   = low_part(a16[2*lane]);
            tile_b[4*lane]   = low_part(b16[2*lane]);
            tile_a[4*lane+1] = extend(a16[2*lane+1], op != OP_MPY32UF2);
            tile_b[4*lane+1] = extend(b16[2*lane+1], op != OP_MPY32UF2);
            tile_a[4*lane+2] = extend(a16[2*lane+1], op != OP_MPY32UF2);
            tile_b[4*lane+2] = low_part(b16[2*lane]);
            tile_a[4*lane+3] = low_part(a16[2*lane]);
            tile_b[4*lane+3] = extend(b16[2*lane+1], op != OP_MPY32UF2);
          end
        end
      end

      // Binary32 significands as unsigned word products
      OP_FMPY4, OP_FCMPY: begin
        for (int lane = 0; lane < 4; lane++) begin
          tile_a[4*lane]   = low_part(sig_a[lane][15:0]);
          tile_b[4*lane]   = low_part(sig_b[lane][15:0]);
          tile_a[4*lane+1] = low_part({8'd0, sig_a[lane][23:16]});
          tile_b[4*lane+1] = low_part({8'd0, sig_b[lane][23:16]});
          tile_a[4*lane+2] = low_part({8'd0, sig_a[lane][23:16]});
          tile_b[4*lane+2] = low_part(sig_b[lane][15:0]);
          tile_a[4*lane+3] = low_part(sig_a[lane][15:0]);
          tile_b[4*lane+3] = low_part({8'd0, sig_b[lane][23:16]});
        end
      end

      default: ;
    endcase
  end

endmodule
