// Random tests

// Draw new request rates for both ports
task automatic random_rates();
  case (rng.range(0, 3))
    0: set_port_rates(100, 100);
    1: set_port_rates(100, rng.range(20, 90));
    2: set_port_rates(rng.range(20, 90), 100);
    default: set_port_rates(rng.range(20, 90), rng.range(20, 90));
  endcase
endtask

// Cache size from +SIZE, 32 KB unless given
function automatic logic [2:0] size_from_args();
  int code;
  if (!$value$plusargs("SIZE=%d", code)) code = 4;
  return 3'(code);
endfunction

task automatic test_sram_random();
  mix_t mix;
  mix = default_mix();
  mix.cached_weight = 0;
  mix.uncached_weight = 0;
  mix.register_weight = 0;
  mix.store_percent = 50;
  for (int phase = 0; phase < 4; phase++) begin
    // Few doublewords, so that both ports meet in banks and doublewords
    mix.sram_dwords = phase == 0 ? 16 : 16 << phase;
    random_rates();
    $display("[%s] phase %0d: %0d doublewords, rates %0d%% and %0d%%", test_name, phase,
             mix.sram_dwords, u_port_a.rate_percent, u_port_b.rate_percent);
    random_traffic(1500, mix);
    drain();
  end
  $display("[%s] 16 KB of cache, SRAM below it", test_name);
  set_size(PORT_A, SIZE_16K);
  drain();
  mix.sram_dwords = 2048;
  random_traffic(1500, mix);
  drain();
endtask

task automatic test_cache_random();
  mix_t mix;
  logic [2:0] code;
  code = size_from_args();
  $display("[%s] size code %0d, region %h cacheable", test_name, code, CACHED_REGION);
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, code);
  drain();
  mix = default_mix();
  mix.register_weight = 2;
  for (int phase = 0; phase < 6; phase++) begin
    mix.tags = rng.range(2, 6);
    mix.lines = rng.range(1, 12);
    mix.store_percent = rng.range(20, 70);
    random_rates();
    set_memory(rng.range(40, 100), rng.range(1, 8), rng.range(0, 3));
    $display("[%s] phase %0d: %0d tags, %0d lines, %0d%% stores", test_name, phase, mix.tags,
             mix.lines, mix.store_percent);
    random_traffic(1200, mix);
  end
  flush_and_drain();
endtask

