// Controller registers and fault record

module fdsp_l1d_regs
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fdsp_l1d_cfg_if.regs cfg,
    fdsp_l1d_reg_if.regs reg_a,
    fdsp_l1d_reg_if.regs reg_b,
    fdsp_l1d_fault_if.record fault_a,
    fdsp_l1d_fault_if.record fault_b,
    fdsp_l1d_fault_if.record fault_bus,
    output logic l1d_fault
);

  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned DWORD_WORDS = 2;
  localparam int unsigned DEFINED_DWORDS = int'(REG_DEFINED_END[11:3]);
  localparam int unsigned DEFINED_WORDS = DEFINED_DWORDS * DWORD_WORDS;
  localparam int unsigned CANDIDATES = 5;

  // Word index of each register, byte offset / 4
  localparam int unsigned SIZE_WORD = int'(REG_SIZE[11:2]);
  localparam int unsigned DEFAULT_WORD = int'(REG_MPU_DEFAULT[11:2]);
  localparam int unsigned MAINT_ADDR_WORD = int'(REG_MAINT_ADDR[11:2]);
  localparam int unsigned MAINT_COUNT_WORD = int'(REG_MAINT_COUNT[11:2]);
  localparam int unsigned FAULT_ADDR_WORD = int'(REG_FAULT_ADDR[11:2]);
  localparam int unsigned FAULT_INFO_WORD = int'(REG_FAULT_INFO[11:2]);
  localparam int unsigned ATTR_WORD = int'(REG_ATTR0[11:2]);
  localparam int unsigned REGION_WORD = int'(REG_REGION0[11:2]);
  localparam int unsigned CLEAR_HALF = int'(REG_FAULT_CLEAR[2]);

  // FAULT_INFO fields
  localparam int unsigned INFO_VALID_BIT = 0;
  localparam int unsigned INFO_OVERFLOW_BIT = 1;
  localparam int unsigned INFO_PORT_BIT = 2;
  localparam int unsigned INFO_STORE_BIT = 3;
  localparam int unsigned INFO_CAUSE_LSB = 4;
  localparam int unsigned INFO_REGION_LSB = 8;

  typedef logic [WORD_BITS-1:0] word_t;

  typedef struct packed {
    logic valid;
    cause_e cause;
    logic port;
    logic store;
    logic [31:3] addr;
    logic [3:0] region;
  } fault_t;

  // Replace the enabled bytes of a word
  function automatic word_t merge_bytes(word_t old, word_t data, logic [WORD_BYTES-1:0] be);
    word_t merged;
    for (int i = 0; i < WORD_BYTES; i++) begin
      merged[8*i+:8] = be[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // Register state
  logic [2:0] size_code;
  logic default_read;
  logic default_write;
  logic [31:0] maint_addr;
  logic [MAINT_COUNT_BITS-1:0] maint_count;
  logic [ATTR_REGIONS/WORD_BITS-1:0][WORD_BITS-1:0] attr;
  region_t [MPU_REGIONS-1:0] regions;
  fault_t record;
  logic overflow;

  logic [DEFINED_WORDS-1:0][WORD_BITS-1:0] view;
  logic [DEFINED_WORDS-1:0][WORD_BITS-1:0] after_a;
  logic [DEFINED_WORDS-1:0][WORD_BITS-1:0] next;
  logic defined_a;
  logic defined_b;
  logic write_a;
  logic write_b;
  logic undefined_a;
  logic undefined_b;
  logic clear;
  fault_t [CANDIDATES-1:0] candidates;
  fault_t first;
  logic [CANDIDATES-1:0] found;
  logic several;

  // Read view of every defined register, unused bits 0
  always_comb begin
    view = '0;
    view[SIZE_WORD][2:0] = size_code;
    view[DEFAULT_WORD][PERM_READ_BIT] = default_read;
    view[DEFAULT_WORD][PERM_WRITE_BIT] = default_write;
    view[MAINT_ADDR_WORD] = maint_addr;
    view[MAINT_COUNT_WORD][MAINT_COUNT_BITS-1:0] = maint_count;
    view[FAULT_ADDR_WORD][31:3] = record.addr;
    view[FAULT_INFO_WORD][INFO_VALID_BIT] = record.valid;
    view[FAULT_INFO_WORD][INFO_OVERFLOW_BIT] = overflow;
    view[FAULT_INFO_WORD][INFO_PORT_BIT] = record.port;
    view[FAULT_INFO_WORD][INFO_STORE_BIT] = record.store;
    view[FAULT_INFO_WORD][INFO_CAUSE_LSB+:4] = record.cause;
    view[FAULT_INFO_WORD][INFO_REGION_LSB+:4] = record.region;
    for (int n = 0; n < ATTR_REGIONS / WORD_BITS; n++) begin
      view[ATTR_WORD+n] = attr[n];
    end
    for (int n = 0; n < MPU_REGIONS; n++) begin
      view[REGION_WORD+2*n][31:12] = regions[n].first;
      view[REGION_WORD+2*n][REGION_ENABLE_BIT] = regions[n].enable;
      view[REGION_WORD+2*n][PERM_READ_BIT] = regions[n].read;
      view[REGION_WORD+2*n][PERM_WRITE_BIT] = regions[n].write;
      view[REGION_WORD+2*n+1][31:12] = regions[n].last;
    end
  end

  // Decode both accesses
  assign defined_a = reg_a.offset < REG_DEFINED_END[11:3];
  assign defined_b = reg_b.offset < REG_DEFINED_END[11:3];
  assign write_a = reg_a.valid && reg_a.we && defined_a;
  assign write_b = reg_b.valid && reg_b.we && defined_b;
  assign undefined_a = reg_a.valid && !defined_a && reg_a.be != '0;
  assign undefined_b = reg_b.valid && !defined_b && reg_b.be != '0;

  // Return the addressed doubleword
  always_comb begin
    reg_a.rdata = '0;
    reg_b.rdata = '0;
    for (int d = 0; d < DEFINED_DWORDS; d++) begin
      if (defined_a && reg_a.offset == 9'(d)) begin
        reg_a.rdata = {view[2*d+1], view[2*d]};
      end
      if (defined_b && reg_b.offset == 9'(d)) begin
        reg_b.rdata = {view[2*d+1], view[2*d]};
      end
    end
  end

  // Apply port A's write, then port B's over it
  always_comb begin
    after_a = view;
    for (int d = 0; d < DEFINED_DWORDS; d++) begin
      for (int h = 0; h < DWORD_WORDS; h++) begin
        if (write_a && reg_a.offset == 9'(d)) begin
          after_a[2*d+h] = merge_bytes(view[2*d+h], reg_a.wdata[WORD_BITS*h+:WORD_BITS],
                                       reg_a.be[WORD_BYTES*h+:WORD_BYTES]);
        end
      end
    end
    next = after_a;
    for (int d = 0; d < DEFINED_DWORDS; d++) begin
      for (int h = 0; h < DWORD_WORDS; h++) begin
        if (write_b && reg_b.offset == 9'(d)) begin
          next[2*d+h] = merge_bytes(after_a[2*d+h], reg_b.wdata[WORD_BITS*h+:WORD_BITS],
                                    reg_b.be[WORD_BYTES*h+:WORD_BYTES]);
        end
      end
    end
  end

  // Load the writable fields
  // SIZE is left out because only the end of a size change may switch it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      default_read <= MPU_DEFAULT_RESET[PERM_READ_BIT];
      default_write <= MPU_DEFAULT_RESET[PERM_WRITE_BIT];
      maint_addr <= '0;
      maint_count <= '0;
      attr <= '0;
      regions <= '0;
    end else begin
      default_read <= next[DEFAULT_WORD][PERM_READ_BIT];
      default_write <= next[DEFAULT_WORD][PERM_WRITE_BIT];
      maint_addr <= next[MAINT_ADDR_WORD];
      maint_count <= next[MAINT_COUNT_WORD][MAINT_COUNT_BITS-1:0];
      for (int n = 0; n < ATTR_REGIONS / WORD_BITS; n++) begin
        attr[n] <= next[ATTR_WORD+n];
      end
      for (int n = 0; n < MPU_REGIONS; n++) begin
        regions[n].first  <= next[REGION_WORD+2*n][31:12];
        regions[n].enable <= next[REGION_WORD+2*n][REGION_ENABLE_BIT];
        regions[n].read   <= next[REGION_WORD+2*n][PERM_READ_BIT];
        regions[n].write  <= next[REGION_WORD+2*n][PERM_WRITE_BIT];
        regions[n].last   <= next[REGION_WORD+2*n+1][31:12];
      end
    end
  end

  // Switch the cache size
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_code <= SIZE_0K;
    end else if (cfg.size_write) begin
      size_code <= size_clamp(cfg.size_write_code);
    end
  end

  // Detect a write to FAULT_CLEAR
  assign clear = (write_a && reg_a.offset == REG_FAULT_CLEAR[11:3] &&
                  reg_a.be[WORD_BYTES*CLEAR_HALF+:WORD_BYTES] != '0) ||
      (write_b && reg_b.offset == REG_FAULT_CLEAR[11:3] &&
       reg_b.be[WORD_BYTES*CLEAR_HALF+:WORD_BYTES] != '0);

  // Gather faults in recording order
  always_comb begin
    candidates[0] = {
      fault_bus.valid,
      fault_bus.cause,
      fault_bus.port,
      fault_bus.store,
      fault_bus.addr,
      fault_bus.region
    };
    candidates[1] = {
      fault_a.valid, fault_a.cause, fault_a.port, fault_a.store, fault_a.addr, fault_a.region
    };
    candidates[2] = {
      undefined_a, CAUSE_UNDEFINED_REG, 1'(PORT_A), reg_a.we, REG_BASE[31:12], reg_a.offset, 4'd0
    };
    candidates[3] = {
      fault_b.valid, fault_b.cause, fault_b.port, fault_b.store, fault_b.addr, fault_b.region
    };
    candidates[4] = {
      undefined_b, CAUSE_UNDEFINED_REG, 1'(PORT_B), reg_b.we, REG_BASE[31:12], reg_b.offset, 4'd0
    };
  end

  // Pick the first fault and note any second
  always_comb begin
    first = '0;
    for (int i = CANDIDATES - 1; i >= 0; i--) begin
      found[i] = candidates[i].valid;
      if (candidates[i].valid) begin
        first = candidates[i];
      end
    end
    several = (found & (found - 1'b1)) != '0;
  end

  // Record the fault, after any clear of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record   <= '0;
      overflow <= 1'b0;
    end else begin
      if (clear) begin
        record.valid <= 1'b0;
        overflow <= 1'b0;
      end
      if (record.valid && !clear) begin
        overflow <= overflow || found != '0;
      end else if (first.valid) begin
        record   <= first;
        overflow <= several;
      end
    end
  end

  // Raise the fault line from a flop
  // Force it low for one cycle after every clear, so a fault recorded with the clear still
  // gives a new rising edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1d_fault <= 1'b0;
    end else begin
      l1d_fault <= !clear && (record.valid || first.valid);
    end
  end

  // Drive the configuration
  always_comb begin
    cfg.size_code = size_code;
    cfg.attr = attr;
    cfg.regions = regions;
    cfg.default_read = default_read;
    cfg.default_write = default_write;
    cfg.maint_addr = maint_addr;
    cfg.maint_count = maint_count;
  end

endmodule
