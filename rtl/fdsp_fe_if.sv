// Front end to dispatcher

interface fdsp_fe_if;
  import fdsp_pkg::*;

  localparam int unsigned NUM_STREAMS = 2;
  localparam int unsigned POSITIONS = 2;

  // Expanded packets by stream id and position
  logic cur_sid;
  xpkt_t [NUM_STREAMS-1:0][POSITIONS-1:0] xpkt;
  logic [NUM_STREAMS-1:0] first_pos;
  logic [NUM_STREAMS-1:0][3:0] slot_ptr;

  // Oldest pending branch target (level) and its issue cycles left
  logic tgt_req_valid;
  logic [31:0] tgt_req_addr;
  logic [2:0] tgt_req_left;

  // Consumption by DP
  logic take;
  logic take_tgt;
  logic take_retire;
  logic [3:0] take_ptr;
  logic starved_cur;
  logic take_ready;

  // Restart at a vector
  logic redirect;
  logic [31:0] redirect_addr;

  modport fe(
      output cur_sid,
      output xpkt,
      output first_pos,
      output slot_ptr,
      input tgt_req_valid,
      input tgt_req_addr,
      input tgt_req_left,
      input take,
      input take_tgt,
      input take_retire,
      input take_ptr,
      input starved_cur,
      input take_ready,
      input redirect,
      input redirect_addr
  );

  modport dp(
      input cur_sid,
      input xpkt,
      input first_pos,
      input slot_ptr,
      output tgt_req_valid,
      output tgt_req_addr,
      output tgt_req_left,
      output take,
      output take_tgt,
      output take_retire,
      output take_ptr,
      output starved_cur,
      output take_ready,
      output redirect,
      output redirect_addr
  );
endinterface
