// L1 data memory controller definitions

package fdsp_l1d_pkg;

  // Address map
  localparam logic [31:0] RAM_BASE = 32'h0001_0000;
  localparam int unsigned RAM_BYTES = 32768;
  localparam logic [31:0] REG_BASE = 32'h0002_0000;
  localparam int unsigned REG_BYTES = 4096;
  localparam int unsigned RAM_OFFSET_BITS = $clog2(RAM_BYTES);
  localparam int unsigned REG_OFFSET_BITS = $clog2(REG_BYTES);

  // RAM organization
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_BITS = 3;
  localparam int unsigned ROWS = 512;
  localparam int unsigned ROW_BITS = 9;
  localparam int unsigned WAYS = 2;
  localparam int unsigned MAX_SETS = 256;
  localparam int unsigned SET_BITS = 8;
  localparam int unsigned LINE_DWORDS = 8;
  localparam int unsigned LINE_BEATS = 4;
  localparam int unsigned TAG_LSB = 11;
  localparam int unsigned TAG_BITS = 32 - TAG_LSB;
  localparam int unsigned ATTR_REGIONS = 256;
  localparam int unsigned WBUF_ENTRIES = 4;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned MPU_REGIONS = 8;
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_A = 0;
  localparam int unsigned PORT_B = 1;

  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [SET_BITS-1:0] set_t;

  // Cache size codes
  typedef enum logic [2:0] {
    SIZE_0K = 3'd0,
    SIZE_4K = 3'd1,
    SIZE_8K = 3'd2,
    SIZE_16K = 3'd3,
    SIZE_32K = 3'd4
  } size_e;

  // Register offsets, bytes
  localparam logic [11:0] REG_SIZE = 12'h000;
  localparam logic [11:0] REG_MPU_DEFAULT = 12'h004;
  localparam logic [11:0] REG_MAINT_ADDR = 12'h008;
  localparam logic [11:0] REG_MAINT_COUNT = 12'h00C;
  localparam logic [11:0] REG_MAINT_CMD = 12'h010;
  localparam logic [11:0] REG_FAULT_CLEAR = 12'h014;
  localparam logic [11:0] REG_FAULT_ADDR = 12'h018;
  localparam logic [11:0] REG_FAULT_INFO = 12'h01C;
  localparam logic [11:0] REG_ATTR0 = 12'h020;
  localparam logic [11:0] REG_REGION0 = 12'h040;
  localparam logic [11:0] REG_DEFINED_END = 12'h080;

  // Register fields
  localparam int unsigned MAINT_COUNT_BITS = 16;
  localparam int unsigned PERM_READ_BIT = 1;
  localparam int unsigned PERM_WRITE_BIT = 2;
  localparam int unsigned REGION_ENABLE_BIT = 0;
  localparam logic [31:0] MPU_DEFAULT_RESET = 32'h0000_0006;
  localparam logic [3:0] REGION_DEFAULT = 4'd8;

  // Maintenance commands, MAINT_CMD[2:0]
  localparam int unsigned CMD_WRITEBACK_BIT = 0;
  localparam int unsigned CMD_INVALIDATE_BIT = 1;
  localparam int unsigned CMD_BLOCK_BIT = 2;

  // Fault causes
  typedef enum logic [3:0] {
    CAUSE_NONE = 4'd0,
    CAUSE_READ_DENIED = 4'd1,
    CAUSE_WRITE_DENIED = 4'd2,
    CAUSE_ABOVE_SRAM = 4'd3,
    CAUSE_UNDEFINED_REG = 4'd4,
    CAUSE_FILL_ERROR = 4'd5,
    CAUSE_UNCACHED_ERROR = 4'd6,
    CAUSE_WRITE_ERROR = 4'd7
  } cause_e;

  // Shared-memory request kinds
  typedef enum logic [1:0] {
    SM_READ_LINE = 2'd0,
    SM_READ_DWORD = 2'd1,
    SM_WRITE_LINE = 2'd2,
    SM_WRITE_DWORD = 2'd3
  } sm_kind_e;

  // Blocking operation kinds
  typedef enum logic [2:0] {
    BLK_LOAD_MISS = 3'd0,
    BLK_LOAD_UNCACHED = 3'd1,
    BLK_STORE_FULL = 3'd2,
    BLK_MAINT = 3'd3,
    BLK_SIZE = 3'd4
  } blk_kind_e;

  // Protection region as the registers hold it
  typedef struct packed {
    logic [31:12] first;
    logic [31:12] last;
    logic enable;
    logic read;
    logic write;
  } region_t;

  // Address classes
  function automatic logic in_ram_window(logic [31:3] addr);
    return addr[31:RAM_OFFSET_BITS] == RAM_BASE[31:RAM_OFFSET_BITS];
  endfunction

  function automatic logic in_reg_window(logic [31:3] addr);
    return addr[31:REG_OFFSET_BITS] == REG_BASE[31:REG_OFFSET_BITS];
  endfunction

  // Effective size code, values above 32 KB saturate
  function automatic logic [2:0] size_clamp(logic [2:0] code);
    return (code > SIZE_32K) ? SIZE_32K : code;
  endfunction

  // Sets for a size code: 0, 32, 64, 128 or 256
  function automatic logic [SET_BITS:0] sets_of(logic [2:0] code);
    case (size_clamp(code))
      SIZE_4K: return 9'd32;
      SIZE_8K: return 9'd64;
      SIZE_16K: return 9'd128;
      SIZE_32K: return 9'd256;
      default: return 9'd0;
    endcase
  endfunction

  // Set index of an address for a size code
  function automatic set_t set_of(logic [2:0] code, logic [31:3] addr);
    case (size_clamp(code))
      SIZE_4K: return set_t'(addr[10:6]);
      SIZE_8K: return set_t'(addr[11:6]);
      SIZE_16K: return set_t'(addr[12:6]);
      SIZE_32K: return set_t'(addr[13:6]);
      default: return '0;
    endcase
  endfunction

  // First cache row, meaningful only when the size is not 0
  function automatic row_t cache_base_row(logic [2:0] code);
    logic [ROW_BITS:0] sets;
    sets = {1'b0, sets_of(code)};
    return row_t'(ROW_BITS'(ROWS) - ROW_BITS'(sets << 1));
  endfunction

  // SRAM part: rows below the cache, 512 at size 0
  function automatic logic row_in_sram(logic [2:0] code, row_t row);
    return {1'b0, row} < (10'(ROWS) - {sets_of(code), 1'b0});
  endfunction

  // Row of a line of way w in set s
  function automatic row_t line_row(logic [2:0] code, logic way, set_t set);
    row_t way_offset;
    way_offset = way ? row_t'(sets_of(code)) : '0;
    return cache_base_row(code) + way_offset + row_t'(set);
  endfunction

  // Bank of doubleword k of a line of way w
  function automatic logic [BANK_BITS-1:0] line_bank(logic way, logic [BANK_BITS-1:0] dword);
    return {dword[BANK_BITS-1] ^ way, dword[BANK_BITS-2:0]};
  endfunction

  // Blocking register store: SIZE or MAINT_CMD with its byte 0 enabled
  function automatic logic reg_store_blocks(logic [11:3] offset, logic [7:0] be);
    return be[0] && (offset == REG_SIZE[11:3] || offset == REG_MAINT_CMD[11:3]);
  endfunction

  function automatic blk_kind_e reg_store_kind(logic [11:3] offset);
    return (offset == REG_SIZE[11:3]) ? BLK_SIZE : BLK_MAINT;
  endfunction

endpackage
