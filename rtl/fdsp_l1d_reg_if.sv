// Register access of one port in M1

interface fdsp_l1d_reg_if;
  logic valid;
  logic we;
  logic [11:3] offset;
  logic [7:0] be;
  logic [63:0] wdata;
  logic [63:0] rdata;

  modport port(
      output valid,
      output we,
      output offset,
      output be,
      output wdata,
      input rdata
  );

  modport regs(
      input valid,
      input we,
      input offset,
      input be,
      input wdata,
      output rdata
  );
endinterface
