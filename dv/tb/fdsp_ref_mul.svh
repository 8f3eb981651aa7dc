// .M instructions of the reference model

  typedef class fdsp_ref_model;

  localparam int M_LATENCY = 4;

  // The accumulator is read as a packet issued this many cycles later would read it
  localparam int M_ACC_READ = 3;

  // Operand sizes in registers
  typedef struct {
    int src1;
    int src2;
    int dst;
  } m_shape_t;

  // An accumulating instruction waiting for its destination read
  typedef struct {
    int due;
    int side;
    int dst;
    int op;
    bit [127:0] a;
    bit [127:0] b;
    bit upper;
    bit sat;
  } m_flight_t;

  function automatic bit m_shape(int op, output m_shape_t shape);
    case (op)
      'h00, 'h01, 'h02, 'h18, 'h19, 'h20, 'h32, 'h33, 'h39: shape = '{2, 2, 4};
      'h08, 'h09, 'h0A, 'h10, 'h11, 'h21, 'h22, 'h30, 'h31, 'h38: shape = '{4, 4, 4};
      'h28, 'h29: shape = '{4, 2, 4};
      'h2A: shape = '{4, 2, 2};
      default: begin
        shape = '{0, 0, 0};
        return 0;
      end
    endcase
    return 1;
  endfunction

  function automatic bit m_accumulates(int op);
    return op == 'h11 || op == 'h19 || op == 'h29;
  endfunction

  // Register alignment, and x only on a pair src2
  function automatic void m_decode(ref decoded_t d, ref bit bad);
    m_shape_t shape;
    d.cls = CL_MUL;
    d.reads_cross = d.x;
    if (!m_shape(d.op, shape)) begin
      bad = 1;
      return;
    end
    if (d.src1 % shape.src1 != 0 || d.src2 % shape.src2 != 0 || d.dst % shape.dst != 0) bad = 1;
    if (d.x && shape.src2 != 2) bad = 1;

    // FIRS4 and FIRS4A read the whole quad of their src2 pair, too wide for the cross path
    if (d.x && (d.op == 'h18 || d.op == 'h19)) bad = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic on operand values; a is src1, b is src2
  // ---------------------------------------------------------------------------

  function automatic longint m_signed(bit [127:0] value, int width, int index);
    bit [63:0] field;
    field = 64'((value >> (width * index)) & ((128'd1 << width) - 1));
    if (width < 64 && field[width-1]) field = field | ~((64'd1 << width) - 1);
    return longint'(field);
  endfunction

  function automatic longint m_unsigned(bit [127:0] value, int width, int index);
    return longint'((value >> (width * index)) & ((128'd1 << width) - 1));
  endfunction

  // Fit an exact value to a signed lane of the given width, as the lane mode says
  function automatic longint m_fit(longint value, int width, bit sat, ref bit satf);
    longint top, bottom;
    top = (longint'(1) << (width - 1)) - 1;
    bottom = -(longint'(1) << (width - 1));
    if (sat && value > top) begin
      satf = 1;
      return top;
    end
    if (sat && value < bottom) begin
      satf = 1;
      return bottom;
    end
    return value;
  endfunction

  function automatic void m_place(ref bit [127:0] result, input longint value, input int width,
                                input int index);
    result |= (128'(value) & ((128'd1 << width) - 1)) << (width * index);
  endfunction

  // Complex product of 16-bit parts, conjugating b on request
  function automatic void m_complex(longint a_re, longint a_im, longint b_re, longint b_im,
                                    bit conjugate, output longint re, output longint im);
    if (conjugate) begin
      re = a_re * b_re + a_im * b_im;
      im = a_im * b_re - a_re * b_im;
    end else begin
      re = a_re * b_re - a_im * b_im;
      im = a_re * b_im + a_im * b_re;
    end
  endfunction

  function automatic longint m_round15(longint value);
    return (value + (longint'(1) << 14)) >>> 15;
  endfunction

  // Result of one integer .M instruction. For FIRS4, b is the whole quad and
  // upper says that src2 names its upper pair. acc is the destination quad.
  function automatic bit [127:0] m_result(int op, bit [127:0] a, bit [127:0] b, bit [127:0] acc,
                                          bit upper, bit sat, output bit satf);
    bit [127:0] result;
    longint sum, re, im, part_re, part_im;
    longint x[8];
    longint y_re[2], y_im[2];
    bit [63:0] wide;
    result = 0;
    satf   = 0;
    case (op)
      // Four 16-bit products
      'h00, 'h01, 'h02: begin
        for (int i = 0; i < 4; i++) begin
          sum = (op == 'h01) ? m_unsigned(a, 16, i) : m_signed(a, 16, i);
          sum = sum * ((op == 'h00) ? m_signed(b, 16, i) : m_unsigned(b, 16, i));
          m_place(result, sum, 32, i);
        end
      end

      // Eight 16-bit products, rounded or low half
      'h08, 'h09, 'h0A: begin
        for (int i = 0; i < 8; i++) begin
          case (op)
            'h08: sum = m_fit(m_round15(m_signed(a, 16, i) * m_signed(b, 16, i)), 16, sat, satf);
            'h09: sum = (m_unsigned(a, 16, i) * m_unsigned(b, 16, i) + (longint'(1) << 15)) >> 16;
            default: sum = m_signed(a, 16, i) * m_signed(b, 16, i);
          endcase
          m_place(result, sum, 16, i);
        end
      end

      // Dot products of lane pairs
      'h10, 'h11: begin
        for (int i = 0; i < 4; i++) begin
          sum = m_signed(a, 16, 2 * i) * m_signed(b, 16, 2 * i) +
              m_signed(a, 16, 2 * i + 1) * m_signed(b, 16, 2 * i + 1);
          if (op == 'h11) sum += m_signed(acc, 32, i);
          m_place(result, m_fit(sum, 32, sat, satf), 32, i);
        end
      end

      // FIR window over the quad, starting at the named pair
      'h18, 'h19: begin
        for (int k = 0; k < 8; k++) x[k] = m_signed(b, 16, (k + (upper ? 4 : 0)) % 8);
        for (int j = 0; j < 4; j++) begin
          sum = 0;
          for (int k = 0; k < 4; k++) sum += m_signed(a, 16, k) * x[j+k];
          if (op == 'h19) sum += m_signed(acc, 32, j);
          m_place(result, m_fit(sum, 32, sat, satf), 32, j);
        end
      end

      // Two complex products to 32-bit parts
      'h20: begin
        for (int i = 0; i < 2; i++) begin
          m_complex(m_signed(a, 16, 2 * i), m_signed(a, 16, 2 * i + 1), m_signed(b, 16, 2 * i),
                    m_signed(b, 16, 2 * i + 1), 0, re, im);
          m_place(result, m_fit(re, 32, sat, satf), 32, 2 * i);
          m_place(result, m_fit(im, 32, sat, satf), 32, 2 * i + 1);
        end
      end

      // Four rounded complex products
      'h21, 'h22: begin
        for (int i = 0; i < 4; i++) begin
          m_complex(m_signed(a, 16, 2 * i), m_signed(a, 16, 2 * i + 1), m_signed(b, 16, 2 * i),
                    m_signed(b, 16, 2 * i + 1), op == 'h22, re, im);
          m_place(result, m_fit(m_round15(re), 16, sat, satf), 16, 2 * i);
          m_place(result, m_fit(m_round15(im), 16, sat, satf), 16, 2 * i + 1);
        end
      end

      // Vector [x0 x1] times the matrix in src1
      'h28, 'h29, 'h2A: begin
        for (int column = 0; column < 2; column++) begin
          m_complex(m_signed(b, 16, 0), m_signed(b, 16, 1), m_signed(a, 16, 2 * column),
                    m_signed(a, 16, 2 * column + 1), 0, re, im);
          m_complex(m_signed(b, 16, 2), m_signed(b, 16, 3), m_signed(a, 16, 4 + 2 * column),
                    m_signed(a, 16, 5 + 2 * column), 0, part_re, part_im);
          y_re[column] = re + part_re;
          y_im[column] = im + part_im;
        end
        for (int column = 0; column < 2; column++) begin
          if (op == 'h2A) begin
            m_place(result, m_fit(m_round15(y_re[column]), 16, sat, satf), 16, 2 * column);
            m_place(result, m_fit(m_round15(y_im[column]), 16, sat, satf), 16, 2 * column + 1);
          end else begin
            re = y_re[column];
            im = y_im[column];
            if (op == 'h29) begin
              re += m_signed(acc, 32, 2 * column);
              im += m_signed(acc, 32, 2 * column + 1);
            end
            m_place(result, m_fit(re, 32, sat, satf), 32, 2 * column);
            m_place(result, m_fit(im, 32, sat, satf), 32, 2 * column + 1);
          end
        end
      end

      // Four 32-bit products, low word or rounded high word
      'h30, 'h31: begin
        for (int i = 0; i < 4; i++) begin
          sum = m_signed(a, 32, i) * m_signed(b, 32, i);
          if (op == 'h31) sum = (sum + (longint'(1) << 31)) >>> 32;
          m_place(result, sum, 32, i);
        end
      end

      // Two full 64-bit products
      'h32: begin
        for (int i = 0; i < 2; i++) m_place(result, m_signed(a, 32, i) * m_signed(b, 32, i), 64, i);
      end
      'h33: begin
        for (int i = 0; i < 2; i++) begin
          wide = 64'(m_unsigned(a, 32, i)) * 64'(m_unsigned(b, 32, i));
          result[64*i+:64] = wide;
        end
      end

      default: ;
    endcase
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue, accumulator read and write collisions inside the model
  // ---------------------------------------------------------------------------

  class fdsp_ref_mul;
    m_flight_t flights[$];

    // Effects of the packet being checked
    m_flight_t fx_flights[$];
    int fx_satf_land[$];

    function void reset();
      flights.delete();
      fx_flights.delete();
      fx_satf_land.delete();
    endfunction

    function bit [127:0] read_regs(fdsp_ref_model model, int side, int first, int count);
      bit [127:0] value;
      value = 0;
      for (int r = 0; r < count; r++) value[32*r+:32] = model.regs[side][first+r];
      return value;
    endfunction

    // Start of an issue cycle, after the writes of the cycle have landed
    function void begin_cycle(fdsp_ref_model model);
      m_flight_t keep[$];
      bit [127:0] acc;
      bit [127:0] value;
      bit satf;
      bit found;
      fx_flights.delete();
      fx_satf_land.delete();
      foreach (flights[i]) begin
        if (flights[i].due != model.cycle) begin
          keep.push_back(flights[i]);
          continue;
        end

        // Read the destination and finish the write already in flight
        acc = read_regs(model, flights[i].side, flights[i].dst, 4);
        value = m_result(flights[i].op, flights[i].a, flights[i].b, acc, flights[i].upper,
                         flights[i].sat, satf);
        found = 0;
        foreach (model.pending[j]) begin
          if (model.pending[j].land == model.cycle + 1 && model.pending[j].side == flights[i].side &&
              model.pending[j].reg_num == flights[i].dst && model.pending[j].width == WIDTH_128) begin
            model.pending[j].data = value;
            found = 1;
          end
        end
        if (!found)
          $error("model: accumulation into %s%0d has no write in flight",
                 flights[i].side ? "B" : "A", flights[i].dst);
        if (satf) model.pending_hw.push_back('{model.cycle + 1, CTL_LMR, 32'h2});
      end
      flights = keep;
    endfunction

    // Execute one .M instruction whose predicate is true
    function void issue(fdsp_ref_model model, decoded_t d);
      m_shape_t shape;
      m_flight_t flight;
      bit [127:0] a, b;
      bit satf;
      bit [3:0] flags;
      int src_side;
      int width;
      void'(m_shape(d.op, shape));
      src_side = d.x ? 1 - d.side : d.side;
      a = read_regs(model, d.side, d.src1, shape.src1);
      flight.upper = 0;
      if (d.op == 'h18 || d.op == 'h19) begin
        b = read_regs(model, src_side, d.src2 & ~3, 4);
        flight.upper = d.src2[1];
      end else b = read_regs(model, src_side, d.src2, shape.src2);
      width = (shape.dst == 4) ? WIDTH_128 : WIDTH_64;

      // The accumulating forms get their value three cycles later
      if (m_accumulates(d.op)) begin
        flight.due = model.cycle + M_ACC_READ;
        flight.side = d.side;
        flight.dst = d.dst;
        flight.op = d.op;
        flight.a = a;
        flight.b = b;
        flight.sat = model.lmr[0];
        fx_flights.push_back(flight);
        model.add_write(model.cycle + M_LATENCY, d.side, d.dst, width, '0);
      end else if (fp_m_op(d.op)) begin
        // Join the packet's binary32 flags, which land in FPCR at latency 4
        flags = 0;
        model.add_write(model.cycle + M_LATENCY, d.side, d.dst, width,
                        fp_m_result(d.op, a, b, int'(model.fpcr[1:0]), flags));
        model.fx_fp_flags |= flags;
      end else begin
        model.add_write(model.cycle + M_LATENCY, d.side, d.dst, width,
                        m_result(d.op, a, b, '0, flight.upper, model.lmr[0], satf));
        if (satf) fx_satf_land.push_back(model.cycle + M_LATENCY);
      end
    endfunction

    // A latency-1 write into the quad of an accumulation issued one or two cycles ago
    function bit collision(fdsp_ref_model model);
      int age;
      foreach (model.fx_writes[i]) begin
        if (model.fx_writes[i].land != model.cycle + 1) continue;
        foreach (flights[j]) begin
          age = model.cycle - (flights[j].due - M_ACC_READ);
          if (age < 1 || age > 2 || flights[j].side != model.fx_writes[i].side) continue;
          if (model.fx_writes[i].reg_num < flights[j].dst + 4 &&
              flights[j].dst < model.fx_writes[i].reg_num + (1 << model.fx_writes[i].width))
            return 1;
        end
      end
      return 0;
    endfunction

    function void commit(fdsp_ref_model model);
      foreach (fx_flights[i]) flights.push_back(fx_flights[i]);
      foreach (fx_satf_land[i]) model.pending_hw.push_back('{fx_satf_land[i], CTL_LMR, 32'h2});
    endfunction
  endclass
