// Tag and line-state access of the miss and maintenance units

interface fdsp_l1d_tag_seq_if;
  import fdsp_l1d_pkg::*;

  // Tag read of port A's copy, both ways, data in the next cycle
  logic read;
  set_t read_set;
  tag_t [WAYS-1:0] read_tag;

  // Tag write into both copies
  logic write;
  set_t write_set;
  logic write_way;
  tag_t write_tag;

  // Line state of one set, combinational
  set_t state_set;
  logic [WAYS-1:0] state_valid;
  logic [WAYS-1:0] state_dirty;
  logic state_lru;

  // Line state update
  logic update;
  set_t update_set;
  logic update_way;
  logic update_valid;
  logic update_dirty;
  logic lru_touch;
  set_t lru_set;
  logic lru_way;
  logic invalidate_all;

  modport sequencer(
      output read,
      output read_set,
      input read_tag,
      output write,
      output write_set,
      output write_way,
      output write_tag,
      output state_set,
      input state_valid,
      input state_dirty,
      input state_lru,
      output update,
      output update_set,
      output update_way,
      output update_valid,
      output update_dirty,
      output lru_touch,
      output lru_set,
      output lru_way,
      output invalidate_all
  );

  modport tags(
      input read,
      input read_set,
      output read_tag,
      input write,
      input write_set,
      input write_way,
      input write_tag,
      input state_set,
      output state_valid,
      output state_dirty,
      output state_lru,
      input update,
      input update_set,
      input update_way,
      input update_valid,
      input update_dirty,
      input lru_touch,
      input lru_set,
      input lru_way,
      input invalidate_all
  );
endinterface
