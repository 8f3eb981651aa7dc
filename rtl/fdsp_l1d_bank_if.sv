// Per-bank access of the data ports

interface fdsp_l1d_bank_if;
  import fdsp_l1d_pkg::*;

  logic [BANKS-1:0] en;
  logic [BANKS-1:0] we;
  row_t [BANKS-1:0] row;
  logic [BANKS-1:0][7:0] lanes;
  logic [BANKS-1:0][63:0] wdata;
  logic [BANKS-1:0][63:0] rdata;

  modport arb(output en, output we, output row, output lanes, output wdata);

  modport banks(input en, input we, input row, input lanes, input wdata, output rdata);

  modport port(input rdata);
endinterface