task automatic test_attr_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_attr(PORT_A, SECOND_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  drain();
  mix = default_mix();
  mix.both_cached_regions = 1'b1;
  mix.tags = 3;
  mix.lines = 6;
  for (int round = 0; round < 6; round++) begin
    random_rates();
    random_traffic(400, mix);

    // Write back and invalidate the region, then clear its bit, under traffic on port B
    $display("[%s] round %0d: region %h uncacheable", test_name, round, SECOND_REGION);
    wait_ports();
    maintain(PORT_A, 3'd7, {SECOND_REGION, 24'b0}, mix.tags * 32'h8000 / 4);
    set_attr(PORT_A, SECOND_REGION, 1'b0);
    random_traffic(300, mix);
    wait_ports();
    set_attr(PORT_A, SECOND_REGION, 1'b1);
  end
  flush_and_drain();
endtask

task automatic test_mpu_random();
  mix_t mix;
  logic [31:0] pages[3];
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  set_region(PORT_A, 0, REG_BASE, REG_BASE, 1'b1, 1'b1, 1'b1);
  drain();
  mix = default_mix();
  mix.above_weight = 5;
  mix.register_weight = 5;
  pages[0] = RAM_BASE;
  pages[1] = {CACHED_REGION, 24'b0};
  pages[2] = {UNCACHED_REGION, 24'b0};
  for (int round = 0; round < 8; round++) begin
    // Regions over the SRAM, cached and uncached pages, and a default
    wait_ports();
    for (int index = 1; index < MPU_REGIONS; index++) begin
      logic [31:0] first;
      first = pages[rng.range(0, 2)] + 32'(rng.range(0, 5) * 32'h1000);
      set_region(PORT_A, index, first, first + 32'(rng.range(0, 3) * 32'h1000), rng.chance(70),
                 rng.chance(60), rng.chance(60));
    end
    reg_write(PORT_A, REG_MPU_DEFAULT, {29'b0, rng.chance(70), rng.chance(70), 1'b0});
    random_rates();
    $display("[%s] round %0d: regions drawn", test_name, round);
    random_traffic(500, mix);

    // Read and clear the record with port B quiet
    wait_ports();
    idle(4);
    read_faults(PORT_A);
    wait_ports();
    idle(4);
    if (rng.chance(70)) clear_faults(PORT_A);
    read_faults(PORT_A);
    drain();
  end
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h6);
  for (int index = 1; index < MPU_REGIONS; index++)
    set_region(PORT_A, index, '0, '0, 1'b0, 1'b0, 1'b0);
  flush_and_drain();
endtask

task automatic test_slow_memory();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_4K);
  drain();
  mix = default_mix();
  mix.tags = 6;
  mix.lines = 4;
  mix.store_percent = 60;
  set_port_rates(100, 100);
  for (int phase = 0; phase < 4; phase++) begin
    set_memory(rng.range(5, 30), rng.range(10, 40), rng.range(2, 8));
    $display("[%s] phase %0d: ready %0d%%, delays up to %0d", test_name, phase,
             u_shm.ready_percent, u_shm.max_delay);
    random_traffic(500, mix);
  end
  flush_and_drain();
endtask

task automatic test_errors_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  drain();
  set_errors(10, 10);
  mix = default_mix();
  mix.register_weight = 0;
  mix.tags = 4;
  mix.lines = 6;
  for (int round = 0; round < 8; round++) begin
    random_rates();
    set_memory(rng.range(30, 100), rng.range(1, 10), rng.range(0, 3));
    random_traffic(400, mix);

    // Write dirty lines back, then read and clear the record with nothing in flight
    if (rng.chance(50)) flush_and_drain();
    else drain();
    $display("[%s] round %0d: record read", test_name, round);
    read_faults(PORT_A);
    drain();
    clear_faults(PORT_A);
    read_faults(PORT_A);
    drain();
  end
  set_errors(0, 0);
  flush_and_drain();
endtask

task automatic test_maint_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_4K);
  drain();
  mix = default_mix();
  mix.tags = 4;
  mix.lines = 10;
  for (int round = 0; round < 16; round++) begin
    random_rates();
    random_traffic(250, mix);
    wait_ports();

    // Maintenance or a size change from port A while port B keeps going
    case (rng.range(0, 3))
      0: begin
        logic [2:0] code;
        code = 3'(rng.range(0, 7));
        $display("[%s] round %0d: size code %0d", test_name, round, code);
        set_size(PORT_A, code);
      end
      1: begin
        logic [2:0] command;
        command = 3'(rng.range(0, 3));
        $display("[%s] round %0d: global command %0d", test_name, round, command);
        maintain(PORT_A, command);
      end
      default: begin
        logic [2:0] command;
        logic [31:0] start;
        int words;
        command = 3'(rng.range(4, 7));
        start = external_addr(CACHED_REGION, rng.range(0, 3), rng.range(0, 9), rng.range(0, 7)) +
            32'(rng.range(0, 7));
        words = rng.chance(10) ? 0 : rng.range(1, 600);
        $display("[%s] round %0d: block command %0d from %h, %0d words", test_name, round, command,
                 start, words);
        maintain(PORT_A, command, start, words);
      end
    endcase
    for (int index = 0; index < 40; index++) begin
      mix_t other;
      other = mix;
      other.register_weight = 0;
      if (rng.chance(50)) random_access(other);
    end
  end
  flush_and_drain();
endtask

task automatic test_reset_random();
  mix_t mix;
  mix = default_mix();
  mix.register_weight = 0;
  mix.tags = 3;
  mix.lines = 6;
  for (int round = 0; round < 10; round++) begin
    set_attr(PORT_A, CACHED_REGION, 1'b1);
    set_size(PORT_A, 3'(rng.range(0, 4)));
    random_rates();
    set_memory(rng.range(30, 100), rng.range(1, 12), rng.range(0, 3));
    random_traffic(rng.range(50, 300), mix);

    // Reset with accesses, misses and writes in flight
    idle(rng.range(0, 12));
    reset_now(rng.range(1, 3));
    idle(rng.range(0, 2));
  end
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  random_traffic(400, mix);
  flush_and_drain();
endtask

// Register write of a random field on a random port, never to SIZE, MAINT_CMD or region 0
task automatic random_register_write();
  int port;
  port = rng.range(0, 1);
  case (rng.range(0, 7))
    0: store(port, REG_BASE + 32'(REG_MPU_DEFAULT & ~12'h7), {29'b0, rng.chance(80), rng.chance(80), 1'b0, 32'b0},
             8'hF0);
    1: reg_write(port, REG_MAINT_ADDR, rng.next());
    2: reg_write(port, REG_MAINT_COUNT, 32'(rng.range(0, 300)));
    3: begin
      logic [31:0] value;
      value = rng.next();
      store(port, REG_BASE + 32'(REG_ATTR0 + 12'h10), {value, value}, random_be());
      store(port, REG_BASE + 32'(REG_ATTR0 + 12'h8), {rng.next(), rng.next()}, random_be());
    end
    4: begin
      int index;
      logic [31:0] first;
      index = rng.range(1, MPU_REGIONS - 1);
      case (rng.range(0, 2))
        0: first = RAM_BASE;
        1: first = {CACHED_REGION, 24'b0};
        default: first = {UNCACHED_REGION, 24'b0};
      endcase
      first += 32'(rng.range(0, 3) * 32'h1000);
      store(port, REG_BASE + 32'(REG_REGION0 + 12'(8 * index)),
            {first + 32'(rng.range(0, 2) * 32'h1000), first[31:12], 9'b0, rng.chance(70), rng.chance(70),
             rng.chance(60)}, random_be());
    end
    5: clear_faults(port);
    6: store(port, REG_BASE + 32'(8 * rng.range(16, 511)), rng.next64(), random_be());
    default: store(port, REG_BASE + 32'(REG_FAULT_ADDR), rng.next64(), random_be());
  endcase
endtask

// Both ports read and write registers among their other accesses
task automatic test_register_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  set_region(PORT_A, 0, REG_BASE, REG_BASE, 1'b1, 1'b1, 1'b1);
  drain();
  mix = default_mix();
  mix.register_weight = 10;
  mix.above_weight = 3;
  mix.tags = 3;
  mix.lines = 6;
  for (int round = 0; round < 8; round++) begin
    random_rates();
    $display("[%s] round %0d: rates %0d%% and %0d%%", test_name, round, u_port_a.rate_percent,
             u_port_b.rate_percent);
    for (int index = 0; index < 600; index++) begin
      if (rng.chance(12)) random_register_write();
      else random_access(mix);
    end
  end

  // Put back open protection and the test's regions before the last flush
  wait_ports();
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h6);
  for (int index = 1; index < MPU_REGIONS; index++)
    set_region(PORT_A, index, '0, '0, 1'b0, 1'b0, 1'b0);
  flush_and_drain();
endtask

// No region covers the register page, so the default decides for it and can lock it until reset
task automatic test_mpu_open_random();
  mix_t mix;
  logic [31:0] pages[3];
  mix = default_mix();
  mix.above_weight = 4;
  mix.register_weight = 6;
  mix.tags = 3;
  mix.lines = 6;
  pages[0] = RAM_BASE;
  pages[1] = {CACHED_REGION, 24'b0};
  pages[2] = {UNCACHED_REGION, 24'b0};
  for (int round = 0; round < 10; round++) begin
    // Set up after reset or after the last round
    wait_ports();
    set_attr(PORT_A, CACHED_REGION, 1'b1);
    set_size(PORT_A, SIZE_8K);
    for (int index = 0; index < MPU_REGIONS; index++) begin
      logic [31:0] first;
      first = pages[rng.range(0, 2)] + 32'(rng.range(0, 5) * 32'h1000);
      set_region(PORT_A, index, first, first + 32'(rng.range(0, 3) * 32'h1000), rng.chance(70),
                 rng.chance(60), rng.chance(60));
    end
    reg_write(PORT_A, REG_MPU_DEFAULT, {29'b0, rng.chance(75), rng.chance(70), 1'b0});
    random_rates();
    $display("[%s] round %0d: regions drawn", test_name, round);
    for (int index = 0; index < 500; index++) begin
      if (rng.chance(3))
        store(rng.range(0, 1), REG_BASE + 32'(REG_MPU_DEFAULT & ~12'h7),
              {29'b0, rng.chance(85), rng.chance(70), 1'b0, 32'b0}, 8'hF0);
      else random_access(mix);
    end
    drain();

    // Registers locked: only reset opens them again
    if (!model.mpu_default[PERM_WRITE_BIT]) begin
      $display("[%s] round %0d: register page locked, reset", test_name, round);
      reset_dut(2);
    end else begin
      read_faults(rng.range(0, 1));
      clear_faults(rng.range(0, 1));
      read_faults(rng.range(0, 1));
      drain();
    end
  end
  wait_ports();
  if (!model.mpu_default[PERM_WRITE_BIT]) reset_dut(2);
  reg_write(PORT_A, REG_MPU_DEFAULT, 32'h6);
  for (int index = 0; index < MPU_REGIONS; index++)
    set_region(PORT_A, index, '0, '0, 1'b0, 1'b0, 1'b0);
  flush_and_drain();
endtask

// Error rates change while requests are in flight
task automatic test_error_rates_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_8K);
  drain();
  mix = default_mix();
  mix.register_weight = 4;
  mix.tags = 4;
  mix.lines = 6;
  for (int round = 0; round < 6; round++) begin
    random_rates();
    set_memory(rng.range(30, 100), rng.range(1, 10), rng.range(0, 3));
    for (int step = 0; step < 4; step++) begin
      int read_percent;
      int write_percent;
      read_percent = rng.chance(30) ? 0 : rng.range(1, 30);
      write_percent = rng.chance(30) ? 0 : rng.range(1, 30);
      $display("[%s] round %0d: errors %0d%% on reads, %0d%% on writes", test_name, round,
               read_percent, write_percent);
      change_errors(read_percent, write_percent);
      random_traffic(150, mix);
    end

    // Settle, then read and clear the record from either port
    drain();
    read_faults(rng.range(0, 1));
    clear_faults(rng.range(0, 1));
    read_faults(rng.range(0, 1));
    drain();
  end
  change_errors(0, 0);
  flush_and_drain();
endtask

// Size changes from either port while both keep going
task automatic test_size_random();
  mix_t mix;
  set_attr(PORT_A, CACHED_REGION, 1'b1);
  set_size(PORT_A, SIZE_4K);
  drain();
  mix = default_mix();
  mix.register_weight = 3;
  mix.above_weight = 4;
  mix.sram_dwords = RAM_BYTES / 8;
  mix.tags = 4;
  mix.lines = 8;
  for (int round = 0; round < 12; round++) begin
    logic [2:0] code;
    random_rates();
    random_traffic(rng.range(50, 250), mix);
    code = 3'(rng.range(0, 7));
    $display("[%s] round %0d: size code %0d under traffic", test_name, round, code);
    store(rng.range(0, 1), REG_BASE + 32'(REG_SIZE), {32'h6, 29'b0, code}, rng.chance(50) ? 8'h01 : 8'hFF);
    random_traffic(rng.range(20, 120), mix);
  end

  // Sparse accesses for the load return check
  set_port_rates(8, 8);
  $display("[%s] sparse accesses", test_name);
  random_traffic(300, mix);
  flush_and_drain();
endtask
