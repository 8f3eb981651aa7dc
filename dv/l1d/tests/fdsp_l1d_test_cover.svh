// Directed cases for the controller's cover points

// A write error recorded at the edge of a clear, swept over the clear's grant cycle
task automatic test_cover_clear_write_error();
  logic [31:0] posted;
  int recorded;
  int cleared;
  set_port_rates(100, 100);
  posted = external_addr(UNCACHED_REGION, 0, 5, 2);

  // Answer every request one cycle after it is accepted, so that each offset lands on one edge
  set_memory(100, 1, 0);
  recorded = 0;
  cleared = 0;
  for (int offset = 0; offset < 16; offset++) begin
    longint t;
    longint at;
    logic [63:0] record;
    logic [31:0] info;

    // Post a failing store on port A and clear the record from port B behind it
    set_errors(0, 100);
    @(negedge clk);
    store(PORT_A, posted, rng.next64(), 8'hFF);
    idle(offset);
    clear_faults(PORT_B);
    drain();
    set_errors(0, 0);
    idle(8);

    // Read the record: the clear either came after the error or was applied before it
    @(negedge clk);
    t = this_cycle();
    read_faults(PORT_A);
    drain();
    at = next_rvalid(PORT_A, t + 2, this_cycle() - 1);
    directed_check(at > 0, $sformatf("offset %0d: no data for the record read granted from cycle %0d",
                                     offset, t));
    record = at > 0 ? port_trace_at(at).rdata[PORT_A] : '0;
    info = record[63:32];
    if (info[0]) begin
      recorded++;
      directed_check(info[11:1] == {4'd0, 4'(CAUSE_WRITE_ERROR), 1'b1, 1'b0, 1'b0} &&
                         record[31:3] == posted[31:3],
                     $sformatf("offset %0d: record %h, expected the write error of port A at %h",
                               offset, record, posted));
    end else begin
      cleared++;
      directed_check(info[1] == 1'b0, $sformatf("offset %0d: overflow set in an empty record %h",
                                                offset, record));
    end

    // Clear with nothing in flight, so that the model knows the record again
    clear_faults(PORT_A);
    drain();
    directed_check(!model.record_unknown && !model.fault_valid,
                   $sformatf("offset %0d: the model still holds a fault after the clear", offset));
    $display("[%s] clear %0d cycles after the store: record %h", test_name, offset, record);
  end

  // Both orders must have been seen over the sweep
  directed_check(recorded > 0 && cleared > 0,
                 $sformatf("the sweep left %0d records and %0d empty records", recorded, cleared));
endtask

// Run a case of this file by name, and say whether the name is one of them
task automatic run_cover_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "cover_clear_write_error": test_cover_clear_write_error();
    default: known = 1'b0;
  endcase
endtask
