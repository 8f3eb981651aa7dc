# fdsp_l1d timing constraints (ASAP7 units: ps)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data-port requests come straight from the cluster's flops
set request_inputs [get_ports {da_req da_we da_addr* da_be* da_wdata* db_req db_we db_addr* db_be* db_wdata*}]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $request_inputs
set_input_delay -clock clk -min 0 $request_inputs

# Other inputs
set other_inputs [get_ports {rst_n sm_req_ready sm_rsp_valid sm_rsp_data* sm_rsp_last sm_rsp_err}]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $other_inputs
set_input_delay -clock clk -min 0 $other_inputs

# Grants and stall feed the cluster's stall tree
set control_outputs [get_ports {da_gnt db_gnt l1d_stall}]
set_output_delay -clock clk -max [expr {0.75 * $clk_period}] $control_outputs
set_output_delay -clock clk -min 0 $control_outputs

# Load data
set load_outputs [get_ports {da_rvalid da_rdata* db_rvalid db_rdata*}]
set_output_delay -clock clk -max [expr {0.70 * $clk_period}] $load_outputs
set_output_delay -clock clk -min 0 $load_outputs

# Shared-memory port and fault line
set other_outputs [get_ports {sm_req_valid sm_req_kind* sm_req_addr* sm_req_last sm_req_wdata* sm_req_wstrb* \
  sm_rsp_ready l1d_fault}]
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $other_outputs
set_output_delay -clock clk -min 0 $other_outputs
