// Smoke test

task automatic test_smoke();
  $display("[%s] SRAM stores and loads on both ports", test_name);
  for (int index = 0; index < 64; index++) store(index % 2, sram_addr(index), rng.next64());
  for (int index = 0; index < 64; index++) load((index + 1) % 2, sram_addr(index));
  drain();

  $display("[%s] byte stores and back-to-back loads of one bank", test_name);
  for (int index = 0; index < 32; index++)
    store(index % 2, sram_addr(8 * (index % 4) + 3), rng.next64(), 8'h01 << (index % 8));
  for (int index = 0; index < 8; index++) begin
    load(PORT_A, sram_addr(8 * index + 3));
    load(PORT_B, sram_addr(8 * index + 3));
  end
  drain();

  $display("[%s] register reset values", test_name);
  for (int offset = 0; offset < 'h80; offset += 8) begin
    load(PORT_A, REG_BASE + offset);
  end
  drain();

  $display("[%s] external stores and loads with no cache", test_name);
  for (int index = 0; index < 8; index++) begin
    store(index % 2, external_addr(UNCACHED_REGION, 0, index, index), rng.next64());
    load((index + 1) % 2, external_addr(UNCACHED_REGION, 0, index, index));
    load(index % 2, external_addr(CACHED_REGION, 1, index, 7 - index));
  end
  drain();
endtask
