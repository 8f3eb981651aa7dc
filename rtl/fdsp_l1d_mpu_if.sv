// Protection check of one port in M1

interface fdsp_l1d_mpu_if;
  logic [31:12] page;
  logic store;
  logic allow;
  logic [3:0] region;

  modport port(
      output page,
      output store,
      input allow,
      input region
  );

  modport mpu(
      input page,
      input store,
      output allow,
      output region
  );
endinterface
