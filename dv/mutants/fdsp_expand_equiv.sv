// Packet expansion with flat ports

module fdsp_expand_equiv
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cur_sid_in,
    input logic [1:0] head_valid,
    input logic [1:0][FETCH_BITS-1:0] head_data,
    input logic [1:0][31:5] head_addr,
    output logic [1:0] pop,
    output logic [1:0] taken,
    output logic [2:0] tgt_left,
    output logic cur_starved,
    output logic redirect_out,
    output logic [31:1] redirect_out_addr,
    output logic switch_tgt,
    output logic tgt_start,
    output logic [31:1] tgt_addr,
    output logic tgt_stop,

    output logic cur_sid,
    output xpkt_t [1:0][1:0] xpkt,
    output logic [1:0] first_pos,
    output logic [1:0][3:0] slot_ptr,
    input logic tgt_req_valid,
    input logic [31:0] tgt_req_addr,
    input logic [2:0] tgt_req_left,
    input logic take,
    input logic take_tgt,
    input logic take_retire,
    input logic [3:0] take_ptr,
    input logic starved_cur,
    input logic take_ready,
    input logic redirect,
    input logic [31:0] redirect_addr
);

  fdsp_fbuf_if fbuf ();
  fdsp_fe_if fe ();

  fdsp_expand u_expand (
      .clk(clk),
      .rst_n(rst_n),
      .fbuf(fbuf.px),
      .fe(fe.fe)
  );

  // Fetch buffer side
  assign fbuf.cur_sid = cur_sid_in;
  assign fbuf.head_valid = head_valid;
  assign fbuf.head_data = head_data;
  assign fbuf.head_addr = head_addr;
  assign pop = fbuf.pop;
  assign taken = fbuf.taken;
  assign tgt_left = fbuf.tgt_left;
  assign cur_starved = fbuf.cur_starved;
  assign redirect_out = fbuf.redirect;
  assign redirect_out_addr = fbuf.redirect_addr;
  assign switch_tgt = fbuf.switch_tgt;
  assign tgt_start = fbuf.tgt_start;
  assign tgt_addr = fbuf.tgt_addr;
  assign tgt_stop = fbuf.tgt_stop;

  // Dispatcher side
  assign cur_sid = fe.cur_sid;
  assign xpkt = fe.xpkt;
  assign first_pos = fe.first_pos;
  assign slot_ptr = fe.slot_ptr;
  assign fe.tgt_req_valid = tgt_req_valid;
  assign fe.tgt_req_addr = tgt_req_addr;
  assign fe.tgt_req_left = tgt_req_left;
  assign fe.take = take;
  assign fe.take_tgt = take_tgt;
  assign fe.take_retire = take_retire;
  assign fe.take_ptr = take_ptr;
  assign fe.starved_cur = starved_cur;
  assign fe.take_ready = take_ready;
  assign fe.redirect = redirect;
  assign fe.redirect_addr = redirect_addr;

endmodule
