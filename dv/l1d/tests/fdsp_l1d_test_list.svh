// Controller tests

`include "fdsp_l1d_test_smoke.svh"
`include "fdsp_l1d_test_random.svh"
`include "fdsp_l1d_test_directed_list.svh"
`include "fdsp_l1d_test_cover.svh"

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
    "register_random": test_register_random();
    "mpu_open_random": test_mpu_open_random();
    "error_rates_random": test_error_rates_random();
    "size_random": test_size_random();
    default: begin
      bit known;
      run_directed_test(name, known);
      if (!known) run_cover_test(name, known);
      if (!known) begin
        $error("%s: no test of that name", name);
        errors++;
      end
    end
  endcase
endtask
