// L1 data memory tags and line state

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

  localparam int unsigned AGE_BITS = SEQ_BITS + 1;
  localparam int unsigned LINE_UPDATES = 3;
  localparam int unsigned TOUCHES = 2 * LINE_UPDATES;

  // Age order: grant sequence, then port A before port B
  function automatic logic older(logic [AGE_BITS-1:0] first, logic [AGE_BITS-1:0] second);
    logic [SEQ_BITS-1:0] distance;
    distance = second[AGE_BITS-1:1] - first[AGE_BITS-1:1];
    if (distance == '0) return !first[0] && second[0];
    return !distance[SEQ_BITS-1];
  endfunction

  logic [WAYS-1:0] write_way;
  logic [WAYS-1:0] en_a;
  logic [WAYS-1:0] en_b;
  set_t [WAYS-1:0] set_a;
  set_t [WAYS-1:0] set_b;
  tag_t [WAYS-1:0] tag_a;
  tag_t [WAYS-1:0] tag_b;

  logic [MAX_SETS-1:0][WAYS-1:0] valid;
  logic [MAX_SETS-1:0][WAYS-1:0] dirty;
  logic [MAX_SETS-1:0] lru;
  logic [MAX_SETS-1:0][WAYS-1:0] valid_next;
  logic [MAX_SETS-1:0][WAYS-1:0] dirty_next;
  logic [MAX_SETS-1:0] lru_next;

  // LRU touches of both ports, port A's first
  logic [TOUCHES-1:0] touch;
  set_t [TOUCHES-1:0] touch_set;
  logic [TOUCHES-1:0] touch_way;
  logic [TOUCHES-1:0][AGE_BITS-1:0] touch_age;
  logic [TOUCHES-1:0] touch_last;

  // Address the tag copies, a fill writing its way in both
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      write_way[w] = seq.write && seq.write_way == w[0];
      en_a[w] = write_way[w] || seq.read || port_a.read;
      en_b[w] = write_way[w] || port_b.read;
      if (write_way[w]) begin
        set_a[w] = seq.write_set;
        set_b[w] = seq.write_set;
      end else begin
        set_a[w] = seq.read ? seq.read_set : port_a.read_set;
        set_b[w] = port_b.read_set;
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    fdsp_ram_sp #(
        .DEPTH(MAX_SETS),
        .WIDTH(TAG_BITS),
        .LANES(1)
    ) u_tag_a (
        .clk(clk),
        .en(en_a[w]),
        .we(write_way[w]),
        .addr(set_a[w]),
        .lanes(1'b1),
        .wdata(seq.write_tag),
        .rdata(tag_a[w])
    );

    fdsp_ram_sp #(
        .DEPTH(MAX_SETS),
        .WIDTH(TAG_BITS),
        .LANES(1)
    ) u_tag_b (
        .clk(clk),
        .en(en_b[w]),
        .we(write_way[w]),
        .addr(set_b[w]),
        .lanes(1'b1),
        .wdata(seq.write_tag),
        .rdata(tag_b[w])
    );
  end

  assign port_a.read_tag = tag_a;
  assign port_b.read_tag = tag_b;
  assign seq.read_tag = tag_a;

  // Look up line state
  assign port_a.state_valid = valid[port_a.state_set];
  assign port_b.state_valid = valid[port_b.state_set];
  assign seq.state_valid = valid[seq.state_set];
  assign seq.state_dirty = dirty[seq.state_set];
  assign seq.state_lru = lru[seq.state_set];

  // Keep only the youngest touch of each set
  always_comb begin
    for (int u = 0; u < LINE_UPDATES; u++) begin
      touch[u] = port_a.touch[u];
      touch_set[u] = port_a.touch_set[u];
      touch_way[u] = port_a.touch_way[u];
      touch_age[u] = port_a.touch_age[u];
      touch[LINE_UPDATES+u] = port_b.touch[u];
      touch_set[LINE_UPDATES+u] = port_b.touch_set[u];
      touch_way[LINE_UPDATES+u] = port_b.touch_way[u];
      touch_age[LINE_UPDATES+u] = port_b.touch_age[u];
    end

    for (int i = 0; i < TOUCHES; i++) begin
      touch_last[i] = touch[i];
      for (int j = 0; j < TOUCHES; j++) begin
        if (j != i && touch[j] && touch_set[j] == touch_set[i] &&
            older(touch_age[i], touch_age[j])) begin
          touch_last[i] = 1'b0;
        end
      end
    end
  end

  // Apply store hits and touches, then the sequencer's updates
  always_comb begin
    valid_next = valid;
    dirty_next = dirty;
    lru_next   = lru;

    for (int u = 0; u < LINE_UPDATES; u++) begin
      if (port_a.dirty[u]) dirty_next[port_a.dirty_set[u]][port_a.dirty_way[u]] = 1'b1;
      if (port_b.dirty[u]) dirty_next[port_b.dirty_set[u]][port_b.dirty_way[u]] = 1'b1;
    end

    for (int i = 0; i < TOUCHES; i++) begin
      if (touch_last[i]) lru_next[touch_set[i]] = !touch_way[i];
    end

    if (seq.update) begin
      valid_next[seq.update_set][seq.update_way] = seq.update_valid;
      dirty_next[seq.update_set][seq.update_way] = seq.update_dirty;
    end

    if (seq.lru_touch) lru_next[seq.lru_set] = !seq.lru_way;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || seq.invalidate_all) begin
      valid <= '0;
      dirty <= '0;
      lru   <= '0;
    end else begin
      valid <= valid_next;
      dirty <= dirty_next;
      lru   <= lru_next;
    end
  end

endmodule
