// .D unit and load/store queue testbench

module fdsp_ldst_tb
  import fdsp_pkg::*;
  import fdsp_predecode_pkg::*;
  import fdsp_ldst_tb_pkg::*;
#(
    parameter slot_e SLOT = SLOT_D1
);

  localparam slot_e OTHER_SLOT = slot_e'(SLOT ^ 3'd4);
  localparam longint unsigned HANG_LIMIT = 2000;
  localparam int unsigned NUM_MODES = 8;
  localparam int unsigned NUM_TYPES = 8;

  typedef struct packed {
    logic pkt_valid;
    logic pred;
    logic kill;
    logic after_reset;
    uop_t uop;
    uop_t other;
    logic [31:0] src1;
    logic [31:0] src2;
    logic [63:0] src3;
    logic [31:0] amr;
  } stim_t;

  logic clk;
  logic rst_n;
  logic stall;
  logic stall_req;
  logic ext_stall;
  stim_t cur;

  // Knobs set per phase
  int unsigned grant_percent;
  int unsigned max_delay;
  int unsigned stall_percent;
  logic drain;
  logic force_access;
  bit reset_storm;
  int unsigned amr_change_percent;
  int unsigned circular_base_percent;
  logic [31:0] amr_now;
  logic [31:0] amr_before;

  // Reference state
  logic [7:0] ref_mem[logic [31:0]];
  expect_t expect_d[$];
  expect_t expect_ld[$];
  longint unsigned issue_count;
  longint unsigned cycle;
  longint unsigned stalled_run;
  longint unsigned stall_cycles;
  longint unsigned split_count;
  longint unsigned expected_transfers;
  longint unsigned committed;
  longint unsigned generated;
  int unsigned reset_edges;
  int unsigned errors;

  // Coverage counters
  int unsigned cov_access[2][NUM_TYPES][NUM_MODES];
  int unsigned cov_split[2][2][2];
  int unsigned cov_inside[2];
  int unsigned cov_signed_load[4];
  int unsigned cov_wrap;
  int unsigned cov_grant_in_stall;
  int unsigned cov_e5_wait;
  int unsigned cov_rvalid_in_stall;
  int unsigned cov_pred_false;
  int unsigned cov_kill;
  int unsigned cov_bubble;
  int unsigned cov_after_reset;
  int unsigned cov_arith[5];
  int unsigned cov_block[2][32];
  int unsigned cov_circ_reg[4];
  int unsigned cov_linear_mode[2];
  int unsigned cov_straddle[2][2];
  int unsigned cov_straddle_one_word;
  int unsigned cov_straddle_two_words;
  int unsigned cov_base_wrap[2];
  int unsigned cov_access_wrap;
  int unsigned cov_amr_change;
  longint unsigned circular_count;

  fdsp_issue_if issue ();

  // Decode both packets as DC does, because the testbench drives E1 itself
  fdsp_packet_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .dc_pkt(issue.dc_pkt),
      .e1_pkt(issue.e1_pkt),
      .dc_dec(issue.dc_dec),
      .e1_dec(issue.e1_dec)
  );

  // Decoder of the unit's own slot, driven alone by the decode check
  uop_t probe_uop;
  dec_t probe_dec;

  fdsp_decode #(
      .SLOT(SLOT)
  ) u_probe_decode (
      .clk(clk),
      .rst_n(rst_n),
      .stall(1'b1),
      .kill(1'b0),
      .uop(probe_uop),
      .dc_dec(probe_dec),
      .e1_dec()
  );
  fdsp_opnd_if opnd ();
  fdsp_wport_if wp_d ();
  fdsp_wport_if wp_ld ();
  fdsp_lsq_if lsq_link ();
  fdsp_dmem_if dmem ();

  fdsp_d_unit #(
      .SLOT(SLOT)
  ) u_d_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .amr  (cur.amr),
      .issue(issue.unit),
      .opnd (opnd.unit),
      .wp_d (wp_d.src),
      .lsq  (lsq_link.d)
  );

  fdsp_lsq u_lsq (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .lsq(lsq_link.lsq),
      .mem(dmem.master),
      .wp_ld(wp_ld.src),
      .stall_req(stall_req)
  );

  fdsp_ldst_mem_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .grant_percent(grant_percent),
      .max_delay(max_delay),
      .port(dmem.slave)
  );

  // Stand in for pipeline control and operand routing
  assign stall = stall_req || ext_stall;
  assign issue.stall = stall;

  // Operand routing delivers the offset of an access scaled by its size
  function automatic logic [31:0] routed_offset(input stim_t stim);
    logic [7:0] op;
    op = stim.uop.instr[11:4];
    if (!op[7]) return stim.src1;
    return stim.src1 << size_log2(mem_type_e'(op[5:3]));
  endfunction

  always_comb begin
    issue.dc_pkt = '0;
    issue.e1_pkt = '0;
    issue.e1_pkt.valid = cur.pkt_valid;
    issue.e1_pkt.uop[SLOT] = cur.uop;
    issue.e1_pred = '0;
    issue.e1_pred[SLOT] = cur.pred && cur.uop.valid;
    issue.e1_pkt.uop[OTHER_SLOT] = cur.other;
    issue.e1_pred[OTHER_SLOT] = cur.other.valid;
    issue.e1_kill = cur.kill;
    opnd.src1 = {96'd0, routed_offset(cur)};
    opnd.src2 = {96'd0, cur.src2};
    opnd.src3 = cur.src3;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [31:0] sext5(input logic [4:0] value);
    return {{27{value[4]}}, value};
  endfunction

  function automatic logic [7:0] ref_read(input logic [31:0] addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : fill_byte(addr);
  endfunction

  function automatic int unsigned size_log2(input mem_type_e mem_type);
    case (mem_type)
      LD_B, LD_BU: return 0;
      LD_H, LD_HU: return 1;
      LD_W, LD_NW: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Draw a base address, mostly in one window so loads meet earlier stores
  function automatic logic [31:0] draw_base();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 75) return 32'h0000_2000 + $urandom_range(127, 0);
    if (pick < 88) return 32'hFFFF_FFE0 + $urandom_range(31, 0);
    return $urandom();
  endfunction

  // Draw an AMR setting with small blocks drawn often.
  // Bits 31:26 get noise, which the unit must ignore.
  function automatic logic [31:0] draw_amr();
    logic [31:0] value;
    value = $urandom();
    if ($urandom_range(1, 0) == 0) value[20:16] = 5'($urandom_range(6, 0));
    if ($urandom_range(1, 0) == 0) value[25:21] = 5'($urandom_range(6, 0));
    return value;
  endfunction

  // Block size in bytes for a base register, 0 when it is linear
  function automatic longint unsigned block_size(input logic [31:0] amr, input logic side,
                                                 input logic [4:0] base_reg);
    int unsigned field;
    int unsigned n;
    if (base_reg < 4 || base_reg > 7) return 0;
    field = (amr >> (8 * side + 2 * (base_reg - 4))) & 3;
    if (field != 1 && field != 2) return 0;
    n = (field == 1) ? 32'(amr[20:16]) : 32'(amr[25:21]);
    if (n < 2) n = 2;
    return longint'(1) << (n + 1);
  endfunction

  // Keep the block of base and take the position in it from target
  function automatic logic [31:0] in_block(input logic [31:0] base, input logic [31:0] target,
                                           input longint unsigned size);
    longint unsigned start;
    if (size == 0) return target;
    start = longint'(base) - longint'(base) % size;
    return 32'(start + longint'(target) % size);
  endfunction

  // Draw a register offset, mostly small and of either sign
  function automatic logic [31:0] draw_offset();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 85) return 32'($signed($urandom_range(16, 0)) - 8);
    return $urandom();
  endfunction

  // Build the next E1 slot
  function automatic stim_t draw_stim(input logic want_access, input logic side);
    stim_t stim;
    predec_t pd;
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic [2:0] creg;
    logic z;
    logic store;
    mem_type_e mem_type;
    addr_mode_e mode;
    int unsigned pick;

    stim = '0;
    stim.pkt_valid = 1'b1;
    stim.pred = 1'b1;
    stim.uop.valid = 1'b1;
    if (!want_access) begin
      pick = $urandom_range(99, 0);
      if (pick < 6) stim.pkt_valid = 1'b0;
      else if (pick < 10) stim.uop.valid = 1'b0;
      else if (pick < 16) stim.pred = 1'b0;
      else if (pick < 20) stim.kill = 1'b1;
    end

    dst  = 5'($urandom_range(31, 0));
    src2 = 5'($urandom_range(31, 0));
    src1 = 5'($urandom_range(31, 0));
    if ($urandom_range(99, 0) < circular_base_percent) src2 = 5'($urandom_range(7, 4));
    creg = stim.pred ? 3'(CREG_NONE) : 3'(CREG_A1);
    z = stim.pred ? 1'b0 : 1'($urandom_range(1, 0));
    stim.src2 = draw_base();
    stim.src3 = {$urandom(), $urandom()};

    if (!want_access && $urandom_range(99, 0) < 20) begin
      op = 8'($urandom_range(4, 0));
      if (op == OP_DMV) src1 = '0;
      stim.src1 = (op == OP_DADDK || op == OP_DSUBK) ? sext5(src1) : $urandom();
      stim.src2 = $urandom();
    end else begin
      store = 1'($urandom_range(1, 0));
      mem_type = mem_type_e'($urandom_range(7, 0));
      if (store && (mem_type == LD_BU || mem_type == LD_HU)) mem_type = LD_NW;
      case ($urandom_range(
          5, 0
      ))
        0: mode = AM_OFS_REG;
        1: mode = AM_PRE_REG;
        2: mode = AM_POST_REG;
        3: mode = AM_OFS_CST;
        4: mode = AM_PRE_CST;
        default: mode = AM_POST_CST;
      endcase
      if (mem_type == LD_DW || mem_type == LD_NDW) dst[0] = 1'b0;
      op = {1'b1, store, mem_type, mode};
      stim.src1 = mode[2] ? sext5(src1) : draw_offset();
    end

    stim.uop.instr = canon(creg, z, dst, src2, src1, 1'b0, op, UNIT_D, side);
    pd = predecode(stim.uop.instr);
    if (pd.undef)
      fail($sformatf("testbench drew an undefined instruction %h", stim.uop.instr));
    return stim;
  endfunction

  // Reference model of one committed uop
  function automatic void run_reference(input stim_t stim);
    logic [31:0] instr;
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] base_reg;
    logic store;
    mem_type_e mem_type;
    addr_mode_e mode;
    int unsigned shift;
    int unsigned nbytes;
    logic [31:0] linear_sum;
    logic [31:0] modified;
    logic [31:0] addr;
    logic [31:0] byte_addr[8];
    logic [63:0] value;
    logic [2:0] offset;
    logic crossing;
    logic straddle;
    longint unsigned size;
    int unsigned field;
    expect_t result;

    instr = stim.uop.instr;
    op = instr[11:4];
    dst = instr[27:23];
    base_reg = instr[22:18];
    committed++;

    if (!op[7]) begin
      case (op)
        OP_DADD, OP_DADDK: value = {32'd0, stim.src2 + stim.src1};
        OP_DSUB, OP_DSUBK: value = {32'd0, stim.src2 - stim.src1};
        default: value = {32'd0, stim.src2};
      endcase
      cov_arith[op[2:0]]++;
      result = '{reg_num: dst, width: W32, data: value, due: issue_count + longint'(LAT_INT)};
      expect_d.push_back(result);
      return;
    end

    store = op[6];
    mem_type = mem_type_e'(op[5:3]);
    mode = addr_mode_e'(op[2:0]);
    shift = size_log2(mem_type);
    nbytes = 1 << shift;
    size = block_size(stim.amr, SLOT[2], base_reg);
    linear_sum = stim.src2 + (stim.src1 << shift);
    modified = in_block(stim.src2, linear_sum, size);
    addr = (mode == AM_POST_REG || mode == AM_POST_CST) ? stim.src2 : modified;
    if (mem_type != LD_NW && mem_type != LD_NDW) addr = addr & ~(32'(nbytes) - 1);
    offset = addr[2:0];

    // Place each byte, wrapping inside a circular block
    for (int i = 0; i < nbytes; i++) byte_addr[i] = in_block(addr, addr + 32'(i), size);

    // A second transfer is owed when a byte leaves the doubleword or wraps to the block start
    crossing = 1'b0;
    for (int i = 1; i < nbytes; i++) begin
      if (byte_addr[i][31:3] != byte_addr[i-1][31:3] || byte_addr[i] < byte_addr[i-1]) begin
        crossing = 1'b1;
      end
    end
    straddle = size != 0 && (longint'(addr) % size) + longint'(nbytes) > size;
    cov_access[store][mem_type][mode]++;

    // Circular coverage
    if (base_reg >= 4 && base_reg <= 7) begin
      field = (stim.amr >> (8 * SLOT[2] + 2 * (base_reg - 4))) & 3;
      if (size == 0) cov_linear_mode[field==3]++;
      if (size != 0) begin
        circular_count++;
        cov_circ_reg[base_reg-4]++;
        cov_block[field-1][(field==1)?stim.amr[20:16] : stim.amr[25:21]]++;
        if (modified != linear_sum && mode != AM_OFS_REG && mode != AM_OFS_CST) begin
          cov_base_wrap[mode==AM_POST_REG||mode==AM_POST_CST]++;
        end
        if (modified != linear_sum && (mode == AM_OFS_REG || mode == AM_OFS_CST)) cov_access_wrap++;
        if (straddle) begin
          cov_straddle[store][mem_type==LD_NDW]++;
          if (size == 8) cov_straddle_one_word++;
          else cov_straddle_two_words++;
        end
        if (stim.amr != amr_before) cov_amr_change++;
      end
    end

    if (mode != AM_OFS_REG && mode != AM_OFS_CST) begin
      result = '{
          reg_num: base_reg,
          width: W32,
          data: {32'd0, modified},
          due: issue_count + longint'(LAT_INT)
      };
      expect_d.push_back(result);
    end

    expected_transfers += crossing ? 2 : 1;
    if (crossing) split_count++;
    if (mem_type == LD_NW || mem_type == LD_NDW) cov_split[store][mem_type==LD_NDW][crossing]++;
    if (mem_type == LD_NW && offset != 0 && !crossing) cov_inside[store]++;
    if (crossing && size == 0 && addr[31:3] == '1) cov_wrap++;

    if (store) begin
      for (int i = 0; i < nbytes; i++) ref_mem[byte_addr[i]] = stim.src3[8*i+:8];
      return;
    end

    value = '0;
    for (int i = 0; i < nbytes; i++) value[8*i+:8] = ref_read(byte_addr[i]);
    case (mem_type)
      LD_B: value = {32'd0, {24{value[7]}}, value[7:0]};
      LD_H: value = {32'd0, {16{value[15]}}, value[15:0]};
      default: ;
    endcase
    if (mem_type == LD_B && value[7]) cov_signed_load[0]++;
    if (mem_type == LD_BU && value[7]) cov_signed_load[1]++;
    if (mem_type == LD_H && value[15]) cov_signed_load[2]++;
    if (mem_type == LD_HU && value[15]) cov_signed_load[3]++;
    result = '{
        reg_num: dst,
        width: (nbytes == 8) ? W64 : W32,
        data: value,
        due: issue_count + longint'(LAT_LOAD)
    };
    expect_ld.push_back(result);
  endfunction

  // Compare one write port against its queue
  function automatic void check_port(input string name, input wres_t res, ref expect_t queue[$]);
    expect_t want;
    logic [63:0] mask;
    if (res.valid) begin
      if (queue.size() == 0) begin
        fail($sformatf("%s wrote r%0d with nothing expected", name, res.reg_num));
        return;
      end
      want = queue.pop_front();
      mask = (want.width == W64) ? '1 : 64'h0000_0000_FFFF_FFFF;
      if (res.reg_num != want.reg_num || res.width != width_e'(want.width) ||
          (res.data[63:0] & mask) != want.data || want.due != issue_count) begin
        fail($sformatf(
             "%s got r%0d w%0d %h in cycle %0d, want r%0d w%0d %h in cycle %0d",
             name,
             res.reg_num,
             res.width,
             res.data[63:0] & mask,
             issue_count,
             want.reg_num,
             want.width,
             want.data,
             want.due
             ));
      end
    end
    if (queue.size() != 0 && queue[0].due <= issue_count && !res.valid) begin
      fail($sformatf("%s missed r%0d due in cycle %0d", name, queue[0].reg_num, queue[0].due));
      void'(queue.pop_front());
    end
  endfunction

  // Issue, check and advance
  always @(posedge clk) begin
    stim_t next;
    stim_t other;

    cycle++;
    if (!rst_n) begin
      if (reset_edges != 0 && (wp_d.res.valid || wp_ld.res.valid)) fail("result valid in reset");
      // The request may still be up at the first low edge, where it counts on neither side
      if (reset_edges != 0 && dmem.req) fail("request in reset");
      reset_edges++;
      expect_d.delete();
      expect_ld.delete();
      ref_mem = u_mem.bytes;
      expected_transfers = u_mem.transfers;
      stalled_run = 0;
    end else begin
      reset_edges = 0;
      if (dmem.req && dmem.gnt && ext_stall) cov_grant_in_stall++;
      if (stall && !ext_stall && !dmem.req) cov_e5_wait++;
      if (stall && dmem.rvalid) cov_rvalid_in_stall++;
      if ($isunknown(stall_req)) fail("stall request unknown out of reset");
      if (stall !== 1'b0) begin
        stall_cycles++;
        stalled_run++;
        if (stalled_run > HANG_LIMIT) $fatal(1, "no issue for %0d cycles", stalled_run);
      end else begin
        stalled_run = 0;
        check_port("wp_d", wp_d.res, expect_d);
        check_port("wp_ld", wp_ld.res, expect_ld);
        if (!cur.pkt_valid) cov_bubble++;
        else if (cur.uop.valid && !cur.pred) cov_pred_false++;
        else if (cur.uop.valid && cur.kill) cov_kill++;
        if (cur.pkt_valid && cur.uop.valid && cur.pred && !cur.kill) begin
          if (cur.after_reset) cov_after_reset++;
          run_reference(cur);
        end
        amr_before = cur.amr;
        issue_count++;
      end
    end

    // Load the next E1 slot, with a busy .D uop on the other side
    if (!rst_n || !stall) begin
      if (force_access) begin
        next = draw_stim(1'b1, SLOT[2]);
        next.after_reset = 1'b1;
        generated++;
      end else if (drain || !rst_n) begin
        next = '0;
      end else begin
        next = draw_stim(1'b0, SLOT[2]);
        generated++;
      end
      other = draw_stim(1'b1, OTHER_SLOT[2]);
      next.other = other.uop;
      if ($urandom_range(99, 0) < amr_change_percent) amr_now = draw_amr();
      next.amr = amr_now;
      cur <= next;
    end

    ext_stall <= !force_access && rst_n && ($urandom_range(99, 0) < stall_percent);
  end

  // Wait until every expected result has landed
  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 12) begin
      @(negedge clk);
      if (expect_d.size() == 0 && expect_ld.size() == 0 && !stall) quiet++;
      else quiet = 0;
    end
  endtask

  // Hold reset, then put an access in E1 for the first cycle after it
  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    force_access = 1'b1;
    @(negedge clk);
    force_access = 1'b0;
    rst_n = 1'b1;
  endtask

  // Run a number of uops under one memory and stall setting
  task automatic run_phase(input string name, input int unsigned count, input int unsigned grants,
                           input int unsigned delay, input int unsigned stalls);
    longint unsigned start;
    @(negedge clk);
    grant_percent = grants;
    max_delay = delay;
    stall_percent = stalls;
    drain = 1'b0;
    start = generated;
    $display("phase %s: %0d uops, grant %0d%%, response delay 1..%0d, stall %0d%%", name, count,
             grants, delay, stalls);
    while (generated - start < longint'(count)) begin
      @(negedge clk);
      if (reset_storm && $urandom_range(299, 0) == 0) apply_reset($urandom_range(4, 1));
    end
    drain = 1'b1;
    wait_idle();
    $display("phase %s: done, %0d committed so far, %0d errors", name, committed, errors);
  endtask

  // Compare the memory model with the reference bytes
  task automatic check_memory();
    logic [31:0] addr;
    int unsigned compared;
    compared = 0;
    if (ref_mem.first(addr) != 0) begin
      do begin
        compared++;
        if (u_mem.read_byte(addr) != ref_mem[addr]) begin
          fail($sformatf("memory %h holds %h, want %h", addr, u_mem.read_byte(addr), ref_mem[addr]
               ));
        end
      end while (ref_mem.next(
          addr
      ) != 0);
    end
    if (u_mem.bytes.first(addr) != 0) begin
      do begin
        if (u_mem.bytes[addr] != ref_read(addr)) begin
          fail($sformatf("stray write at %h", addr));
        end
      end while (u_mem.bytes.next(
          addr
      ) != 0);
    end
    if (u_mem.transfers != expected_transfers) begin
      fail($sformatf("%0d transfers on the port, want %0d", u_mem.transfers, expected_transfers));
    end
    $display("memory: %0d bytes compared, %0d transfers", compared, u_mem.transfers);
  endtask

  // Compare one register read of the DC decode
  function automatic void check_read(input string what, input logic [31:0] instr,
                                     input rd_spec_t got, input logic en, input logic [4:0] num,
                                     input width_e width, input logic xpath);
    if (got.en !== en || (en && (got.reg_num !== num || got.width !== width ||
                                 got.xpath !== xpath))) begin
      fail($sformatf("decode of %h: %s %p, want en %0b r%0d width %0d x %0b", instr, what, got, en,
                     num, width, xpath));
    end
  endfunction

  // Compare one register write of the DC decode
  function automatic void check_write(input string what, input logic [31:0] instr,
                                      input wr_spec_t got, input logic en, input logic [4:0] num,
                                      input width_e width, input logic [2:0] lat);
    if (got.en !== en || (en && (got.reg_num !== num || got.width !== width ||
                                 got.lat !== lat))) begin
      fail($sformatf("decode of %h: %s %p, want en %0b r%0d width %0d latency %0d", instr, what,
                     got, en, num, width, lat));
    end
  endfunction

  // DC decode of every defined .D encoding, and of an empty slot
  task automatic check_decode();
    logic [7:0] op;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic x;
    logic is_mem;
    logic store;
    logic pair;
    logic cst_offset;
    logic base_update;
    int unsigned checked;

    checked = 0;
    for (int code = 0; code < 256; code++) begin
      op = 8'(code);
      is_mem = op[7];
      store = is_mem && op[6];

      // Keep to the defined encodings
      if (!is_mem && code > 4) continue;
      if (is_mem && (op[2:0] == 3'd3 || op[2:0] == 3'd7)) continue;
      if (store && (op[5:3] == 3'(LD_BU) || op[5:3] == 3'(LD_HU))) continue;
      pair = is_mem && (op[5:3] == 3'(LD_DW) || op[5:3] == 3'(LD_NDW));
      cst_offset = is_mem ? op[2] : (op == OP_DADDK || op == OP_DSUBK);
      base_update = is_mem && (op[1:0] == 2'd1 || op[1:0] == 2'd2);

      for (int n = 0; n < 8; n++) begin
        dst = 5'($urandom_range(31, 0));
        src2 = 5'($urandom_range(31, 0));
        src1 = (op == OP_DMV) ? 5'd0 : 5'($urandom_range(31, 0));
        x = store && 1'($urandom_range(1, 0));
        if (pair) dst[0] = 1'b0;
        probe_uop.valid = 1'b1;
        probe_uop.instr = canon(3'(CREG_NONE), 1'b0, dst, src2, src1, x, op, UNIT_D, SLOT[2]);
        #1;
        checked++;

        check_read("rd1", probe_uop.instr, probe_dec.rd1, !cst_offset && op != OP_DMV, src1, W32,
                   1'b0);
        check_read("rd2", probe_uop.instr, probe_dec.rd2, 1'b1, src2, W32, 1'b0);
        check_read("rd3", probe_uop.instr, probe_dec.rd3, store, dst, pair ? W64 : W32, x);
        check_write("wr", probe_uop.instr, probe_dec.wr, !store, dst, pair ? W64 : W32,
                    is_mem ? 3'd5 : 3'd1);
        check_write("base update", probe_uop.instr, probe_dec.wr_base, base_update, src2, W32,
                    3'd1);
        if (probe_dec.src1_cst !== cst_offset || (cst_offset && probe_dec.cst !== sext5(src1))) begin
          fail($sformatf("decode of %h: constant %0b %h, want %0b %h", probe_uop.instr,
                         probe_dec.src1_cst, probe_dec.cst, cst_offset, sext5(src1)));
        end
        if (probe_dec.mem !== is_mem || probe_dec.store !== store ||
            (is_mem && (probe_dec.mem_type !== mem_type_e'(op[5:3]) ||
                        probe_dec.mode !== addr_mode_e'(op[2:0]))) ||
            (!is_mem && probe_dec.subtract !== (op == OP_DSUB || op == OP_DSUBK)) ||
            probe_dec.branch !== BRK_NONE || probe_dec.mvc_to || probe_dec.mvc_from ||
            probe_dec.accumulates) begin
          fail($sformatf("decode of %h: mem %0b store %0b type %0d mode %0d subtract %0b branch %0d",
                         probe_uop.instr, probe_dec.mem, probe_dec.store, probe_dec.mem_type,
                         probe_dec.mode, probe_dec.subtract, probe_dec.branch));
        end

        // The same word in an empty slot enables nothing
        probe_uop.valid = 1'b0;
        #1;
        if (probe_dec.rd1.en || probe_dec.rd2.en || probe_dec.rd3.en || probe_dec.wr.en ||
            probe_dec.wr_base.en || probe_dec.src1_cst || probe_dec.mem || probe_dec.store ||
            probe_dec.branch != BRK_NONE) begin
          fail($sformatf("decode of %h in an empty slot enables %p", probe_uop.instr, probe_dec));
        end
      end
    end
    $display("decode: %0d .D encodings checked", checked);
  endtask

  // Report every coverage bin never hit
  task automatic check_coverage();
    int unsigned holes;
    int unsigned fewest;
    holes = 0;
    for (int store = 0; store < 2; store++) begin
      for (int mem_type = 0; mem_type < NUM_TYPES; mem_type++) begin
        for (int mode = 0; mode < NUM_MODES; mode++) begin
          if (mode == 3 || mode == 7) continue;
          if (store == 1 && (mem_type == int'(LD_BU) || mem_type == int'(LD_HU))) continue;
          if (cov_access[store][mem_type][mode] == 0) begin
            holes++;
            $display("hole: store %0d type %0d mode %0d", store, mem_type, mode);
          end
        end
      end
    end
    foreach (cov_split[store, ndw, crossing]) begin
      if (cov_split[store][ndw][crossing] == 0) begin
        holes++;
        $display("hole: non-aligned store %0d doubleword %0d crossing %0d", store, ndw, crossing);
      end
    end
    foreach (cov_inside[store]) begin
      if (cov_inside[store] == 0) begin
        holes++;
        $display("hole: non-aligned word inside one port word, store %0d", store);
      end
    end
    foreach (cov_signed_load[i]) begin
      if (cov_signed_load[i] == 0) begin
        holes++;
        $display("hole: load with top bit set, type %0d", i);
      end
    end
    foreach (cov_arith[i]) begin
      if (cov_arith[i] == 0) begin
        holes++;
        $display("hole: arithmetic op %0d", i);
      end
    end
    if (cov_wrap == 0) begin
      holes++;
      $display("hole: split access across the top of memory");
    end
    if (cov_grant_in_stall == 0) begin
      holes++;
      $display("hole: grant in an external stall");
    end
    if (cov_e5_wait == 0) begin
      holes++;
      $display("hole: load waiting in E5");
    end
    if (cov_rvalid_in_stall == 0) begin
      holes++;
      $display("hole: response in a stall");
    end
    if (cov_pred_false == 0 || cov_kill == 0 || cov_bubble == 0) begin
      holes++;
      $display("hole: false predicate, annul or bubble");
    end
    if (cov_after_reset == 0) begin
      holes++;
      $display("hole: access in the first cycle after reset");
    end
    foreach (cov_block[field, n]) begin
      if (cov_block[field][n] == 0) begin
        holes++;
        $display("hole: circular access with BK%0d encoding %0d", field, n);
      end
    end
    foreach (cov_circ_reg[i]) begin
      if (cov_circ_reg[i] == 0) begin
        holes++;
        $display("hole: circular base register %s%0d", SLOT[2] ? "B" : "A", i + 4);
      end
    end
    foreach (cov_linear_mode[i]) begin
      if (cov_linear_mode[i] == 0) begin
        holes++;
        $display("hole: linear mode %0d on A4 to A7 or B4 to B7", i * 3);
      end
    end
    foreach (cov_straddle[store, ndw]) begin
      if (cov_straddle[store][ndw] == 0) begin
        holes++;
        $display("hole: circular non-aligned store %0d doubleword %0d across the block end", store,
                 ndw);
      end
    end
    if (cov_straddle_one_word == 0 || cov_straddle_two_words == 0) begin
      holes++;
      $display("hole: block-end straddle in an 8-byte block or in a larger one");
    end
    foreach (cov_base_wrap[post]) begin
      if (cov_base_wrap[post] == 0) begin
        holes++;
        $display("hole: base update wrapping in its block, post-modify %0d", post);
      end
    end
    if (cov_access_wrap == 0) begin
      holes++;
      $display("hole: offset access wrapping in its block");
    end
    if (cov_amr_change == 0) begin
      holes++;
      $display("hole: circular access in the first cycle of a new AMR value");
    end
    fewest = cov_block[0][0];
    foreach (cov_block[field, n]) if (cov_block[field][n] < fewest) fewest = cov_block[field][n];
    $display(
        "circular: %0d accesses, %0d across the block end, %0d base wraps, %0d after an AMR change",
        circular_count, cov_straddle_one_word + cov_straddle_two_words,
        cov_base_wrap[0] + cov_base_wrap[1], cov_amr_change);
    $display("circular: at least %0d accesses for every block size encoding", fewest);
    $display("coverage: %0d splits, %0d grants in a stall, %0d E5 waits, %0d accesses after reset",
             split_count, cov_grant_in_stall, cov_e5_wait, cov_after_reset);
    if (holes != 0) fail($sformatf("%0d coverage holes", holes));
  endtask

  initial begin
    longint unsigned stalls_before;
    longint unsigned splits_before;

    rst_n = 1'b0;
    drain = 1'b1;
    force_access = 1'b0;
    reset_storm = 1'b0;
    grant_percent = 100;
    max_delay = 1;
    stall_percent = 0;
    issue_count = 0;
    cycle = 0;
    stall_cycles = 0;
    split_count = 0;
    expected_transfers = 0;
    committed = 0;
    generated = 0;
    reset_edges = 0;
    errors = 0;
    cur = '0;
    ext_stall = 1'b0;
    amr_change_percent = 20;
    circular_base_percent = 50;
    amr_now = draw_amr();
    amr_before = '0;
    circular_count = 0;

    probe_uop = '0;
    check_decode();

    $display("reset");
    apply_reset(3);

    // Zero-wait memory: only split accesses may stall
    stalls_before = stall_cycles;
    splits_before = split_count;
    run_phase("zero-wait", 3000, 100, 1, 0);
    if (stall_cycles - stalls_before != split_count - splits_before) begin
      fail($sformatf(
           "zero-wait phase stalled %0d cycles for %0d split accesses",
           stall_cycles - stalls_before,
           split_count - splits_before
           ));
    end
    check_memory();

    run_phase("random", 4000, 60, 6, 20);
    check_memory();

    run_phase("slow", 3000, 30, 12, 40);
    check_memory();

    reset_storm = 1'b1;
    run_phase("reset under traffic", 3000, 50, 8, 20);
    reset_storm = 1'b0;
    check_memory();

    check_coverage();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d uops committed in %0d cycles", committed, cycle);
    $finish;
  end

endmodule
