// Tag copy and line state of one data port

interface fdsp_l1d_tag_port_if;
  import fdsp_l1d_pkg::*;

  localparam int unsigned DIRTY_UPDATES = 3;

  // Tag read in C0, both ways, data in M1
  logic read;
  set_t read_set;
  tag_t [WAYS-1:0] read_tag;

  // Valid bits of the M1 set
  set_t state_set;
  logic [WAYS-1:0] state_valid;

  // Hit in M1 makes its way most recently used
  logic touch;
  set_t touch_set;
  logic touch_way;

  // Store hits that write their bank at this edge
  logic [DIRTY_UPDATES-1:0] dirty;
  set_t [DIRTY_UPDATES-1:0] dirty_set;
  logic [DIRTY_UPDATES-1:0] dirty_way;

  modport port(
      output read,
      output read_set,
      input read_tag,
      output state_set,
      input state_valid,
      output touch,
      output touch_set,
      output touch_way,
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
      input dirty,
      input dirty_set,
      input dirty_way
  );
endinterface
