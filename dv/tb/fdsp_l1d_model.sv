// Banked L1 data memory model

module fdsp_l1d_model
  import fdsp_tb_pkg::*;
#(
    parameter int BANK_BITS = 3,
    parameter int MAX_RESPONSE_WAIT = 4,
    parameter int MAX_QUEUED = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic        da_req,
    output logic        da_gnt,
    input  logic        da_we,
    input  logic [31:3] da_addr,
    input  logic [ 7:0] da_be,
    input  logic [63:0] da_wdata,
    output logic        da_rvalid,
    output logic [63:0] da_rdata,

    input  logic        db_req,
    output logic        db_gnt,
    input  logic        db_we,
    input  logic [31:3] db_addr,
    input  logic [ 7:0] db_be,
    input  logic [63:0] db_wdata,
    output logic        db_rvalid,
    output logic [63:0] db_rdata,

    output logic l1d_stall,

    output logic        done,
    output logic [31:0] done_data,
    output logic        fail,
    output logic [31:0] fail_data,
    output int          mark_count
);

  localparam int PORTS = 2;
  localparam int PORT_A = 0;
  localparam int PORT_B = 1;

  typedef struct {
    int          port;
    logic        we;
    logic [31:3] addr;
    logic [7:0]  be;
    logic [63:0] wdata;
    longint      grant_cycle;
  } access_t;

  typedef struct {
    logic [63:0] data;
    int          delay;
  } response_t;

  // Contents, by doubleword address
  logic [63:0] contents[logic [28:0]];

  fdsp_rng rng;
  wait_profile_e profile = WAIT_ZERO;
  int grant_percent[PORTS] = '{70, 70};
  int stall_percent = 4;
  int max_response_wait = MAX_RESPONSE_WAIT;
  int fixed_response_wait = -1;
  int hold_percent = 0;
  int max_hold = 0;
  bit bank_conflicts = 1'b0;

  access_t ordered[$];
  response_t responses[PORTS][$];
  int stall_left = 0;
  int hold_left = 0;
  longint cycle = 0;

  // Stall burst scheduled by a store to BURST_ADDR
  int burst_delay = -1;
  int burst_stall = 0;
  int burst_hold = 0;
  int burst_stall_left = 0;
  int burst_hold_left = 0;
  int burst_count = 0;

  // Transfers dropped at the first low edge of a reset
  bit rst_last = 1'b0;
  bit reset_started = 1'b0;
  int reset_edges = 0;
  int reset_edge_grants = 0;
  int reset_edge_loads = 0;
  bit require_reset_transfer = 1'b0;

  // Statistics
  longint unsigned grant_count[PORTS] = '{0, 0};
  longint unsigned load_count = 0;
  longint unsigned store_count = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned conflict_cycles = 0;
  int errors = 0;

  bit trace = 1'b0;

  // With +reset_edge_transfers, some reset after the first must begin at an edge with a data
  // grant. The error is counted now and taken back when such an edge is seen, because the
  // testbench adds up the errors only at the end.
  initial begin
    rng   = new(2);
    trace = $test$plusargs("L1D_TRACE");

    // Take grant and stall rates of the random profile from plusargs
    void'($value$plusargs("GRANT_A_PERCENT=%d", grant_percent[PORT_A]));
    void'($value$plusargs("GRANT_B_PERCENT=%d", grant_percent[PORT_B]));
    void'($value$plusargs("STALL_PERCENT=%d", stall_percent));
    $display("l1d: grant rates %0d%% on A and %0d%% on B, stall starts %0d%%", grant_percent[PORT_A],
             grant_percent[PORT_B], stall_percent);
    require_reset_transfer = $test$plusargs("reset_edge_transfers");
    if (require_reset_transfer) errors++;
  end

  final begin
    if (burst_count > 0) $display("l1d: %0d scheduled stall bursts", burst_count);
    if (require_reset_transfer && reset_edge_grants == 0)
      $error("l1d: no reset began at an edge with a data grant (%0d resets)", reset_edges);
  end

  // Set the seed and wait profile
  task automatic configure(input int unsigned seed, input wait_profile_e wait_profile);
    rng = new(seed ^ 32'h1D0_0002);
    profile = wait_profile;
    bank_conflicts = wait_profile != WAIT_ZERO;

    // Take the longest load wait and the grant holds from plusargs. A hold keeps both
    // grants low for up to max_hold cycles, and starts in hold_percent of the cycles without one.
    void'($value$plusargs("DATA_MAX_WAIT=%d", max_response_wait));
    void'($value$plusargs("GRANT_HOLD_PERCENT=%d", hold_percent));
    void'($value$plusargs("GRANT_HOLD_MAX=%d", max_hold));

    // Return every load's data a fixed number of cycles after its grant cycle
    if ($value$plusargs("DATA_FIXED_WAIT=%d", fixed_response_wait))
      $display("l1d: load data %0d cycles after each grant", fixed_response_wait);
    if (profile != WAIT_ZERO && (max_response_wait != MAX_RESPONSE_WAIT || hold_percent != 0))
      $display("l1d: load data after up to %0d cycles, grant holds of up to %0d cycles in %0d%%",
               max_response_wait, max_hold, hold_percent);
  endtask

  // Load and read contents
  function automatic void write_dword(input logic [31:0] addr, input logic [63:0] data);
    contents[addr[31:3]] = data;
  endfunction

  function automatic logic [63:0] read_dword(input logic [31:0] addr);
    if (contents.exists(addr[31:3])) return contents[addr[31:3]];
    return 64'h0;
  endfunction

  function automatic void write_word(input logic [31:0] addr, input logic [31:0] data);
    logic [63:0] dword;
    dword = read_dword(addr);
    dword[32*addr[2]+:32] = data;
    contents[addr[31:3]] = dword;
  endfunction

  function automatic logic [31:0] read_word(input logic [31:0] addr);
    logic [63:0] dword;
    dword = read_dword(addr);
    return dword[32*addr[2]+:32];
  endfunction

  function automatic void clear_contents();
    contents.delete();
  endfunction

  function automatic logic [BANK_BITS-1:0] bank_of(input logic [31:3] addr);
    return addr[3+:BANK_BITS];
  endfunction

  function automatic int draw_response_delay();
    if (fixed_response_wait >= 0) return fixed_response_wait;
    if (profile == WAIT_ZERO) return 0;
    if (rng.chance(50)) return 0;
    return rng.range(1, max_response_wait);
  endfunction

  // Apply one access to the array
  function automatic void perform(input access_t access);
    logic [63:0] dword;
    response_t response;
    dword = contents.exists(access.addr) ? contents[access.addr] : 64'h0;
    if (access.we) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (access.be[byte_index]) dword[8*byte_index+:8] = access.wdata[8*byte_index+:8];
      end
      contents[access.addr] = dword;
      store_count++;
      if ({access.addr, 3'b0} == {DONE_ADDR[31:3], 3'b0}) begin
        done = 1'b1;
        done_data = dword[32*DONE_ADDR[2]+:32];
      end
      if ({access.addr, 3'b0} == {MARK_ADDR[31:3], 3'b0}) mark_count++;
      if ({access.addr, 3'b0} == {BURST_ADDR[31:3], 3'b0}) begin
        burst_delay = int'(dword[32*BURST_ADDR[2]+:8]);
        burst_stall = int'(dword[32*BURST_ADDR[2]+8+:8]);
        burst_hold  = int'(dword[32*BURST_ADDR[2]+16+:8]);
      end
      if ({access.addr, 3'b0} == {FAIL_ADDR[31:3], 3'b0}) begin
        fail = 1'b1;
        fail_data = dword[32*FAIL_ADDR[2]+:32];
      end
    end else begin
      response.data  = dword;
      if ({access.addr, 3'b0} >= SLOW_ADDR && {access.addr, 3'b0} < SLOW_ADDR + SLOW_BYTES)
        response.delay = MAX_RESPONSE_WAIT;
      else response.delay = draw_response_delay();
      responses[access.port].push_back(response);
      load_count++;
    end
  endfunction

  // Previous-cycle copies for the protocol checks
  logic        last_req  [PORTS];
  logic        last_gnt  [PORTS];
  logic        last_we   [PORTS];
  logic [31:3] last_addr [PORTS];
  logic [ 7:0] last_be   [PORTS];
  logic [63:0] last_wdata[PORTS];

  logic        port_req  [PORTS];
  logic        port_gnt  [PORTS];
  logic        port_we   [PORTS];
  logic [31:3] port_addr [PORTS];
  logic [ 7:0] port_be   [PORTS];
  logic [63:0] port_wdata[PORTS];

  assign port_req[PORT_A]   = da_req;
  assign port_gnt[PORT_A]   = da_gnt;
  assign port_we[PORT_A]    = da_we;
  assign port_addr[PORT_A]  = da_addr;
  assign port_be[PORT_A]    = da_be;
  assign port_wdata[PORT_A] = da_wdata;
  assign port_req[PORT_B]   = db_req;
  assign port_gnt[PORT_B]   = db_gnt;
  assign port_we[PORT_B]    = db_we;
  assign port_addr[PORT_B]  = db_addr;
  assign port_be[PORT_B]    = db_be;
  assign port_wdata[PORT_B] = db_wdata;

  function automatic logic [63:0] byte_mask(input logic [7:0] be);
    logic [63:0] mask;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      mask[8*byte_index+:8] = {8{be[byte_index]}};
    end
    return mask;
  endfunction

  // Check the cluster side
  // The request is free at the first edge with rst_n low, where a transfer counts on neither side.
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!rst_n) begin
        if (reset_edge_seen && port_req[port] !== 1'b0) begin
          $error("l1d: port %s request is %b during reset", port == PORT_A ? "A" : "B",
                 port_req[port]);
          errors++;
        end
      end else if (reset_edge_seen && port_req[port] !== 1'b0) begin
        $error("l1d: port %s request is %b at the first edge out of reset",
               port == PORT_A ? "A" : "B", port_req[port]);
        errors++;
      end else if ($isunknown(port_req[port])) begin
        $error("l1d: port %s request is unknown", port == PORT_A ? "A" : "B");
        errors++;
      end else if (port_req[port]) begin
        if ($isunknown({port_we[port], port_addr[port], port_be[port]})) begin
          $error("l1d: port %s request has unknown we, address or byte enables",
                 port == PORT_A ? "A" : "B");
          errors++;
        end else if (port_be[port] == 8'h00) begin
          $error("l1d: port %s request at %h has no byte enable", port == PORT_A ? "A" : "B", {
                 port_addr[port], 3'b0});
          errors++;
        end else if (port_we[port] && $isunknown(port_wdata[port] & byte_mask(port_be[port]))) begin
          $error("l1d: port %s store at %h has unknown data in enabled bytes",
                 port == PORT_A ? "A" : "B", {port_addr[port], 3'b0});
          errors++;
        end
        if (last_req[port] && !last_gnt[port] &&
            (port_we[port] != last_we[port] || port_addr[port] != last_addr[port] ||
             port_be[port] != last_be[port] ||
             (port_we[port] && port_wdata[port] != last_wdata[port]))) begin
          $error("l1d: port %s request changed before its grant (%h be %h to %h be %h)",
                 port == PORT_A ? "A" : "B", {last_addr[port], 3'b0}, last_be[port], {
                 port_addr[port], 3'b0}, port_be[port]);
          errors++;
        end
      end else if (last_req[port] && !last_gnt[port]) begin
        $error("l1d: port %s request at %h withdrawn before its grant", port == PORT_A ? "A" : "B",
               {last_addr[port], 3'b0});
        errors++;
      end
      last_req[port]   <= rst_n && port_req[port] === 1'b1;
      last_gnt[port]   <= port_gnt[port];
      last_we[port]    <= port_we[port];
      last_addr[port]  <= port_addr[port];
      last_be[port]    <= port_be[port];
      last_wdata[port] <= port_wdata[port];
    end
    reset_edge_seen <= !rst_n;
  end

  // Transfers, ordering, responses, grants and stalls
  always @(posedge clk) begin
    access_t access;
    access_t granted[$];
    logic [2**BANK_BITS-1:0] banks_busy;
    bit blocked;

    cycle++;
    granted.delete();
    rst_last <= rst_n;
    if (rst_n) reset_started <= 1'b1;
    if (!rst_n) begin
      // Requests granted and load data presented at the first low edge are dropped
      if (rst_last && reset_started) begin
        bit granted_here;
        bit loaded_here;
        granted_here = (da_req && da_gnt) || (db_req && db_gnt);
        loaded_here  = da_rvalid || db_rvalid;
        reset_edges++;
        if (granted_here) begin
          reset_edge_grants++;
          if (require_reset_transfer && reset_edge_grants == 1) errors--;
        end
        if (loaded_here) reset_edge_loads++;
        $display("l1d: first low edge of reset, data grant %s, load data %s",
                 granted_here ? "dropped" : "none", loaded_here ? "dropped" : "none");
      end

      // Stores granted before reset have transferred, so they take effect
      while (ordered.size() > 0) begin
        access = ordered.pop_front();
        if (access.we) perform(access);
      end
      for (int port = 0; port < PORTS; port++) responses[port].delete();
      da_rvalid <= 1'b0;
      db_rvalid <= 1'b0;
      da_rdata  <= '0;
      db_rdata  <= '0;
      da_gnt    <= profile == WAIT_ZERO;
      db_gnt    <= profile == WAIT_ZERO;
      l1d_stall <= 1'b0;
      stall_left = 0;
      hold_left = 0;
      burst_delay = -1;
      burst_stall_left = 0;
      burst_hold_left = 0;
      done = 1'b0;
      fail = 1'b0;
      mark_count = 0;
    end else begin
      // Take this cycle's transfers; a same-cycle pair goes in random order
      for (int port = 0; port < PORTS; port++) begin
        if (port_req[port] && port_gnt[port]) begin
          access.port = port;
          access.we = port_we[port];
          access.addr = port_addr[port];
          access.be = port_be[port];
          access.wdata = port_wdata[port];
          access.grant_cycle = cycle;
          if (trace)
            $display(
                "l1d: cycle %0d port %s %s %h be %h data %h%s",
                cycle,
                port == PORT_A ? "A" : "B",
                access.we ? "store" : "load",
                {
                  access.addr, 3'b0
                },
                access.be,
                access.wdata,
                l1d_stall ? " (stalled)" : ""
            );
          granted.push_back(access);
          grant_count[port]++;
        end
      end
      if (granted.size() == 2 && rng.chance(50)) begin
        access = granted[0];
        granted[0] = granted[1];
        granted[1] = access;
      end
      foreach (granted[index]) ordered.push_back(granted[index]);

      // Retire the responses presented this cycle
      if (da_rvalid) void'(responses[PORT_A].pop_front());
      if (db_rvalid) void'(responses[PORT_B].pop_front());

      // Perform in grant order, one access per bank and cycle, stopping at a conflict
      banks_busy = '0;
      blocked = 1'b0;
      while (ordered.size() > 0 && !blocked) begin
        if (bank_conflicts && banks_busy[bank_of(ordered[0].addr)]) begin
          blocked = 1'b1;
          conflict_cycles++;
        end else begin
          banks_busy[bank_of(ordered[0].addr)] = 1'b1;
          perform(ordered.pop_front());
        end
      end

      // Present the response heads
      for (int port = 0; port < PORTS; port++) begin
        if (responses[port].size() > 0 && responses[port][0].delay > 0) begin
          responses[port][0].delay = responses[port][0].delay - 1;
        end
      end
      da_rvalid <= responses[PORT_A].size() > 0 && responses[PORT_A][0].delay == 0;
      db_rvalid <= responses[PORT_B].size() > 0 && responses[PORT_B][0].delay == 0;
      da_rdata  <= responses[PORT_A].size() > 0 ? responses[PORT_A][0].data : 64'h0;
      db_rdata  <= responses[PORT_B].size() > 0 ? responses[PORT_B][0].data : 64'h0;

      // Start a scheduled burst
      if (burst_delay == 0) begin
        burst_stall_left = burst_stall;
        burst_hold_left = burst_hold;
        burst_count++;
      end
      if (burst_delay >= 0) burst_delay--;

      // Draw the next cycle's grants and stall from state only
      if (profile == WAIT_ZERO) begin
        da_gnt <= burst_hold_left == 0;
        db_gnt <= burst_hold_left == 0;
        l1d_stall <= burst_stall_left > 0;
      end else begin
        if (hold_left > 0) hold_left = hold_left - 1;
        else if (hold_percent > 0 && rng.chance(hold_percent)) hold_left = rng.range(1, max_hold);
        da_gnt <= ordered.size() < MAX_QUEUED && burst_hold_left == 0 && hold_left == 0 &&
            rng.chance(grant_percent[PORT_A]);
        db_gnt <= ordered.size() < MAX_QUEUED && burst_hold_left == 0 && hold_left == 0 &&
            rng.chance(grant_percent[PORT_B]);
        if (stall_left > 0) begin
          stall_left = stall_left - 1;
        end else if (rng.chance(stall_percent)) begin
          stall_left = rng.range(1, 4);
        end
        l1d_stall <= stall_left > 0 || burst_stall_left > 0;
      end
      if (burst_stall_left > 0) burst_stall_left--;
      if (burst_hold_left > 0) burst_hold_left--;
      if (l1d_stall) stall_cycles++;
    end
  end

endmodule
