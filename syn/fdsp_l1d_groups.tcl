# fdsp_l1d timing report groups

# Each entry is a name, then the start and the end of its paths as a kind and a list of patterns.
# Kinds: registers (every register), cells, pins, ports, outputs. Cells are named by their path in
# the design, with modules parted by / and generate blocks by a dot, and * does not cross a /.
# Every pattern must match, so that a renamed register cannot drop a stage from the report.
# The RAM macros are no registers, so the paths that start at their read data have groups of
# their own.
set timing_groups {
  {C0_request ports {da_req da_we da_addr* da_be* da_wdata* db_req db_we db_addr* db_be* db_wdata*} pins {u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/ce_in u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/addr_in* u_tags/g_way*.u_tag_?/g_tag.u_macro/ce_in u_tags/g_way*.u_tag_?/g_tag.u_macro/addr_in*}}
  {C0_held registers {} pins {u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/ce_in u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/addr_in* u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/wd_in* u_tags/g_way*.u_tag_?/g_tag.u_macro/*_in*}}
  {M1_write_enable registers {} pins {u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/we_in}}
  {M1_tag_write_enable cells {u_tags/g_way*.u_tag_?/g_tag.u_macro} pins {u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/ce_in u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro/we_in}}
  {M1_tag_load_data cells {u_tags/g_way*.u_tag_?/g_tag.u_macro} cells {u_port_?/rdata*}}
  {M1_bank_load_data cells {u_data/g_bank*.u_ram/g_byte_lanes.g_lane*.u_macro} cells {u_port_?/rdata*}}
  {M1_load_data registers {} cells {u_port_?/rdata* u_port_?/rvalid*}}
  {M1_tag_state cells {u_tags/g_way*.u_tag_?/g_tag.u_macro} registers {}}
  {shared_memory ports {sm_req_ready sm_rsp_valid sm_rsp_data* sm_rsp_last sm_rsp_err} registers {}}
  {miss registers {} cells {u_miss/*}}
  {reset ports {rst_n} registers {}}
  {inputs ports {da_req da_we da_addr* da_be* da_wdata* db_req db_we db_addr* db_be* db_wdata*} registers {}}
  {outputs registers {} outputs {}}
}
