// L1 program memory model

module fdsp_l1p_model
  import fdsp_tb_pkg::*;
#(
    parameter int BUFFER_ENTRIES = 8,
    parameter int MAX_WAIT = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic         pf_req_valid,
    output logic         pf_req_ready,
    input  logic [ 31:5] pf_req_addr,
    output logic         pf_rsp_valid,
    input  logic         pf_rsp_ready,
    output logic [255:0] pf_rsp_data
);

  localparam int PACKET_WORDS = 8;

  // Program image, by word address
  logic [31:0] image[logic [29:0]];

  fdsp_rng rng;
  wait_profile_e profile = WAIT_ZERO;
  int ready_percent = 60;
  int max_wait = MAX_WAIT;
  int min_wait = 0;
  bit ready_in_reset = 1'b1;

  // Accepted requests waiting for their response
  logic [31:5] pending_addr[$];
  int pending_delay[$];

  // Statistics
  longint unsigned request_count = 0;
  longint unsigned response_count = 0;
  longint unsigned ready_low_cycles = 0;
  int errors = 0;

  // Transfers dropped at the first low edge of a reset
  bit rst_last = 1'b1;
  bit reset_started = 1'b0;
  int reset_edges = 0;
  int reset_edge_requests = 0;
  int reset_edge_responses = 0;
  int reset_edge_both = 0;
  bit require_reset_transfer = 1'b0;

  // With +reset_edge_transfers, some reset after the first must begin at an edge with a request
  // and a response transfer. The error is counted now and taken back when such an edge is seen,
  // because the testbench adds up the errors only at the end.
  initial begin
    require_reset_transfer = $test$plusargs("reset_edge_transfers");
    if (require_reset_transfer) errors++;

    // Take the ready rate and the shortest response wait of the random profile from plusargs
    void'($value$plusargs("READY_PERCENT=%d", ready_percent));
    void'($value$plusargs("FETCH_MIN_WAIT=%d", min_wait));
    if ($test$plusargs("READY_LOW_IN_RESET")) ready_in_reset = 1'b0;
    $display("l1p: request ready %0d%%, responses after at least %0d waits", ready_percent, min_wait);
  end

  final begin
    if (require_reset_transfer && reset_edge_both == 0)
      $error("l1p: no reset began at an edge with a fetch request and a fetch response (%0d resets, %0d with a request, %0d with a response)",
             reset_edges, reset_edge_requests, reset_edge_responses);
  end

  // Set the seed and wait profile
  task automatic configure(input int unsigned seed, input wait_profile_e wait_profile);
    rng = new(seed ^ 32'h1F0_0001);
    profile = wait_profile;

    // Take the longest response wait from plusargs
    void'($value$plusargs("FETCH_MAX_WAIT=%d", max_wait));
    if (profile != WAIT_ZERO && max_wait != MAX_WAIT)
      $display("l1p: responses after up to %0d cycles", max_wait);
  endtask

  // Load and read the image
  function automatic void write_word(input logic [31:0] addr, input logic [31:0] data);
    image[addr[31:2]] = data;
  endfunction

  function automatic logic [31:0] read_word(input logic [31:0] addr);
    if (image.exists(addr[31:2])) return image[addr[31:2]];
    return 32'h0;
  endfunction

  function automatic void clear_image();
    image.delete();
  endfunction

  function automatic logic [255:0] read_packet(input logic [31:5] packet_addr);
    logic [255:0] packet;
    for (int word = 0; word < PACKET_WORDS; word++) begin
      packet[32*word+:32] = read_word({packet_addr, 5'(4 * word)});
    end
    return packet;
  endfunction

  function automatic int draw_delay();
    int delay;
    if (profile == WAIT_ZERO) return 0;
    case (rng.range(
        0, 9
    ))
      0, 1, 2, 3: delay = 0;
      4, 5, 6: delay = 1;
      7, 8: delay = rng.range(2, 3);
      default: delay = rng.range(4, max_wait);
    endcase

    // Hold the draw to FETCH_MAX_WAIT, which may lie below the default branch's floor of 4
    if (delay > max_wait) delay = max_wait;
    return delay < min_wait ? min_wait : delay;
  endfunction

  // Previous-cycle copies for the protocol checks
  logic        last_req_valid;
  logic        last_req_ready;
  logic [31:5] last_req_addr;
  logic        last_rsp_valid;
  logic        last_rsp_ready;

  always @(posedge clk) begin
    rst_last <= rst_n;
    if (rst_n) reset_started <= 1'b1;
    last_req_valid <= rst_n && pf_req_valid;
    last_req_ready <= pf_req_ready;
    last_req_addr  <= pf_req_addr;
    last_rsp_valid <= pf_rsp_valid;
    last_rsp_ready <= pf_rsp_ready;
  end

  // Check the cluster side. Outputs come from flops, so they are free at the first low
  // edge of a reset, and unknown there after power-up.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_last && pf_req_valid !== 1'b0) begin
        $error("l1p: pf_req_valid is %b during reset", pf_req_valid);
        errors++;
      end
      if (!rst_last && pf_rsp_ready !== 1'b0) begin
        $error("l1p: pf_rsp_ready is %b during reset", pf_rsp_ready);
        errors++;
      end
    end else if (!rst_last) begin
      // The handshake flops still hold their reset values at the first edge out of reset
      if (pf_req_valid !== 1'b0 || pf_rsp_ready !== 1'b0) begin
        $error("l1p: at the first edge out of reset pf_req_valid is %b and pf_rsp_ready is %b",
               pf_req_valid, pf_rsp_ready);
        errors++;
      end
    end else begin
      if ($isunknown(pf_req_valid) || $isunknown(pf_rsp_ready)) begin
        $error("l1p: unknown handshake outputs (valid %b, ready %b)", pf_req_valid, pf_rsp_ready);
        errors++;
      end
      if (pf_req_valid && $isunknown(pf_req_addr)) begin
        $error("l1p: unknown fetch address");
        errors++;
      end
      if (last_req_valid && !last_req_ready) begin
        if (!pf_req_valid) begin
          $error("l1p: pf_req_valid dropped before its transfer (address %h)", {last_req_addr, 5'b0
                 });
          errors++;
        end else if (pf_req_addr != last_req_addr) begin
          $error("l1p: fetch address changed from %h to %h before its transfer", {
                 last_req_addr, 5'b0}, {pf_req_addr, 5'b0});
          errors++;
        end
      end
    end
  end

  // Accept requests, time responses and drop everything in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      // Count the transfers of the first low edge after running, which are dropped like the rest
      if (rst_last && reset_started) begin
        reset_edges++;
        if (pf_req_valid && pf_req_ready) reset_edge_requests++;
        if (pf_rsp_valid && pf_rsp_ready) reset_edge_responses++;
        if (pf_req_valid && pf_req_ready && pf_rsp_valid && pf_rsp_ready) begin
          reset_edge_both++;
          if (require_reset_transfer && reset_edge_both == 1) errors--;
        end
        $display("l1p: first low edge of reset, fetch request %s, fetch response %s",
                 pf_req_valid && pf_req_ready ? "dropped" : "none",
                 pf_rsp_valid && pf_rsp_ready ? "dropped" : "none");
      end
      pending_addr.delete();
      pending_delay.delete();
      pf_req_ready <= ready_in_reset;
      pf_rsp_valid <= 1'b0;
      pf_rsp_data  <= '0;
    end else begin
      // Retire the response in flight
      if (pf_rsp_valid && pf_rsp_ready) begin
        void'(pending_addr.pop_front());
        void'(pending_delay.pop_front());
        response_count++;
      end

      // Count down the head's wait
      if (pending_delay.size() > 0 && pending_delay[0] > 0 && !(pf_rsp_valid && !pf_rsp_ready)) begin
        pending_delay[0] = pending_delay[0] - 1;
      end

      // Accept a new request
      if (pf_req_valid && pf_req_ready) begin
        pending_addr.push_back(pf_req_addr);
        pending_delay.push_back(draw_delay());
        request_count++;
        if (pending_addr.size() > BUFFER_ENTRIES) begin
          $error("l1p: %0d fetch requests outstanding, more than the %0d buffer entries",
                 pending_addr.size(), BUFFER_ENTRIES);
          errors++;
        end
      end

      // Present the head; a valid response holds until it is taken
      if (pf_rsp_valid && !pf_rsp_ready) begin
        pf_rsp_valid <= 1'b1;
      end else if (pending_addr.size() > 0 && pending_delay[0] == 0) begin
        pf_rsp_valid <= 1'b1;
        pf_rsp_data  <= read_packet(pending_addr[0]);
      end else begin
        pf_rsp_valid <= 1'b0;
        pf_rsp_data  <= '0;
      end

      // Draw the next cycle's request ready
      if (profile == WAIT_ZERO) pf_req_ready <= 1'b1;
      else pf_req_ready <= rng.chance(ready_percent);
      if (!pf_req_ready) ready_low_cycles++;
    end
  end

endmodule
