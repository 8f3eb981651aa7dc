// Simulation model of the 512 x 8 RAM macro

module fakeram_512x8 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [8:0] addr_in,
    input logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  localparam int DEPTH = 512;

  logic [7:0] memory[DEPTH];

  // Access the array at the rising edge
  // Read data changes only on a read, because the controller's RAM wrapper expects it to hold
  // through writes and idle cycles. An unknown enable spoils the read data and the addressed row.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown(we_in))) begin
      rd_out <= 'x;
      if (!$isunknown(addr_in)) begin
        memory[addr_in] <= 'x;
      end
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
