// Shared-memory side of the L1 data memory

module fdsp_l1d_shm_model
  import fdsp_l1d_pkg::*;
  import fdsp_l1d_ref_pkg::*;
  import fdsp_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         sm_req_valid,
    output logic         sm_req_ready,
    input  logic [  1:0] sm_req_kind,
    input  logic [ 31:3] sm_req_addr,
    input  logic         sm_req_last,
    input  logic [127:0] sm_req_wdata,
    input  logic [ 15:0] sm_req_wstrb,

    output logic         sm_rsp_valid,
    input  logic         sm_rsp_ready,
    output logic [127:0] sm_rsp_data,
    output logic         sm_rsp_last,
    output logic         sm_rsp_err
);

  // New error rates, for the requests from a given ordinal on
  typedef struct {
    int from;
    int read_percent;
    int write_percent;
  } rate_change_t;

  typedef struct {
    sm_kind_e     kind;
    int           beats;
    logic [127:0] data[LINE_BEATS];
    logic [3:0]   err;
    longint       ready_cycle;
  } response_t;

  // Contents written since the start, by doubleword address
  logic [63:0] contents[logic [31:3]];

  // Knobs
  fdsp_rng rng;
  int unsigned seed = 1;
  int epoch = 0;
  int ready_percent = 70;
  int max_delay = 6;
  int max_beat_gap = 2;
  int read_error_percent = 0;
  int write_error_percent = 0;

  // Offer no response while set. The controller raises sm_rsp_ready in every cycle, so no beat on
  // offer is taken back when a test sets it.
  bit hold_responses = 1'b0;

  // Requests seen, for the scoreboard, and responses finished (1 for a failed one)
  sm_request_t seen[$];
  bit finished[$];

  response_t responses[$];
  rate_change_t rate_changes[$];
  int beat = 0;
  int outstanding = 0;
  int max_outstanding_seen = 0;
  int ordinal = 0;
  longint cycle = 0;
  int errors = 0;
  int requests = 0;
  int failed = 0;

  // Write line beats gathered so far
  int line_beats = 0;
  sm_request_t line_request;

  // Request held last cycle without a transfer
  bit held = 1'b0;
  logic [1:0] held_kind;
  logic [31:3] held_addr;
  logic held_last;
  logic [127:0] held_wdata;
  logic [15:0] held_wstrb;

  bit previous_rst_n = 1'b0;
  bit released = 1'b0;

  initial rng = new(1);

  task automatic configure(input int unsigned test_seed);
    seed = test_seed;
    rng  = new(test_seed ^ 32'h5E3A_0001);
  endtask

  // Change the error rates from the request with this ordinal on, which the reference model
  // plans with the same rates
  function automatic void change_rates(int from, int read_percent_new, int write_percent_new);
    rate_changes.push_back('{from, read_percent_new, write_percent_new});
  endfunction

  function automatic void apply_rates(int upto);
    while (rate_changes.size() > 0 && rate_changes[0].from <= upto) begin
      read_error_percent = rate_changes[0].read_percent;
      write_error_percent = rate_changes[0].write_percent;
      void'(rate_changes.pop_front());
    end
  endfunction

  function automatic logic [63:0] read_dword(logic [31:3] addr);
    if (contents.exists(addr)) return contents[addr];
    return initial_dword(addr);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("shm: cycle %0d: %s", cycle, message);
  endfunction

  // Take a complete request: apply writes, capture read data, queue the response
  function automatic void take(sm_request_t request);
    response_t response;
    logic [3:0] error_beats;
    int first;
    apply_rates(ordinal);
    request.cycle = cycle;
    response.kind = request.kind;
    response.ready_cycle = cycle + rng.range(1, max_delay);
    response.err = '0;
    case (request.kind)
      SM_READ_LINE: begin
        response.beats = LINE_BEATS;
        error_beats = read_error_beats(seed, epoch, ordinal, read_error_percent, LINE_BEATS);
        first = int'(request.addr[5:4]);
        for (int index = 0; index < LINE_BEATS; index++) begin
          int part;
          part = (first + index) % LINE_BEATS;
          if (error_beats[index]) response.data[index] = error_beat_data(seed, epoch, ordinal, index);
          else
            response.data[index] = {
              read_dword({request.addr[31:6], 3'(2 * part + 1)}),
              read_dword({request.addr[31:6], 3'(2 * part)})
            };
        end
        response.err = error_beats;
      end
      SM_READ_DWORD: begin
        response.beats = 1;
        error_beats = read_error_beats(seed, epoch, ordinal, read_error_percent, 1);
        if (error_beats[0]) response.data[0] = error_beat_data(seed, epoch, ordinal, 0);
        else
          response.data[0] = {
            read_dword({request.addr[31:4], 1'b1}), read_dword({request.addr[31:4], 1'b0})
          };
        response.err = error_beats;
      end
      default: begin
        response.beats = 1;
        response.data[0] = {rng.next(), rng.next(), rng.next(), rng.next()};
        response.err[0] = write_error(seed, epoch, write_error_percent, request.addr, request.data,
                                      request.strobe);
        if (!response.err[0]) begin
          for (int dword = 0; dword < LINE_DWORDS; dword++) begin
            logic [31:3] addr;
            logic [63:0] value;
            logic [7:0] strobe;
            if (request.kind == SM_WRITE_LINE) addr = {request.addr[31:6], 3'(dword)};
            else if (dword < 2) addr = {request.addr[31:4], 1'(dword)};
            else continue;
            strobe = request.strobe[8*dword+:8];
            if (strobe == 0) continue;
            value = read_dword(addr);
            value = (value & ~byte_mask(strobe)) | (request.data[64*dword+:64] & byte_mask(strobe));
            contents[addr] = value;
          end
        end
      end
    endcase
    request.err = response.err != 0;
    if (request.err) failed++;
    seen.push_back(request);
    responses.push_back(response);
    requests++;
    ordinal++;
  endfunction

  // Check one request beat and gather it
  function automatic void accept(logic [1:0] kind, logic [31:3] addr, logic last,
                                 logic [127:0] wdata, logic [15:0] wstrb);
    sm_request_t request;
    if ($isunknown({kind, addr, last})) begin
      fail($sformatf("request beat with unknown kind, address or last (%b %h %b)", kind, addr, last));
      return;
    end

    // Count the request at its first beat
    if (line_beats == 0) begin
      outstanding++;
      if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
      if (outstanding > MAX_OUTSTANDING)
        fail($sformatf("%0d requests outstanding, more than %0d", outstanding, MAX_OUTSTANDING));
    end

    // Continue a write line
    if (line_beats > 0) begin
      if (sm_kind_e'(kind) != SM_WRITE_LINE || addr != line_request.addr)
        fail($sformatf("write line beat %0d of %h has kind %0d address %h", line_beats, {
                       line_request.addr, 3'b0}, kind, {addr, 3'b0}));
      if (wstrb != '1) fail($sformatf("write line beat with strobes %h", wstrb));
      if (last != (line_beats == LINE_BEATS - 1))
        fail($sformatf("write line beat %0d with last %b", line_beats, last));
      line_request.data[128*line_beats+:128] = wdata;
      line_request.strobe[16*line_beats+:16] = wstrb;
      line_beats++;
      if (line_beats == LINE_BEATS) begin
        line_beats = 0;
        take(line_request);
      end
      return;
    end

    request.kind = sm_kind_e'(kind);
    request.addr = addr;
    request.data = '0;
    request.strobe = '0;
    request.alt = '0;
    request.has_alt = '0;
    request.what = "";
    case (sm_kind_e'(kind))
      SM_READ_LINE, SM_READ_DWORD: begin
        if (!last) fail($sformatf("read of %h without last", {addr, 3'b0}));
        if (wdata != 0 || wstrb != 0)
          fail($sformatf("read of %h with data %h strobes %h", {addr, 3'b0}, wdata, wstrb));
        take(request);
      end
      SM_WRITE_DWORD: begin
        if (!last) fail($sformatf("write doubleword of %h without last", {addr, 3'b0}));
        if (wstrb[8*(1-addr[3])+:8] != 0 || wdata[64*(1-addr[3])+:64] != 0)
          fail($sformatf("write doubleword of %h with strobes %h data %h outside its half", {
                         addr, 3'b0}, wstrb, wdata));
        if ($isunknown(wdata & ({64'b0, byte_mask(wstrb[8*addr[3]+:8])} << (64 * addr[3]))))
          fail($sformatf("write doubleword of %h with unknown data", {addr, 3'b0}));
        // Keep only strobed bytes, because the others are free
        request.data[127:0] = wdata & {byte_mask(wstrb[15:8]), byte_mask(wstrb[7:0])};
        request.strobe[15:0] = wstrb;
        take(request);
      end
      default: begin
        if (addr[5:3] != 0) fail($sformatf("write line at %h not on a line", {addr, 3'b0}));
        if (wstrb != '1) fail($sformatf("write line beat with strobes %h", wstrb));
        if (last) fail($sformatf("write line of %h with last on its first beat", {addr, 3'b0}));
        line_request = request;
        line_request.data[127:0] = wdata;
        line_request.strobe[15:0] = wstrb;
        line_beats = 1;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Check the controller's outputs after the first edge of reset
      if (!previous_rst_n && released && (sm_req_valid !== 1'b0 || sm_rsp_ready !== 1'b0))
        fail($sformatf("request valid %b, response ready %b during reset", sm_req_valid,
                       sm_rsp_ready));

      // Drop every outstanding request, and take every pending rate, as the model does
      responses.delete();
      apply_rates(32'h7FFF_FFFF);
      beat = 0;
      line_beats = 0;
      outstanding = 0;
      ordinal = 0;
      held = 1'b0;
      sm_req_ready <= 1'b0;
      sm_rsp_valid <= 1'b0;
      sm_rsp_data <= '0;
      sm_rsp_last <= 1'b0;
      sm_rsp_err <= 1'b0;
    end else begin
      released = 1'b1;

      // Response ready from the cycle after the first edge out of reset
      if (previous_rst_n && sm_rsp_ready !== 1'b1)
        fail($sformatf("response ready is %b after reset", sm_rsp_ready));
      if ($isunknown(sm_req_valid)) fail("request valid is unknown");

      // Response beat transfer
      if (sm_rsp_valid && sm_rsp_ready === 1'b1) begin
        beat++;
        if (beat == responses[0].beats) begin
          finished.push_back(responses[0].err != 0);
          void'(responses.pop_front());
          beat = 0;
          outstanding--;
        end else begin
          responses[0].ready_cycle = cycle + rng.range(0, max_beat_gap);
        end
      end

      // Request beat, held stable until its transfer
      if (held && (sm_req_valid !== 1'b1 || sm_req_kind != held_kind || sm_req_addr != held_addr ||
                   sm_req_last != held_last || sm_req_wdata != held_wdata ||
                   sm_req_wstrb != held_wstrb))
        fail($sformatf("request %0d at %h changed or dropped before ready", held_kind, {
                       held_addr, 3'b0}));
      held = 1'b0;
      if (sm_req_valid === 1'b1 && sm_req_ready) begin
        accept(sm_req_kind, sm_req_addr, sm_req_last, sm_req_wdata, sm_req_wstrb);
      end else if (sm_req_valid === 1'b1) begin
        held = 1'b1;
        held_kind = sm_req_kind;
        held_addr = sm_req_addr;
        held_last = sm_req_last;
        held_wdata = sm_req_wdata;
        held_wstrb = sm_req_wstrb;
      end

      // Next cycle's ready and response beat
      sm_req_ready <= rng.chance(ready_percent);
      if (!hold_responses && responses.size() > 0 && cycle >= responses[0].ready_cycle) begin
        sm_rsp_valid <= 1'b1;
        sm_rsp_data <= responses[0].data[beat];
        sm_rsp_last <= beat == responses[0].beats - 1;
        sm_rsp_err <= responses[0].err[beat];
      end else begin
        sm_rsp_valid <= 1'b0;
        sm_rsp_data <= {rng.next(), rng.next(), rng.next(), rng.next()};
        sm_rsp_last <= rng.chance(50);
        sm_rsp_err <= rng.chance(50);
      end
    end
    previous_rst_n = rst_n;
  end

endmodule
