// Fault report into the fault record

interface fdsp_l1d_fault_if;
  import fdsp_l1d_pkg::*;

  logic valid;
  cause_e cause;
  logic port;
  logic store;
  logic [31:3] addr;
  logic [3:0] region;

  modport source(
      output valid,
      output cause,
      output port,
      output store,
      output addr,
      output region
  );

  modport record(
      input valid,
      input cause,
      input port,
      input store,
      input addr,
      input region
  );
endinterface
