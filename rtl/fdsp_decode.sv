// Unit slot decode

module fdsp_decode
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_L1
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input uop_t uop,
    output dec_t dc_dec,
    output dec_t e1_dec
);

  localparam unit_e UNIT = unit_e'(SLOT[1:0]);

  dec_t fields;

  // Decode the unit's encodings
  if (UNIT == UNIT_M) begin : g_m
    assign fields = decode_m(uop.instr);
  end else if (UNIT == UNIT_D) begin : g_d
    assign fields = decode_d(uop.instr);
  end else begin : g_ls
    assign fields = decode_ls(uop.instr, UNIT == UNIT_S);
  end

  // Clear the enables of an empty slot
  always_comb begin
    dc_dec = fields;
    dc_dec.rd1.en = uop.valid && fields.rd1.en;
    dc_dec.rd2.en = uop.valid && fields.rd2.en;
    dc_dec.rd3.en = uop.valid && fields.rd3.en;
    dc_dec.wr.en = uop.valid && fields.wr.en;
    dc_dec.wr_base.en = uop.valid && fields.wr_base.en;
    dc_dec.src1_cst = uop.valid && fields.src1_cst;
    dc_dec.branch = uop.valid ? fields.branch : BRK_NONE;
    dc_dec.mvc_to = uop.valid && fields.mvc_to;
    dc_dec.mvc_from = uop.valid && fields.mvc_from;
    dc_dec.mem = uop.valid && fields.mem;
    dc_dec.store = uop.valid && fields.store;
    dc_dec.accumulates = uop.valid && fields.accumulates;
  end

  // Move into E1 beside the packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_dec <= '0;
    end else if (!stall) begin
      e1_dec <= kill ? '0 : dc_dec;
    end
  end

endmodule
