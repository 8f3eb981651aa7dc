// Fetch buffer to expansion

interface fdsp_fbuf_if;
  import fdsp_pkg::*;

  localparam int unsigned NUM_STREAMS = 2;

  // Stream that DP reads
  logic cur_sid;

  // Oldest buffered packet of each stream, by stream id
  logic [NUM_STREAMS-1:0] head_valid;
  logic [NUM_STREAMS-1:0][FETCH_BITS-1:0] head_data;
  logic [NUM_STREAMS-1:0][31:5] head_addr;
  logic [NUM_STREAMS-1:0] pop;

  // Execute packets DP takes from each stream, for the request order
  logic [NUM_STREAMS-1:0] taken;

  // Issue cycles before the oldest pending target, 0 when it is due
  logic [2:0] tgt_left;

  // DP waited last cycle for more of the current stream
  logic cur_starved;

  // Stream commands, applied at the end of the cycle
  logic redirect;
  logic [31:1] redirect_addr;
  logic switch_tgt;
  logic tgt_start;
  logic [31:1] tgt_addr;
  logic tgt_stop;

  modport fetch(
      output cur_sid,
      output head_valid,
      output head_data,
      output head_addr,
      input pop,
      input taken,
      input tgt_left,
      input cur_starved,
      input redirect,
      input redirect_addr,
      input switch_tgt,
      input tgt_start,
      input tgt_addr,
      input tgt_stop
  );

  modport px(
      input cur_sid,
      input head_valid,
      input head_data,
      input head_addr,
      output pop,
      output taken,
      output tgt_left,
      output cur_starved,
      output redirect,
      output redirect_addr,
      output switch_tgt,
      output tgt_start,
      output tgt_addr,
      output tgt_stop
  );
endinterface
