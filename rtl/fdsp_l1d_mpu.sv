// Protection check

module fdsp_l1d_mpu
  import fdsp_l1d_pkg::*;
(
    fdsp_l1d_cfg_if.user cfg,
    fdsp_l1d_mpu_if.mpu  check
);

  logic [MPU_REGIONS-1:0] match;
  logic [MPU_REGIONS-1:0] read_allowed;
  logic [MPU_REGIONS-1:0] write_allowed;
  logic hit;
  logic hit_read;
  logic hit_write;
  logic [3:0] hit_region;

  // Compare the page with every region at once
  always_comb begin
    for (int n = 0; n < MPU_REGIONS; n++) begin
      match[n] = cfg.regions[n].enable && check.page >= cfg.regions[n].first &&
          check.page <= cfg.regions[n].last;
      read_allowed[n] = cfg.regions[n].read;
      write_allowed[n] = cfg.regions[n].write;
    end
  end

  // Pick the lowest-numbered matching region
  always_comb begin
    hit = 1'b0;
    hit_read = 1'b0;
    hit_write = 1'b0;
    hit_region = REGION_DEFAULT;
    for (int n = MPU_REGIONS - 1; n >= 0; n--) begin
      if (match[n]) begin
        hit = 1'b1;
        hit_read = read_allowed[n];
        hit_write = write_allowed[n];
        hit_region = 4'(n);
      end
    end
  end

  // Fall back on the default permission
  always_comb begin
    if (hit) begin
      check.allow = check.store ? hit_write : hit_read;
    end else begin
      check.allow = check.store ? cfg.default_write : cfg.default_read;
    end
    check.region = hit_region;
  end

endmodule
