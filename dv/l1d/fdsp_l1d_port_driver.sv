// Data port driver

module fdsp_l1d_port_driver
  import fdsp_l1d_ref_pkg::*;
  import fdsp_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    output logic        req,
    input  logic        gnt,
    output logic        we,
    output logic [31:3] addr,
    output logic [ 7:0] be,
    output logic [63:0] wdata
);

  // Accesses waiting to be requested
  access_t queue[$];

  fdsp_rng rng;
  int rate_percent = 100;
  bit holding = 1'b0;
  longint unsigned granted = 0;

  initial begin
    rng = new(PORT + 1);
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    be = '0;
    wdata = '0;
  end

  task automatic configure(input int unsigned seed);
    rng = new(seed ^ (32'hD0A7_0000 + PORT));
  endtask

  function automatic void push(input bit store, input logic [31:3] dword, input logic [7:0] enables,
                               input logic [63:0] data);
    access_t access;
    access.port = PORT;
    access.we = store;
    access.addr = dword;
    access.be = enables;
    access.wdata = data;
    access.cycle = 0;
    queue.push_back(access);
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && !holding;
  endfunction

  // Fill bytes that are not enabled with noise, as the cluster leaves them undefined
  function automatic logic [63:0] noise(logic [63:0] data, logic [7:0] enables);
    return (data & byte_mask(enables)) | (rng.next64() & ~byte_mask(enables));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Drop the request and the queue at reset, as the cluster does
      req <= 1'b0;
      holding = 1'b0;
      queue.delete();
    end else begin
      if (req && gnt) begin
        holding = 1'b0;
        granted++;
      end

      // Present the next access at the drawn rate, or noise without a request
      if (!holding && queue.size() > 0 && rng.chance(rate_percent)) begin
        access_t access;
        access = queue.pop_front();
        holding = 1'b1;
        we <= access.we;
        addr <= access.addr;
        be <= access.be;
        wdata <= access.we ? noise(access.wdata, access.be) : rng.next64();
      end else if (!holding) begin
        we <= rng.chance(50);
        addr <= 29'(rng.next());
        be <= 8'(rng.next());
        wdata <= rng.next64();
      end
      req <= holding;
    end
  end

endmodule
