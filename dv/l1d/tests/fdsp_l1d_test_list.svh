// Controller tests

`include "fdsp_l1d_test_smoke.svh"
`include "fdsp_l1d_test_random.svh"

// Run the test named by +TEST
task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "sram_random": test_sram_random();
    "cache_random": test_cache_random();
    "attr_random": test_attr_random();
    "mpu_random": test_mpu_random();
    "slow_memory": test_slow_memory();
    "errors_random": test_errors_random();
    "maint_random": test_maint_random();
    "reset_random": test_reset_random();
    default: begin
      $error("%s: no test of that name", name);
      errors++;
    end
  endcase
endtask
