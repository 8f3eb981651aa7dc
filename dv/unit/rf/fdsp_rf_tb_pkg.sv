// Register file and operand routing reference and stimulus

package fdsp_rf_tb_pkg;
  import fdsp_pkg::*;

  localparam int unsigned MAX_DISTANCE = 6;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned ERROR_LIMIT = 20;

  // Kinds of operand read, for coverage
  localparam int unsigned KIND_OWN = 0;
  localparam int unsigned KIND_CROSS = 1;
  localparam int unsigned KIND_PRED = 2;
  localparam int unsigned KIND_WIDE = 3;
  localparam int unsigned KIND_STALL = 4;
  localparam int unsigned KINDS = 5;

  // Accumulator reads, for coverage
  localparam int unsigned ACC_DISTANCE = 5;
  localparam int unsigned ACC_PLAIN = 0;
  localparam int unsigned ACC_STALLED = 1;

  // Routed slot with the decode that DC makes of it
  typedef struct packed {
    logic valid;
    logic [31:0] instr;
    dec_t pd;
  } tb_uop_t;

  typedef struct packed {
    logic valid;
    logic [31:0] addr;
    logic [3:0] nop_count;
    cause_e cause;
    tb_uop_t [PACKET_UNITS-1:0] uop;
  } tb_packet_t;

  // Packet with the data its results will carry, and the accumulator reads of .M
  // instructions in E3 while the packet is in E1
  typedef struct packed {
    tb_packet_t pkt;
    logic [SIDES-1:0] acc_req;
    logic [SIDES-1:0][4:0] acc_num;
    logic [PACKET_UNITS-1:0][127:0] wr_data;
    logic [PACKET_UNITS-1:0][31:0] base_data;
    logic kill;
    logic stalled;
  } tb_pkt_t;

  // Register write that becomes visible to the packet issued at visible_at
  typedef struct packed {
    logic side;
    logic [4:0] num;
    logic [31:0] data;
    int unsigned visible_at;
  } visible_t;

  // Result register load at the end of the cycle with issue count load_at
  typedef struct packed {
    logic side;
    wport_e port;
    wres_t res;
    int unsigned load_at;
  } load_t;

  // Committed write, for coverage of read distances
  typedef struct packed {
    logic side;
    wport_e port;
    logic [4:0] base;
    logic [2:0] count;
    int unsigned issued_at;
  } history_t;

  // Packet as DP registers it into DC
  function automatic packet_t dut_packet(input tb_packet_t pkt);
    packet_t dut;
    dut = '0;
    dut.valid = pkt.valid;
    dut.addr = pkt.addr;
    dut.nop_count = pkt.nop_count;
    dut.cause = pkt.cause;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      dut.uop[i].valid = pkt.uop[i].valid;
      dut.uop[i].instr = pkt.uop[i].instr;
    end
    return dut;
  endfunction

  // Decode of each slot, with the constant taken from the src1 field as DC does
  function automatic dec_t [PACKET_UNITS-1:0] dut_decode(input tb_packet_t pkt);
    dec_t [PACKET_UNITS-1:0] dec;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      dec[i] = pkt.uop[i].pd;
      if (dec[i].src1_cst) dec[i].cst = cst5(pkt.uop[i].instr[F_SRC1_LO+:5]);
    end
    return dec;
  endfunction

  class fdsp_rf_env;
    // Random numbers, the same in every simulator for one seed
    logic [31:0] rng_state;

    // Reference state
    logic [31:0] model_regs[SIDES][NUM_REGS];
    visible_t pending[$];
    load_t loads[$];
    history_t history[$];
    tb_pkt_t program_queue[$];
    logic [63:0] planned[int unsigned];

    int unsigned issue_count;
    int unsigned gen_count;
    int unsigned cycle;
    wres_t [SIDES-1:0][NUM_WPORTS-1:0] port_next;
    int unsigned errors;
    int unsigned checks;
    int unsigned issued;
    int unsigned killed;
    int unsigned collided;
    int unsigned stall_cycles;
    int unsigned stall_percent;
    int unsigned kill_percent;
    int unsigned coverage[SIDES][NUM_WPORTS][MAX_DISTANCE+1][KINDS];

    tb_pkt_t dc_cur;
    tb_pkt_t e1_cur;
    logic [PACKET_UNITS-1:0][127:0] exp_src1;
    logic [PACKET_UNITS-1:0][127:0] exp_src2;
    logic [PACKET_UNITS-1:0][63:0] exp_src3;
    logic [PACKET_UNITS-1:0] exp_pred;
    logic e1_kill;
    int unsigned flushed;

    // Accumulator reads due in E4, with a stall seen since the request
    logic [SIDES-1:0] acc_due;
    logic [SIDES-1:0][4:0] acc_due_num;
    logic [SIDES-1:0] acc_stalled;
    int unsigned acc_checks;
    int unsigned acc_coverage[SIDES][NUM_WPORTS][ACC_DISTANCE+1][2];


    function new(int unsigned seed);
      rng_state = seed ^ 32'h9E37_79B9;
      if (rng_state == 0) rng_state = 32'h1;
      errors = 0;
      checks = 0;
      issued = 0;
      killed = 0;
      collided = 0;
      flushed = 0;
      stall_cycles = 0;
      cycle = 0;
      stall_percent = 0;
      kill_percent = 0;
      coverage = '{default: '0};
      acc_coverage = '{default: '0};
      acc_checks = 0;
      acc_due = '0;
      acc_due_num = '0;
      acc_stalled = '0;
    endfunction


    function logic [31:0] rand32();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 17);
      rng_state = rng_state ^ (rng_state << 5);
      return rng_state;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(rand32() % limit);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [127:0] rand128();
      return {rand32(), rand32(), rand32(), rand32()};
    endfunction


    function int unsigned width_count(width_e width);
      case (width)
        W64: return 2;
        W128: return 4;
        default: return 1;
      endcase
    endfunction

    function logic slot_side(int unsigned slot);
      return slot >= 4;
    endfunction

    function unit_e slot_unit(int unsigned slot);
      return unit_e'(slot % 4);
    endfunction

    // Write port that carries each kind of result
    function wport_e result_port(unit_e unit, int unsigned lat, bit base);
      case (unit)
        UNIT_L:  return (lat == LAT_INT) ? WP_L : WP_LF;
        UNIT_S:  return (lat == LAT_INT) ? WP_S : WP_SF;
        UNIT_M:  return WP_M;
        default: return (base || lat == LAT_INT) ? WP_D : WP_LD;
      endcase
    endfunction

    function logic [63:0] reg_mask(logic side, logic [4:0] base, int unsigned count);
      logic [63:0] mask;
      mask = '0;
      for (int i = 0; i < count; i++) mask[side*32+base+i] = 1'b1;
      return mask;
    endfunction

    // Expected register contents for a read
    function logic [127:0] model_read(logic side, rd_spec_t spec);
      logic [127:0] value;
      int unsigned count;
      int unsigned base;
      value = '0;
      if (!spec.en) return value;
      count = width_count(spec.width);
      base  = int'(spec.reg_num) & ~(count - 1);
      for (int i = 0; i < count; i++) value[i*32+:32] = model_regs[side][base+i];
      return value;
    endfunction

    function logic model_pred(tb_uop_t uop);
      logic [2:0] creg;
      logic nonzero;
      creg = uop.instr[F_CREG_LO+:3];
      if (!uop.valid) return 1'b0;
      if (creg == CREG_NONE) return 1'b1;
      if (creg == CREG_RSVD) return 1'b0;
      nonzero = model_regs[creg>=CREG_B0][(creg-1)%3] != '0;
      return nonzero ^ uop.instr[F_Z];
    endfunction

    // Expected E1 outputs of the packet entering E1
    function void compute_expected(tb_pkt_t entry);
      e1_kill = issue_packet(entry, 1'b0);
      for (int i = 0; i < PACKET_UNITS; i++) begin
        tb_uop_t uop;
        logic side;
        uop = entry.pkt.uop[i];
        side = slot_side(i);
        exp_src1[i] = '0;
        exp_src2[i] = '0;
        exp_src3[i] = '0;
        exp_pred[i] = entry.pkt.valid && model_pred(uop);
        if (entry.pkt.valid && uop.valid) begin
          if (uop.pd.src1_cst) begin
            exp_src1[i] = {96'd0, {27{uop.instr[F_SRC1_LO+4]}}, uop.instr[F_SRC1_LO+:5]};
          end else begin
            exp_src1[i] = model_read(side, uop.pd.rd1);
          end
          exp_src2[i] = model_read(side ^ uop.pd.rd2.xpath, uop.pd.rd2);
          if (slot_unit(i) == UNIT_D) begin
            exp_src3[i] = 64'(model_read(side ^ uop.pd.rd3.xpath, uop.pd.rd3));
          end
        end
      end
    endfunction

    // Count reads of recently written registers by distance and kind
    function void cover_read(logic side, rd_spec_t spec, int unsigned kind, logic stalled);
      int unsigned count;
      int unsigned base;
      if (!spec.en) return;
      count = width_count(spec.width);
      base  = int'(spec.reg_num) & ~(count - 1);
      foreach (history[h]) begin
        int unsigned distance;
        distance = issue_count - history[h].issued_at;
        if (history[h].side == side && distance >= 1 && distance <= MAX_DISTANCE &&
            base < history[h].base + history[h].count && history[h].base < base + count) begin
          coverage[side][history[h].port][distance][kind]++;
          if (count > 1) coverage[side][history[h].port][distance][KIND_WIDE]++;
          if (stalled) coverage[side][history[h].port][distance][KIND_STALL]++;
        end
      end
    endfunction

    function void cover_packet(tb_pkt_t entry);
      for (int i = 0; i < PACKET_UNITS; i++) begin
        tb_uop_t uop;
        logic side;
        logic [2:0] creg;
        rd_spec_t pred_spec;
        uop  = entry.pkt.uop[i];
        side = slot_side(i);
        if (!uop.valid) continue;
        if (!uop.pd.src1_cst) cover_read(side, uop.pd.rd1, KIND_OWN, entry.stalled);
        cover_read(side ^ uop.pd.rd2.xpath, uop.pd.rd2, uop.pd.rd2.xpath ? KIND_CROSS : KIND_OWN,
                   entry.stalled);
        cover_read(side ^ uop.pd.rd3.xpath, uop.pd.rd3, uop.pd.rd3.xpath ? KIND_CROSS : KIND_OWN,
                   entry.stalled);
        creg = uop.instr[F_CREG_LO+:3];
        if (creg != CREG_NONE && creg != CREG_RSVD) begin
          pred_spec = rd_reg(5'((creg - 1) % 3), W32, 1'b0);
          cover_read(creg >= CREG_B0, pred_spec, KIND_PRED, entry.stalled);
        end
      end
    endfunction


    // Compare the DUT outputs in E1 with the reference
    function void check_outputs(
        logic [PACKET_UNITS-1:0] got_pred, logic [PACKET_UNITS-1:0][127:0] got_src1,
        logic [PACKET_UNITS-1:0][127:0] got_src2, logic [PACKET_UNITS-1:0][63:0] got_src3,
        logic [SIDES-1:0] internal_error);
      for (int i = 0; i < PACKET_UNITS; i++) begin
        checks++;
        if (got_pred[i] !== exp_pred[i]) begin
          errors++;
          $error("cycle %0d issue %0d slot %0d: e1_pred %b, expected %b", cycle, issue_count, i,
                 got_pred[i], exp_pred[i]);
        end
        if (!e1_cur.pkt.valid) continue;
        if (got_src1[i] !== exp_src1[i] || got_src2[i] !== exp_src2[i] ||
            got_src3[i] !== exp_src3[i]) begin
          errors++;
          $error("cycle %0d issue %0d slot %0d: operands %h %h %h, expected %h %h %h", cycle,
                 issue_count, i, got_src1[i], got_src2[i], got_src3[i], exp_src1[i], exp_src2[i],
                 exp_src3[i]);
        end
      end
      if (internal_error !== 2'b00) begin
        errors++;
        $error("cycle %0d: internal_error %b without a collision", cycle, internal_error);
      end
      if (errors >= ERROR_LIMIT) $fatal(1, "too many errors");
    endfunction

    // Compare the accumulator quads in E4 with what a packet issued now reads
    function void check_acc(logic [SIDES-1:0][127:0] got_acc);
      for (int s = 0; s < SIDES; s++) begin
        logic [127:0] expected;
        if (!acc_due[s]) continue;
        acc_checks++;
        expected = model_read(1'(s), rd_reg(acc_due_num[s], W128, 1'b0));
        if (got_acc[s] !== expected) begin
          errors++;
          $error("cycle %0d issue %0d side %0d: accumulator %0d is %h, expected %h", cycle,
                 issue_count, s, acc_due_num[s], got_acc[s], expected);
        end
      end
      if (errors >= ERROR_LIMIT) $fatal(1, "too many errors");
    endfunction

    // Count accumulator reads of recently written registers by distance
    function void cover_acc(logic side, logic [4:0] num, logic stalled);
      foreach (history[h]) begin
        int unsigned distance;
        distance = issue_count - history[h].issued_at;
        if (history[h].side == side && distance >= 1 && distance <= ACC_DISTANCE &&
            num[4:2] == history[h].base[4:2]) begin
          acc_coverage[side][history[h].port][distance][stalled ? ACC_STALLED : ACC_PLAIN]++;
        end
      end
    endfunction

    // Issue the E1 packet: predicates, annulment and scheduling of its results. Without commit
    // it only tells whether the packet is annulled.
    function bit issue_packet(tb_pkt_t entry, bit commit);
      load_t new_loads[$];
      visible_t new_visible[$];
      history_t new_history[$];
      logic [63:0] landing[int unsigned];
      bit collision;

      collision = 1'b0;
      for (int i = 0; i < PACKET_UNITS; i++) begin
        tb_uop_t uop;
        logic side;
        uop  = entry.pkt.uop[i];
        side = slot_side(i);
        if (!entry.pkt.valid || !model_pred(uop)) continue;
        for (int w = 0; w < 2; w++) begin
          wr_spec_t wr;
          logic [127:0] data;
          load_t load;
          history_t record;
          int unsigned count;
          int unsigned base;
          logic [63:0] mask;
          wr   = (w == 0) ? uop.pd.wr : uop.pd.wr_base;
          data = (w == 0) ? entry.wr_data[i] : {96'd0, entry.base_data[i]};
          if (!wr.en) continue;
          count = width_count(wr.width);
          base  = int'(wr.reg_num) & ~(count - 1);

          // Find writes landing in one cycle on one register
          mask  = reg_mask(side, 5'(base), count);
          if (!landing.exists(issue_count + int'(wr.lat))) landing[issue_count+int'(wr.lat)] = '0;
          if ((landing[issue_count+int'(wr.lat)] & mask) != '0) collision = 1'b1;
          landing[issue_count+int'(wr.lat)] |= mask;
          foreach (pending[p]) begin
            if (pending[p].visible_at == issue_count + int'(wr.lat) && (reg_mask(
                    pending[p].side, pending[p].num, 1
                ) & mask) != '0) begin
              collision = 1'b1;
            end
          end

          // Result register with junk beyond its width
          load.side = side;
          load.port = result_port(slot_unit(i), wr.lat, w == 1);
          load.res.valid = 1'b1;
          load.res.reg_num = wr.reg_num;
          load.res.width = wr.width;
          load.res.data = rand128();
          for (int j = 0; j < count; j++) load.res.data[j*32+:32] = data[j*32+:32];
          load.load_at = issue_count + int'(wr.lat) - 1;
          new_loads.push_back(load);

          for (int j = 0; j < count; j++) begin
            visible_t entry_visible;
            entry_visible.side = side;
            entry_visible.num = 5'(base + j);
            entry_visible.data = data[j*32+:32];
            entry_visible.visible_at = issue_count + int'(wr.lat);
            new_visible.push_back(entry_visible);
          end

          record.side = side;
          record.port = load.port;
          record.base = 5'(base);
          record.count = 3'(count);
          record.issued_at = issue_count;
          new_history.push_back(record);
        end
      end

      if (!entry.pkt.valid) return 1'b0;
      if (!commit) return entry.kill || collision;
      issued++;
      cover_packet(entry);

      // An annulled packet writes nothing
      if (entry.kill || collision) begin
        if (collision) collided++;
        killed++;
        return 1'b1;
      end
      foreach (new_loads[i]) loads.push_back(new_loads[i]);
      foreach (new_visible[i]) pending.push_back(new_visible[i]);
      foreach (new_history[i]) history.push_back(new_history[i]);
      while (history.size() > HISTORY) void'(history.pop_front());
      return 1'b0;
    endfunction

    // Result registers for the next cycle
    function void load_results();
      for (int s = 0; s < SIDES; s++) begin
        for (int k = 0; k < NUM_WPORTS; k++) begin
          port_next[s][k].valid = 1'b0;
          port_next[s][k].reg_num = 5'(rand32());
          port_next[s][k].width = width_e'(rand32() % 3);
          port_next[s][k].data = rand128();
        end
      end
      for (int i = loads.size() - 1; i >= 0; i--) begin
        if (loads[i].load_at == issue_count) begin
          if (port_next[loads[i].side][loads[i].port].valid) begin
            $fatal(1, "testbench loads side %0d port %0d twice", loads[i].side, loads[i].port);
          end
          port_next[loads[i].side][loads[i].port] = loads[i].res;
          loads.delete(i);
        end
      end
    endfunction

    function void apply_visible();
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].visible_at == issue_count) begin
          model_regs[pending[i].side][pending[i].num] = pending[i].data;
          pending.delete(i);
        end
      end
    endfunction

    // Packet builders
    function tb_pkt_t empty_packet();
      tb_pkt_t entry;
      entry = '0;
      entry.pkt.valid = 1'b1;
      entry.pkt.nop_count = 4'd1;
      return entry;
    endfunction

    function tb_uop_t new_uop(int unsigned slot);
      tb_uop_t uop;
      uop = '0;
      uop.valid = 1'b1;
      uop.instr = rand32();
      uop.instr[F_CREG_LO+:3] = CREG_NONE;
      uop.instr[F_Z] = 1'b0;
      return uop;
    endfunction

    function void set_pred(inout tb_uop_t uop, input logic side, input int unsigned num,
                           input logic z);
      uop.instr[F_CREG_LO+:3] = 3'(side * 3 + num + 1);
      uop.instr[F_Z] = z;
    endfunction

    function logic [4:0] pick_reg(width_e width);
      logic [4:0] num;
      num = chance(50) ? 5'(below(8)) : 5'(rand32());
      return num & ~5'(width_count(width) - 1);
    endfunction

    function width_e pick_width(bit quad);
      int unsigned draw;
      draw = below(quad ? 3 : 2);
      return width_e'(draw);
    endfunction

    function logic [31:0] pick_data();
      return chance(30) ? '0 : rand32();
    endfunction

    // Reserve a write in the plan, so that random packets rarely collide
    function bit plan_write(input int unsigned at, input logic side, inout wr_spec_t wr);
      for (int attempt = 0; attempt < 4; attempt++) begin
        logic [63:0] mask;
        mask = reg_mask(side, wr.reg_num, width_count(wr.width));
        if (!planned.exists(at + int'(wr.lat))) planned[at+int'(wr.lat)] = '0;
        if ((planned[at+int'(wr.lat)] & mask) == '0) begin
          planned[at+int'(wr.lat)] |= mask;
          return 1'b1;
        end
        wr.reg_num = pick_reg(wr.width);
      end
      return 1'b0;
    endfunction

    function tb_pkt_t random_packet(int unsigned at);
      tb_pkt_t entry;
      logic [SIDES-1:0] cross_used;
      entry = empty_packet();
      cross_used = '0;
      entry.kill = chance(kill_percent);
      for (int s = 0; s < SIDES; s++) begin
        entry.acc_req[s] = chance(50);
        entry.acc_num[s] = pick_reg(W128);
      end

      for (int i = 0; i < PACKET_UNITS; i++) begin
        tb_uop_t uop;
        logic side;
        bit   xpath;
        side = slot_side(i);
        if (!chance(60)) continue;
        uop = new_uop(i);
        if (chance(40)) set_pred(uop, chance(50), below(3), chance(50));
        xpath = !cross_used[side] && chance(30);

        case (slot_unit(
            i
        ))
          UNIT_L, UNIT_S: begin
            width_e width;
            if (chance(20)) begin
              uop.pd.src1_cst = 1'b1;
            end else if (chance(80)) begin
              width = pick_width(0);
              uop.pd.rd1 = rd_reg(pick_reg(width), width, 1'b0);
            end
            if (chance(85)) begin
              width = pick_width(0);
              uop.pd.rd2 = rd_reg(pick_reg(width), width, xpath);
            end
            if (chance(75)) begin
              width = pick_width(0);
              uop.pd.wr = wr_reg(pick_reg(width), width, chance(75) ? 3'(LAT_INT) : 3'(LAT_FP));
            end
          end
          UNIT_M: begin
            width_e width;
            if (chance(80)) begin
              width = pick_width(1);
              uop.pd.rd1 = rd_reg(pick_reg(width), width, 1'b0);
            end
            if (chance(80)) begin
              width = pick_width(!xpath);
              uop.pd.rd2 = rd_reg(pick_reg(width), width, xpath);
            end
            if (chance(75)) begin
              width = pick_width(1);
              uop.pd.wr = wr_reg(pick_reg(width), width, 3'(LAT_MUL));
            end
          end
          default: begin
            width_e width;
            if (chance(25)) uop.pd.src1_cst = 1'b1;
            else uop.pd.rd1 = rd_reg(pick_reg(W32), W32, 1'b0);
            uop.pd.rd2 = rd_reg(pick_reg(W32), W32, 1'b0);
            if (chance(30)) begin
              uop.pd.wr = wr_reg(pick_reg(W32), W32, 3'(LAT_INT));
            end else begin
              uop.pd.mem = 1'b1;
              if (chance(50)) uop.pd.wr_base = wr_reg(uop.pd.rd2.reg_num, W32, 3'(LAT_INT));
              width = pick_width(0);
              if (chance(40)) begin
                uop.pd.store = 1'b1;
                uop.pd.rd3   = rd_reg(pick_reg(width), width, xpath);
              end else begin
                uop.pd.wr = wr_reg(pick_reg(width), width, 3'(LAT_LOAD));
              end
            end
          end
        endcase

        if (uop.pd.rd2.xpath || uop.pd.rd3.xpath) cross_used[side] = 1'b1;
        if (uop.pd.wr.en && !plan_write(at, side, uop.pd.wr)) uop.pd.wr.en = 1'b0;
        if (uop.pd.wr_base.en && !plan_write(at, side, uop.pd.wr_base)) uop.pd.wr_base.en = 1'b0;
        entry.pkt.uop[i]   = uop;
        entry.wr_data[i]   = {pick_data(), pick_data(), pick_data(), pick_data()};
        entry.base_data[i] = pick_data();
      end

      // Complementary predicates on one destination, so exactly one of two ports writes it
      if (chance(15)) begin
        int unsigned side;
        int unsigned lat;
        logic [4:0] num;
        logic [2:0] pred_num;
        side = below(2);
        lat = chance(50) ? LAT_INT : LAT_FP;
        num = pick_reg(W32);
        pred_num = 3'(below(3));
        if (!planned.exists(at + lat)) planned[at+lat] = '0;
        if ((planned[at+lat] & reg_mask(1'(side), num, 1)) == '0)
          for (int u = 0; u < 2; u++) begin
            tb_uop_t uop;
            int unsigned slot;
            slot = side * 4 + u;
            uop = new_uop(slot);
            uop.pd.rd2 = rd_reg(pick_reg(W32), W32, 1'b0);
            uop.pd.wr = wr_reg(num, W32, 3'(lat));
            set_pred(uop, 1'(side), pred_num, u == 1);
            entry.pkt.uop[slot] = uop;
            entry.wr_data[slot] = rand128();
          end
        planned[at+lat] |= reg_mask(1'(side), num, 1);
      end
      return entry;
    endfunction

    // Producer through one port, then consumers at distances 1 to 6
    function void queue_distance_test(int unsigned side, wport_e port, int unsigned variant);
      tb_pkt_t entry;
      tb_uop_t uop;
      width_e width;
      int unsigned slot;
      int unsigned other;
      logic [4:0] num;
      logic [127:0] old_value;
      logic [127:0] new_value;
      other = 1 - side;

      // Old and new contents differ in every word, and one of them is zero
      old_value = variant[1] ? '0 : {rand32() | 1, rand32() | 1, rand32() | 1, rand32() | 1};
      new_value = variant[1] ? {rand32() | 1, rand32() | 1, rand32() | 1, rand32() | 1} : '0;

      // Load the old contents into registers 0 to 3
      entry = empty_packet();
      for (int u = 0; u < 2; u++) begin
        slot = side * 4 + u;
        uop = new_uop(slot);
        uop.pd.wr = wr_reg(5'(2 * u), W64, 3'(LAT_INT));
        entry.pkt.uop[slot] = uop;
        entry.wr_data[slot] = {64'd0, old_value[u*64+:64]};
      end
      program_queue.push_back(entry);
      for (int i = 0; i < 5; i++) program_queue.push_back(empty_packet());

      // Producer
      entry = empty_packet();
      case (port)
        WP_L, WP_LF: slot = side * 4 + int'(UNIT_L);
        WP_S, WP_SF: slot = side * 4 + int'(UNIT_S);
        WP_M: slot = side * 4 + int'(UNIT_M);
        default: slot = side * 4 + int'(UNIT_D);
      endcase
      uop = new_uop(slot);
      case (port)
        WP_M: width = variant[0] ? W64 : W128;
        WP_D: width = W32;
        default: width = variant[0] ? W32 : W64;
      endcase
      num = (width == W32) ? 5'd1 : 5'd0;
      case (port)
        WP_L, WP_S: uop.pd.wr = wr_reg(num, width, 3'(LAT_INT));
        WP_LF, WP_SF: uop.pd.wr = wr_reg(num, width, 3'(LAT_FP));
        WP_M: uop.pd.wr = wr_reg(num, width, 3'(LAT_MUL));
        WP_D: begin
          uop.pd.rd2 = rd_reg(num, W32, 1'b0);
          uop.pd.mem = variant[0];
          if (variant[0]) uop.pd.wr_base = wr_reg(num, W32, 3'(LAT_INT));
          else uop.pd.wr = wr_reg(num, W32, 3'(LAT_INT));
        end
        default: begin
          uop.pd.mem = 1'b1;
          uop.pd.rd2 = rd_reg(5'd8, W32, 1'b0);
          uop.pd.wr  = wr_reg(num, width, 3'(LAT_LOAD));
        end
      endcase
      entry.pkt.uop[slot]   = uop;
      entry.wr_data[slot]   = new_value;
      entry.base_data[slot] = new_value[31:0];
      entry.acc_req[side]   = 1'b1;
      program_queue.push_back(entry);

      // Consumers read the registers as single, pair, quad, cross path and predicate
      for (int distance = 1; distance <= MAX_DISTANCE; distance++) begin
        entry = empty_packet();

        uop = new_uop(side * 4 + int'(UNIT_L));
        uop.pd.rd1 = rd_reg(5'd0, W64, 1'b0);
        uop.pd.rd2 = rd_reg(5'd1, W32, 1'b0);
        set_pred(uop, 1'(side), 0, distance[0]);
        entry.pkt.uop[side*4+UNIT_L] = uop;

        uop = new_uop(side * 4 + int'(UNIT_S));
        uop.pd.rd1 = rd_reg(5'd2, W64, 1'b0);
        uop.pd.rd2 = rd_reg(5'd0, W32, 1'b0);
        set_pred(uop, 1'(side), 1, distance[1]);
        entry.pkt.uop[side*4+UNIT_S] = uop;

        uop = new_uop(side * 4 + int'(UNIT_M));
        uop.pd.rd1 = rd_reg(5'd0, W128, 1'b0);
        uop.pd.rd2 = rd_reg(5'd2, W64, 1'b0);
        set_pred(uop, 1'(side), 2, 1'b0);
        entry.pkt.uop[side*4+UNIT_M] = uop;

        uop = new_uop(side * 4 + int'(UNIT_D));
        uop.pd.mem = 1'b1;
        uop.pd.store = 1'b1;
        uop.pd.rd1 = rd_reg(5'd3, W32, 1'b0);
        uop.pd.rd2 = rd_reg(5'd1, W32, 1'b0);
        uop.pd.rd3 = rd_reg(5'd0, W64, 1'b0);
        entry.pkt.uop[side*4+UNIT_D] = uop;

        // Accumulator reads of quad 0 land at distances 1 to MAX_DISTANCE
        entry.acc_req[side] = distance < MAX_DISTANCE;

        // One cross read from the other side, on a different unit each time
        slot = other * 4 + (distance % 4);
        uop = new_uop(slot);
        set_pred(uop, 1'(side), distance % 3, 1'b1);
        case (slot_unit(
            slot
        ))
          UNIT_D: begin
            uop.pd.mem   = 1'b1;
            uop.pd.store = 1'b1;
            uop.pd.rd2   = rd_reg(5'd9, W32, 1'b0);
            uop.pd.rd3   = rd_reg(5'd0, W64, 1'b1);
          end
          UNIT_M:  uop.pd.rd2 = rd_reg(5'd1, W32, 1'b1);
          default: uop.pd.rd2 = rd_reg(5'(distance & 2), W64, 1'b1);
        endcase
        entry.pkt.uop[slot] = uop;
        program_queue.push_back(entry);
      end
    endfunction


    // Clear the reference for a reset and choose the packet that is in DC when it ends
    function void reset_model();
      for (int s = 0; s < SIDES; s++) begin
        for (int k = 0; k < NUM_WPORTS; k++) begin
          port_next[s][k] = '0;
          port_next[s][k].reg_num = 5'(rand32());
          port_next[s][k].data = rand128();
        end
        for (int r = 0; r < NUM_REGS; r++) model_regs[s][r] = '0;
      end
      pending.delete();
      loads.delete();
      history.delete();
      planned.delete();
      issue_count = 0;
      acc_due = '0;
      acc_stalled = '0;
      e1_cur = '0;
      dc_cur = (program_queue.size() != 0) ? program_queue.pop_front() : random_packet(1);
      gen_count = 2;
      compute_expected(e1_cur);
    endfunction

    // Issue the E1 packet and move the pipeline on by one unstalled cycle
    function void advance();
      for (int s = 0; s < SIDES; s++) begin
        if (acc_due[s]) cover_acc(1'(s), acc_due_num[s], acc_stalled[s]);
      end
      void'(issue_packet(e1_cur, 1'b1));
      load_results();
      issue_count++;
      apply_visible();

      // Accumulator reads of this cycle are due next cycle, even when E1 is annulled
      for (int s = 0; s < SIDES; s++) begin
        acc_due[s] = e1_cur.acc_req[s];
        acc_due_num[s] = e1_cur.acc_num[s];
        acc_stalled[s] = e1_cur.stalled;
      end

      // An annulled packet takes the packet in DC with it, as exception entry does
      if (e1_kill) begin
        e1_cur = '0;
        if (dc_cur.pkt.valid) flushed++;
      end else begin
        e1_cur = dc_cur;
      end
      if (program_queue.size() != 0) begin
        dc_cur = program_queue.pop_front();
      end else begin
        dc_cur = random_packet(gen_count);
      end
      gen_count++;
      compute_expected(e1_cur);
      if (planned.exists(issue_count - 1)) planned.delete(issue_count - 1);
    endfunction

    function void note_stall();
      stall_cycles++;
      acc_stalled = acc_stalled | acc_due;
      dc_cur.stalled = 1'b1;
      e1_cur.stalled = 1'b1;
    endfunction

    // Every port, distance and kind of read must have been seen
    function void report_coverage();
      string kind_name[KINDS] = '{"own", "cross", "pred", "wide", "stall"};
      for (int s = 0; s < SIDES; s++) begin
        for (int k = 0; k < NUM_WPORTS; k++) begin
          string  line;
          wport_e port;
          port = wport_e'(k);
          line = $sformatf("[rf] side %0d port %s", s, port.name());
          for (int kind = 0; kind < KINDS; kind++) begin
            line = {line, $sformatf(" %s", kind_name[kind])};
            for (int d = 1; d <= MAX_DISTANCE; d++) begin
              line = {line, $sformatf(" %0d", coverage[s][k][d][kind])};
              if (coverage[s][k][d][kind] == 0) begin
                errors++;
                $error("no %s read at distance %0d from side %0d port %s", kind_name[kind], d, s,
                       port.name());
              end
            end
          end
          $display("%s", line);
          line = $sformatf("[rf] side %0d port %s accumulator", s, port.name());
          for (int stalled = 0; stalled < 2; stalled++) begin
            line = {line, stalled ? " stalled" : " plain"};
            for (int d = 1; d <= ACC_DISTANCE; d++) begin
              line = {line, $sformatf(" %0d", acc_coverage[s][k][d][stalled])};
              if (acc_coverage[s][k][d][stalled] == 0) begin
                errors++;
                $error("no %s accumulator read at distance %0d from side %0d port %s",
                       stalled ? "stalled" : "plain", d, s, port.name());
              end
            end
          end
          $display("%s", line);
        end
      end
    endfunction

  endclass

endpackage
