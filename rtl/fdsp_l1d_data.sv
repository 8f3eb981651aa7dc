// L1 data memory banks

module fdsp_l1d_data
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    fdsp_l1d_bank_if.banks bank,
    fdsp_l1d_line_if.banks line
);

  localparam int unsigned DWORD_BITS = 64;
  localparam int unsigned BYTE_LANES = 8;

  logic [BANKS-1:0] en;
  logic [BANKS-1:0] we;
  row_t [BANKS-1:0] row;
  logic [BANKS-1:0][BYTE_LANES-1:0] lanes;
  logic [BANKS-1:0][DWORD_BITS-1:0] wdata;
  logic [BANKS-1:0][DWORD_BITS-1:0] rdata;

  // Give the banks to the sequencer's whole-line access while it owns them
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (line.en[b]) begin
        en[b] = 1'b1;
        we[b] = line.we;
        row[b] = line.row;
        lanes[b] = '1;
        wdata[b] = line.wdata[b];
      end else begin
        en[b] = bank.en[b];
        we[b] = bank.we[b];
        row[b] = bank.row[b];
        lanes[b] = bank.lanes[b];
        wdata[b] = bank.wdata[b];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    fdsp_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(DWORD_BITS),
        .LANES(BYTE_LANES)
    ) u_ram (
        .clk(clk),
        .en(en[b]),
        .we(we[b]),
        .addr(row[b]),
        .lanes(lanes[b]),
        .wdata(wdata[b]),
        .rdata(rdata[b])
    );
  end

  assign bank.rdata = rdata;
  assign line.rdata = rdata;

endmodule
