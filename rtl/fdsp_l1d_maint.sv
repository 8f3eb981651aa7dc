// Cache maintenance walks and size change

module fdsp_l1d_maint
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fdsp_l1d_cfg_if.maint cfg,
    fdsp_l1d_tag_seq_if.sequencer tag,
    fdsp_l1d_line_if.sequencer line,
    input logic start,
    input logic size_change,
    input logic [2:0] command,
    input logic victim_free,
    input logic writes_idle,
    output logic victim_push,
    output logic victim_way,
    output logic [31:6] victim_line,
    output logic done
);

  localparam int unsigned WAY_SET_BITS = 5;

  typedef enum logic [2:0] {
    MAINT_IDLE,
    MAINT_WALK,
    MAINT_FLUSH,
    MAINT_SWITCH,
    MAINT_FINISH
  } maint_state_e;

  maint_state_e state;
  logic writeback;
  logic invalidate;
  logic block;
  logic resize;
  logic [2:0] new_code;

  // Start decode
  logic start_writeback;
  logic start_invalidate;
  logic start_block;
  logic [SET_BITS:0] sets;
  logic [31:0] block_first;
  logic [31:6] block_last;
  logic start_empty;

  // Walk position
  logic walk_valid;
  set_t walk_set;
  logic walk_way;
  logic [31:6] walk_line;
  set_t last_set;
  logic [31:6] last_line;
  set_t walk_index;
  logic walk_last;

  // Lookup stage
  logic look_valid;
  set_t look_set;
  logic look_way;
  logic [31:6] look_line;
  logic look_tag_fresh;
  tag_t [WAYS-1:0] look_tag_held;
  tag_t [WAYS-1:0] look_tags;
  logic [WAYS-1:0] way_match;
  logic look_hit;
  logic hit_way;
  logic hit_dirty;
  logic needs_write;
  logic stall;
  row_t [WAYS-1:0] way_row;

  // Decode the command
  assign start_writeback = size_change || command[CMD_WRITEBACK_BIT];
  assign start_invalidate = size_change || command[CMD_INVALIDATE_BIT];
  assign start_block = !size_change && command[CMD_BLOCK_BIT];
  assign sets = sets_of(cfg.size_code);

  // Find the first and last line of the block range
  assign block_first = cfg.maint_addr & ~32'h3;
  assign block_last = 26'((block_first + {14'b0, cfg.maint_count, 2'b00} - 32'd1) >> 6);

  assign start_empty = sets == '0 || (start_block && cfg.maint_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= MAINT_IDLE;
    end else begin
      case (state)
        MAINT_IDLE: begin
          if (start && !start_writeback && !start_invalidate) begin
            state <= MAINT_FINISH;
          end else if (start && start_empty) begin
            state <= MAINT_FLUSH;
          end else if (start) begin
            state <= MAINT_WALK;
          end
        end
        MAINT_WALK: begin
          if (!walk_valid && !look_valid) begin
            state <= MAINT_FLUSH;
          end
        end
        MAINT_FLUSH: begin
          if (!victim_push && writes_idle) begin
            state <= resize ? MAINT_SWITCH : MAINT_FINISH;
          end
        end
        default: state <= MAINT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start && state == MAINT_IDLE) begin
      writeback <= start_writeback;
      invalidate <= start_invalidate;
      block <= start_block;
      resize <= size_change;
      new_code <= size_clamp(command);
      last_set <= set_t'(sets - 1'b1);
      last_line <= block_last;
    end
  end

  // Step through the sets and ways, or the lines of the range
  assign walk_index = block ? set_of(cfg.size_code, {walk_line, 3'b000}) : walk_set;
  assign walk_last  = block ? walk_line == last_line : walk_way && walk_set == last_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
    end else if (start && state == MAINT_IDLE) begin
      walk_valid <= (start_writeback || start_invalidate) && !start_empty;
    end else if (walk_valid && !stall && walk_last) begin
      walk_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start && state == MAINT_IDLE) begin
      walk_set  <= '0;
      walk_way  <= 1'b0;
      walk_line <= block_first[31:6];
    end else if (walk_valid && !stall) begin
      walk_way  <= !walk_way;
      walk_set  <= walk_way ? walk_set + 1'b1 : walk_set;
      walk_line <= walk_line + 1'b1;
    end
  end

  // Read both tags of the next line's set
  assign tag.read = walk_valid && !stall;
  assign tag.read_set = walk_index;

  // Move the line into the lookup stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else if (!stall) begin
      look_valid <= walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_tag_fresh <= 1'b0;
    end else begin
      look_tag_fresh <= !stall;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      look_set  <= walk_index;
      look_way  <= walk_way;
      look_line <= walk_line;
    end else begin
      look_tag_held <= look_tags;
    end
  end

  // Hold the tags while the line waits, because the tag RAM output is only valid in the cycle
  // after its read.
  assign look_tags = look_tag_fresh ? tag.read_tag : look_tag_held;

  // Look up the line
  assign tag.state_set = look_set;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_match[way] = tag.state_valid[way] && look_tags[way] == look_line[31:TAG_LSB];
      way_row[way]   = line_row(cfg.size_code, 1'(way), look_set);
    end
  end

  assign hit_way = block ? way_match[1] : look_way;
  assign look_hit = look_valid && (block ? |way_match : tag.state_valid[look_way]);
  assign hit_dirty = tag.state_dirty[hit_way];
  assign needs_write = look_hit && writeback && hit_dirty;
  assign stall = needs_write && !victim_free;

  // Write back and clear the line
  assign tag.update = look_hit && !stall && (invalidate || needs_write);
  assign tag.update_set = look_set;
  assign tag.update_way = hit_way;
  assign tag.update_valid = !invalidate;
  assign tag.update_dirty = 1'b0;

  assign line.en = (needs_write && !stall) ? '1 : '0;
  assign line.we = 1'b0;
  assign line.row = way_row[hit_way];
  assign line.wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_push <= 1'b0;
    end else begin
      victim_push <= needs_write && !stall;
    end
  end

  always_ff @(posedge clk) begin
    if (needs_write && !stall) begin
      victim_way  <= hit_way;
      victim_line <= block ? look_line : {look_tags[hit_way], look_set[WAY_SET_BITS-1:0]};
    end
  end

  // Switch the size once every write is answered
  assign cfg.size_write = state == MAINT_SWITCH;
  assign cfg.size_write_code = new_code;
  assign tag.invalidate_all = state == MAINT_SWITCH;

  assign tag.write = 1'b0;
  assign tag.write_set = '0;
  assign tag.write_way = 1'b0;
  assign tag.write_tag = '0;
  assign tag.lru_touch = 1'b0;
  assign tag.lru_set = '0;
  assign tag.lru_way = 1'b0;

  assign done = state == MAINT_SWITCH || state == MAINT_FINISH;

endmodule
