// Directed cases for the controller's cover points

// A write error recorded at the edge of a clear, swept over the clear's grant cycle
task automatic test_cover_clear_write_error();
  logic [31:0] posted;
  int recorded;
  int cleared;
  set_port_rates(100, 100);
  posted = external_addr(UNCACHED_REGION, 0, 5, 2);

  // Answer every request one cycle after it is accepted, so that each offset lands on one edge
  set_memory(100, 1, 0);
  recorded = 0;
  cleared = 0;
  for (int offset = 0; offset < 16; offset++) begin
    longint t;
    longint at;
    logic [63:0] record;
    logic [31:0] info;

    // Post a failing store on port A and clear the record from port B behind it
    set_errors(0, 100);
    @(negedge clk);
    store(PORT_A, posted, rng.next64(), 8'hFF);
    idle(offset);
    clear_faults(PORT_B);
    drain();
    set_errors(0, 0);
    idle(8);

    // Read the record: the clear either came after the error or was applied before it
    @(negedge clk);
    t = this_cycle();
    read_faults(PORT_A);
    drain();
    at = next_rvalid(PORT_A, t + 2, this_cycle() - 1);
    directed_check(at > 0, $sformatf("offset %0d: no data for the record read granted from cycle %0d",
                                     offset, t));
    record = at > 0 ? port_trace_at(at).rdata[PORT_A] : '0;
    info = record[63:32];
    if (info[0]) begin
      recorded++;
      directed_check(info[11:1] == {4'd0, 4'(CAUSE_WRITE_ERROR), 1'b1, 1'b0, 1'b0} &&
                         record[31:3] == posted[31:3],
                     $sformatf("offset %0d: record %h, expected the write error of port A at %h",
                               offset, record, posted));
    end else begin
      cleared++;
      directed_check(info[1] == 1'b0, $sformatf("offset %0d: overflow set in an empty record %h",
                                                offset, record));
    end

    // Clear with nothing in flight, so that the model knows the record again
    clear_faults(PORT_A);
    drain();
    directed_check(!model.record_unknown && !model.fault_valid,
                   $sformatf("offset %0d: the model still holds a fault after the clear", offset));
    $display("[%s] clear %0d cycles after the store: record %h", test_name, offset, record);
  end

  // Both orders must have been seen over the sweep
  directed_check(recorded > 0 && cleared > 0,
                 $sformatf("the sweep left %0d records and %0d empty records", recorded, cleared));
endtask

// Blocking operations of port A found in M1 while port B is idle, has an access in C0 or M1, or
// holds a load that lost its bank to A's older store
typedef enum int {
  BLOCK_LOAD_MISS,
  BLOCK_UNCACHED,
  BLOCK_STORE_FULL,
  BLOCK_SIZE,
  BLOCK_MAINT
} cover_block_e;

typedef enum int {
  OTHER_IDLE,
  OTHER_ACTIVE,
  OTHER_HELD
} cover_other_e;

task automatic blocking_case(cover_block_e kind, cover_other_e other, int index);
  longint t;
  logic [31:0] blocking;

  // Fill the write buffer and the request register with the shared memory accepting nothing
  drain();
  if (kind == BLOCK_STORE_FULL) begin
    set_memory(0, 4, 1);
    for (int entry = 0; entry <= WBUF_ENTRIES; entry++)
      store(PORT_A, external_addr(UNCACHED_REGION, 1, entry, entry), rng.next64());
    wait_ports();
    idle(4);
  end

  // Grant A's SRAM store of bank 2 in t and A's blocking access in t+1
  @(negedge clk);
  t = this_cycle() + 1;
  store(PORT_A, sram_addr(2), rng.next64());
  case (kind)
    BLOCK_LOAD_MISS: begin
      blocking = external_addr(CACHED_REGION, index + 1, 3, 1);
      load(PORT_A, blocking);
    end
    BLOCK_UNCACHED: begin
      blocking = external_addr(UNCACHED_REGION, 0, index, 1);
      load(PORT_A, blocking);
    end
    BLOCK_STORE_FULL: begin
      blocking = external_addr(UNCACHED_REGION, 0, index, 1);
      store(PORT_A, blocking, rng.next64());
    end
    BLOCK_SIZE: begin
      blocking = REG_BASE + 32'(REG_SIZE);
      set_size(PORT_A, SIZE_8K);
    end
    default: begin
      blocking = REG_BASE + 32'(REG_MAINT_CMD);
      maintain(PORT_A, 3'd1);
    end
  endcase

  // Keep B busy in bank 3, then load bank 2 or 3 beside the blocking access
  if (other != OTHER_IDLE) begin
    load(PORT_B, sram_addr(3));
    load(PORT_B, other == OTHER_HELD ? sram_addr(10) : sram_addr(11));
  end
  wait_ports();
  idle(4);
  if (kind == BLOCK_STORE_FULL) set_memory(100, 4, 1);
  drain();

  // Check the sequence against the claim rule and the blocking rules
  expect_grant(PORT_A, t, 1'b1, sram_addr(2));
  expect_grant(PORT_A, t + 1, kind inside {BLOCK_STORE_FULL, BLOCK_SIZE, BLOCK_MAINT}, blocking);
  if (other != OTHER_IDLE)
    expect_grant(PORT_B, t + 1, 1'b0, other == OTHER_HELD ? sram_addr(10) : sram_addr(11));
  if (other == OTHER_HELD)
    directed_check(port_trace_at(t + 2).gnt[PORT_B] === 1'b0,
                   $sformatf("%s, %s: port B's grant is high in cycle %0d after its load lost bank 2",
                             kind.name(), other.name(), t + 2));
  directed_check(first_stall(t, t + 8, 1'b1) == t + 3,
                 $sformatf("%s, %s: l1d_stall rose in cycle %0d, expected %0d", kind.name(), other.name(),
                           first_stall(t, t + 8, 1'b1), t + 3));
  $display("[%s] %s with port B %s: granted in cycle %0d, stall from cycle %0d", test_name,
           kind.name(), other.name(), t + 1, first_stall(t, t + 8, 1'b1));
endtask

task automatic test_cover_blocking_other();
  int index;
  set_port_rates(100, 100);
  cache_on(SIZE_8K);
  index = 0;
  for (int kind = BLOCK_LOAD_MISS; kind <= BLOCK_MAINT; kind++) begin
    for (int other = OTHER_IDLE; other <= OTHER_HELD; other++) begin
      blocking_case(cover_block_e'(kind), cover_other_e'(other), index);
      index++;
    end
  end
endtask

// Run a case of this file by name, and say whether the name is one of them
task automatic run_cover_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "cover_clear_write_error": test_cover_clear_write_error();
    "cover_blocking_other": test_cover_blocking_other();
    default: known = 1'b0;
  endcase
endtask
