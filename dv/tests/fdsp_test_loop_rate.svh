// Loop rate at zero wait

// Loops of N execute packets of K 32-bit instructions each, with no header. Each loop sits
// at the same offset from the base of its region as its start address from 0x20000, so the
// addresses agree in their low 12 bits.
class loop_rate_test extends loop_rate_base;
  int length;
  int sizes[$];
  bit [31:0] offsets[$];

  // Instructions a packet of each loop, in region order
  int loop_sizes[$];

  function new(string test_name, int unsigned test_seed, int packets, int instructions[$],
               bit [31:0] starts[$]);
    super.new(test_name, test_seed);
    length = packets;
    sizes = instructions;
    offsets = starts;
  endfunction

  virtual function string columns_heading();
    return "  K";
  endfunction

  virtual function string columns(int index);
    return $sformatf("%3d", loop_sizes[index]);
  endfunction

  // Slot instructions in the order they are taken
  function word_t slot(int position);
    case (position)
      0: return ld(LS_DW, AM_CST_POST, U_D1, 1, 4, 10);
      1: return rr(OPC_XOR, U_L2, 10, 12, 12);
      2: return rr(OPC_ADD, U_S2, 11, 13, 13);
      3: return firs4a(U_M1, 14, 20, 16);
      4: return firs4a(U_M2, 14, 20, 16);
      5: return ld(LS_DW, AM_CST_POST, U_D2, 1, 4, 10);
      6: return rr(OPC_XOR, U_L1, 10, 12, 12);
      default: return rr(OPC_ADD, U_S1, 11, 13, 13);
    endcase
  endfunction

  // One loop. The branch is in packet N-6 with the count on .L1 beside it, or for K = 1
  // in the next packet, so that the branch reads 39 down to 0 either way.
  function void loop(string name, int size);
    int branch_at;
    branch_at = length - 6;
    prog.label(name);
    for (int packet = 0; packet < length; packet++) begin
      if (packet == branch_at) begin
        prog.add_b(U_S1, name, C_A1);
        if (size > 1) prog.add(rk(OPC_ADDK, U_L1, -1, 1, 1));
        for (int position = 0; position < size - 2; position++) prog.add(slot(position));
      end else if (size == 1 && packet == branch_at + 1) begin
        prog.add(rk(OPC_ADDK, U_L1, -1, 1, 1));
      end else begin
        for (int position = 0; position < size; position++) prog.add(slot(position));
      end
      void'(prog.endp());
    end
  endfunction

  virtual function void build();
    int count;
    count = sizes.size() * offsets.size();
    begin_program("rate_setup_0");

    foreach (sizes[size_index]) begin
      foreach (offsets[offset_index]) begin
        int index;
        int size;
        bit [31:0] start;
        bit [31:0] packets[$];
        index = loop_sizes.size();
        size  = sizes[size_index];
        start = region(index) + offsets[offset_index];
        loop_sizes.push_back(size);

        // Count, load bases, then the loop right behind them
        setup($sformatf("rate_setup_%0d", index), index, start);
        loop($sformatf("rate_loop_%0d", index), size);
        for (int packet = 0; packet < length; packet++) packets.push_back(start + 4 * size * packet);
        void'(add_loop(packets, start + 4 * length * size - 4,
                       $sformatf("%0d instructions a packet", size)));

        // On to the next region
        if (index < count - 1) branch_to($sformatf("rate_setup_%0d", index + 1));
      end
    end
    $display("[%s] %0d loops of %0d packets, %0d iterations each, from %h, held to %s cycles", name,
             count, length, ITERATIONS, loop_starts[0], limit());
    epilogue();
  endfunction
endclass

function automatic fdsp_test create_loop_rate_test(string name, int unsigned seed);
  loop_rate_test created;
  case (name)
    "loop_rate_n6", "loop_rate_n7", "loop_rate_n9", "loop_rate_n12", "loop_rate_n16",
        "loop_rate_n24":
    created = new(name, seed, name.substr(11, name.len() - 1).atoi(), '{1, 4, 7, 8}, '{
                  32'h0C, 32'h10, 32'h14, 32'h18, 32'h1C, 32'h20, 32'h24, 32'h28});
    "loop_rate_aligned": created = new(name, seed, 6, '{8}, '{32'h20});
    default: return null;
  endcase
  return created;
endfunction
