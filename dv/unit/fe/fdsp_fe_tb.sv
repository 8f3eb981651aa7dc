// Front end testbench

module fdsp_fe_tb;
  import fdsp_pkg::*;
  import fdsp_tb_pkg::*;

  localparam logic [31:9] BOOT = 23'h1;
  localparam logic [31:0] RANDOM_BASE = 32'h0000_0200;
  localparam logic [31:0] RANDOM_END = 32'h0000_2000;
  localparam logic [31:0] PLAIN_BASE = 32'h0000_4000;
  localparam logic [31:0] PLAIN_END = 32'h0000_6000;
  localparam logic [31:0] SPAN_BASE = 32'h0000_8000;
  localparam logic [31:0] SPAN_END = 32'h0000_A000;
  localparam logic [31:0] ENDLESS_BASE = 32'h0000_C000;
  localparam logic [31:0] ENDLESS_END = 32'h0000_E000;
  localparam logic [31:0] HANDLER_ADDR = PLAIN_BASE + 32'h0000_1800;
  localparam logic [31:0] LAYOUT_ZERO_WORD = 32'hE000_0000;
  localparam int unsigned FAULT_ISSUE_CYCLES = 2;
  localparam int unsigned WINDOW = PACKET_UNITS;
  localparam int unsigned HANG_LIMIT = 1000;
  localparam int unsigned DELAY_PACKETS = 5;
  localparam int unsigned REGISTER_TARGET_CYCLES = 4;
  localparam int unsigned REGISTER_TARGET_LEFT = 4;
  localparam int unsigned LOOP_BASE_OFFSET = 32'h0000_0C00;

  typedef struct packed {
    logic [31:0] instr;
    logic pbit;
    logic [31:0] addr;
    logic compact;
  } ref_slot_t;

  // One window slot as DP reads it
  typedef struct packed {
    logic valid;
    logic [31:0] instr;
    logic pbit;
    logic [31:0] addr;
  } win_slot_t;

  logic clk;
  logic rst_n;
  logic pf_req_valid;
  logic pf_req_ready;
  logic [31:5] pf_req_addr;
  logic pf_rsp_valid;
  logic pf_rsp_ready;
  logic [255:0] pf_rsp_data;

  fdsp_fbuf_if fbuf ();
  fdsp_fe_if fe ();

  fdsp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(BOOT),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data),
      .fbuf(fbuf.fetch)
  );

  fdsp_expand u_expand (
      .clk(clk),
      .rst_n(rst_n),
      .fbuf(fbuf.px),
      .fe(fe.fe)
  );

  fdsp_l1p_model u_l1p (
      .clk(clk),
      .rst_n(rst_n),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reference state of the windows in the cycle being checked
  logic [31:0] cur_ptr;
  logic tgt_live;
  logic [31:0] tgt_ptr;

  // Consumer state
  logic tgt_on;
  logic [31:0] tgt_addr;
  int unsigned tgt_countdown;

  // Pointer move of the packet at the head of each window
  logic [3:0] cur_first_count;
  logic [3:0] tgt_first_count;
  logic [3:0] cur_slot_ptr;
  logic [3:0] tgt_slot_ptr;

  int unsigned errors;
  bit trace;
  bit strict_switch;
  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned slots_taken;
  int unsigned packets_taken;
  int unsigned switches;
  int unsigned redirects;
  int unsigned redirects_outstanding;
  int unsigned compact_targets;
  int unsigned spanning_packets;
  int unsigned stall_count;

  // Code without packet ends
  bit endless;
  logic fault_pending;
  int unsigned fault_countdown;
  logic handler_return;
  int unsigned nop_cycles;
  int unsigned endless_targets[8];
  int unsigned chained_packets;
  int unsigned undefined_packets;
  int unsigned exceptions;
  int unsigned nops_cut;

  ref_slot_t cur_ref[$];
  ref_slot_t tgt_ref[$];
  int unsigned cur_valid;
  int unsigned tgt_valid;

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    return $urandom_range(low, high);
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Expand one compact instruction from the instruction-set formats
  function automatic logic [31:0] ref_compact(input logic [15:0] half, input logic [31:0] top);
    logic [3:0] opcode;
    logic side;
    logic [4:0] ra;
    logic [4:0] rb;
    logic [2:0] creg;
    logic z;
    logic [4:0] dst;
    logic [4:0] src2;
    logic [4:0] src1;
    logic [7:0] op;
    logic [1:0] unit;
    logic [31:0] result;

    opcode = half[15:12];
    side = half[11];
    ra = {top[2], half[10:7]};
    rb = {top[2], half[6:3]};
    creg = 3'd0;
    z = 1'b0;
    dst = ra;
    src2 = ra;
    src1 = rb;
    op = 8'h00;
    unit = half[2] ? 2'd1 : 2'd0;
    result = 32'hE000_0000;

    case (opcode)
      4'h0: op = 8'h08;
      4'h1: op = 8'h0A;
      4'h2: begin
        op   = 8'h48;
        src2 = rb;
        src1 = 5'd0;
      end
      4'h3: begin
        op   = 8'h09;
        src1 = half[6:2];
        unit = half[1] ? 2'd1 : 2'd0;
      end
      4'h5, 4'h6, 4'h7, 4'h8, 4'h9, 4'hA: begin
        src2 = rb;
        src1 = {2'b00, half[2:0]};
        unit = 2'd3;
        case (opcode)
          4'h5: op = 8'b10_100_100;
          4'h6: op = 8'b11_100_100;
          4'h7: op = 8'b10_110_100;
          4'h8: op = 8'b11_110_100;
          4'h9: op = 8'b10_100_110;
          default: op = 8'b11_100_110;
        endcase
      end
      4'hB: begin
        op   = 8'h02;
        src1 = half[6:2];
        unit = 2'd3;
      end
      default: ;
    endcase

    case (opcode)
      4'h4: result = {3'd0, 1'b0, ra, {9{half[6]}}, half[6:0], 3'd6, 2'd1, side, 1'b0};
      4'hC: result = {top[6:4], top[3], {10{half[10]}}, half[10:0], 3'd7, 2'd1, side, 1'b0};
      4'hD: begin
        if (half[11:3] == 9'd0) begin
          result = {3'd0, 1'b0, 5'd0, 5'd0, 5'(half[2:0]) + 5'd1, 1'b0, 8'h00, 2'd0, 1'b0, 1'b0};
        end
      end
      4'hE, 4'hF: ;
      default: result = {creg, z, dst, src2, src1, 1'b0, op, unit, side, 1'b0};
    endcase

    if (top[1:0] != 2'b00) result = 32'hE000_0000;
    return result;
  endfunction

  // Slots of one fetch packet at or after a start address
  function automatic void ref_packet(input logic [31:5] packet, input logic [4:1] start,
                                     ref ref_slot_t slots[$]);
    logic [31:0] words[8];
    logic [31:0] top;
    logic header;
    int unsigned body;
    ref_slot_t slot;

    for (int w = 0; w < 8; w++) words[w] = u_l1p.read_word({packet, 3'(w), 2'b00});
    top = words[7];
    header = top[31:28] == 4'b1110;
    body = header ? 7 : 8;

    // A header that marks no compact word gives eight undefined slots
    if (header && top[27:21] == 7'd0) begin
      for (int w = 0; w < 8; w++) begin
        slot.instr = 32'hE000_0000;
        slot.pbit = 1'b1;
        slot.addr = {packet, 3'(w), 2'b00};
        slot.compact = 1'b0;
        if (3'(w) >= start[4:2]) slots.push_back(slot);
      end
      return;
    end

    for (int w = 0; w < body; w++) begin
      if (header && top[21+w]) begin
        for (int h = 0; h < 2; h++) begin
          slot.instr = ref_compact(words[w][16*h+:16], top);
          slot.pbit = top[7+2*w+h];
          slot.addr = {packet, 3'(w), 1'(h), 1'b0};
          slot.compact = 1'b1;
          if ({3'(w), 1'(h)} >= start) slots.push_back(slot);
        end
      end else begin
        slot.instr = words[w];
        slot.pbit = words[w][0];
        slot.addr = {packet, 3'(w), 2'b00};
        slot.compact = 1'b0;
        if (3'(w) >= start[4:2]) slots.push_back(slot);
      end
    end
  endfunction

  // Slots of a stream from its pointer on
  function automatic void ref_stream(input logic [31:0] ptr, ref ref_slot_t slots[$]);
    logic [31:5] packet;
    slots.delete();
    packet = ptr[31:5];
    ref_packet(packet, ptr[4:1], slots);
    while (slots.size() < WINDOW + 1) begin
      packet = packet + 1'b1;
      ref_packet(packet, 4'd0, slots);
    end
  endfunction

  // Read a stream's window from its two expanded packets, as DP does
  task automatic read_window(input logic sid, output win_slot_t window[WINDOW],
                             output logic [3:0] first_count, output logic [3:0] slot_ptr);
    xpkt_t first;
    xpkt_t second;
    first = fe.xpkt[sid][fe.first_pos[sid]];
    second = fe.xpkt[sid][!fe.first_pos[sid]];
    slot_ptr = fe.slot_ptr[sid];
    first_count = first.count;
    if (first.valid && first.count < 4'd8) fail($sformatf("stream %0d: first packet of %0d slots", sid, first.count));
    if (second.valid && second.count < 4'd8) fail($sformatf("stream %0d: second packet of %0d slots", sid, second.count));
    if (first.valid && slot_ptr > first.count) fail($sformatf("stream %0d: pointer %0d past %0d slots", sid, slot_ptr, first.count));
    for (int k = 0; k < WINDOW; k++) begin
      int unsigned index;
      slot_t slot;
      logic [31:5] packet;
      index = int'(slot_ptr) + k;
      window[k] = '0;
      if (!first.valid) continue;
      if (index < first.count) begin
        slot = first.slot[index];
        packet = first.addr;
      end else if (second.valid) begin
        slot = second.slot[index-first.count];
        packet = second.addr;
      end else begin
        continue;
      end
      window[k].valid = 1'b1;
      window[k].instr = slot.instr;
      window[k].pbit = slot.instr[0];
      window[k].addr = {packet, slot.offset, 1'b0};
    end
  endtask

  // Check a window against its reference and count its valid prefix
  task automatic check_window(input string name, input win_slot_t window[WINDOW], input logic live,
                              input logic [31:0] ptr, ref ref_slot_t slots[$],
                              output int unsigned count);
    logic ended;
    count = 0;
    ended = 1'b0;
    if (live) ref_stream(ptr, slots);
    for (int i = 0; i < WINDOW; i++) begin
      logic [31:0] expected;
      if (!window[i].valid) begin
        ended = 1'b1;
      end else if (ended) begin
        fail($sformatf("%s slot %0d valid after an invalid slot", name, i));
      end else if (!live) begin
        fail($sformatf("%s slot %0d valid with no stream", name, i));
      end else begin
        count++;
        expected = {slots[i].instr[31:1], slots[i].pbit};
        if (window[i].addr != slots[i].addr || window[i].instr != expected) begin
          fail($sformatf(
               "%s slot %0d: got %h %h, expected %h %h",
               name,
               i,
               window[i].addr,
               window[i].instr,
               slots[i].addr,
               expected
               ));
        end
      end
    end
  endtask

  // Length of the complete packet at the head of a window, 0 if none
  function automatic int unsigned packet_length(input win_slot_t window[WINDOW],
                                                input int unsigned count);
    for (int i = 0; i < WINDOW; i++) begin
      if (i >= count) return 0;
      if (!window[i].pbit) return i + 1;
    end
    return WINDOW;
  endfunction

  win_slot_t cur_window[WINDOW];
  win_slot_t tgt_window[WINDOW];

  // Check both windows in the current cycle
  task automatic check_windows();
    read_window(fe.cur_sid, cur_window, cur_first_count, cur_slot_ptr);
    read_window(!fe.cur_sid, tgt_window, tgt_first_count, tgt_slot_ptr);
    check_window("cur", cur_window, 1'b1, cur_ptr, cur_ref, cur_valid);
    check_window("tgt", tgt_window, tgt_live, tgt_ptr, tgt_ref, tgt_valid);
  endtask

  // Drive one cycle of DP requests and advance the reference
  task automatic drive(input int unsigned take_count, input logic take_tgt, input logic redirect,
                       input logic [31:0] redirect_addr, input logic starved = 1'b0);
    int unsigned end_index;
    logic [3:0] first_count;
    if (trace) begin
      $display(
          "cycle %0d: cur %h (%0d valid) tgt %0d %h (%0d valid, %0d left) take %0d tgt %0d redirect %0d %h",
          cycle, cur_ptr, cur_valid, tgt_live, tgt_ptr, tgt_valid, tgt_countdown, take_count,
          take_tgt, redirect, redirect_addr);
    end
    end_index = take_tgt ? int'(tgt_slot_ptr) + take_count : int'(cur_slot_ptr) + take_count;
    first_count = take_tgt ? tgt_first_count : cur_first_count;
    fe.take = take_count != 0;
    fe.take_tgt = take_tgt;
    fe.take_retire = end_index >= first_count;
    fe.take_ptr = 4'(end_index >= first_count ? end_index - first_count : end_index);
    fe.starved_cur = starved;
    // DP takes whole packets, so only those let PX refill ahead of the window
    fe.take_ready = take_count != 0 &&
        take_count == (take_tgt ? packet_length(tgt_window, tgt_valid) :
                                  packet_length(cur_window, cur_valid));
    fe.redirect = redirect;
    fe.redirect_addr = redirect_addr;
    // A redirect clears the branch queue
    fe.tgt_req_valid = tgt_on && !redirect;
    fe.tgt_req_addr = tgt_addr;
    fe.tgt_req_left = 3'(tgt_countdown > 7 ? 7 : tgt_countdown);

    if (redirect) begin
      tgt_on   = 1'b0;
      fault_pending = 1'b0;
      nop_cycles = 0;
      cur_ptr  = redirect_addr;
      tgt_live = 1'b0;
      redirects++;
      if (u_fetch.out_count != 0) redirects_outstanding++;
    end else if (take_count != 0) begin
      ref_slot_t taken[$];
      if (take_tgt) taken = tgt_ref;
      else taken = cur_ref;
      if (taken[0].addr[31:5] != taken[take_count-1].addr[31:5]) spanning_packets++;
      cur_ptr = taken[take_count].addr;
      slots_taken += take_count;
      packets_taken++;
      if (take_tgt) begin
        tgt_live = 1'b0;
        switches++;
      end
    end
    if (!redirect && !(take_count != 0 && take_tgt)) begin
      tgt_live = tgt_on;
      tgt_ptr  = tgt_addr;
    end
    idle_cycles = (take_count != 0 || redirect) ? 0 : idle_cycles + 1;
    if (idle_cycles > HANG_LIMIT) $fatal(1, "no packet taken for %0d cycles", HANG_LIMIT);
  endtask

  task automatic idle(input logic starved = 1'b0);
    drive(0, 1'b0, 1'b0, 32'd0, starved);
  endtask

  // Pick a branch target, sometimes a high compact half
  function automatic logic [31:0] pick_target(input logic [31:0] base, input logic [31:0] limit);
    logic [31:0] addr;
    addr = base + $urandom() % (limit - base - 32'h100);
    addr[0] = 1'b0;
    return addr;
  endfunction

  // Streams are sent back before they run off the end of a region
  function automatic logic near_end(input logic [31:0] ptr);
    return (ptr >= RANDOM_END - 32'h100 && ptr < PLAIN_BASE) ||
        (ptr >= PLAIN_END - 32'h100 && ptr < SPAN_BASE) ||
        (ptr >= SPAN_END - 32'h100 && ptr < ENDLESS_BASE) || ptr >= ENDLESS_END - 32'h100;
  endfunction

  // Fill program regions
  task automatic fill_random(input logic [31:0] base, input logic [31:0] limit);
    for (logic [31:0] packet = base; packet < limit; packet += 32) begin
      if (chance(45)) begin
        logic [31:0] top;
        top = $urandom();
        top[31:28] = 4'b1110;
        if (!chance(10)) top[1:0] = 2'b00;
        if (chance(5)) top[27:21] = 7'd0;
        for (int w = 0; w < 7; w++) begin
          logic [31:0] word;
          word = $urandom();
          if (top[21+w] && chance(30)) word[15:12] = 4'hD;
          if (top[21+w] && chance(30)) word[31:28] = 4'hC;
          u_l1p.write_word(packet + 32'(4 * w), word);
        end
        u_l1p.write_word(packet + 28, top);
      end else begin
        for (int w = 0; w < 8; w++) begin
          logic [31:0] word;
          word = $urandom();
          if (w == 7 && word[31:28] == 4'b1110) word[28] = 1'b1;
          u_l1p.write_word(packet + 32'(4 * w), word);
        end
      end
    end
  endtask

  // One 8-slot execute packet per fetch packet
  task automatic fill_plain(input logic [31:0] base, input logic [31:0] limit);
    for (logic [31:0] packet = base; packet < limit; packet += 32) begin
      for (int w = 0; w < 8; w++) begin
        logic [31:0] word;
        word = $urandom();
        word[31:28] = 4'h0;
        word[0] = w != 7;
        u_l1p.write_word(packet + 32'(4 * w), word);
      end
    end
  endtask

  // Header packets of 14 compact slots, chained into 8-slot execute packets
  task automatic fill_span(input logic [31:0] base, input logic [31:0] limit);
    int unsigned slot;
    slot = 0;
    for (logic [31:0] packet = base; packet < limit; packet += 32) begin
      logic [31:0] top;
      top = {4'b1110, 7'h7F, 14'd0, 3'd1, 1'b0, 1'b0, 2'b00};
      for (int h = 0; h < 14; h++) begin
        top[7+h] = (slot % 8) != 7;
        slot++;
      end
      for (int w = 0; w < 7; w++) begin
        logic [31:0] word;
        word = $urandom();
        word[15:12] = 4'(draw(0, 12));
        word[31:28] = 4'(draw(0, 12));
        u_l1p.write_word(packet + 32'(4 * w), word);
      end
      u_l1p.write_word(packet + 28, top);
    end
  endtask

  // Every word a header with layout 0, so no slot ends a packet
  task automatic fill_endless(input logic [31:0] base, input logic [31:0] limit);
    for (logic [31:0] addr = base; addr < limit; addr += 4) u_l1p.write_word(addr, LAYOUT_ZERO_WORD);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    tgt_on = 1'b0;
    fault_pending = 1'b0;
    handler_return = 1'b0;
    nop_cycles = 0;
    tgt_countdown = 0;
    fe.tgt_req_valid = 1'b0;
    fe.tgt_req_left = '0;
    fe.take = 1'b0;
    fe.take_tgt = 1'b0;
    fe.take_retire = 1'b0;
    fe.take_ptr = '0;
    fe.starved_cur = 1'b0;
    fe.take_ready = 1'b0;
    fe.redirect = 1'b0;
    fe.redirect_addr = '0;
    fe.tgt_req_addr = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    cur_ptr = {BOOT, 9'd0};
    tgt_live = 1'b0;
    tgt_ptr = '0;
    idle_cycles = 0;
  endtask

  // Take one packet a cycle from a zero-wait region and count the cycles without one
  task automatic run_streaming(input string name, input logic [31:0] start,
                               input int unsigned packets);
    int unsigned taken;
    int unsigned stalls;
    taken  = 0;
    stalls = 0;
    @(negedge clk);
    check_windows();
    drive(0, 1'b0, 1'b1, start);
    while (taken < packets) begin
      int unsigned length;
      @(negedge clk);
      cycle++;
      check_windows();
      length = packet_length(cur_window, cur_valid);
      if (length != 0) begin
        drive(length, 1'b0, 1'b0, 32'd0);
        taken++;
      end else begin
        if (taken != 0) stalls++;
        idle(1'b1);
      end
    end
    $display("phase %s: %0d packets, %0d fetch stall cycles after the first", name, taken, stalls);
    if (stalls != 0)
      fail($sformatf("%s: %0d fetch stall cycles with zero-wait memory", name, stalls));
    stall_count += stalls;
  endtask

  // Take the current stream's packet or, when its branch is due, the target's
  task automatic consume(output logic took, output logic stalled);
    int unsigned length;
    took = 1'b0;
    stalled = 1'b0;
    if (tgt_on && tgt_countdown == 0) begin
      length = packet_length(tgt_window, tgt_valid);
      // The branch stays in the queue, and its request stands, in the cycle its target is taken
      if (length != 0) begin
        drive(length, 1'b1, 1'b0, 32'd0);
        tgt_on = 1'b0;
        took = 1'b1;
      end else begin
        stalled = 1'b1;
        idle();
      end
    end else begin
      length = packet_length(cur_window, cur_valid);
      if (length != 0) begin
        drive(length, 1'b0, 1'b0, 32'd0);
        if (tgt_on) tgt_countdown--;
        took = 1'b1;
      end else begin
        stalled = 1'b1;
        idle(1'b1);
      end
    end
  endtask

  // Branch with five full delay slots and count the cycles without a packet
  task automatic run_switch(input string name, input logic [31:0] start, input logic [31:0] target,
                            input int unsigned rounds, input int unsigned allowed);
    int unsigned stalls;
    stalls = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned taken;
      logic branch_in_dc;
      taken = 0;
      branch_in_dc = 1'b0;
      @(negedge clk);
      cycle++;
      check_windows();
      drive(0, 1'b0, 1'b1, start + 32'(256 * round));
      while (taken < DELAY_PACKETS + 28) begin
        logic took;
        logic stalled;
        @(negedge clk);
        cycle++;
        check_windows();
        // The branch is taken as packet 20 and requests its target from DC
        if (branch_in_dc) begin
          tgt_on = 1'b1;
          tgt_addr = target + 32'(256 * round);
          tgt_countdown = DELAY_PACKETS;
          if (tgt_addr[1]) compact_targets++;
          branch_in_dc = 1'b0;
        end
        consume(took, stalled);
        if (took) begin
          taken++;
          if (taken == 20) branch_in_dc = 1'b1;
        end
        if (stalled && taken > 4) stalls++;
      end
    end
    $display("phase %s: %0d branches, %0d fetch stall cycles", name, rounds, stalls);
    if (stalls > allowed) begin
      fail($sformatf(
           "%s: %0d fetch stall cycles with zero-wait memory, %0d allowed", name, stalls, allowed));
    end
    stall_count += stalls;
  endtask

  // Loop of full fetch packets with the branch in the first
  task automatic run_loop(input string name, input logic [31:0] start, input int unsigned length,
                          input int unsigned iterations);
    int unsigned stalls;
    int unsigned taken;
    logic branch_in_dc;
    stalls = 0;
    taken = 0;
    branch_in_dc = 1'b0;
    @(negedge clk);
    cycle++;
    check_windows();
    drive(0, 1'b0, 1'b1, start);
    while (taken < length * iterations) begin
      logic took;
      logic stalled;
      @(negedge clk);
      cycle++;
      check_windows();
      if (branch_in_dc) begin
        tgt_on = 1'b1;
        tgt_addr = start;
        tgt_countdown = length - 1;
        branch_in_dc = 1'b0;
      end
      consume(took, stalled);
      if (took) begin
        if (taken % length == 0) branch_in_dc = 1'b1;
        taken++;
      end
      if (stalled && taken > length) stalls++;
    end
    $display("phase %s: %0d iterations of %0d packets, %0d fetch stall cycles after the first",
             name, iterations, length, stalls);
    if (stalls != 0) fail($sformatf("%s: %0d fetch stall cycles with zero-wait memory", name, stalls));
    stall_count += stalls;
  endtask

  // A target requested late must be in its window within four cycles
  task automatic run_late_target(input logic [31:0] start, input logic [31:0] target);
    @(negedge clk);
    check_windows();
    drive(0, 1'b0, 1'b1, start);
    repeat (12) begin
      @(negedge clk);
      cycle++;
      check_windows();
      drive(packet_length(cur_window, cur_valid), 1'b0, 1'b0, 32'd0);
    end
    @(negedge clk);
    cycle++;
    check_windows();
    tgt_on = 1'b1;
    tgt_addr = target;
    tgt_countdown = REGISTER_TARGET_LEFT;
    idle();
    for (int unsigned wait_cycles = 1; wait_cycles <= REGISTER_TARGET_CYCLES; wait_cycles++) begin
      @(negedge clk);
      cycle++;
      check_windows();
      if (wait_cycles == REGISTER_TARGET_CYCLES && packet_length(tgt_window, tgt_valid) == 0) begin
        fail($sformatf(
             "late target %h not ready %0d cycles after its request", target, REGISTER_TARGET_CYCLES
             ));
      end
      idle();
    end
    $display("phase late target: target %h checked %0d cycles after its request", target,
             REGISTER_TARGET_CYCLES);
    tgt_on = 1'b0;
    @(negedge clk);
    cycle++;
    check_windows();
    idle();
  endtask

  // Start a cycle of a random phase, with its reset in mid-traffic
  task automatic start_random_cycle(input string phase, input logic reset_now);
    @(negedge clk);
    cycle++;
    if (reset_now) begin
      $display("phase %s: reset in mid-traffic at cycle %0d, %0d requests outstanding", phase,
               cycle, u_fetch.out_count);
      apply_reset(3);
      @(negedge clk);
      cycle++;
    end
    check_windows();
  endtask

  // Send the current stream back before it runs off the end of its region
  task automatic send_back_near_end();
    if (near_end(cur_ptr)) begin
      @(negedge clk);
      cycle++;
      check_windows();
      tgt_on = 1'b0;
      handler_return = 1'b0;
      drive(0, 1'b0, 1'b1, RANDOM_BASE);
    end
  endtask

  // Random consumer with branches, annulled targets and redirects
  task automatic run_random(input int unsigned cycles, input int unsigned reset_at);
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned length;
      start_random_cycle("random", n == reset_at);

      if (chance(1)) begin
        tgt_on = 1'b0;
        drive(0, 1'b0, 1'b1, pick_target(RANDOM_BASE, RANDOM_END));
        continue;
      end

      if (!tgt_on && chance(8)) begin
        tgt_on = 1'b1;
        tgt_addr = chance(70) ? pick_target(RANDOM_BASE, RANDOM_END) :
            pick_target(SPAN_BASE, SPAN_END);
        tgt_countdown = draw(0, DELAY_PACKETS);
      end else if (tgt_on && tgt_countdown != 0 && chance(3)) begin
        // A branch is annulled or overtaken only before its target is due
        tgt_on   = chance(50);
        tgt_addr = pick_target(RANDOM_BASE, RANDOM_END);
      end

      if (tgt_on && tgt_countdown == 0) begin
        length = packet_length(tgt_window, tgt_valid);
        if (length != 0 && chance(85)) begin
          if (chance(20)) length = draw(1, tgt_valid);
          drive(length, 1'b1, 1'b0, 32'd0);
          tgt_on = 1'b0;
        end else begin
          idle();
        end
        continue;
      end

      length = packet_length(cur_window, cur_valid);
      if (chance(25) && cur_valid != 0) length = draw(1, cur_valid);
      if (length != 0 && chance(85)) begin
        drive(length, 1'b0, 1'b0, 32'd0);
        if (tgt_on) tgt_countdown--;
      end else begin
        idle(length == 0);
      end

      send_back_near_end();
    end
  endtask

  // Pick a target at any word of the code without ends, sometimes the high half of a word
  function automatic logic [31:0] pick_endless_target();
    logic [31:0] addr;
    addr = ENDLESS_BASE + 32'(32 * draw(0, (ENDLESS_END - ENDLESS_BASE) / 32 - 16)) +
        32'(4 * draw(0, 7));
    if (chance(20)) addr[1] = 1'b1;
    return addr;
  endfunction

  function automatic logic in_endless(input logic [31:0] addr);
    return addr >= ENDLESS_BASE && addr < ENDLESS_END;
  endfunction

  // Flag a packet that DP finds illegal: an undefined slot, or eight slots without an end
  task automatic note_packet(input win_slot_t window[WINDOW], input int unsigned length);
    logic chained;
    logic undefined;
    chained = length == WINDOW && window[WINDOW-1].pbit;
    undefined = 1'b0;
    for (int i = 0; i < length; i++) begin
      if (window[i].instr[31:1] == LAYOUT_ZERO_WORD[31:1]) undefined = 1'b1;
    end
    if (chained) chained_packets++;
    if (undefined) undefined_packets++;
    if ((chained || undefined) && !fault_pending) begin
      fault_pending = 1'b1;
      fault_countdown = FAULT_ISSUE_CYCLES + 1;
    end
  endtask

  // Random consumer that takes whole packets as DP does, with multi-cycle NOPs and exceptions
  task automatic run_endless(input int unsigned cycles, input int unsigned reset_at);
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned length;
      logic issued;
      start_random_cycle("endless", n == reset_at);

      // Take the exception when the illegal packet reaches E1
      if (fault_pending && fault_countdown == 0) begin
        exceptions++;
        drive(0, 1'b0, 1'b1, HANDLER_ADDR);
        handler_return = 1'b1;
        continue;
      end

      // Return from the handler once its first packet is taken
      if (handler_return && !tgt_on && cur_ptr != HANDLER_ADDR) begin
        tgt_on = 1'b1;
        tgt_addr = pick_target(RANDOM_BASE, RANDOM_END);
        tgt_countdown = DELAY_PACKETS;
        handler_return = 1'b0;
      end else if (!handler_return && !tgt_on && chance(8)) begin
        tgt_on = 1'b1;
        tgt_addr = chance(40) ? pick_endless_target() :
            chance(70) ? pick_target(RANDOM_BASE, RANDOM_END) : pick_target(SPAN_BASE, SPAN_END);
        tgt_countdown = draw(0, DELAY_PACKETS);
      end else if (tgt_on && tgt_countdown != 0 && chance(3)) begin
        tgt_on   = chance(50);
        tgt_addr = pick_target(RANDOM_BASE, RANDOM_END);
      end

      issued = 1'b0;
      if (tgt_on && tgt_countdown == 0) begin
        // Drop the rest of a multi-cycle NOP when the target is due
        if (nop_cycles != 0) nops_cut++;
        nop_cycles = 0;
        length = packet_length(tgt_window, tgt_valid);
        if (length != 0 && chance(85)) begin
          if (in_endless(tgt_addr)) endless_targets[tgt_addr[4:2]]++;
          note_packet(tgt_window, length);
          drive(length, 1'b1, 1'b0, 32'd0);
          tgt_on = 1'b0;
          issued = 1'b1;
        end else begin
          idle();
        end
      end else if (nop_cycles != 0) begin
        // Each empty packet of a NOP is an issue cycle that takes nothing
        nop_cycles--;
        idle();
        if (tgt_on) tgt_countdown--;
        issued = 1'b1;
      end else begin
        length = packet_length(cur_window, cur_valid);
        if (length != 0 && chance(85)) begin
          note_packet(cur_window, length);
          drive(length, 1'b0, 1'b0, 32'd0);
          if (tgt_on) tgt_countdown--;
          if (chance(15)) nop_cycles = draw(1, 7);
          issued = 1'b1;
        end else begin
          idle(length == 0);
        end
      end
      if (fault_pending && issued) fault_countdown--;

      send_back_near_end();
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    strict_switch = $test$plusargs("strict_switch");
    endless = $test$plusargs("endless");
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    stall_count = 0;
    tgt_addr = '0;
    tgt_countdown = 0;

    $display("front end test: seed %0d", seed);
    fill_random(RANDOM_BASE, RANDOM_END);
    fill_plain(PLAIN_BASE, PLAIN_END);
    fill_span(SPAN_BASE, SPAN_END);
    fill_endless(ENDLESS_BASE, ENDLESS_END);

    u_l1p.configure(seed, WAIT_ZERO);
    apply_reset(4);

    run_streaming("plain", PLAIN_BASE, 100);
    run_streaming("span", SPAN_BASE, 100);
    if (spanning_packets == 0) fail("no execute packet spanned two fetch packets");
    run_switch("switch span to compact slot", SPAN_BASE + 32'h200, SPAN_BASE + 32'h40 + 32'd14, 4,
               0);
    run_switch("switch span to plain", SPAN_BASE + 32'h200, PLAIN_BASE + 32'h800, 4, 0);
    run_switch("switch plain to plain", PLAIN_BASE + 32'h200, PLAIN_BASE + 32'h1000, 4, 0);
    // Loops of six or more full fetch packets switch at no cost
    for (int unsigned length = 6; length <= (strict_switch ? 12 : 8); length++) begin
      run_loop($sformatf("loop of %0d plain packets", length),
               PLAIN_BASE + LOOP_BASE_OFFSET + 32'(length * 32'h100), length,
               strict_switch ? 40 : 12);
    end
    run_late_target(PLAIN_BASE + 32'h400, PLAIN_BASE + 32'h1000);

    u_l1p.configure(seed, WAIT_RANDOM);
    @(negedge clk);
    check_windows();
    drive(0, 1'b0, 1'b1, RANDOM_BASE);
    if (endless) begin
      $display("phase endless: %0d cycles with random waits", random_cycles);
      run_endless(random_cycles, random_cycles / 2);
      $display(
          "phase endless: %0d exceptions, %0d chained packets, %0d with undefined slots, %0d NOPs cut short",
          exceptions, chained_packets, undefined_packets, nops_cut);
      begin
        string counts;
        counts = "";
        for (int w = 0; w < 8; w++) begin
          counts = {counts, $sformatf(" %0d", endless_targets[w])};
          if (endless_targets[w] == 0)
            fail($sformatf("no target taken at word %0d of code without ends", w));
        end
        $display("phase endless: targets taken at words 0 to 7:%s", counts);
      end
      if (chained_packets == 0) fail("no packet of eight chained slots taken");
      if (exceptions == 0) fail("no exception taken");
      if (nops_cut == 0) fail("no NOP cut short by a due target");
    end else begin
      $display("phase random: %0d cycles with random waits", random_cycles);
      run_random(random_cycles, random_cycles / 2);
    end
    if (redirects_outstanding == 0) fail("no redirect met outstanding requests");

    errors += u_l1p.errors;
    $display(
        "front end test: %0d packets, %0d slots, %0d switches, %0d redirects (%0d with requests outstanding), %0d spanning",
        packets_taken, slots_taken, switches, redirects, redirects_outstanding, spanning_packets);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: front end, seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
