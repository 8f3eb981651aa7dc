// Controller order and completion checker

module fdsp_l1d_order_checker
  import fdsp_l1d_pkg::*;
#(
    parameter bit MARKED = 1'b0,
    parameter bit ONCE = 1'b0,
    parameter bit LATCH_WATCH = 1'b1,
    parameter int unsigned BOUND = 7,
    parameter bit CHECK_USERS = 1'b1,
    parameter bit CHECK_ONCE = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_RESPONSE = 1'b1,
    parameter bit CHECK_AGE = 1'b1,
    parameter bit CHECK_BOUND = 1'b1,
    parameter bit COVER = 1'b0,
    parameter bit COVER_EXTERNAL = 1'b0,
    parameter int unsigned CLAIMANTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Choice of the tracked access and the watched doubleword
    input logic track,
    input logic track_port,
    input logic [31:3] watch_addr,
    output logic [PORTS-1:0] pick,

    // Data ports, A in index 0
    input logic [PORTS-1:0] req,
    input logic [PORTS-1:0] gnt,
    input logic [PORTS-1:0] we,
    input logic [PORTS-1:0][31:3] addr,
    input logic [PORTS-1:0][7:0] be,
    input logic [PORTS-1:0][63:0] wdata,
    input logic [PORTS-1:0] rvalid,
    input logic [PORTS-1:0][63:0] rdata,
    input logic stall,

    // Bank users
    input logic [CLAIMANTS-1:0][BANKS-1:0] win,
    input logic [BANKS-1:0] line_en,
    input logic [BANKS-1:0] port_en,

    // Store effects
    input logic [BANKS-1:0] bank_write,
    input logic [BANKS-1:0][7:0] bank_lanes,
    input logic [BANKS-1:0][63:0] bank_wdata,
    input logic [PORTS-1:0] post_valid,
    input logic [PORTS-1:0][31:3] post_addr,
    input logic [PORTS-1:0][7:0] post_be,
    input logic [PORTS-1:0][63:0] post_wdata,
    input logic push_valid,
    input logic [31:3] push_addr,
    input logic [7:0] push_be,
    input logic [63:0] push_wdata,
    input logic [PORTS-1:0] reg_write,
    input logic [PORTS-1:0][63:0] reg_wdata,
    input logic [PORTS-1:0] fault_store,
    input logic [PORTS-1:0][63:0] fault_wdata,
    input logic [PORTS-1:0] fault_load,
    input logic [PORTS-1:0][31:3] fault_addr
);

  localparam int unsigned AGE_LIMIT = 8;
  localparam int unsigned COUNT_BITS = 5;
  localparam int unsigned EFFECT_BITS = 5;
  localparam int unsigned CYCLE_BITS = 6;
  localparam int unsigned MARK_BIT = 63;

  logic [PORTS-1:0] transfer;
  logic [PORTS-1:0][COUNT_BITS-1:0] loads_out;
  logic [COUNT_BITS-1:0] stores_out;
  logic [EFFECT_BITS-1:0] effects;
  logic grant_cycle;

  // Watched doubleword in grant order
  logic [31:3] watch;
  logic watch_valid;
  logic [63:0] reference;
  logic [7:0] known;
  logic [PORTS-1:0][7:0] watch_store;
  logic watch_reset;
  logic watch_fault;
  logic tracked_load_fault;

  // Tracked access
  logic busy;
  logic spent;
  logic tracked_port;
  logic tracked_store;
  logic tracked_watched;
  logic tracked_external;
  logic [31:3] tracked_addr;
  logic [7:0] tracked_be;
  logic [63:0] tracked_wdata;
  logic [COUNT_BITS-1:0] loads_ahead;
  logic [63:0] expected;
  logic [7:0] expected_bytes;
  logic [3:0] grants_seen;
  logic [CYCLE_BITS-1:0] cycles_waited;
  logic [EFFECT_BITS-1:0] hits;
  logic load_done;
  logic store_done;
  logic done;
  logic [63:0] byte_mask;
  logic data_ok;
  logic [BANKS-1:0] shared;

  function automatic logic [63:0] expand(logic [7:0] bytes);
    logic [63:0] bits;
    for (int i = 0; i < 8; i++) bits[8*i+:8] = {8{bytes[i]}};
    return bits;
  endfunction

  // Find banks won by two claimants
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      shared[b] = 1'b0;
      for (int i = 0; i < CLAIMANTS; i++) begin
        for (int j = i + 1; j < CLAIMANTS; j++) begin
          if (win[i][b] && win[j][b]) shared[b] = 1'b1;
        end
      end
    end
  end

  // Count grants, loads waiting for data and stores waiting for their effect
  assign transfer = req & gnt;
  assign grant_cycle = |transfer;

  always_comb begin
    effects = '0;
    for (int b = 0; b < BANKS; b++) effects += EFFECT_BITS'(bank_write[b]);
    for (int p = 0; p < PORTS; p++) begin
      effects += EFFECT_BITS'(post_valid[p]) + EFFECT_BITS'(reg_write[p]) +
          EFFECT_BITS'(fault_store[p]);
    end
    effects += EFFECT_BITS'(push_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_out  <= '0;
      stores_out <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        loads_out[p] <= loads_out[p] + COUNT_BITS'(transfer[p] && !we[p]) -
            COUNT_BITS'(rvalid[p]);
      end
      stores_out <= stores_out + COUNT_BITS'(transfer[0] && we[0]) +
          COUNT_BITS'(transfer[1] && we[1]) - COUNT_BITS'(effects);
    end
  end

  // Choose the watched doubleword: fixed by the harness, or the first store since reset
  always_comb begin
    watch_reset = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (transfer[p] && we[p] && in_reg_window(addr[p]) &&
          (addr[p][11:3] == REG_SIZE[11:3] || addr[p][11:3] == REG_MAINT_CMD[11:3])) begin
        watch_reset = 1'b1;
      end
    end
  end

  // Find faults of the watched doubleword and of the tracked load, which take no effect
  always_comb begin
    watch_fault = 1'b0;
    tracked_load_fault = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if ((fault_store[p] || fault_load[p]) && fault_addr[p] == watch) watch_fault = 1'b1;
      if (fault_load[p] && p[0] == tracked_port && fault_addr[p] == tracked_addr) begin
        tracked_load_fault = 1'b1;
      end
    end
  end

  if (LATCH_WATCH) begin : g_latch
    always_ff @(posedge clk) begin
      if (!rst_n || watch_reset) begin
        watch_valid <= 1'b0;
      end else if (!watch_valid) begin
        if (transfer[0] && we[0] && !in_reg_window(addr[0])) begin
          watch_valid <= 1'b1;
          watch <= addr[0];
        end else if (transfer[1] && we[1] && !in_reg_window(addr[1])) begin
          watch_valid <= 1'b1;
          watch <= addr[1];
        end
      end
    end
  end else begin : g_fixed
    assign watch_valid = 1'b1;
    assign watch = watch_addr;
  end

  // Apply stores to the watched doubleword in grant order. Bytes that both ports store in one
  // grant cycle become unknown, because that pair may take effect in either order. A fault on
  // the doubleword makes every byte unknown, because a faulting store writes nothing.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      watch_store[p] = (transfer[p] && we[p] && addr[p] == watch) ? be[p] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || watch_reset || watch_fault || !watch_valid) begin
      known <= '0;
    end else begin
      for (int i = 0; i < 8; i++) begin
        if (watch_store[0][i] && watch_store[1][i]) begin
          known[i] <= 1'b0;
        end else if (watch_store[0][i]) begin
          known[i] <= 1'b1;
          reference[8*i+:8] <= wdata[0][8*i+:8];
        end else if (watch_store[1][i]) begin
          known[i] <= 1'b1;
          reference[8*i+:8] <= wdata[1][8*i+:8];
        end
      end
    end
  end

  // Pick the tracked access at its grant
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      pick[p] = track && !busy && !spent && transfer[p] && track_port == p[0];
    end
  end

  // Match store effects of the tracked store, by its mark or by its fields
  always_comb begin
    hits = '0;
    for (int b = 0; b < BANKS; b++) begin
      hits += EFFECT_BITS'(bank_write[b] && (MARKED ? bank_wdata[b][MARK_BIT] :
          bank_wdata[b] == tracked_wdata && bank_lanes[b] == tracked_be));
    end
    for (int p = 0; p < PORTS; p++) begin
      hits += EFFECT_BITS'(post_valid[p] && (MARKED ? post_wdata[p][MARK_BIT] :
          post_wdata[p] == tracked_wdata && post_be[p] == tracked_be &&
          post_addr[p] == tracked_addr));
      hits += EFFECT_BITS'(reg_write[p] && (MARKED ? reg_wdata[p][MARK_BIT] :
          reg_wdata[p] == tracked_wdata && p[0] == tracked_port));
      hits += EFFECT_BITS'(fault_store[p] && (MARKED ? fault_wdata[p][MARK_BIT] :
          fault_wdata[p] == tracked_wdata && p[0] == tracked_port));
    end
    hits += EFFECT_BITS'(push_valid && (MARKED ? push_wdata[MARK_BIT] :
        push_wdata == tracked_wdata && push_be == tracked_be && push_addr == tracked_addr));
  end

  assign load_done = busy && !tracked_store && rvalid[tracked_port] && loads_ahead == '0;
  assign store_done = busy && tracked_store && hits != '0;
  assign done = load_done || store_done;
  assign byte_mask = expand(expected_bytes);
  assign data_ok = ((rdata[tracked_port] ^ expected) & byte_mask) == '0;

  // Follow the tracked access from its grant to its effect
  // A stall cycle restarts the wait count, so the bound runs from the end of a blocking
  // operation for an access that waited behind one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      spent <= 1'b0;
    end else if (|pick) begin
      busy <= 1'b1;
      spent <= ONCE;
      tracked_port <= pick[1];
      tracked_store <= we[pick[1]];
      tracked_addr <= addr[pick[1]];
      tracked_be <= be[pick[1]];
      tracked_wdata <= wdata[pick[1]];
      tracked_watched <= watch_valid && addr[pick[1]] == watch;
      tracked_external <= !in_ram_window(addr[pick[1]]) && !in_reg_window(addr[pick[1]]);
      loads_ahead <= loads_out[pick[1]] - COUNT_BITS'(rvalid[pick[1]]);
      expected <= reference;
      expected_bytes <= (watch_valid && addr[pick[1]] == watch) ?
          known & ~watch_store[!pick[1]] : '0;
      grants_seen <= '0;
      cycles_waited <= '0;
    end else if (busy) begin
      if (done) busy <= 1'b0;
      if (watch_fault || tracked_load_fault) expected_bytes <= '0;
      if (rvalid[tracked_port] && loads_ahead != '0) loads_ahead <= loads_ahead - 1'b1;
      if (grant_cycle && grants_seen != 4'hF) grants_seen <= grants_seen + 1'b1;
      if (stall) begin
        cycles_waited <= '0;
      end else if (cycles_waited != '1) begin
        cycles_waited <= cycles_waited + 1'b1;
      end
    end
  end

`ifdef FORMAL
  if (CHECK_USERS) begin : g_users
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      one_claimant_per_bank :
      assert property (@(posedge clk) !rst_n || !shared[b]);

      line_alone_on_bank :
      assert property (@(posedge clk) !rst_n || !(line_en[b] && port_en[b]));
    end
  end

  if (CHECK_ONCE) begin : g_once
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      load_answered_once :
      assert property (@(posedge clk) !rst_n || !rvalid[p] || loads_out[p] != '0);
    end

    store_effects_within_grants :
    assert property (@(posedge clk) !rst_n || effects <= EFFECT_BITS'(stores_out));
  end

  if (CHECK_ONCE && MARKED) begin : g_marked
    tracked_store_effect_once :
    assert property (@(posedge clk) !rst_n || (busy && tracked_store ? hits <= 1 : hits == 0));
  end

  if (CHECK_ORDER) begin : g_order
    load_in_grant_order :
    assert property (@(posedge clk) !rst_n || !load_done || !tracked_watched || tracked_external ||
        data_ok);

  end

  if (CHECK_RESPONSE) begin : g_response
    external_load_matches_response :
    assert property (@(posedge clk) !rst_n || !load_done || !tracked_watched || !tracked_external ||
        data_ok);
  end

  if (CHECK_AGE) begin : g_age
    access_younger_than_eight_grants :
    assert property (@(posedge clk) !rst_n || !busy || grants_seen < 4'(AGE_LIMIT));
  end

  if (CHECK_BOUND) begin : g_bound
    completes_within_bound :
    assert property (@(posedge clk) !rst_n || !busy || stall || cycles_waited < CYCLE_BITS'(BOUND));
  end

  // Reach the cases that the properties above judge
  if (COVER) begin : g_cover
    checked_sram_load :
    cover property (@(posedge clk) rst_n && load_done && tracked_watched && !tracked_external &&
        expected_bytes != '0);

    three_grants_old :
    cover property (@(posedge clk) rst_n && busy && grants_seen == 4'd3);

    late_by_bound :
    cover property (@(posedge clk) rst_n && busy && !stall &&
        cycles_waited == CYCLE_BITS'(BOUND - 1));
  end

  if (COVER_EXTERNAL) begin : g_cover_external
    checked_external_load :
    cover property (@(posedge clk) rst_n && load_done && tracked_watched && tracked_external &&
        expected_bytes != '0);
  end
`else
  if (CHECK_USERS) begin : g_users
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      one_claimant_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) !shared[b]);

      line_alone_on_bank :
      assert property (@(posedge clk) disable iff (!rst_n) line_en[b] |-> !port_en[b]);
    end
  end

  if (CHECK_ONCE) begin : g_once
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      load_answered_once :
      assert property (@(posedge clk) disable iff (!rst_n) rvalid[p] |-> loads_out[p] != '0);
    end

    store_effects_within_grants :
    assert property (@(posedge clk) disable iff (!rst_n) effects <= EFFECT_BITS'(stores_out));
  end

  if (CHECK_ONCE && MARKED) begin : g_marked
    tracked_store_effect_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy && tracked_store ? hits <= 1 : hits == 0);
  end

  if (CHECK_ORDER) begin : g_order
    load_in_grant_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_done && tracked_watched && !tracked_external |-> data_ok)
    else $error("port %0d load of %h returned %h, expected %h in bytes %b", tracked_port,
                {tracked_addr, 3'b0}, rdata[tracked_port], expected, expected_bytes);
  end

  if (CHECK_RESPONSE) begin : g_response
    external_load_matches_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_done && tracked_watched && tracked_external |-> data_ok)
    else $error("port %0d load of %h returned %h, expected %h in bytes %b", tracked_port,
                {tracked_addr, 3'b0}, rdata[tracked_port], expected, expected_bytes);
  end

  if (CHECK_AGE) begin : g_age
    access_younger_than_eight_grants :
    assert property (@(posedge clk) disable iff (!rst_n) busy |-> grants_seen < 4'(AGE_LIMIT));
  end

  if (CHECK_BOUND) begin : g_bound
    completes_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy && !stall |-> cycles_waited < CYCLE_BITS'(BOUND));
  end
`endif

endmodule
