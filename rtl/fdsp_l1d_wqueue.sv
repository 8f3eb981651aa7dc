// Ordered write queue and victim buffer

module fdsp_l1d_wqueue
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Posted stores, port A's first
    input logic [PORTS-1:0] post_valid,
    input logic [PORTS-1:0][31:3] post_addr,
    input logic [PORTS-1:0][7:0] post_be,
    input logic [PORTS-1:0][63:0] post_wdata,

    // Store that waited for a free entry
    input logic store_push,
    input logic store_port,
    input logic [31:3] store_addr,
    input logic [7:0] store_be,
    input logic [63:0] store_wdata,

    // Victim line, its banks read in the previous cycle
    input logic victim_push,
    input logic victim_hold,
    input logic victim_way,
    input logic victim_port,
    input logic [31:6] victim_line,
    input logic [BANKS-1:0][63:0] bank_rdata,
    input logic victim_release,

    // Oldest write beat
    output logic beat_valid,
    output logic beat_first,
    output logic beat_line,
    output logic beat_last,
    output logic beat_port,
    output logic [31:3] beat_addr,
    output logic [127:0] beat_wdata,
    output logic [15:0] beat_wstrb,
    input logic beat_take,

    output logic writes_ahead,
    output logic empty,
    output logic victim_free,
    output logic [2:0] dword_free
);

  localparam int unsigned DEPTH = WBUF_ENTRIES + 1;
  localparam int unsigned COUNT_BITS = 3;
  localparam int unsigned PUSH_SOURCES = 4;
  localparam int unsigned BEAT_BITS = 2;

  typedef struct packed {
    logic line;
    logic port;
    logic [31:3] addr;
    logic [7:0] be;
    logic [63:0] data;
  } entry_t;

  entry_t queue[DEPTH];
  entry_t queue_next[DEPTH];
  logic [COUNT_BITS-1:0] count;
  logic [COUNT_BITS-1:0] count_next;
  logic [COUNT_BITS-1:0] dword_count;
  logic [COUNT_BITS-1:0] dword_count_next;

  logic [PUSH_SOURCES-1:0] push_valid;
  entry_t push_entry[PUSH_SOURCES];
  logic pop;
  logic pop_dword;

  // Victim buffer and the line being sent
  logic [LINE_DWORDS-1:0][63:0] victim_data;
  logic victim_busy;
  logic victim_held;
  logic line_active;
  logic [BEAT_BITS-1:0] line_beat;
  logic line_port;
  logic [31:6] line_addr;

  entry_t head;
  logic head_blocked;

  // Collect pushes in age order
  assign push_valid = {victim_push, store_push, post_valid[PORT_B], post_valid[PORT_A]};

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      push_entry[port].line = 1'b0;
      push_entry[port].port = 1'(port);
      push_entry[port].addr = post_addr[port];
      push_entry[port].be   = post_be[port];
      push_entry[port].data = post_wdata[port];
    end

    push_entry[2].line = 1'b0;
    push_entry[2].port = store_port;
    push_entry[2].addr = store_addr;
    push_entry[2].be   = store_be;
    push_entry[2].data = store_wdata;

    push_entry[3].line = 1'b1;
    push_entry[3].port = victim_port;
    push_entry[3].addr = {victim_line, 3'b000};
    push_entry[3].be   = '1;
    push_entry[3].data = '0;
  end

  // Present the oldest beat
  assign head = queue[0];
  assign head_blocked = head.line && victim_held;

  always_comb begin
    beat_valid = 1'b0;
    beat_first = 1'b1;
    beat_line  = 1'b0;
    beat_last  = 1'b1;
    beat_port  = head.port;
    beat_addr  = head.addr;
    beat_wdata = '0;
    beat_wstrb = '0;

    if (line_active) begin
      beat_valid = 1'b1;
      beat_first = 1'b0;
      beat_line  = 1'b1;
      beat_last  = line_beat == BEAT_BITS'(LINE_BEATS - 1);
      beat_port  = line_port;
      beat_addr  = {line_addr, 3'b000};
      beat_wdata = {victim_data[{line_beat, 1'b1}], victim_data[{line_beat, 1'b0}]};
      beat_wstrb = '1;
    end else if (count != '0 && head.line) begin
      beat_valid = !victim_held;
      beat_line  = 1'b1;
      beat_last  = 1'b0;
      beat_wdata = {victim_data[1], victim_data[0]};
      beat_wstrb = '1;
    end else if (count != '0) begin
      beat_valid = 1'b1;
      if (head.addr[3]) begin
        beat_wdata = {head.data, 64'b0};
        beat_wstrb = {head.be, 8'b0};
      end else begin
        beat_wdata = {64'b0, head.data};
        beat_wstrb = {8'b0, head.be};
      end
    end
  end

  assign pop = beat_take && !line_active;
  assign pop_dword = pop && !head.line;

  // Shift out the head, then append in age order
  always_comb begin
    queue_next = queue;
    count_next = count;

    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        queue_next[i] = queue[i+1];
      end
      count_next = count - 1'b1;
    end

    for (int source = 0; source < PUSH_SOURCES; source++) begin
      if (push_valid[source]) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (COUNT_BITS'(i) == count_next) begin
            queue_next[i] = push_entry[source];
          end
        end
        count_next = count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  // Count entries and free doubleword entries
  assign dword_count_next = dword_count + COUNT_BITS'(post_valid[PORT_A]) +
      COUNT_BITS'(post_valid[PORT_B]) + COUNT_BITS'(store_push) - COUNT_BITS'(pop_dword);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      dword_count <= '0;
      dword_free <= 3'(WBUF_ENTRIES);
    end else begin
      count <= count_next;
      dword_count <= dword_count_next;
      dword_free <= 3'(WBUF_ENTRIES) - dword_count_next;
    end
  end

  // Capture the victim from its eight banks
  always_ff @(posedge clk) begin
    if (victim_push) begin
      for (int dword = 0; dword < LINE_DWORDS; dword++) begin
        victim_data[dword] <= bank_rdata[line_bank(victim_way, BANK_BITS'(dword))];
      end
    end
  end

  // Track the victim buffer and the line being sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_busy <= 1'b0;
      victim_held <= 1'b0;
      line_active <= 1'b0;
      line_beat   <= '0;
    end else begin
      if (victim_push) begin
        victim_busy <= 1'b1;
        victim_held <= victim_hold;
      end else if (victim_release) begin
        victim_held <= 1'b0;
      end

      if (pop && head.line) begin
        line_active <= 1'b1;
        line_beat   <= 2'd1;
      end else if (beat_take && line_active) begin
        line_beat <= line_beat + 1'b1;
        if (beat_last) begin
          line_active <= 1'b0;
          victim_busy <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop && head.line) begin
      line_port <= head.port;
      line_addr <= head.addr[31:6];
    end
  end

  // Report state to the sequencer
  assign writes_ahead = line_active || (count != '0 && !head_blocked);
  assign empty = count == '0 && !line_active;
  assign victim_free = !victim_busy && !victim_push;

endmodule
