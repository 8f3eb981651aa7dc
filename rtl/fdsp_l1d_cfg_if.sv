// Controller configuration from the register block

interface fdsp_l1d_cfg_if;
  import fdsp_l1d_pkg::*;

  logic [2:0] size_code;
  logic [ATTR_REGIONS-1:0] attr;
  region_t [MPU_REGIONS-1:0] regions;
  logic default_read;
  logic default_write;
  logic [31:0] maint_addr;
  logic [MAINT_COUNT_BITS-1:0] maint_count;

  // Size switch at the end of a size change
  logic size_write;
  logic [2:0] size_write_code;

  modport regs(
      output size_code,
      output attr,
      output regions,
      output default_read,
      output default_write,
      output maint_addr,
      output maint_count,
      input size_write,
      input size_write_code
  );

  modport user(
      input size_code,
      input attr,
      input regions,
      input default_read,
      input default_write,
      input maint_addr,
      input maint_count
  );

  modport maint(
      input size_code,
      input maint_addr,
      input maint_count,
      output size_write,
      output size_write_code
  );
endinterface
