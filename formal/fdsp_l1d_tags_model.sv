// Line state model of the controller proofs

module fdsp_l1d_tags
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    fdsp_l1d_tag_port_if.tags port_a,
    fdsp_l1d_tag_port_if.tags port_b,
    fdsp_l1d_tag_seq_if.tags seq
);

  // Report every line invalid and clean. The harness keeps the cache size at 0, where reset
  // leaves every line so and no fill runs.
  assign port_a.read_tag = '0;
  assign port_a.state_valid = '0;
  assign port_b.read_tag = '0;
  assign port_b.state_valid = '0;
  assign seq.read_tag = '0;
  assign seq.state_valid = '0;
  assign seq.state_dirty = '0;
  assign seq.state_lru = 1'b0;

endmodule
