// Blocking operations, posted stores and returned load data between the ports and the miss unit

interface fdsp_l1d_seq_if;
  import fdsp_l1d_pkg::*;

  // Blocking operation, one at a time in grant order
  logic start;
  blk_kind_e kind;
  logic port;
  logic [31:3] addr;
  logic [7:0] be;
  logic [63:0] wdata;
  logic done;

  // Posted stores from M1, port A's first
  logic [PORTS-1:0] post_valid;
  logic [PORTS-1:0][31:3] post_addr;
  logic [PORTS-1:0][7:0] post_be;
  logic [PORTS-1:0][63:0] post_wdata;
  logic [2:0] wbuf_free;

  // Load data of a blocking load
  logic ret_valid;
  logic ret_port;
  logic [63:0] ret_data;

  modport ports(
      output start,
      output kind,
      output port,
      output addr,
      output be,
      output wdata,
      input done,
      output post_valid,
      output post_addr,
      output post_be,
      output post_wdata,
      input wbuf_free,
      input ret_valid,
      input ret_port,
      input ret_data
  );

  modport miss(
      input start,
      input kind,
      input port,
      input addr,
      input be,
      input wdata,
      output done,
      input post_valid,
      input post_addr,
      input post_be,
      input post_wdata,
      output wbuf_free,
      output ret_valid,
      output ret_port,
      output ret_data
  );
endinterface
