// Sticky flag timing

// MVC reads and clears of LMR and FPCR in each cycle around an instruction that raises a flag
class flag_timing_test extends fdsp_test;
  localparam bit [31:0] RESULT_ADDR = 32'h0000_6000;
  localparam int READ = 1;
  localparam int CLEAR = 2;

  // The flag instructions, their latency, the register they flag and its values
  typedef struct {
    string what;
    word_t instr;
    int latency;
    int ctl;
    bit [31:0] clear_value;
    bit [31:0] flag_value;
  } flag_case_t;

  int results = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Load the operands on both sides
  function void operands();
    // Lanes of 0x7FFF plus 1 saturate
    constant_pair(4, 32'h7FFF_7FFF, 4, 32'h7FFF_7FFF);
    constant_pair(5, 32'h7FFF_7FFF, 5, 32'h8000_8000);
    constant_pair(6, 32'h0001_0001, 6, 32'hFFFF_FFFF);
    constant_pair(7, 32'h0001_0001, 7, 32'hFFFF_FFFF);

    // Largest finite plus itself overflows, 1 + 2^-30 is inexact
    constant_pair(8, 32'h7F7F_FFFF, 8, 32'hFF7F_FFFF);
    constant_pair(9, 32'h3F80_0000, 9, 32'hBF80_0000);
    constant_pair(10, 32'h7F7F_FFFF, 10, 32'hFF7F_FFFF);
    constant_pair(11, 32'h3080_0000, 11, 32'hB080_0000);

    // -32768 in every 16-bit lane for the .M saturating forms
    for (int index = 12; index < 16; index++) constant_pair(index, 32'h8000_8000, index, 32'h8000_8000);

    // MVC values: LMR with SAT and without SATF, FPCR cleared; A22 points at the results
    constant_pair(22, RESULT_ADDR, 22, 32'h1);
    constant_pair(23, 32'h0, 23, 32'h0);
  endfunction

  function void cases(ref flag_case_t list[$]);
    list.push_back('{"ADDV .L1", lane(OPC_ADDV, 16, U_L1, 6, 4, 16), 1, CTL_LMR, 1, 3});
    list.push_back('{"SUBV .L2", lane(OPC_SUBV, 16, U_L2, 6, 4, 16), 1, CTL_LMR, 1, 3});
    list.push_back('{"FADD2 .L1", fadd2(U_L1, 10, 8, 16), 4, CTL_FPCR, 0, 32'hA0});
    list.push_back('{"FADD2 .L2", fadd2(U_L2, 10, 8, 16), 4, CTL_FPCR, 0, 32'hA0});
    list.push_back('{"MPYR8 .M1", mpyr8(U_M1, 12, 12, 16), 4, CTL_LMR, 1, 3});
    list.push_back('{"DOTP4 .M2", dotp4(U_M2, 12, 12, 16), 4, CTL_LMR, 1, 3});
  endfunction

  // Store A20 to the next result word and expect value there
  function void result(string what, bit [31:0] value);
    void'(prog.pkt(st(LS_W, AM_CST_POST, U_D1, 1, 22, 20)));
    expect_word(what, RESULT_ADDR + 4 * results, value);
    results++;
  endfunction

  // One flag instruction in cycle t, the MVC in cycle t + offset
  function void one_case(flag_case_t item, int offset, int action);
    word_t read_word;
    word_t clear_word;
    string label;
    bit flag_seen;
    bit flag_kept;
    label = $sformatf("%s, MVC %s in t+%0d", item.what,
                      action == READ ? "read" : action == CLEAR ? "clear" : "read and clear", offset);
    read_word  = mvc_from(U_S1, item.ctl, 20);
    clear_word = mvc_to(U_S2, item.ctl, item.ctl == CTL_LMR ? 22 : 23);

    // Start from a settled register without flags
    void'(prog.pkt(mvc_to(U_S2, item.ctl, item.ctl == CTL_LMR ? 22 : 23)));
    void'(prog.pkt(nop(1)));

    // The flag instruction, then the MVC
    prog.add(item.instr);
    if (offset > 0) begin
      void'(prog.endp());
      if (offset > 1) void'(prog.pkt(nop(offset - 1)));
    end
    if (action & READ) prog.add(read_word);
    if (action & CLEAR) prog.add(clear_word);
    void'(prog.endp());
    void'(prog.pkt(nop(6)));

    // A read in t+L+1 or later sees the flag; a clear there replaces it
    flag_seen = offset >= item.latency + 1;
    flag_kept = !(action & CLEAR) || offset <= item.latency;
    if (action & READ) result({label, ", value read"}, flag_seen ? item.flag_value : item.clear_value);
    void'(prog.pkt(mvc_from(U_S1, item.ctl, 20)));
    result({label, ", value after"}, flag_kept ? item.flag_value : item.clear_value);
  endfunction

  virtual function void build();
    flag_case_t list[$];
    prologue();
    operands();
    cases(list);
    foreach (list[index]) begin
      for (int offset = list[index].latency - 1; offset <= list[index].latency + 2; offset++) begin
        one_case(list[index], offset, READ);
        one_case(list[index], offset, CLEAR);
        one_case(list[index], offset, READ | CLEAR);
      end
    end
    $display("[%s] %0d flag cases", name, results);
    epilogue();
  endfunction
endclass
