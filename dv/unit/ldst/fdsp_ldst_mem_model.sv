// Data memory model with random grant and response delays

module fdsp_ldst_mem_model
  import fdsp_ldst_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int unsigned grant_percent,
    input int unsigned max_delay,
    fdsp_dmem_if.slave port
);

  typedef struct {
    logic [63:0] data;
    longint unsigned due;
  } response_t;

  logic [7:0] bytes[logic [31:0]];
  response_t responses[$];
  longint unsigned cycle;
  longint unsigned last_due;
  longint unsigned transfers;
  longint unsigned load_transfers;

  function automatic logic [7:0] read_byte(input logic [31:0] addr);
    return bytes.exists(addr) ? bytes[addr] : fill_byte(addr);
  endfunction

  initial begin
    cycle = 0;
    last_due = 0;
    transfers = 0;
    load_transfers = 0;
  end

  always @(posedge clk) begin
    logic [31:0] byte_addr;
    logic [63:0] word;
    response_t response;
    longint unsigned due;

    // Serve the transfer of the cycle that ends here, none at an edge in reset
    if (rst_n && port.req && port.gnt) begin
      transfers++;
      byte_addr = {port.addr, 3'b000};
      if (port.we) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (port.be[lane]) bytes[byte_addr+32'(lane)] = port.wdata[8*lane+:8];
        end
      end else begin
        load_transfers++;
        for (int lane = 0; lane < 8; lane++) word[8*lane+:8] = read_byte(byte_addr + 32'(lane));
        due = cycle + longint'($urandom_range(max_delay, 1));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        response.data = word;
        response.due = due;
        responses.push_back(response);
      end
    end

    // Drop outstanding requests in reset
    if (!rst_n) responses.delete();

    cycle++;

    // Answer in request order
    if (responses.size() != 0 && responses[0].due == cycle) begin
      port.rvalid <= 1'b1;
      port.rdata  <= responses[0].data;
      void'(responses.pop_front());
    end else begin
      port.rvalid <= 1'b0;
      port.rdata  <= {$urandom(), $urandom()};
    end

    // Grant like a ready flop, independent of the request
    port.gnt <= ($urandom_range(99, 0) < grant_percent);
  end

endmodule
