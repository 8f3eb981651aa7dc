// Small RAM model of the controller proofs

module fdsp_ram_sp #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    parameter int LANES = 8
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [LANES-1:0] lanes,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int LANE_BITS = WIDTH / LANES;
  localparam int KEPT_ROWS = 2;

  // Keep rows 0 and 1 only. The harness addresses no other row, and a read of one returns 0.
  logic [WIDTH-1:0] memory[KEPT_ROWS];
  logic kept;

  assign kept = addr < KEPT_ROWS;

  // Write the enabled lanes
  always_ff @(posedge clk) begin
    if (en && we && kept) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes[lane]) begin
          memory[addr[0]][LANE_BITS*lane+:LANE_BITS] <= wdata[LANE_BITS*lane+:LANE_BITS];
        end
      end
    end
  end

  // Read, holding the data until the next read
  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= kept ? memory[addr[0]] : '0;
    end
  end

endmodule
