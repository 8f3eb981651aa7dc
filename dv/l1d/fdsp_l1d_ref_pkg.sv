// L1 data memory reference model

package fdsp_l1d_ref_pkg;
  import fdsp_l1d_pkg::*;

  localparam int SRAM_DWORDS = RAM_BYTES / 8;

  // One granted data-port access
  typedef struct {
    int          port;
    bit          we;
    logic [31:3] addr;
    logic [7:0]  be;
    logic [63:0] wdata;
    longint      cycle;
  } access_t;

  // A doubleword of model memory. Bytes with known low match anything, and a byte with has_alt set
  // may also hold alt, which is how a same-cycle A and B pair with free order is kept. With whole
  // set, the alternatives are one doubleword: either every byte holds value or every byte with
  // has_alt holds alt.
  typedef struct {
    logic [63:0] value;
    logic [7:0]  known;
    logic [7:0]  has_alt;
    logic [63:0] alt;
    bit          whole;
  } cell_t;

  // Expected load data, with the cycle of its return where the port timing fixes it (0 if not)
  typedef struct {
    int          port;
    logic [31:3] addr;
    longint      cycle;
    cell_t       data;
    string       what;
    longint      due;
  } load_expect_t;

  // One shared-memory request, as predicted or as seen. Beat j of a write line is data[128*j +: 128].
  typedef struct {
    sm_kind_e     kind;
    logic [31:3]  addr;
    logic [511:0] data;
    logic [63:0]  strobe;
    logic [511:0] alt;
    logic [63:0]  has_alt;
    bit           err;
    longint       cycle;
    string        what;
  } sm_request_t;

  // Hashing shared by the reference model and the shared-memory model
  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Initial external memory, the same in every test and seed
  function automatic logic [63:0] initial_dword(logic [31:3] addr);
    return {mix32({addr, 3'b100} ^ 32'h5A17_C3E1), mix32({addr, 3'b000} ^ 32'hC0DE_0D15)};
  endfunction

  // Error plan of a read: error beats and the data sent on them
  function automatic logic [3:0] read_error_beats(int unsigned seed, int epoch, int ordinal,
                                                  int percent, int beats);
    logic [31:0] key;
    logic [ 3:0] mask;
    key = mix32(seed ^ mix32(32'(epoch) * 32'h0001_0003 + 32'(ordinal)));
    if (int'(key % 100) >= percent) return 4'b0;
    if (beats == 1) return 4'b1;
    mask = 4'(mix32(key ^ 32'h0BAD_BEA7) % 15 + 1);
    return mask;
  endfunction

  function automatic logic [127:0] error_beat_data(int unsigned seed, int epoch, int ordinal, int beat);
    logic [31:0] key;
    key = mix32(seed ^ mix32(32'(epoch) * 32'h0001_0003 + 32'(ordinal)) ^ (32'(beat) << 24));
    return {mix32(key + 1), mix32(key + 2), mix32(key + 3), mix32(key + 4)};
  endfunction

  // Writes are planned by their content
  function automatic bit write_error(int unsigned seed, int epoch, int percent, logic [31:3] addr,
                                     logic [511:0] data, logic [63:0] strobe);
    logic [31:0] key;
    key = mix32(seed ^ 32'h7717_0001 ^ 32'(epoch) ^ {addr, 3'b0});
    for (int word = 0; word < 16; word++) key = mix32(key ^ data[32*word+:32]);
    key = mix32(key ^ strobe[31:0] ^ mix32(strobe[63:32]));
    return int'(key % 100) < percent;
  endfunction

  function automatic logic [63:0] byte_mask(logic [7:0] be);
    logic [63:0] mask;
    for (int index = 0; index < 8; index++) mask[8*index+:8] = {8{be[index]}};
    return mask;
  endfunction

  function automatic cell_t known_cell(logic [63:0] value);
    cell_t slot;
    slot.value = value;
    slot.known = '1;
    slot.has_alt = '0;
    slot.alt = '0;
    slot.whole = 1'b0;
    return slot;
  endfunction

  // Write enabled bytes, which drops their alternatives
  function automatic cell_t write_cell(cell_t slot, logic [63:0] data, logic [7:0] be);
    logic [63:0] mask;
    mask = byte_mask(be);
    slot.value = (slot.value & ~mask) | (data & mask);
    slot.known |= be;
    slot.has_alt &= ~be;
    return slot;
  endfunction

  // Whether seen data is allowed by a slot, on the bytes in care
  function automatic bit cell_matches(cell_t slot, logic [63:0] seen, logic [7:0] care);
    if (slot.whole) return whole_matches(slot, seen, care);
    for (int index = 0; index < 8; index++) begin
      if (!care[index] || !slot.known[index]) continue;
      if (seen[8*index+:8] === slot.value[8*index+:8]) continue;
      if (slot.has_alt[index] && seen[8*index+:8] === slot.alt[8*index+:8]) continue;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Seen data against either whole alternative of a slot
  function automatic bit whole_matches(cell_t slot, logic [63:0] seen, logic [7:0] care);
    bit first;
    bit second;
    first = 1'b1;
    second = 1'b1;
    for (int index = 0; index < 8; index++) begin
      logic [7:0] other;
      if (!care[index] || !slot.known[index]) continue;
      other = slot.has_alt[index] ? slot.alt[8*index+:8] : slot.value[8*index+:8];
      if (seen[8*index+:8] !== slot.value[8*index+:8]) first = 1'b0;
      if (seen[8*index+:8] !== other) second = 1'b0;
    end
    return first || second;
  endfunction

  class fdsp_l1d_ref;
    // Options
    int unsigned seed = 1;
    int read_error_percent = 0;
    int write_error_percent = 0;
    bit free_pairs = 1'b1;

    // Configuration registers
    logic [2:0] size_code;
    int sets;
    logic [31:0] mpu_default;
    logic [31:0] maint_addr;
    logic [31:0] maint_count;
    logic [31:0] attr[8];
    logic [31:0] region_start[MPU_REGIONS];
    logic [31:0] region_end[MPU_REGIONS];

    // Fault record
    bit fault_valid;
    bit fault_overflow;
    logic [31:3] fault_addr;
    bit fault_port;
    bit fault_store;
    logic [3:0] fault_cause;
    logic [3:0] fault_region;

    // The record is unknown after an access fault or clear that may have met a write error in
    // flight, until a clear with no write error in flight.
    bit record_unknown;
    int async_unsettled;
    longint settle_until;
    bit awaiting[$];

    // Cache state
    bit valid[WAYS][MAX_SETS];
    bit dirty[WAYS][MAX_SETS];
    logic [TAG_BITS-1:0] tag[WAYS][MAX_SETS];
    bit lru[MAX_SETS];
    cell_t line[WAYS][MAX_SETS][LINE_DWORDS];

    // Memory
    cell_t sram[SRAM_DWORDS];
    cell_t external[logic [31:3]];

    // Shared-memory requests predicted and not yet seen, in request order
    sm_request_t predicted[$];
    int epoch = 0;
    int ordinal = 0;

    // Accounting
    longint now;
    int loads = 0;
    int stores = 0;
    int hits = 0;
    int misses = 0;
    int uncached = 0;
    int posted = 0;
    int victims = 0;
    int faults = 0;
    int maintenance_lines = 0;
    int size_changes = 0;
    int unknown_record_reads = 0;
    int pair_loads = 0;
    bit last_took_effect;

    function new();
      for (int index = 0; index < SRAM_DWORDS; index++) begin
        sram[index].value = '0;
        sram[index].known = '0;
        sram[index].has_alt = '0;
        sram[index].alt = '0;
        sram[index].whole = 1'b0;
      end
      reset_state();
    endfunction

    // State that a controller reset clears
    function void reset_state();
      size_code = SIZE_0K;
      sets = 0;
      mpu_default = MPU_DEFAULT_RESET;
      maint_addr = '0;
      maint_count = '0;
      foreach (attr[index]) attr[index] = '0;
      foreach (region_start[index]) begin
        region_start[index] = '0;
        region_end[index] = '0;
      end
      fault_valid = 1'b0;
      fault_overflow = 1'b0;
      fault_addr = '0;
      fault_port = 1'b0;
      fault_store = 1'b0;
      fault_cause = CAUSE_NONE;
      fault_region = '0;
      record_unknown = 1'b0;
      async_unsettled = 0;
      settle_until = -100;
      awaiting.delete();
      for (int way = 0; way < WAYS; way++) begin
        for (int set = 0; set < MAX_SETS; set++) begin
          valid[way][set] = 1'b0;
          dirty[way][set] = 1'b0;
          tag[way][set] = '0;
        end
      end
      foreach (lru[set]) lru[set] = 1'b0;
      predicted.delete();
      ordinal = 0;
    endfunction

    // External memory
    function cell_t read_external(logic [31:3] addr);
      if (external.exists(addr)) return external[addr];
      return known_cell(initial_dword(addr));
    endfunction

    // SRAM rows from first to last (exclusive) lose their contents
    function void forget_rows(int first, int last);
      for (int row = first; row < last; row++) begin
        for (int bank = 0; bank < BANKS; bank++) sram[row*BANKS+bank].known = '0;
      end
    endfunction

    function int base_row(logic [2:0] code);
      return ROWS - 2 * int'(sets_of(code));
    endfunction

    function int sram_bytes();
      return RAM_BYTES - 128 * sets;
    endfunction

    // Protection
    function void protection(logic [31:3] addr, output bit read, output bit write,
                             output logic [3:0] region);
      for (int index = 0; index < MPU_REGIONS; index++) begin
        if (region_start[index][REGION_ENABLE_BIT] && region_start[index][31:12] <= addr[31:12] &&
            addr[31:12] <= region_end[index][31:12]) begin
          read = region_start[index][PERM_READ_BIT];
          write = region_start[index][PERM_WRITE_BIT];
          region = 4'(index);
          return;
        end
      end
      read = mpu_default[PERM_READ_BIT];
      write = mpu_default[PERM_WRITE_BIT];
      region = REGION_DEFAULT;
    endfunction

    function bit cacheable(logic [31:3] addr);
      logic [7:0] index;
      index = addr[31:24];
      return sets != 0 && attr[index[7:5]][index[4:0]];
    endfunction

    // Fault record
    function void record(logic [31:3] addr, int port, bit store, cause_e cause, logic [3:0] region);
      faults++;
      if (fault_valid) begin
        fault_overflow = 1'b1;
        return;
      end
      fault_valid = 1'b1;
      fault_addr = addr;
      fault_port = port[0];
      fault_store = store;
      fault_cause = cause;
      fault_region = region;
    endfunction

    // A write error in flight settles this many cycles after its response was seen
    localparam int SETTLE_CYCLES = 4;

    function bit async_error_in_flight();
      return async_unsettled > 0 || now < settle_until;
    endfunction

    // Access faults and clears are taken in grant order. Only a write error still in flight can
    // land on either side of them.
    function void access_fault(logic [31:3] addr, int port, bit store, cause_e cause,
                               logic [3:0] region);
      if (async_error_in_flight()) record_unknown = 1'b1;
      record(addr, port, store, cause, region);
    endfunction

    function void clear_record(int port);
      record_unknown = async_error_in_flight();
      fault_valid = 1'b0;
      fault_overflow = 1'b0;
    endfunction

    function bit record_read_unsure(int port);
      return record_unknown || async_error_in_flight();
    endfunction

    // A blocking command waits for the response to every write queued so far, so each write error
    // is recorded before any younger access runs
    function void settle_writes();
      foreach (awaiting[index]) awaiting[index] = 1'b0;
      async_unsettled = 0;
      settle_until = -100;
    endfunction

    // Last response beat seen at the shared-memory port, in request order
    function void response_seen(longint cycle);
      bit unsettled;
      if (awaiting.size() == 0) return;
      unsettled = awaiting.pop_front();
      if (!unsettled) return;
      async_unsettled--;
      settle_until = cycle + SETTLE_CYCLES;
    endfunction

    function logic [31:0] fault_info();
      return {20'b0, fault_region, fault_cause, fault_store, fault_port, fault_overflow, fault_valid};
    endfunction

    // Shared-memory requests
    function void predict(sm_request_t request, bit unsettled_error = 1'b0);
      request.cycle = now;
      predicted.push_back(request);
      awaiting.push_back(unsettled_error);
      if (unsettled_error) async_unsettled++;
      ordinal++;
    endfunction

    function void post_store(access_t access);
      sm_request_t request;
      cell_t slot;
      int half;
      half = int'(access.addr[3]);
      request.kind = SM_WRITE_DWORD;
      request.addr = access.addr;
      request.data = '0;
      request.data[64*half+:64] = access.wdata & byte_mask(access.be);
      request.strobe = '0;
      request.strobe[8*half+:8] = access.be;
      request.alt = '0;
      request.has_alt = '0;
      request.err = write_error(seed, epoch, write_error_percent, request.addr, request.data,
                                request.strobe);
      request.what = $sformatf("store of port %s", access.port == PORT_A ? "A" : "B");
      predict(request, request.err);
      posted++;
      if (request.err) begin
        record(access.addr, access.port, 1'b1, CAUSE_WRITE_ERROR, '0);
      end else begin
        slot = read_external(access.addr);
        external[access.addr] = write_cell(slot, access.wdata, access.be);
      end
    endfunction

    // Write a cache line back; maintenance writes are waited for, a victim's are not
    function void write_line(int way, int set, int port, bit waited, string what);
      sm_request_t request;
      logic [31:3] first;
      first = line_address(way, set);
      request.kind = SM_WRITE_LINE;
      request.addr = first;
      request.strobe = '1;
      request.has_alt = '0;
      request.alt = '0;
      for (int dword = 0; dword < LINE_DWORDS; dword++) begin
        request.data[64*dword+:64] = line[way][set][dword].value;
        request.alt[64*dword+:64] = line[way][set][dword].alt;
        request.has_alt[8*dword+:8] = line[way][set][dword].has_alt;
      end
      request.err = write_error(seed, epoch, write_error_percent, request.addr, request.data,
                                request.strobe);
      request.what = what;
      predict(request, request.err && !waited);
      if (request.err) begin
        record(first, port, 1'b1, CAUSE_WRITE_ERROR, '0);
      end else begin
        for (int dword = 0; dword < LINE_DWORDS; dword++)
          external[{first[31:6], 3'(dword)}] = line[way][set][dword];
      end
    endfunction

    // First doubleword of the line held by a way
    function logic [31:3] line_address(int way, int set);
      logic [31:0] byte_addr;

      // Set bits above bit 10 are tag bits as well
      byte_addr = {tag[way][set], 11'b0};
      byte_addr[10:6] = 5'(set);
      return byte_addr[31:3];
    endfunction

    // Fill a line for a load miss and return the load's data
    function cell_t fill(access_t access, int set);
      sm_request_t request;
      logic [3:0] error_beats;
      logic [127:0] beat_data;
      cell_t fetched[LINE_DWORDS];
      cell_t result;
      int victim;
      int first_beat;
      bit write_back;
      misses++;
      victim = int'(lru[set]);
      write_back = valid[victim][set] && dirty[victim][set];

      // Read line in wrap order
      request.kind = SM_READ_LINE;
      request.addr = access.addr;
      request.data = '0;
      request.strobe = '0;
      request.alt = '0;
      request.has_alt = '0;
      error_beats = read_error_beats(seed, epoch, ordinal, read_error_percent, LINE_BEATS);
      request.err = error_beats != 0;
      request.what = $sformatf("fill for a load of port %s", access.port == PORT_A ? "A" : "B");
      first_beat = int'(access.addr[5:4]);
      for (int beat = 0; beat < LINE_BEATS; beat++) begin
        int part;
        part = (first_beat + beat) % LINE_BEATS;
        if (error_beats[beat]) begin
          beat_data = error_beat_data(seed, epoch, ordinal, beat);
          fetched[2*part] = known_cell(beat_data[63:0]);
          fetched[2*part+1] = known_cell(beat_data[127:64]);
        end else begin
          fetched[2*part] = read_external({access.addr[31:6], 3'(2 * part)});
          fetched[2*part+1] = read_external({access.addr[31:6], 3'(2 * part + 1)});
        end
      end
      predict(request);
      result = fetched[access.addr[5:3]];

      // Record a failed fill ahead of its victim's write, whose response comes later
      if (error_beats != 0) record(access.addr, access.port, 1'b0, CAUSE_FILL_ERROR, '0);

      // Victim after its fill
      if (write_back) begin
        victims++;
        write_line(victim, set, access.port, 1'b0,
                   $sformatf("victim of a miss of port %s", access.port == PORT_A ? "A" : "B"));
      end

      // Install the line, or leave the way invalid and the LRU bit as it was after an error
      if (error_beats != 0) begin
        valid[victim][set] = 1'b0;
        dirty[victim][set] = 1'b0;
      end else begin
        valid[victim][set] = 1'b1;
        dirty[victim][set] = 1'b0;
        tag[victim][set] = access.addr[31:TAG_LSB];
        for (int dword = 0; dword < LINE_DWORDS; dword++) line[victim][set][dword] = fetched[dword];
        lru[set] = ~victim[0];
      end
      return result;
    endfunction

    // Uncached load
    function cell_t read_uncached(access_t access);
      sm_request_t request;
      logic [3:0] error_beats;
      logic [127:0] beat_data;
      uncached++;
      request.kind = SM_READ_DWORD;
      request.addr = access.addr;
      request.data = '0;
      request.strobe = '0;
      request.alt = '0;
      request.has_alt = '0;
      error_beats = read_error_beats(seed, epoch, ordinal, read_error_percent, 1);
      request.err = error_beats != 0;
      request.what = $sformatf("uncached load of port %s", access.port == PORT_A ? "A" : "B");
      if (request.err) beat_data = error_beat_data(seed, epoch, ordinal, 0);
      predict(request);
      if (request.err) begin
        record(access.addr, access.port, 1'b0, CAUSE_UNCACHED_ERROR, '0);
        return known_cell(beat_data[64*access.addr[3]+:64]);
      end
      return read_external(access.addr);
    endfunction

    // Way that holds an address, or -1
    function int lookup(logic [31:3] addr, int set);
      for (int way = 0; way < WAYS; way++)
        if (valid[way][set] && tag[way][set] == addr[31:TAG_LSB]) return way;
      return -1;
    endfunction

    // Maintenance on one line
    function void maintain(int way, int set, logic [2:0] command, int port);
      if (!valid[way][set]) return;
      if (command[CMD_WRITEBACK_BIT] && dirty[way][set]) begin
        maintenance_lines++;
        write_line(way, set, port, 1'b1, $sformatf("maintenance write of set %0d way %0d", set, way));
      end
      dirty[way][set] = 1'b0;
      if (command[CMD_INVALIDATE_BIT]) valid[way][set] = 1'b0;
    endfunction

    function void global_walk(logic [2:0] command, int port);
      for (int set = 0; set < sets; set++)
        for (int way = 0; way < WAYS; way++) maintain(way, set, command, port);
    endfunction

    function void block_walk(logic [2:0] command, int port);
      logic [31:0] first;
      logic [31:0] last;
      logic [31:0] line_addr;
      int lines;
      if (maint_count[15:0] == 0 || sets == 0) return;
      first = maint_addr & ~32'h3;
      last = first + 4 * {16'b0, maint_count[15:0]} - 1;
      lines = int'(((last & ~32'h3F) - (first & ~32'h3F)) >> 6) + 1;
      line_addr = first & ~32'h3F;
      repeat (lines) begin
        int set;
        int way;
        set = int'(set_of(size_code, line_addr[31:3]));
        way = lookup(line_addr[31:3], set);
        if (way >= 0) maintain(way, set, command, port);
        line_addr += 64;
      end
    endfunction

    // Commands 0 and 4, and every command at size 0, complete without waiting for writes
    function void run_command(logic [2:0] command, int port);
      if (command[1:0] == 2'b00 || sets == 0) return;
      if (command[CMD_BLOCK_BIT]) block_walk(command, port);
      else global_walk(command, port);
      settle_writes();
    endfunction

    function void change_size(logic [2:0] code, int port);
      int old_base;
      int new_base;
      size_changes++;
      global_walk(3'd3, port);
      settle_writes();
      for (int set = 0; set < MAX_SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          valid[way][set] = 1'b0;
          dirty[way][set] = 1'b0;
        end
        lru[set] = 1'b0;
      end
      old_base = base_row(size_code);
      size_code = size_clamp(code);
      sets = int'(sets_of(size_code));
      new_base = base_row(size_code);
      forget_rows(old_base < new_base ? old_base : new_base, old_base < new_base ? new_base : old_base);
    endfunction

    // Register read of one 32-bit register
    function logic [31:0] read_register(logic [11:0] offset);
      case (offset)
        REG_SIZE: return {29'b0, size_code};
        REG_MPU_DEFAULT: return mpu_default & 32'h6;
        REG_MAINT_ADDR: return maint_addr;
        REG_MAINT_COUNT: return {16'b0, maint_count[15:0]};
        REG_FAULT_ADDR: return {fault_addr, 3'b0};
        REG_FAULT_INFO: return fault_info();
        default: begin
          if (offset >= REG_ATTR0 && offset < REG_REGION0) return attr[(offset-REG_ATTR0)>>2];
          if (offset >= REG_REGION0 && offset < REG_DEFINED_END) begin
            if (offset[2]) return region_end[(offset-REG_REGION0)>>3] & 32'hFFFF_F000;
            return region_start[(offset-REG_REGION0)>>3] & 32'hFFFF_F007;
          end
          return '0;
        end
      endcase
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] be);
      for (int index = 0; index < 4; index++) if (be[index]) old[8*index+:8] = data[8*index+:8];
      return old;
    endfunction

    // Register write of one 32-bit register, blocking fields excluded
    function void write_register(int port, logic [11:0] offset, logic [31:0] data, logic [3:0] be);
      case (offset)
        REG_MPU_DEFAULT: mpu_default = merge(mpu_default, data, be) & 32'h6;
        REG_MAINT_ADDR: maint_addr = merge(maint_addr, data, be);
        REG_MAINT_COUNT: maint_count = merge(maint_count, data, be) & 32'hFFFF;
        REG_FAULT_CLEAR: clear_record(port);
        default: begin
          if (offset >= REG_ATTR0 && offset < REG_REGION0)
            attr[(offset-REG_ATTR0)>>2] = merge(attr[(offset-REG_ATTR0)>>2], data, be);
          else if (offset >= REG_REGION0 && offset < REG_DEFINED_END) begin
            if (offset[2])
              region_end[(offset-REG_REGION0)>>3] =
                  merge(region_end[(offset-REG_REGION0)>>3], data, be) & 32'hFFFF_F000;
            else
              region_start[(offset-REG_REGION0)>>3] =
                  merge(region_start[(offset-REG_REGION0)>>3], data, be) & 32'hFFFF_F007;
          end
        end
      endcase
    endfunction

    // Register access: returns the read data of the touched halves
    function cell_t register_access(access_t access);
      cell_t result;
      logic [11:0] offset;
      bit undefined;
      result = known_cell('0);
      result.known = '0;
      offset = {access.addr[11:3], 3'b0};
      undefined = offset >= REG_DEFINED_END;
      if (undefined) begin
        access_fault(access.addr, access.port, access.we, CAUSE_UNDEFINED_REG, '0);
        if (!access.we) result.known = '1;
        return result;
      end

      // A load returns the whole doubleword
      if (!access.we) begin
        result.value = {read_register(offset + 12'd4), read_register(offset)};
        result.known = '1;
        if (offset == REG_FAULT_ADDR && record_read_unsure(access.port)) begin
          result.known = '0;
          unknown_record_reads++;
        end
        return result;
      end

      // Write the halves, then start a blocking operation
      for (int half = 0; half < 2; half++)
        if (|access.be[4*half+:4])
          write_register(access.port, offset + 12'(4 * half), access.wdata[32*half+:32], access.be[4*half+:4]);
      if (reg_store_blocks(access.addr[11:3], access.be)) begin
        if (offset == REG_SIZE) change_size(access.wdata[2:0], access.port);
        else run_command(access.wdata[2:0], access.port);
      end
      return result;
    endfunction

    // Apply one granted access in grant order, and give a load's expected data
    function cell_t apply(access_t access);
      cell_t result;
      bit read_allowed;
      bit write_allowed;
      logic [3:0] region;
      logic [31:0] byte_addr;
      logic [31:0] offset;
      last_took_effect = 1'b0;
      now = access.cycle;
      byte_addr = {access.addr, 3'b0};
      result = known_cell('0);
      if (access.we) stores++;
      else loads++;

      // Permission
      protection(access.addr, read_allowed, write_allowed, region);
      if (access.we ? !write_allowed : !read_allowed) begin
        access_fault(access.addr, access.port, access.we,
                     access.we ? CAUSE_WRITE_DENIED : CAUSE_READ_DENIED, region);
        return result;
      end

      // RAM window
      if (in_ram_window(access.addr)) begin
        offset = byte_addr - RAM_BASE;
        if (offset >= sram_bytes()) begin
          access_fault(access.addr, access.port, access.we, CAUSE_ABOVE_SRAM, '0);
          return result;
        end
        last_took_effect = 1'b1;
        if (access.we) sram[offset>>3] = write_cell(sram[offset>>3], access.wdata, access.be);
        return sram[offset>>3];
      end

      // Register window
      if (in_reg_window(access.addr)) begin
        last_took_effect = 1'b1;
        return register_access(access);
      end

      // External, cached
      if (cacheable(access.addr)) begin
        int set;
        int way;
        set = int'(set_of(size_code, access.addr));
        way = lookup(access.addr, set);
        if (way >= 0) begin
          hits++;
          lru[set] = ~way[0];
          last_took_effect = 1'b1;
          if (access.we) begin
            line[way][set][access.addr[5:3]] =
                write_cell(line[way][set][access.addr[5:3]], access.wdata, access.be);
            dirty[way][set] = 1'b1;
            return result;
          end
          return line[way][set][access.addr[5:3]];
        end
        if (!access.we) return fill(access, set);
      end

      // External, posted store or uncached load
      if (access.we) begin
        last_took_effect = 1'b1;
        post_store(access);
        return result;
      end
      return read_uncached(access);
    endfunction

    // What a load would read now, without side effects, for the other order of a pair
    function cell_t peek(access_t access);
      bit read_allowed;
      bit write_allowed;
      logic [3:0] region;
      logic [31:0] offset;
      cell_t none;
      none = known_cell('0);
      none.known = '0;
      protection(access.addr, read_allowed, write_allowed, region);
      if (!read_allowed) return none;
      if (in_ram_window(access.addr)) begin
        offset = {access.addr, 3'b0} - RAM_BASE;
        if (offset >= sram_bytes()) return none;
        return sram[offset>>3];
      end
      if (in_reg_window(access.addr)) return none;
      if (cacheable(access.addr)) begin
        int set;
        int way;
        set = int'(set_of(size_code, access.addr));
        way = lookup(access.addr, set);
        if (way >= 0) return line[way][set][access.addr[5:3]];
      end
      return read_external(access.addr);
    endfunction

    // Give a slot the other byte values of a pair on the overlapping bytes
    function cell_t add_alt(cell_t slot, logic [63:0] other, logic [7:0] bytes);
      for (int index = 0; index < 8; index++) begin
        if (!bytes[index] || !slot.known[index]) continue;
        slot.has_alt[index] = 1'b1;
        slot.alt[8*index+:8] = other[8*index+:8];
      end
      return slot;
    endfunction

    // Access fault that an access would record now, without side effects
    function cause_e fault_of(access_t access);
      bit read_allowed;
      bit write_allowed;
      logic [3:0] region;
      protection(access.addr, read_allowed, write_allowed, region);
      if (access.we ? !write_allowed : !read_allowed)
        return access.we ? CAUSE_WRITE_DENIED : CAUSE_READ_DENIED;
      if (in_ram_window(access.addr) && {access.addr, 3'b0} - RAM_BASE >= sram_bytes())
        return CAUSE_ABOVE_SRAM;
      if (in_reg_window(access.addr) && {access.addr[11:3], 3'b0} >= REG_DEFINED_END)
        return CAUSE_UNDEFINED_REG;
      return CAUSE_NONE;
    endfunction

    // Whether a load returns in M2 when nothing delays it: a fault, a register, the SRAM part or
    // a cache hit
    function bit prompt_load(access_t access);
      if (access.we) return 1'b0;
      if (fault_of(access) != CAUSE_NONE) return 1'b1;
      if (in_reg_window(access.addr) || in_ram_window(access.addr)) return 1'b1;
      if (!cacheable(access.addr)) return 1'b0;
      return lookup(access.addr, int'(set_of(size_code, access.addr))) >= 0;
    endfunction

    // Apply a same-cycle pair in grant order, port A first. A load and a store of one doubleword
    // may take effect in either order, each as a whole, so the load returns either the whole old or
    // the whole new doubleword.
    function void apply_pair(access_t access_a, access_t access_b, output cell_t result_a,
                             output cell_t result_b);
      logic [7:0] overlap;
      cell_t before_b;
      bit a_effect;
      bit load_faults;

      // The load returns the whole doubleword, so every byte of the store counts
      overlap = (access_a.addr == access_b.addr) ? (access_a.we ? access_a.be : access_b.be) : 8'h00;
      if (!free_pairs || overlap == 0 || access_a.we == access_b.we || in_reg_window(access_a.addr))
      begin
        result_a = apply(access_a);
        result_b = apply(access_b);
        return;
      end

      // A load that faults returns 0 in either order
      load_faults = fault_of(access_a.we ? access_b : access_a) != CAUSE_NONE;
      before_b = peek(access_b);
      result_a = apply(access_a);
      a_effect = last_took_effect;
      result_b = apply(access_b);

      // A load and B store: A may see B's bytes
      if (!access_a.we && last_took_effect && !load_faults) begin
        result_a = add_alt(result_a, access_b.wdata, overlap);
        result_a.whole = 1'b1;
        pair_loads++;
      end

      // A store and B load: B may see the bytes from before A
      if (access_a.we && a_effect && !load_faults) begin
        result_b = add_alt(result_b, before_b.value, overlap & before_b.known);
        result_b.known &= ~(overlap & ~before_b.known);
        result_b.whole = 1'b1;
        pair_loads++;
      end
    endfunction

    // Reset of the controller. The caller passes the SRAM doublewords whose stores may not have
    // written, and the shared memory's contents, which are external memory from now on.
    function void controller_reset(logic [63:0] shared_contents[logic [31:3]]);
      int old_base;
      old_base = base_row(size_code);
      reset_state();
      forget_rows(old_base, ROWS);
      external.delete();
      foreach (shared_contents[addr]) external[addr] = known_cell(shared_contents[addr]);
      epoch++;
    endfunction

    function void forget_store(access_t access);
      logic [31:0] offset;
      offset = {access.addr, 3'b0} - RAM_BASE;
      if (!in_ram_window(access.addr)) return;
      sram[offset>>3].known &= ~access.be;
    endfunction

    function string summary();
      return $sformatf(
          "%0d loads, %0d stores, %0d hits, %0d misses, %0d victims, %0d uncached, %0d posted, %0d maintenance lines, %0d size changes, %0d faults, %0d fault record reads left unchecked, %0d loads beside a same-cycle store of their doubleword",
          loads, stores, hits, misses, victims, uncached, posted, maintenance_lines, size_changes,
          faults, unknown_record_reads, pair_loads);
    endfunction
  endclass

endpackage
