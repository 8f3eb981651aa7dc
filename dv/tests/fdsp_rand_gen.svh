// Random legal packet generator

class fdsp_rand_gen;
  // Registers 0 to 19 of each side may be written; 20 to 25 hold addresses and offsets
  localparam int WRITABLE = 20;
  localparam int BASE_FIRST = 20;
  localparam int OFFSET_REGISTER = 24;
  localparam int WINDOW_BYTES = 4096;

  // Start of the data window. A testbench with another memory map moves it before the
  // generator is created.
  static bit [31:0] window = 32'h0000_3000;

  fdsp_rng rng;
  fdsp_prog prog;
  longint cycle = 0;
  bit busy[int][longint];
  bit [31:0] base_value[2][4];
  int offset_value = 2;
  longint branch_until = -1;
  string labels_at[longint];
  int label_count = 0;
  string prefix;
  int instruction_count = 0;

  // Options: binary32 instructions, circular accesses through A4-A7 and B4-B7
  bit use_fp = 0;
  bit use_circular = 0;
  localparam int CIRCULAR_FIRST = 4;
  localparam int AMR_REGISTER = 25;
  bit [31:0] amr = 0;
  bit [31:0] circular_base[2][4];
  int fp_count = 0;
  int circular_count = 0;
  int amr_count = 0;

  // Option: integer .M instructions. No latency-1 write may enter the quad of an
  // accumulating instruction in the two packets after it (guard[id][cycle]).
  bit use_m = 0;
  bit guard[int][longint];
  int m_count = 0;

  // Last accumulating instruction of each side, which the next packet may chain onto
  int chain_op[2] = '{-1, -1};
  int chain_dst[2];
  longint chain_cycle[2];
  int chain_count = 0;

  // Mix: the chances of a branch and of a multi-cycle NOP in a packet, of a chained
  // .M instruction, and of a load or store near the address that both sides share
  int branch_percent = 8;
  int nop_percent = 6;
  int chain_percent = 60;
  int shared_percent = 0;
  int shared_count = 0;

  // Multi-cycle NOPs and branch packets, by address, for tests that place events at them
  bit [31:0] nop_addrs[$];
  int nop_lengths[$];
  bit [31:0] branch_addrs[$];

  // Option: branch targets at any execute packet start, backward and forward. Each
  // latency has its own registers (latency 1 in 0-7, 4 in 8-15, 5 in 16-19), so no
  // path can land two writes on one register in a cycle. Backward branches and the
  // decrement beside them are predicated on B2, so at most fuel of them are taken.
  bit free_branches = 0;
  int backward_percent = 30;
  int backward_distance = 48;
  int forward_distance = 40;
  int fuel = 24;
  localparam int FUEL_REGISTER = 2;
  bit [31:0] packet_starts[$];
  bit next_starts = 1;
  string forward_names[$];
  int forward_index[$];
  int slot_jump;
  int forward_count = 0;
  int backward_count = 0;
  int header_branch_count = 0;
  int compact_branch_count = 0;
  bit header_starts[bit [31:0]];
  bit span_starts[bit [31:0]];
  int header_target_count = 0;
  int span_target_count = 0;

  // Options with free branch targets: register branches through A25, returns through NRP,
  // and loops of straight packets between two marks, which run on a count of their own in
  // B2 while B26 keeps the fuel. A26 holds zero for the return state.
  int register_percent = 0;
  int return_percent = 0;
  int loop_percent = 0;
  localparam int ADDRESS_REGISTER = 25;
  localparam int ZERO_REGISTER = 26;
  localparam int SAVED_FUEL_REGISTER = 26;
  typedef struct {
    bit [31:0] low_addr;
    bit [31:0] high_addr;
    string name;
  } address_fixup_t;
  address_fixup_t address_fixups[$];
  int register_branch_count = 0;
  int header_backward_count = 0;
  int return_count = 0;
  int loop_count = 0;
  int loop_packets = 0;
  bit single_transfers = 0;

  // Per-packet state
  bit packet_writes[int][longint];
  bit cross_used[2];
  bit lmr_written;
  bit fpcr_written;
  bit branch_in_packet;
  bit [31:0] memory_low[2];
  bit [31:0] memory_high[2];
  bit memory_store[2];
  bit memory_used[2];

  function new(fdsp_rng random, fdsp_prog builder, string label_prefix);
    rng = random;
    prog = builder;
    prefix = label_prefix;
    base_value[0] = '{window + 32'h100, window + 32'h103, window + 32'h400, window + 32'h406};
    base_value[1] = '{window + 32'h300, window + 32'h301, window + 32'h400, window + 32'h605};
    take_plusargs();
  endfunction

  // Plusargs override the mix
  function void take_plusargs();
    void'($value$plusargs("BRANCH_PERCENT=%d", branch_percent));
    void'($value$plusargs("NOP_PERCENT=%d", nop_percent));
    void'($value$plusargs("CHAIN_PERCENT=%d", chain_percent));
    void'($value$plusargs("SHARED_PERCENT=%d", shared_percent));
    void'($value$plusargs("FREE_BRANCHES=%d", free_branches));
    void'($value$plusargs("BACKWARD_PERCENT=%d", backward_percent));
    void'($value$plusargs("FUEL=%d", fuel));
    void'($value$plusargs("REGISTER_PERCENT=%d", register_percent));
    void'($value$plusargs("RETURN_PERCENT=%d", return_percent));
    void'($value$plusargs("LOOP_PERCENT=%d", loop_percent));
  endfunction

  // Set up the base and offset registers and fill the window
  function void setup(fdsp_test test);
    for (int index = 0; index < WINDOW_BYTES / 4; index++)
    test.data.write32(window + 4 * index, rng.next());
    for (int base = 0; base < 4; base++)
    test.constant_pair(BASE_FIRST + base, base_value[0][base], BASE_FIRST + base,
                       base_value[1][base]);
    test.constant_pair(OFFSET_REGISTER, 32'(offset_value), OFFSET_REGISTER, 32'(offset_value));
    for (int register_number = 0; register_number < WRITABLE; register_number++)
    test.constant_pair(register_number, rng.next(), register_number, rng.next());
    if (free_branches) begin
      test.constant(U_S2, FUEL_REGISTER, 32'(fuel));
      test.constant(U_S1, ZERO_REGISTER, 32'h0);
    end
  endfunction

  function int register_id(int side, int register_number);
    return 32 * side + register_number;
  endfunction

  // Claim a write of count registers from register_number at latency; fail on a collision
  function bit claim(int side, int register_number, int count, int latency);
    longint land;
    land = cycle + latency;
    for (int index = 0; index < count; index++) begin
      int id = register_id(side, register_number + index);
      if (busy.exists(id) && busy[id].exists(land)) return 0;
      if (packet_writes.exists(id) && packet_writes[id].exists(land)) return 0;
      if (latency == 1 && guard.exists(id) && guard[id].exists(cycle)) return 0;
      if (free_branches && id == register_id(1, FUEL_REGISTER)) return 0;
    end
    for (int index = 0; index < count; index++)
    packet_writes[register_id(side, register_number+index)][land] = 1;
    return 1;
  endfunction

  function int any_register();
    return rng.range(0, 31);
  endfunction

  // With circular accesses on, A4-A7 and B4-B7 hold base addresses and move to 12-15
  function int writable(int count);
    int register_number = rng.range(0, WRITABLE - count);
    register_number -= register_number % count;
    if (use_circular && register_number >= CIRCULAR_FIRST && register_number < CIRCULAR_FIRST + 4)
      register_number += 8;
    return register_number;
  endfunction

  // With free branch targets the register range follows the latency
  function int writable_at(int count, int latency);
    int low;
    int register_number;
    if (!free_branches) return writable(count);
    low = latency == 1 ? 0 : latency == 4 ? 8 : 16;
    register_number = low + rng.range(0, (latency == 5 ? 4 : 8) - count);
    return register_number - register_number % count;
  endfunction

  function int aligned(int count);
    int register_number = rng.range(0, 31);
    return register_number - register_number % count;
  endfunction

  function int predicate();
    if (!rng.chance(20)) return C_NONE;
    return (rng.range(1, 6) << 1) | rng.range(0, 1);
  endfunction

  function bit take_cross(int side);
    if (cross_used[side] || !rng.chance(30)) return 0;
    cross_used[side] = 1;
    return 1;
  endfunction

  // Binary32 instruction, or an FPCR move on .S
  function bit fp_instruction(int u, output word_t w);
    int side = u / 4;
    int cond = predicate();
    int choice = rng.range(0, 5);
    int dst;
    bit x;
    if (choice == 5) begin
      if (u % 4 != 1) return 0;
      if (rng.chance(50)) begin
        if (fpcr_written) return 0;
        fpcr_written = 1;
        w = mvc_to(u, CTL_FPCR, any_register(), take_cross(side), cond);
      end else begin
        dst = writable_at(1, 1);
        if (!claim(side, dst, 1, 1)) return 0;
        w = mvc_from(u, CTL_FPCR, dst, cond);
      end
      fp_count++;
      return 1;
    end
    x = take_cross(side);
    if (choice <= 2) begin
      dst = writable_at(2, 4);
      if (!claim(side, dst, 2, 4)) return 0;
      if (choice == 2) w = fsub2(u, aligned(2), aligned(2), dst, x, cond);
      else w = fadd2(u, aligned(2), aligned(2), dst, x, cond);
    end else begin
      dst = writable_at(1, 4);
      if (!claim(side, dst, 1, 4)) return 0;
      if (choice == 3) w = intsp(u, any_register(), dst, x, cond);
      else w = spint(u, any_register(), dst, x, cond);
    end
    fp_count++;
    return 1;
  endfunction

  // .L or .S register_number instruction
  function bit ls_instruction(int u, output word_t w);
    int side = u / 4;
    int kind = rng.range(0, 9);
    int cond = predicate();
    int op;
    int dst;
    bit x;
    int scalar_ops[] = '{
        OPC_ADD,
        OPC_SUB,
        OPC_AND,
        OPC_OR,
        OPC_ANDN,
        OPC_XOR,
        OPC_SHL,
        OPC_SHRA,
        OPC_SHRL,
        OPC_CMPEQ,
        OPC_CMPGT,
        OPC_CMPGTU,
        OPC_CMPLT,
        OPC_CMPLTU,
        OPC_MIN,
        OPC_MAX,
        OPC_MINU,
        OPC_MAXU,
        OPC_EXTU,
        OPC_EXT,
        OPC_SET,
        OPC_CLR
    };
    int k_ops[] = '{
        OPC_ADDK,
        OPC_SUBK,
        OPC_ANDK,
        OPC_ORK,
        OPC_XORK,
        OPC_SHLK,
        OPC_SHRAK,
        OPC_SHRLK,
        OPC_CMPEQK,
        OPC_CMPGTK,
        OPC_CMPGTUK,
        OPC_CMPLTK
    };
    int lane_ops[] = '{
        OPC_ADDV,
        OPC_SUBV,
        OPC_ABSADDV,
        OPC_ABSDIFV,
        OPC_MINV,
        OPC_MAXV,
        OPC_MINUV,
        OPC_MAXUV,
        OPC_CMPEQV,
        OPC_CMPGTV,
        OPC_CMPGTUV
    };
    int shift_ops[] = '{OPC_SHLV, OPC_SHRAV, OPC_SHRLV};
    int pack_ops[] = '{OPC_PACKL, OPC_PACKH, OPC_RSPACK, OPC_SPACK};
    int unpack_ops[] = '{OPC_MVD, OPC_UNPKLU, OPC_UNPKHU, OPC_UNPKL, OPC_UNPKH};
    int width = 8 << rng.range(0, 2);

    if (use_fp && rng.chance(25)) return fp_instruction(u, w);

    // .S only: constants and control-register_number moves
    if (u % 4 == 1 && kind >= 8) begin
      int choice = rng.range(0, 3);
      if (choice == 3) begin
        if (lmr_written) return 0;
        lmr_written = 1;
        w = mvc_to(u, CTL_LMR, any_register(), take_cross(side), cond);
        return 1;
      end
      dst = writable_at(1, 1);
      if (!claim(side, dst, 1, 1)) return 0;
      case (choice)
        0: w = mvk(u, rng.range(0, 65535), dst, cond);
        1: w = mvkh(u, rng.range(0, 65535), dst, cond);
        default: w = mvc_from(u, rng.chance(50) ? CTL_LMR : CTL_CSR, dst, cond);
      endcase
      return 1;
    end
    x = take_cross(side);
    case (kind)
      0, 1, 2: begin
        dst = writable_at(1, 1);
        if (!claim(side, dst, 1, 1)) return 0;
        op = scalar_ops[rng.range(0, scalar_ops.size()-1)];
        w  = rr(op, u, any_register(), any_register(), dst, x, cond);
      end
      3, 4: begin
        dst = writable_at(1, 1);
        if (!claim(side, dst, 1, 1)) return 0;
        op = k_ops[rng.range(0, k_ops.size()-1)];
        w  = rk(op, u, rng.range(-16, 15), any_register(), dst, x, cond);
      end
      5, 6: begin
        dst = writable_at(2, 1);
        if (!claim(side, dst, 2, 1)) return 0;
        op = lane_ops[rng.range(0, lane_ops.size()-1)];
        w  = lane(op, width, u, aligned(2), aligned(2), dst, x, cond);
      end
      7: begin
        dst = writable_at(2, 1);
        if (!claim(side, dst, 2, 1)) return 0;
        op = shift_ops[rng.range(0, shift_ops.size()-1)];
        w  = lane(op, width, u, any_register(), aligned(2), dst, x, cond);
      end
      default: begin
        dst = writable_at(2, 1);
        if (!claim(side, dst, 2, 1)) return 0;
        if (rng.chance(50))
          w = rr(pack_ops[rng.range(0, 3)], u, aligned(2), aligned(2), dst, x, cond);
        else w = rr(unpack_ops[rng.range(0, 4)], u, 0, aligned(2), dst, x, cond);
      end
    endcase
    return 1;
  endfunction

  // .D arithmetic, load or store inside the data window
  function bit d_instruction(int u, output word_t w);
    int side = u / 4;
    int cond = predicate();
    int dst;
    int typ;
    int size;
    int count;
    int base;
    int offset;
    int mode;
    bit store;
    bit x;
    bit [31:0] addr;
    int ops[] = '{OPC_DADD, OPC_DSUB, OPC_DADDK, OPC_DSUBK, OPC_DMV};
    int op;

    if (rng.chance(30)) begin
      dst = writable_at(1, 1);
      if (!claim(side, dst, 1, 1)) return 0;
      op = ops[rng.range(0, 4)];
      w = rr(
          op,
          u,
          op == OPC_DMV ? 0 : (op == OPC_DADDK || op == OPC_DSUBK) ? rng.range(
              0, 31
          ) : any_register(),
          any_register(),
          dst,
          1'b0,
          cond
      );
      return 1;
    end

    if (use_circular && rng.chance(50)) return circular_instruction(u, w);

    store = rng.chance(40);
    typ = store ? (rng.chance(50) ? LS_W :
                   (rng.chance(50) ? rng.range(LS_NW, LS_NDW) : (rng.chance(50) ? LS_B : LS_H))) :
        rng.range(LS_B, LS_NDW);
    size = typ >= LS_DW ? 8 : typ >= LS_W ? 4 : typ >= LS_H ? 2 : 1;
    count = size == 8 ? 2 : 1;
    if (single_transfers && (typ == LS_NW || typ == LS_NDW)) return 0;
    base = rng.range(0, 3);
    if (rng.chance(25)) begin
      mode   = AM_REG;
      offset = offset_value;
    end else begin
      mode   = AM_CST;
      offset = rng.range(-16, 15);
    end

    // Base 2 is the same address on both sides, so packets in a row hit the same bytes
    // from ports A and B
    if (shared_percent > 0 && rng.chance(shared_percent)) begin
      base   = 2;
      mode   = AM_CST;
      offset = rng.range(-2, 2);
      shared_count++;
    end
    addr = base_value[side][base] + 32'(offset * size);
    if (typ != LS_NW && typ != LS_NDW) addr = addr & ~32'(size - 1);

    // Accesses of one packet that overlap with a store are left out
    if (memory_used[1 - side] && (store || memory_store[1 - side]) &&
        addr < memory_high[1 - side] && addr + size > memory_low[1 - side])
      return 0;
    memory_used[side]  = 1;
    memory_store[side] = store;
    memory_low[side]   = addr;
    memory_high[side]  = addr + size;

    if (store) begin
      x = take_cross(side);
      w = st(
          typ,
          mode,
          u,
          mode == AM_REG ? OFFSET_REGISTER : offset,
          BASE_FIRST + base,
          count == 2 ? aligned(
              2
          ) : any_register(),
          x,
          cond
      );
    end else begin
      dst = writable_at(count, 5);
      if (!claim(side, dst, count, 5)) return 0;
      w = ld(typ, mode, u, mode == AM_REG ? OFFSET_REGISTER : offset, BASE_FIRST + base, dst, cond);
    end
    return 1;
  endfunction

  // Bytes a circular base register wraps in: the block, or every bit when linear
  function bit [31:0] block_mask(int side, int register_number);
    int mode;
    int field;
    mode = (amr >> (8 * side + 2 * (register_number - CIRCULAR_FIRST))) & 3;
    if (mode == 1) field = amr[20:16];
    else if (mode == 2) field = amr[25:21];
    else return 32'hFFFF_FFFF;
    if (field < 2) field = 2;
    return 32'((64'd1 << (field + 1)) - 1);
  endfunction

  // Load or store through A4-A7 or B4-B7, with base updates only where the base stays in its block
  function bit circular_instruction(int u, output word_t w);
    int side = u / 4;
    int slot = rng.range(0, 3);
    int base = CIRCULAR_FIRST + slot;
    bit store = rng.chance(40);
    int typ = rng.range(LS_B, LS_NDW);
    int size;
    int count;
    int mode;
    int offset;
    int cond;
    int dst;
    bit [31:0] mask;
    bit [31:0] value;
    bit [31:0] addr;
    bit [31:0] next_base;
    bit [31:0] low;
    bit [31:0] high;
    if (store && (typ == LS_BU || typ == LS_HU)) typ = LS_NW;
    size  = typ >= LS_DW ? 8 : typ >= LS_W ? 4 : typ >= LS_H ? 2 : 1;
    count = size == 8 ? 2 : 1;
    mask  = block_mask(side, base);
    value = circular_base[side][slot];

    // Addressing mode; a linear base keeps its value
    mode  = (mask == 32'hFFFF_FFFF) ? rng.range(0, 1) * AM_CST : rng.range(0, 6);
    if (mode == 3) mode = AM_CST_POST;
    offset = (mode < AM_CST) ? offset_value : rng.range(-16, 15);
    cond   = (mode == AM_REG || mode == AM_CST) ? predicate() : C_NONE;
    case (mode)
      AM_REG, AM_CST: begin
        addr = (value & ~mask) | ((value + 32'(offset * size)) & mask);
        next_base = value;
      end
      AM_REG_PRE, AM_CST_PRE: begin
        addr = (value & ~mask) | ((value + 32'(offset * size)) & mask);
        next_base = addr;
      end
      default: begin
        addr = value;
        next_base = (value & ~mask) | ((value + 32'(offset * size)) & mask);
      end
    endcase

    // A circular access may touch any byte of its block
    if (mask == 32'hFFFF_FFFF) begin
      low  = (typ == LS_NW || typ == LS_NDW) ? addr : addr & ~32'(size - 1);
      high = low + size;
    end else begin
      low  = addr & ~mask;
      high = low + mask + 1;
    end
    if (memory_used[1-side] && (store || memory_store[1-side]) && low < memory_high[1-side] &&
        high > memory_low[1-side])
      return 0;

    if (next_base != value && !claim(side, base, 1, 1)) return 0;
    if (store) begin
      w = st(
          typ,
          mode,
          u,
          mode < AM_CST ? OFFSET_REGISTER : offset,
          base,
          count == 2 ? aligned(
              2
          ) : any_register(),
          take_cross(
              side
          ),
          cond
      );
    end else begin
      dst = writable_at(count, 5);
      if (!claim(side, dst, count, 5)) return 0;
      w = ld(typ, mode, u, mode < AM_CST ? OFFSET_REGISTER : offset, base, dst, cond);
    end
    memory_used[side] = 1;
    memory_store[side] = store;
    memory_low[side] = low;
    memory_high[side] = high;
    circular_base[side][slot] = next_base;
    circular_count++;
    return 1;
  endfunction

  // Draw a new AMR, half of the block fields from the small encodings 0 to 2.
  // Call with nothing in flight, after drain().
  function void change_amr(fdsp_test test);
    bit [31:0] value;
    value = 0;
    for (int index = 0; index < 8; index++) value[2*index+:2] = 2'(rng.range(0, 3));
    value[20:16] = 5'(rng.chance(50) ? rng.range(0, 2) : rng.range(3, 10));
    value[25:21] = 5'(rng.chance(50) ? rng.range(0, 2) : rng.range(3, 10));
    test.constant(U_S1, AMR_REGISTER, value);
    void'(prog.pkt(mvc_to(U_S1, CTL_AMR, AMR_REGISTER)));
    amr = value;
    amr_count++;
  endfunction

  // Base registers A4-A7 and B4-B7 away from the window edges, then a first AMR
  function void setup_circular(fdsp_test test);
    if (free_branches) $fatal(1, "fdsp_rand_gen: free branch targets do not support circular accesses");
    for (int slot = 0; slot < 4; slot++) begin
      circular_base[0][slot] = window + 32'(rng.range(512, WINDOW_BYTES - 512));
      circular_base[1][slot] = window + 32'(rng.range(512, WINDOW_BYTES - 512));
      test.constant_pair(CIRCULAR_FIRST + slot, circular_base[0][slot], CIRCULAR_FIRST + slot,
                         circular_base[1][slot]);
    end
    change_amr(test);
  endfunction

  // Integer .M instruction; operand sizes in registers as src1, src2, dst
  function bit m_instruction(int u, output word_t w);
    int side = u / 4;
    int cond = predicate();
    int ops[] = '{
        OPC_MPY4,
        OPC_MPYU4,
        OPC_MPYSU4,
        OPC_MPYR8,
        OPC_MPYUR8,
        OPC_MPYL8,
        OPC_DOTP4,
        OPC_DOTP4A,
        OPC_FIRS4,
        OPC_FIRS4A,
        OPC_CMPY2,
        OPC_CMPYR4,
        OPC_CMPYR4C,
        OPC_CMATMPY,
        OPC_CMATMPYA,
        OPC_CMATMPYR,
        OPC_MPY32L4,
        OPC_MPY32RH4,
        OPC_MPY32F2,
        OPC_MPY32UF2
    };
    int op = ops[rng.range(0, ops.size()-1)];
    int src1_count = 4;
    int src2_count = 4;
    int dst_count = 4;
    int dst;
    bit x = 0;
    bit accumulating;
    case (op)
      OPC_MPY4, OPC_MPYU4, OPC_MPYSU4, OPC_FIRS4, OPC_FIRS4A, OPC_CMPY2, OPC_MPY32F2, OPC_MPY32UF2:
      begin
        src1_count = 2;
        src2_count = 2;
      end
      OPC_CMATMPY, OPC_CMATMPYA: src2_count = 2;
      OPC_CMATMPYR: begin
        src2_count = 2;
        dst_count  = 2;
      end
      default: ;
    endcase
    // Chain onto the accumulating instruction of the packet before, same quad
    if (chain_op[side] >= 0 && chain_cycle[side] == cycle - 1 && rng.chance(chain_percent)) begin
      op = chain_op[side];
      src1_count = op == OPC_FIRS4A ? 2 : 4;
      src2_count = op == OPC_DOTP4A ? 4 : 2;
      dst_count = 4;
      if (!claim(side, chain_dst[side], 4, 4)) return 0;
      for (int index = 0; index < 4; index++)
      for (int after = 1; after <= 2; after++)
      guard[register_id(side, chain_dst[side]+index)][cycle+after] = 1;
      w = rr(op, u, aligned(src1_count), aligned(src2_count), chain_dst[side], 1'b0, predicate());
      chain_cycle[side] = cycle;
      chain_count++;
      m_count++;
      return 1;
    end

    accumulating = op == OPC_DOTP4A || op == OPC_FIRS4A || op == OPC_CMATMPYA;
    dst = writable_at(dst_count, 4);
    if (!claim(side, dst, dst_count, 4)) return 0;

    // The FIR window is a whole quad, too wide for the cross path
    if (src2_count == 2 && op != OPC_FIRS4 && op != OPC_FIRS4A) x = take_cross(side);
    if (accumulating)
      for (int index = 0; index < 4; index++)
      for (int after = 1; after <= 2; after++) guard[register_id(side, dst+index)][cycle+after] = 1;
    w = rr(op, u, aligned(src1_count), aligned(src2_count), dst, x, cond);
    if (accumulating) begin
      chain_op[side] = op;
      chain_dst[side] = dst;
      chain_cycle[side] = cycle;
    end
    m_count++;
    return 1;
  endfunction

  // Commit the packet's writes to the tracker and move on by cycles
  function void advance(int cycles);
    foreach (packet_writes[id, land]) busy[id][land] = 1;
    packet_writes.delete();
    cycle += cycles;
  endfunction

  function void place_label();
    if (labels_at.exists(cycle)) prog.label(labels_at[cycle]);
  endfunction

  // One random legal packet, or a multi-cycle NOP
  function void packet();
    int unit_list[6] = '{U_L1, U_S1, U_D1, U_L2, U_S2, U_D2};
    word_t w;
    int used = 0;
    string name;
    place_label();
    plain_start();
    cross_used = '{0, 0};
    memory_used = '{0, 0};
    memory_store = '{0, 0};
    lmr_written = 0;
    fpcr_written = 0;
    branch_in_packet = 0;

    if (cycle > branch_until && rng.chance(nop_percent)) begin
      int cycles = rng.range(2, 6);
      nop_addrs.push_back(prog.pkt(nop(cycles)));
      nop_lengths.push_back(cycles);
      advance(cycles);
      return;
    end

    // A branch to the packet after its delay slots gives the same order taken or not
    if (free_branches) begin
      if (rng.chance(branch_percent)) begin
        free_branch(unit_list);
        used += branch_in_packet ? 1 : 0;
        used += unit_list[3] < 0 ? 1 : 0;
      end
    end else if (rng.chance(branch_percent)) begin
      int u = rng.chance(50) ? U_S1 : U_S2;
      name = $sformatf("%s_%0d", prefix, label_count++);
      labels_at[cycle+6] = name;
      branch_until = cycle + 6;
      prog.add_b(u, name, predicate());
      unit_list[u==U_S1?1 : 4] = -1;
      branch_in_packet = 1;
      used++;
    end
    for (int index = 5; index > 0; index--) begin
      int other = rng.range(0, index);
      int keep = unit_list[index];
      unit_list[index] = unit_list[other];
      unit_list[other] = keep;
    end
    foreach (unit_list[index]) begin
      if (unit_list[index] < 0 || !rng.chance(55)) continue;
      if (unit_list[index] % 4 == 3) begin
        if (!d_instruction(unit_list[index], w)) continue;
      end else if (!ls_instruction(unit_list[index], w)) continue;
      prog.add(w);
      used++;
    end
    if (use_m) begin
      for (int side = 0; side < 2; side++) begin
        if (!rng.chance(55) || !m_instruction(side == 0 ? U_M1 : U_M2, w)) continue;
        prog.add(w);
        used++;
      end
    end
    if (used == 0) prog.add(nop(1));
    instruction_count += used;
    if (branch_in_packet) branch_addrs.push_back(prog.endp());
    else void'(prog.endp());
    advance(1);
  endfunction

  // Record a plain packet as a branch target
  function void plain_start();
    if (!free_branches) return;
    packet_starts.push_back(prog.here());
    next_starts = 1;
  endfunction

  // Name a forward target, distance packet starts after the current one
  function string forward_target(int distance);
    string name = $sformatf("%s_f%0d", prefix, forward_count++);
    forward_names.push_back(name);
    forward_index.push_back(packet_starts.size() - 1 + distance);
    return name;
  endfunction

  // Branch of a plain packet. A backward branch takes .L2 for the fuel decrement.
  function void free_branch(ref int unit_list[6]);
    int u = rng.chance(50) ? U_S1 : U_S2;
    string name;
    int last = packet_starts.size() - 1;
    if (rng.chance(backward_percent)) begin
      int first = last > backward_distance ? last - backward_distance : 0;
      name = $sformatf("%s_b%0d", prefix, backward_count++);
      count_target(packet_starts[rng.range(first, last)], name);
      prog.add_b(u, name, C_B2);
      prog.add(rk(OPC_ADDK, U_L2, -1, FUEL_REGISTER, FUEL_REGISTER, 1'b0, C_B2));
      unit_list[3] = -1;
    end else begin
      name = forward_target(rng.range(1, forward_distance));
      prog.add_b(u, name, predicate());
    end
    unit_list[u == U_S1 ? 1 : 4] = -1;
    branch_in_packet = 1;
  endfunction

  // Place a target label and count its kind
  function void count_target(bit [31:0] address, string name);
    prog.label_at(name, address);
    if (header_starts.exists(address)) header_target_count++;
    if (span_starts.exists(address)) span_target_count++;
  endfunction

  // Resolve the forward branches, clipped to the last recorded start
  function void resolve_targets();
    int last = packet_starts.size() - 1;
    foreach (forward_names[index])
      count_target(packet_starts[forward_index[index] < last ? forward_index[index] : last],
                   forward_names[index]);
    foreach (address_fixups[index])
      patch_address(address_fixups[index].low_addr, address_fixups[index].high_addr,
                    prog.addr(address_fixups[index].name));
    address_fixups.delete();
    forward_names.delete();
    forward_index.delete();
    packet_starts.delete();
  endfunction

  // Write an address into the constants of an MVK and MVKH pair
  function void patch_address(bit [31:0] low_addr, bit [31:0] high_addr, bit [31:0] value);
    word_t w;
    w = prog.img.read32(low_addr);
    w[22:7] = value[15:0];
    prog.img.write32(low_addr, w);
    w = prog.img.read32(high_addr);
    w[22:7] = value[31:16];
    prog.img.write32(high_addr, w);
  endfunction

  // Load A25 with an address, patched in later when it is a forward label
  function void load_address(bit [31:0] value, string name = "");
    bit [31:0] low_addr;
    bit [31:0] high_addr;
    low_addr = prog.pkt(mvk(U_S1, 0, ADDRESS_REGISTER));
    advance(1);
    high_addr = prog.pkt(mvkh(U_S1, 0, ADDRESS_REGISTER));
    advance(1);
    if (name != "") address_fixups.push_back('{low_addr, high_addr, name});
    else patch_address(low_addr, high_addr, value);
  endfunction

  // Branch to the address in A25, from .S1 or across from .S2. The MVKH packet and the branch
  // packet are never targets, because a path that enters there would branch to a stale A25.
  function void register_branch();
    int u = rng.chance(50) ? U_S1 : U_S2;
    string name;
    plain_start();
    if (rng.chance(backward_percent)) begin
      int last = packet_starts.size() - 1;
      int first = last > backward_distance ? last - backward_distance : 0;
      bit [31:0] target = packet_starts[rng.range(first, last)];
      name = $sformatf("%s_b%0d", prefix, backward_count++);
      count_target(target, name);
      load_address(target);
      prog.add(breg(u, ADDRESS_REGISTER, u == U_S2, C_B2));
      prog.add(rk(OPC_ADDK, U_L2, -1, FUEL_REGISTER, FUEL_REGISTER, 1'b0, C_B2));
    end else begin
      name = forward_target(rng.range(1, forward_distance));
      load_address(0, name);
      prog.add(breg(u, ADDRESS_REGISTER, u == U_S2, predicate()));
    end
    branch_addrs.push_back(prog.endp());
    advance(1);
    register_branch_count++;
  endfunction

  // Plain packets without a branch or a multi-cycle NOP
  function void straight_packets(int count);
    int kept_branch_percent = branch_percent;
    int kept_nop_percent = nop_percent;
    branch_percent = 0;
    nop_percent = 0;
    for (int index = 0; index < count; index++) packet();
    branch_percent = kept_branch_percent;
    nop_percent = kept_nop_percent;
  endfunction

  // B NRP to a forward target with an empty saved queue. The drain before it leaves no branch
  // in flight, and its delay slots hold no branch, since a taken branch issued while the
  // return is in flight is a return conflict.
  function void return_branch();
    string name;
    drain();
    name = forward_target(rng.range(1, forward_distance));
    load_address(0, name);
    void'(prog.pkt(
        mvc_to(U_S2, CTL_NRP, ADDRESS_REGISTER, 1'b1), mvc_to(U_S1, CTL_NRQS, ZERO_REGISTER)
    ));
    advance(1);
    branch_addrs.push_back(prog.pkt(bnrp(rng.chance(50) ? U_S1 : U_S2)));
    advance(1);
    straight_packets(5);
    return_count++;
  endfunction

  // Loop of straight packets between two marks, run passes times on B2 as its count. The drains
  // around it keep every other branch out, so the marks are stored exactly once each. Its
  // accesses take one transfer each, because the second transfer of a split access stalls.
  function void measured_loop(fdsp_test test);
    string name = $sformatf("%s_loop%0d", prefix, loop_count);
    int passes = rng.range(3, 4);
    int length = rng.range(12, 20);
    drain();
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 0, FUEL_REGISTER, SAVED_FUEL_REGISTER)));
    test.constant(U_S2, FUEL_REGISTER, 32'(passes - 1));
    test.mark($sformatf("loop %0d entry", loop_count));
    prog.align_fp();
    prog.label(name);
    single_transfers = 1;
    straight_packets(length);

    // Branch with the count decrement, then the delay slots
    prog.add_b(U_S1, name, C_B2);
    prog.add(rk(OPC_ADDK, U_L2, -1, FUEL_REGISTER, FUEL_REGISTER, 1'b0, C_B2));
    void'(prog.endp());
    advance(1);
    straight_packets(5);
    single_transfers = 0;

    test.mark($sformatf("loop %0d exit", loop_count));
    void'(prog.pkt(rk(OPC_ADDK, U_L2, 0, SAVED_FUEL_REGISTER, FUEL_REGISTER)));
    drain();
    loop_count++;
    loop_packets += passes * (length + 6);
  endfunction

  // -------------------------------------------------------------------------
  // Fetch packets with a header
  // -------------------------------------------------------------------------

  // One slot of a header fetch packet: a 32-bit word, or a compact half in bits 15:0
  typedef struct {
    bit compact;
    word_t w;
    bit p;
    int jump;
    string target;
  } slot_t;

  bit hibank;
  bit unit_taken[8];
  bit nop_taken;
  int open_slots = 0;
  int open_limit = 0;
  int open_cycles = 1;
  int header_count = 0;
  int header_runs = 0;
  int compact_count = 0;
  int span_count = 0;

  // Clear the state of one execute packet
  function void begin_packet();
    cross_used = '{0, 0};
    memory_used = '{0, 0};
    memory_store = '{0, 0};
    lmr_written = 0;
    fpcr_written = 0;
    branch_in_packet = 0;
    unit_taken = '{default: 0};
    nop_taken = 0;
    open_slots = 0;
    open_limit = rng.range(1, 5);
    open_cycles = 1;
  endfunction

  function void end_packet();
    advance(open_cycles);
    begin_packet();
  endfunction

  // Compact load or store through B20-B23 or A20-A23; needs the high bank
  function bit compact_memory(int side, output half_t h);
    int index = rng.range(0, 3);
    int offset = rng.range(0, 7);
    bit store = rng.chance(40);
    bit pair = rng.chance(40);
    int size = pair ? 8 : 4;
    int ra;
    bit [31:0] addr;
    addr = (base_value[side][index] + 32'(offset * size)) & ~32'(size - 1);
    if (memory_used[1-side] && (store || memory_store[1-side]) && addr < memory_high[1-side] &&
        addr + size > memory_low[1-side])
      return 0;
    if (store) begin
      ra = pair ? 16 + 2 * rng.range(0, 7) : rng.range(16, 31);
      h  = pair ? c_stdw(side, ra, 20 + index, offset) : c_stw(side, ra, 20 + index, offset);
    end else begin
      ra = pair ? 16 + 2 * rng.range(0, 1) : rng.range(16, 19);
      if (!claim(side, ra, pair ? 2 : 1, 5)) return 0;
      h = pair ? c_lddw(side, ra, 20 + index, offset) : c_ldw(side, ra, 20 + index, offset);
    end
    memory_used[side] = 1;
    memory_store[side] = store;
    memory_low[side] = addr;
    memory_high[side] = addr + size;
    return 1;
  endfunction

  // Compact instruction for a free unit. The written register is 16 to 19 with the
  // high bank and 0 to 15 without it, moved off the circular bases when they are in use.
  function bit compact_instruction(output half_t h);
    int side = rng.range(0, 1);
    int form = rng.range(0, 7);
    bit on_s = rng.chance(50);
    int ra = hibank ? rng.range(16, 19) : rng.range(0, 15);
    int rb = (hibank ? 16 : 0) + rng.range(0, 15);
    int u;
    if (use_circular && ra >= CIRCULAR_FIRST && ra < CIRCULAR_FIRST + 4) ra += 8;

    slot_jump = 0;

    // Forward compact branch on .S, under the header's predicate
    if (free_branches && !branch_in_packet && rng.chance(branch_percent / 4)) begin
      if (unit_taken[4 * side + 1]) return 0;
      h = c_b(side, 0);
      slot_jump = rng.range(1, forward_distance);
      branch_in_packet = 1;
      unit_taken[4 * side + 1] = 1;
      compact_branch_count++;
      return 1;
    end

    // Keep latency-1 writes in 0-7 with free branch targets
    if (free_branches && form < 6) begin
      if (hibank) return 0;
      ra = ra % 8;
    end

    // NOP of one to four cycles
    if (form == 7) begin
      if (nop_taken) return 0;
      open_cycles = rng.range(1, 4);
      h = c_nop(open_cycles);
      nop_taken = 1;
      return 1;
    end

    u = 4 * side + (form == 4 ? 1 : form >= 5 ? 3 : int'(on_s));
    if (unit_taken[u]) return 0;
    if (form == 6) begin
      if (!hibank || !compact_memory(side, h)) return 0;
    end else begin
      if (!claim(side, ra, 1, 1)) return 0;
      case (form)
        0: h = c_add(side, on_s, ra, rb);
        1: h = c_sub(side, on_s, ra, rb);
        2: h = c_mv(side, on_s, ra, rb);
        3: h = c_addk(side, on_s, ra, rng.range(-16, 15));
        4: h = c_mvk(side, ra, rng.range(-64, 63));
        default: h = c_daddk(side, ra, rng.range(-16, 15));
      endcase
    end
    unit_taken[u] = 1;
    return 1;
  endfunction

  // 32-bit instruction for a free unit, or a one-cycle NOP
  function bit word_instruction(output word_t w);
    int u = rng.range(0, 8);
    slot_jump = 0;
    if (u == 8) begin
      if (nop_taken) return 0;
      nop_taken = 1;
      w = nop(1);
      return 1;
    end
    if (unit_taken[u]) return 0;

    // Forward branch on a free .S unit
    if (free_branches && u % 4 == 1 && !branch_in_packet && rng.chance(2 * branch_percent)) begin
      w = bdisp(u, 0, predicate());
      slot_jump = rng.range(1, forward_distance);
      branch_in_packet = 1;
      unit_taken[u] = 1;
      header_branch_count++;
      return 1;
    end
    if (u % 4 == 2) begin
      if (!use_m || !m_instruction(u, w)) return 0;
    end else if (u % 4 == 3) begin
      if (!d_instruction(u, w)) return 0;
    end else if (!ls_instruction(u, w)) return 0;
    unit_taken[u] = 1;
    return 1;
  endfunction

  // Try to fill one slot of the open packet
  function bit try_slot(bit compact, ref slot_t slot);
    half_t h;
    word_t w;
    bit ok = 0;
    for (int attempt = 0; attempt < 16 && !ok; attempt++) begin
      if (compact) begin
        ok = compact_instruction(h);
        w  = {16'h0, h};
      end else ok = word_instruction(w);
    end
    if (!ok) return 0;
    slot.compact = compact;
    slot.w = w;
    slot.p = 1;
    slot.jump = slot_jump;
    slot.target = "";
    if (compact) compact_count++;
    else instruction_count++;
    open_slots++;
    return 1;
  endfunction

  // A one-cycle NOP in a slot
  function void nop_slot(bit compact, ref slot_t slot);
    nop_taken = 1;
    slot.compact = compact;
    slot.w = compact ? {16'h0, c_nop(1)} : nop(1);
    slot.p = 1;
    slot.jump = 0;
    slot.target = "";
    open_slots++;
  endfunction

  // A backward branch in two 32-bit body words, with the fuel decrement on .L2
  function bit backward_pair(ref slot_t slots[$]);
    int u = rng.chance(50) ? U_S1 : U_S2;
    int last = packet_starts.size() - 1;
    int first = last > backward_distance ? last - backward_distance : 0;
    slot_t slot;
    if (last < 0 || branch_in_packet || unit_taken[u] || unit_taken[U_L2] ||
        open_slots + 2 > open_limit)
      return 0;
    slot.compact = 0;
    slot.w = bdisp(u, 0, C_B2);
    slot.p = 1;
    slot.jump = 0;
    slot.target = $sformatf("%s_b%0d", prefix, backward_count++);
    count_target(packet_starts[rng.range(first, last)], slot.target);
    slots.push_back(slot);
    slot.w = rk(OPC_ADDK, U_L2, -1, FUEL_REGISTER, FUEL_REGISTER, 1'b0, C_B2);
    slot.target = "";
    slots.push_back(slot);
    unit_taken[u] = 1;
    unit_taken[U_L2] = 1;
    branch_in_packet = 1;
    open_slots += 2;
    instruction_count += 2;
    header_backward_count++;
    return 1;
  endfunction

  // One fetch packet with a header of the given layout, filled with random legal
  // execute packets. With keep_open its last packet goes on into the next fetch
  // packet, which must be another header packet from this function.
  function void header_packet(int layout, bit keep_open);
    slot_t slots[$];
    slot_t slot;
    bit compact;
    int index;
    bit [31:0] address;
    if (open_slots == 0) begin_packet();
    hibank = rng.chance(50);
    if (free_branches) begin
      int condition = predicate();
      prog.fp_begin(hibank, condition >> 1, condition & 1);
    end else prog.fp_begin(hibank);
    for (int word = 0; word < 7; word++) begin
      for (int half = 0; half < (layout[word] ? 2 : 1); half++) begin
        compact = layout[word];

        // End the open packet at its slot limit
        if (slots.size() > 0 && open_slots >= open_limit) begin
          slots[$].p = 0;
          end_packet();
        end

        // Two 32-bit words in a row may take a backward branch
        if (free_branches && !compact && word < 6 && !layout[word+1] &&
            rng.chance(branch_percent / 2) && rng.chance(backward_percent) &&
            backward_pair(slots)) begin
          word++;
          continue;
        end

        // A slot that finds no free unit ends the packet, unless a NOP still fits.
        // A packet that goes on from the previous fetch packet always has its NOP free.
        if (!try_slot(compact, slot)) begin
          if (!nop_taken) nop_slot(compact, slot);
          else begin
            slots[$].p = 0;
            end_packet();
            if (!try_slot(compact, slot)) nop_slot(compact, slot);
          end
        end
        slots.push_back(slot);
      end
    end

    // The last slot ends the packet unless another slot fits after it
    if (keep_open && open_slots < open_limit && !nop_taken) begin
      span_count++;
    end else begin
      slots[$].p = 0;
      end_packet();
    end

    // Lay the slots into the body words
    index = 0;
    for (int word = 0; word < 7; word++) begin
      if (layout[word]) begin
        address = prog.fp_pair(slots[index].w[15:0], slots[index].p, slots[index+1].w[15:0],
                               slots[index+1].p);
        header_start_at(slots[index], address);
        header_start_at(slots[index+1], address + 2);
        index += 2;
      end else begin
        address = prog.fp_word({slots[index].w[31:1], slots[index].p});
        header_start_at(slots[index], address);
        index++;
      end
    end
    if (free_branches && slots[$].p) span_starts[packet_starts[$]] = 1;
    prog.fp_end();
    header_count++;
  endfunction

  // Record a slot of a header packet as a branch target, and its branch
  function void header_start_at(slot_t slot, bit [31:0] address);
    if (!free_branches) return;
    if (next_starts) begin
      packet_starts.push_back(address);
      header_starts[address] = 1;
    end
    next_starts = !slot.p;
    if (slot.jump > 0)
      prog.fixups.push_back('{address, forward_target(slot.jump), slot.compact ? 1 : 0});
    if (slot.target != "") prog.fixups.push_back('{address, slot.target, 0});
  endfunction

  // Header packets start where no branch is in flight and at a fetch packet boundary
  function void header_start();
    while (cycle <= branch_until || prog.here() % 32 != 0) begin
      place_label();
      plain_start();
      void'(prog.pkt(nop(1)));
      advance(1);
    end
  endfunction

  // Free-branch program of plain packets and runs of header packets, with register branches,
  // returns and measured loops where their options are set. The first address of each step
  // goes to steps.
  function void flow(fdsp_test test, int packets, ref bit [31:0] steps[$]);
    for (int index = 0; index < packets;) begin
      steps.push_back(prog.here());
      if (loop_percent > 0 && rng.chance(loop_percent)) begin
        measured_loop(test);
        index += 20;
      end else if (return_percent > 0 && rng.chance(return_percent)) begin
        return_branch();
        index += 16;
      end else if (rng.chance(15)) begin
        int run = rng.range(1, 3);
        header_start();
        for (int count = 0; count < run; count++)
        header_packet(rng.range(1, 127), count < run - 1 && rng.chance(50));
        header_runs++;
        index += 4 * run;
      end else if (register_percent > 0 && rng.chance(register_percent)) begin
        register_branch();
        index += 3;
      end else begin
        packet();
        index++;
      end
    end
  endfunction

  // Watchdog bound for a free-branch program: every taken backward branch repeats at most its
  // distance and its delay slots, and the measured loops run on counts of their own
  function longint unsigned flow_cycles(int packets);
    return 64 * longint'(packets + loop_packets + fuel * (backward_distance + 6));
  endfunction

  // Let every write land and every branch finish
  function void drain();
    if (free_branches) begin
      for (int index = 0; index < 6; index++) begin
        plain_start();
        void'(prog.pkt(nop(1)));
        advance(1);
      end
      resolve_targets();
    end
    while (cycle <= branch_until) begin
      place_label();
      void'(prog.pkt(nop(1)));
      advance(1);
    end
    void'(prog.pkt(nop(5)));
    advance(5);
    busy.delete();
  endfunction
endclass
