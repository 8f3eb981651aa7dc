// Dispatch to pipeline control

interface fdsp_dpctl_if;
  import fdsp_pkg::*;

  // Dispatch status
  logic starved;
  logic built;

  // Dispatch control
  logic hold;
  logic flush;
  logic redirect;
  logic [31:0] redirect_addr;

  // Branch queue seen from DP
  logic tgt_due;
  logic req_valid;
  logic [31:0] req_addr;
  logic [2:0] req_left;

  modport dp(
      output starved,
      output built,
      input hold,
      input flush,
      input redirect,
      input redirect_addr,
      input tgt_due,
      input req_valid,
      input req_addr,
      input req_left
  );

  modport ctrl(
      input starved,
      input built,
      output hold,
      output flush,
      output redirect,
      output redirect_addr,
      output tgt_due,
      output req_valid,
      output req_addr,
      output req_left
  );
endinterface
