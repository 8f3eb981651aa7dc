// Single-port RAM with lane writes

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

  if (LANE_BITS * LANES != WIDTH) begin : g_bad_lanes
    $error("fdsp_ram_sp: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
  end

`ifdef FDSP_RAM_MACROS

  localparam int BYTE_DEPTH = 512;
  localparam int TAG_DEPTH = 256;
  localparam int TAG_MACRO_BITS = 32;

  if (DEPTH == BYTE_DEPTH && WIDTH == 64 && LANES == 8) begin : g_byte_lanes

    // Give every byte lane a macro of its own
    // A lane left out of a write keeps its chip enable low, so its read data holds.
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      fakeram_512x8 u_macro (
          .clk(clk),
          .ce_in(en && (!we || lanes[lane])),
          .we_in(we && lanes[lane]),
          .addr_in(addr),
          .wd_in(wdata[LANE_BITS*lane+:LANE_BITS]),
          .rd_out(rdata[LANE_BITS*lane+:LANE_BITS])
      );
    end

  end else if (DEPTH == TAG_DEPTH && WIDTH <= TAG_MACRO_BITS && LANES == 1) begin : g_tag

    logic [TAG_MACRO_BITS-1:0] macro_wdata;
    logic [TAG_MACRO_BITS-1:0] macro_rdata;
    logic unused_read_bits;

    // Tie the spare data bits to 0
    assign macro_wdata = TAG_MACRO_BITS'(wdata);
    assign rdata = macro_rdata[WIDTH-1:0];

    if (WIDTH < TAG_MACRO_BITS) begin : g_spare
      assign unused_read_bits = ^macro_rdata[TAG_MACRO_BITS-1:WIDTH];
    end else begin : g_no_spare
      assign unused_read_bits = 1'b0;
    end

    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(en && (!we || lanes[0])),
        .we_in(we && lanes[0]),
        .addr_in(addr),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );

  end else begin : g_no_macro
    $error("fdsp_ram_sp: no macro for DEPTH %0d, WIDTH %0d, LANES %0d", DEPTH, WIDTH, LANES);
  end

`else

  logic [WIDTH-1:0] memory[DEPTH];

  // Write the enabled lanes
  always_ff @(posedge clk) begin
    if (en && we) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes[lane]) begin
          memory[addr][LANE_BITS*lane+:LANE_BITS] <= wdata[LANE_BITS*lane+:LANE_BITS];
        end
      end
    end
  end

  // Read, holding the data until the next read
  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= memory[addr];
    end
  end

`endif

endmodule
