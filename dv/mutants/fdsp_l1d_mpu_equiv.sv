// Protection check with flat ports

module fdsp_l1d_mpu_equiv
  import fdsp_l1d_pkg::*;
(
    input region_t [MPU_REGIONS-1:0] regions,
    input logic default_read,
    input logic default_write,
    input logic [31:12] page,
    input logic store,
    output logic allow,
    output logic [3:0] region
);

  fdsp_l1d_cfg_if cfg ();
  fdsp_l1d_mpu_if check ();

  fdsp_l1d_mpu u_mpu (
      .cfg  (cfg.user),
      .check(check.mpu)
  );

  // Configuration
  assign cfg.regions = regions;
  assign cfg.default_read = default_read;
  assign cfg.default_write = default_write;
  assign cfg.size_code = '0;
  assign cfg.attr = '0;
  assign cfg.maint_addr = '0;
  assign cfg.maint_count = '0;
  assign cfg.size_write = 1'b0;
  assign cfg.size_write_code = '0;

  // Access
  assign check.page = page;
  assign check.store = store;
  assign allow = check.allow;
  assign region = check.region;

endmodule
