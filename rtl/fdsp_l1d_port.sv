// L1 data memory data port

module fdsp_l1d_port
  import fdsp_l1d_pkg::*;
#(
    parameter logic PORT_ID = 1'b0,
    parameter int unsigned SEQ_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    output logic gnt,
    input logic we,
    input logic [31:3] addr,
    input logic [7:0] be,
    input logic [63:0] wdata,
    output logic rvalid,
    output logic [63:0] rdata,
    fdsp_l1d_cfg_if.user cfg,
    fdsp_l1d_sched_if.port sched,
    fdsp_l1d_bank_if.port bank,
    fdsp_l1d_tag_port_if.port tag,
    fdsp_l1d_mpu_if.port mpu,
    fdsp_l1d_reg_if.port regs,
    fdsp_l1d_fault_if.source fault
);

  localparam int unsigned AGE_BITS = SEQ_BITS + 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned HALF_BIT = BANK_BITS - 1;

  typedef struct packed {
    logic we;
    logic [31:3] addr;
    logic [7:0] be;
    logic [63:0] wdata;
    logic [AGE_BITS-1:0] age;
  } access_t;

  typedef struct packed {
    access_t access;
    logic sram;
    logic above;
    logic reg_window;
    logic ext;
    logic [BANKS-1:0] claim;
    row_t [1:0] row;
    set_t set;
  } m1_t;

  typedef struct packed {
    access_t access;
    logic [BANKS-1:0] claim;
    row_t row;
    logic ext;
    logic reg_window;
    logic post;
    logic [BANK_BITS-1:0] write_bank;
    logic hit;
    set_t set;
    logic way;
  } slot_t;

  // Bank rows of a line, top 2S rows of every bank
  function automatic row_t way_row(logic [2:0] code, logic way, logic [13:6] index);
    case (size_clamp(
        code
    ))
      SIZE_4K:  return {3'b111, way, index[10:6]};
      SIZE_8K:  return {2'b11, way, index[11:6]};
      SIZE_16K: return {1'b1, way, index[12:6]};
      default:  return {way, index[13:6]};
    endcase
  endfunction

  function automatic logic [BANKS-1:0] bank_bit(logic [BANK_BITS-1:0] index);
    return BANKS'(1) << index;
  endfunction

  // C0
  logic transfer;
  access_t c0;
  logic c0_ram;
  logic c0_reg;
  logic c0_ext;
  logic c0_above;
  logic c0_sram;
  logic [BANK_BITS-1:0] c0_dword;
  logic [BANKS-1:0] c0_class_claim;
  set_t c0_set;
  row_t c0_row_way0;
  row_t c0_row_way1;
  row_t [1:0] c0_row;

  // M1
  logic m1_valid;
  m1_t m1;
  logic [BANK_BITS-1:0] m1_dword;
  logic size_on;
  logic cacheable;
  logic [WAYS-1:0] way_hit;
  logic hit;
  logic hit_way;
  logic denied;
  logic allowed;
  logic [BANK_BITS-1:0] write_bank;
  logic [63:0] load_data;
  logic m1_live;
  logic load_done;
  logic m1_hold;
  slot_t m1_slot;

  // Held entries
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_write;
  logic [SLOTS-1:0] slot_cancelled;
  slot_t [SLOTS-1:0] slot;
  logic [SLOTS-1:0] keep;
  logic [SLOTS-1:0] valid_next;
  logic [SLOTS-1:0] write_next;
  logic [SLOTS-1:0] cancelled_next;
  slot_t [SLOTS-1:0] slot_next;
  logic c0_hold;
  slot_t c0_slot;

  assign gnt = sched.gnt;
  assign transfer = req && gnt;

  // Take the C0 access from the request or from the held entry being replayed
  always_comb begin
    if (sched.replay) begin
      c0 = slot[sched.replay_slot].access;
    end else begin
      c0.we = we;
      c0.addr = addr;
      c0.be = be;
      c0.wdata = wdata;
      c0.age = {sched.seq, PORT_ID};
    end
  end

  assign sched.c0_valid = transfer || sched.replay;
  assign sched.c0_age = c0.age;

  // Decode window, bank and rows in parallel
  assign c0_ram = in_ram_window(c0.addr);
  assign c0_reg = in_reg_window(c0.addr);
  assign c0_ext = !c0_ram && !c0_reg;
  assign c0_above = c0_ram && !row_in_sram(cfg.size_code, c0.addr[14:6]);
  assign c0_sram = c0_ram && !c0_above;
  assign c0_dword = c0.addr[5:3];
  assign c0_set = set_of(cfg.size_code, c0.addr);
  assign c0_row_way0 = way_row(cfg.size_code, 1'b0, c0.addr[13:6]);
  assign c0_row_way1 = way_row(cfg.size_code, 1'b1, c0.addr[13:6]);

  always_comb begin
    c0_class_claim = '0;
    if (c0_sram) c0_class_claim = bank_bit(c0_dword);
    if (c0_ext) c0_class_claim = bank_bit(c0_dword) | bank_bit(c0_dword ^ 3'b100);
  end

  // Way 0 of doubleword k sits in the half of bank k, way 1 in the other half
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      if (c0_sram) begin
        c0_row[h] = c0.addr[14:6];
      end else if (h[0] == c0_dword[HALF_BIT]) begin
        c0_row[h] = c0_row_way0;
      end else begin
        c0_row[h] = c0_row_way1;
      end
    end
  end

  assign sched.c0_claim = c0.we ? '0 : c0_class_claim;
  assign sched.c0_row = c0_row;

  assign tag.read = sched.c0_valid && c0_ext;
  assign tag.read_set = c0_set;

  // Register the access that passed C0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= sched.c0_valid && sched.c0_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (sched.c0_valid && sched.c0_pass) begin
      m1.access <= c0;
      m1.sram <= c0_sram;
      m1.above <= c0_above;
      m1.reg_window <= c0_reg;
      m1.ext <= c0_ext;
      m1.claim <= c0_class_claim;
      m1.row <= c0_row;
      m1.set <= c0_set;
    end
  end

  // Check protection, attribute and tags
  assign m1_dword = m1.access.addr[5:3];
  assign mpu.page = m1.access.addr[31:12];
  assign mpu.store = m1.access.we;
  assign denied = !mpu.allow;
  assign allowed = !denied && !m1.above;

  assign size_on = cfg.size_code != SIZE_0K;
  assign cacheable = m1.ext && cfg.attr[m1.access.addr[31:24]] && size_on;

  assign tag.state_set = m1.set;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_hit[w] = tag.state_valid[w] && tag.read_tag[w] == m1.access.addr[31:TAG_LSB];
    end
  end

  assign hit = cacheable && (|way_hit);
  assign hit_way = way_hit[1];
  assign write_bank = m1.sram ? m1_dword : {m1_dword[HALF_BIT] ^ hit_way, m1_dword[HALF_BIT-1:0]};

  // Classify the M1 access for the scheduler
  assign sched.m1_valid = m1_valid;
  assign sched.m1_age = m1.access.age;
  assign sched.m1_addr = m1.access.addr;
  assign sched.m1_be = m1.access.be;
  assign sched.m1_wdata = m1.access.wdata;
  assign sched.m1_claim = m1.access.we ? m1.claim : '0;
  assign sched.m1_row = m1.row;
  assign sched.m1_edge = m1.access.we && allowed && !m1.reg_window;
  assign sched.m1_post = m1.ext && !hit;
  assign sched.m1_write_bank = write_bank;
  assign sched.m1_we = m1.access.we;
  assign sched.m1_ext = m1.ext;
  assign sched.m1_reg = m1.reg_window;
  assign sched.m1_fault = denied || m1.above;

  always_comb begin
    sched.m1_block = 1'b0;
    sched.m1_block_kind = cacheable ? BLK_LOAD_MISS : BLK_LOAD_UNCACHED;
    if (!m1.access.we) begin
      sched.m1_block = allowed && m1.ext && !hit;
    end else if (m1.reg_window) begin
      sched.m1_block = allowed && reg_store_blocks(m1.access.addr[11:3], m1.access.be);
      sched.m1_block_kind = reg_store_kind(m1.access.addr[11:3]);
    end
  end

  assign m1_live = m1_valid && !sched.m1_cancel && !sched.m1_blocked;

  // Select load data, zero when not allowed
  always_comb begin
    if (!allowed) begin
      load_data = '0;
    end else if (m1.reg_window) begin
      load_data = regs.rdata;
    end else begin
      load_data = bank.rdata[write_bank];
    end
  end

  assign load_done = m1_live && !m1.access.we;

  // Register and fault access
  assign regs.valid = m1_valid && !sched.m1_cancel && m1.reg_window && allowed;
  assign regs.we = m1.access.we;
  assign regs.offset = m1.access.addr[11:3];
  assign regs.be = m1.access.be;
  assign regs.wdata = m1.access.wdata;

  assign fault.valid = m1_valid && !sched.m1_cancel && sched.m1_fault;
  assign fault.cause = denied ? (m1.access.we ? CAUSE_WRITE_DENIED : CAUSE_READ_DENIED) :
      CAUSE_ABOVE_SRAM;
  assign fault.port = PORT_ID;
  assign fault.store = m1.access.we;
  assign fault.addr = m1.access.addr;
  assign fault.region = denied ? mpu.region : 4'd0;

  // Update line state of hits. A store hit touches the LRU bit only at the edge that it wins,
  // because a store that yields can still be cancelled behind an older blocking operation.
  always_comb begin
    tag.touch[0] = m1_live && hit && allowed && (!m1.access.we || sched.m1_go);
    tag.touch_set[0] = m1.set;
    tag.touch_way[0] = hit_way;
    tag.touch_age[0] = m1.access.age;
    tag.dirty[0] = m1_valid && sched.m1_go && !sched.m1_post && hit;
    tag.dirty_set[0] = m1.set;
    tag.dirty_way[0] = hit_way;

    for (int j = 0; j < SLOTS; j++) begin
      tag.touch[j+1] = slot_valid[j] && sched.slot_go[j] && !slot[j].post && slot[j].hit;
      tag.touch_set[j+1] = slot[j].set;
      tag.touch_way[j+1] = slot[j].way;
      tag.touch_age[j+1] = slot[j].access.age;
      tag.dirty[j+1] = tag.touch[j+1];
      tag.dirty_set[j+1] = slot[j].set;
      tag.dirty_way[j+1] = slot[j].way;
    end
  end

  // Return load data from M1 or from the miss unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else begin
      rvalid <= load_done || sched.ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched.ret_valid) begin
      rdata <= sched.ret_data;
    end else if (load_done) begin
      rdata <= load_data;
    end
  end

  // Build new held entries
  assign m1_hold = m1_valid && !sched.m1_blocked &&
      (sched.m1_cancel || (sched.m1_edge && !sched.m1_go));

  always_comb begin
    m1_slot.access = m1.access;
    m1_slot.claim = m1.claim;
    m1_slot.row = m1.row[write_bank[HALF_BIT]];
    m1_slot.ext = m1.ext;
    m1_slot.reg_window = m1.reg_window;
    m1_slot.post = sched.m1_post;
    m1_slot.write_bank = write_bank;
    m1_slot.hit = hit;
    m1_slot.set = m1.set;
    m1_slot.way = hit_way;
  end

  assign c0_hold = transfer && !sched.replay && !sched.c0_pass;

  always_comb begin
    c0_slot = '0;
    c0_slot.access = c0;
    c0_slot.claim = c0_class_claim;
    c0_slot.ext = c0_ext;
    c0_slot.reg_window = c0_reg;
  end

  // Keep, convert and fill held entries, the M1 access ahead of the C0 access
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      keep[j] = slot_valid[j] && !sched.slot_go[j] && !sched.slot_blocked[j] &&
          !(sched.replay && sched.replay_slot == j[0] && sched.c0_pass);
      valid_next[j] = keep[j];
      write_next[j] = slot_write[j] && !sched.slot_cancel[j];
      cancelled_next[j] = slot_cancelled[j] || sched.slot_cancel[j];
      slot_next[j] = slot[j];
    end

    if (m1_hold) begin
      if (!keep[0]) begin
        valid_next[0] = 1'b1;
        write_next[0] = !sched.m1_cancel;
        cancelled_next[0] = sched.m1_cancel;
        slot_next[0] = m1_slot;
      end else begin
        valid_next[1] = 1'b1;
        write_next[1] = !sched.m1_cancel;
        cancelled_next[1] = sched.m1_cancel;
        slot_next[1] = m1_slot;
      end
    end

    if (c0_hold) begin
      if (!keep[0] && !m1_hold) begin
        valid_next[0] = 1'b1;
        write_next[0] = 1'b0;
        cancelled_next[0] = sched.c0_cancel;
        slot_next[0] = c0_slot;
      end else begin
        valid_next[1] = 1'b1;
        write_next[1] = 1'b0;
        cancelled_next[1] = sched.c0_cancel;
        slot_next[1] = c0_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_write <= '0;
      slot_cancelled <= '0;
    end else begin
      slot_valid <= valid_next;
      slot_write <= valid_next & write_next;
      slot_cancelled <= valid_next & cancelled_next;
    end
  end

  always_ff @(posedge clk) begin
    slot <= slot_next;
  end

  assign sched.held_next = |valid_next;
  assign sched.held_cancelled_next = |(valid_next & ~write_next & cancelled_next);

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      sched.slot_age[j] = slot[j].access.age;
      sched.slot_we[j] = slot[j].access.we;
      sched.slot_addr[j] = slot[j].access.addr;
      sched.slot_be[j] = slot[j].access.be;
      sched.slot_wdata[j] = slot[j].access.wdata;
      sched.slot_claim[j] = slot[j].claim;
      sched.slot_row[j] = slot[j].row;
      sched.slot_post[j] = slot[j].post;
      sched.slot_write_bank[j] = slot[j].write_bank;
      sched.slot_ext[j] = slot[j].ext;
      sched.slot_reg[j] = slot[j].reg_window;
    end
  end

  assign sched.slot_valid = slot_valid;
  assign sched.slot_write = slot_write;

endmodule
