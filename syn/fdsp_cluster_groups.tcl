# fdsp_cluster timing report groups

# Each entry is a name, then the start and the end of its paths as a kind and a list of patterns.
# Kinds: registers (every register), cells, ports, outputs. Cells are named by their path in the
# design, with modules parted by / and generate blocks by a dot, and * does not cross a /.
# Every pattern must match, so that a renamed register cannot drop a stage from the report.
set timing_groups {
  {fetch_PG_PX registers {} cells {u_fetch/* u_expand/*}}
  {DP registers {} cells {u_dispatch/*}}
  {DC registers {} cells {u_route/g_side*.g_opnd* u_route/g_side*.g_pred* u_pipe_ctrl/issue.e1_pkt* g_decode*.u_decode/e1_dec* u_l?/u_lanes/dec* u_s?/u_lanes/dec*}}
  {E1_integer registers {} cells {u_l?/res_* u_s?/res_* u_s?/move* u_d?/result_* u_route/e2_long*}}
  {E1_address registers {} cells {u_lsq_a/e2* u_lsq_b/e2*}}
  {E1_M_steer registers {} cells {u_m?/tile_* u_m?/e2_* u_m?/u_fp/e2_*}}
  {E2_M_tile cells {u_m?/tile_*} cells {u_m?/product*}}
  {E3_E4_M registers {} cells {u_route/g_side*.g_acc_word* u_m?/narrow* u_m?/wide* u_m?/res_*}}
  {binary32_M registers {} cells {u_m?/u_fp/e3_* u_m?/u_fp/e4_*}}
  {binary32_LS registers {} cells {u_??_fp/* u_??_fp/*/*}}
  {E2_E5_load registers {} cells {u_lsq_?/e3* u_lsq_?/e4* u_lsq_?/e5* u_lsq_?/result_* u_lsq_?/rq_*}}
  {writeback registers {} cells {u_regfile_a/* u_regfile_b/*}}
  {pipe_ctrl registers {} cells {u_pipe_ctrl/*}}
  {stall_tree ports {l1d_stall da_gnt db_gnt} registers {}}
  {reset ports {rst_n} registers {}}
  {inputs ports {pf_req_ready pf_rsp_valid pf_rsp_data* da_rvalid da_rdata* db_rvalid db_rdata* irq* nmi} registers {}}
  {outputs registers {} outputs {}}
}
