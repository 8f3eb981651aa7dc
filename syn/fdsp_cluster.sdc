# fdsp_cluster timing constraints (ASAP7 units: ps)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Grants and the global stall come from flops in the memory
set fast_inputs [get_ports {da_gnt db_gnt l1d_stall}]
set_input_delay -clock clk -max [expr {0.25 * $clk_period}] $fast_inputs
set_input_delay -clock clk -min 0 $fast_inputs

# Other inputs
set data_inputs [get_ports {rst_n boot_addr* pf_req_ready pf_rsp_valid pf_rsp_data* \
  da_rvalid da_rdata* db_rvalid db_rdata* irq* nmi}]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 0 $data_inputs

# Outputs
set all_outs [all_outputs]
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $all_outs
set_output_delay -clock clk -min 0 $all_outs

# Data-port requests leave 70% of the period for the controller's decode to its RAMs
set data_requests [get_ports {da_req da_we da_addr* da_be* da_wdata* db_req db_we db_addr* db_be* db_wdata*}]
set_output_delay -clock clk -max [expr {0.70 * $clk_period}] $data_requests

# boot_addr is a static strap
set_false_path -from [get_ports boot_addr*]
