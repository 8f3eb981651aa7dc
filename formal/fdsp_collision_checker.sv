// Write collision checker for one register

module fdsp_collision_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input packet_t dc_pkt,
    input packet_t e1_pkt,
    input dec_t [PACKET_UNITS-1:0] dc_dec,
    input dec_t [PACKET_UNITS-1:0] e1_dec,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic watch_side,
    input logic [4:0] watch_num
);

  localparam int unsigned NUM_WRITES = 2 * PACKET_UNITS;
  localparam int unsigned FAR = TRACK_DEPTH - 1;

  // Bit d: a committed write lands on the watched register d issue cycles from now
  logic [FAR:1] pending;
  logic [FAR:1] pending_next;
  logic [NUM_WRITES-1:0] e1_hits;
  logic [NUM_WRITES-1:0] dc_hits;
  logic [NUM_WRITES-1:0][2:0] e1_lat;
  logic [NUM_WRITES-1:0][2:0] dc_lat;
  logic [FAR+1:1] landing;
  logic commits;

  // DC writes that would land on a pending write, or on another write of their packet
  logic [NUM_WRITES-1:0] behind_pending;
  logic [NUM_WRITES-1:0] behind_pending_q;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] same_cycle;
  logic [NUM_WRITES-1:0][NUM_WRITES-1:0] same_cycle_q;
  logic double_landing;
  logic two_branches;
  logic two_control_writes;

  function automatic logic covers(input wr_spec_t spec, input logic side, input logic watched_side,
                                  input logic [4:0] watched);
    if (!spec.en || side != watched_side) return 1'b0;
    case (spec.width)
      W64: return spec.reg_num[4:1] == watched[4:1];
      W128: return spec.reg_num[4:2] == watched[4:2];
      default: return spec.reg_num == watched;
    endcase
  endfunction

  // Find the writes of both packets that land on the watched register
  always_comb begin
    for (int a = 0; a < NUM_WRITES; a++) begin
      wr_spec_t e1_spec;
      wr_spec_t dc_spec;
      int unsigned s;
      s = a / 2;
      e1_spec = a[0] ? e1_dec[s].wr_base : e1_dec[s].wr;
      dc_spec = a[0] ? dc_dec[s].wr_base : dc_dec[s].wr;
      e1_hits[a] = e1_pkt.valid && e1_pkt.uop[s].valid && e1_pred[s] &&
          covers(e1_spec, s >= PACKET_UNITS / 2, watch_side, watch_num);
      dc_hits[a] = dc_pkt.valid && dc_pkt.uop[s].valid &&
          covers(dc_spec, s >= PACKET_UNITS / 2, watch_side, watch_num);
      e1_lat[a] = e1_spec.lat;
      dc_lat[a] = dc_spec.lat;
    end
  end

  // Age the landings and add those of the packet that commits
  assign commits = !stall && e1_pkt.valid && !kill;

  always_comb begin
    landing = '0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      for (int d = 1; d <= FAR + 1; d++) begin
        if (e1_hits[a] && e1_lat[a] == 3'(d)) landing[d] = 1'b1;
      end
    end
    for (int d = 1; d <= FAR; d++) begin
      pending_next[d] = (d < FAR && pending[d+1]) || (commits && landing[d+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (!stall) begin
      pending <= pending_next;
    end
  end

  // Check the DC packet against the landings it will meet when it issues
  always_comb begin
    same_cycle = '0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      behind_pending[a] = 1'b0;
      for (int d = 1; d <= FAR; d++) begin
        if (dc_hits[a] && dc_lat[a] == 3'(d) && pending_next[d]) behind_pending[a] = 1'b1;
      end
      for (int b = a + 1; b < NUM_WRITES; b++) begin
        same_cycle[a][b] = dc_hits[a] && dc_hits[b] && dc_lat[a] == dc_lat[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_pending_q <= '0;
      same_cycle_q <= '0;
    end else if (!stall) begin
      behind_pending_q <= kill ? '0 : behind_pending;
      same_cycle_q <= kill ? '0 : same_cycle;
    end
  end

  // Apply the E1 predicates
  always_comb begin
    double_landing = 1'b0;
    for (int a = 0; a < NUM_WRITES; a++) begin
      if (e1_pred[a/2] && behind_pending_q[a]) double_landing = 1'b1;
      for (int b = a + 1; b < NUM_WRITES; b++) begin
        if (e1_pred[a/2] && e1_pred[b/2] && same_cycle_q[a][b]) double_landing = 1'b1;
      end
    end
  end

  // Two taken branches, or two MVC writes of one control register, in one packet
  assign two_branches = e1_pkt.valid && e1_pkt.uop[SLOT_S1].valid && e1_pkt.uop[SLOT_S2].valid &&
      e1_pred[SLOT_S1] && e1_pred[SLOT_S2] && e1_dec[SLOT_S1].branch != BRK_NONE &&
      e1_dec[SLOT_S2].branch != BRK_NONE;
  assign two_control_writes = e1_pkt.valid && e1_pkt.uop[SLOT_S1].valid &&
      e1_pkt.uop[SLOT_S2].valid && e1_pred[SLOT_S1] && e1_pred[SLOT_S2] &&
      e1_dec[SLOT_S1].mvc_to && e1_dec[SLOT_S2].mvc_to &&
      e1_dec[SLOT_S1].ctl_num == e1_dec[SLOT_S2].ctl_num;

`ifdef FORMAL
  double_landing_flagged :
  assert property (@(posedge clk) !rst_n || !double_landing || kill);

  program_counter_collision_flagged :
  assert property (@(posedge clk) !rst_n || !two_branches || kill);

  control_register_collision_flagged :
  assert property (@(posedge clk) !rst_n || !two_control_writes || kill);
`else
  double_landing_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) double_landing |-> kill);

  program_counter_collision_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) two_branches |-> kill);

  control_register_collision_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) two_control_writes |-> kill);
`endif

endmodule
