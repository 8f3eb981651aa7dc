// Whole-line bank access of the miss and maintenance units

interface fdsp_l1d_line_if;
  import fdsp_l1d_pkg::*;

  logic [BANKS-1:0] en;
  logic we;
  row_t row;
  logic [BANKS-1:0][63:0] wdata;
  logic [BANKS-1:0][63:0] rdata;

  modport sequencer(
      output en,
      output we,
      output row,
      output wdata,
      input rdata
  );

  modport banks(
      input en,
      input we,
      input row,
      input wdata,
      output rdata
  );
endinterface
