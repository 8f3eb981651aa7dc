// Tag copy and line state of one data port

interface fdsp_l1d_tag_port_if #(
    parameter int unsigned SEQ_BITS = 4
);
  import fdsp_l1d_pkg::*;

  localparam int unsigned AGE_BITS = SEQ_BITS + 1;
  localparam int unsigned LINE_UPDATES = 3;

  // Tag read in C0, both ways, data in M1
  logic read;
  set_t read_set;
  tag_t [WAYS-1:0] read_tag;

  // Valid bits of the M1 set
  set_t state_set;
  logic [WAYS-1:0] state_valid;

  // Hits that make their way most recently used at this edge, a load's in M1 and a store's at
  // the edge that it wins
  logic [LINE_UPDATES-1:0] touch;
  set_t [LINE_UPDATES-1:0] touch_set;
  logic [LINE_UPDATES-1:0] touch_way;
  logic [LINE_UPDATES-1:0][AGE_BITS-1:0] touch_age;

  // Store hits that write their bank at this edge
  logic [LINE_UPDATES-1:0] dirty;
  set_t [LINE_UPDATES-1:0] dirty_set;
  logic [LINE_UPDATES-1:0] dirty_way;

  modport port(
      output read,
      output read_set,
      input read_tag,
      output state_set,
      input state_valid,
      output touch,
      output touch_set,
      output touch_way,
      output touch_age,
      output dirty,
      output dirty_set,
      output dirty_way
  );

  modport tags(
      input read,
      input read_set,
      output read_tag,
      input state_set,
      output state_valid,
      input touch,
      input touch_set,
      input touch_way,
      input touch_age,
      input dirty,
      input dirty_set,
      input dirty_way
  );
endinterface
