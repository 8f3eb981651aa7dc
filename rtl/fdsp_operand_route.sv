// Operand read and late select

module fdsp_operand_route
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fdsp_issue_if.route issue,
    fdsp_rfrd_if.route rf_a,
    fdsp_rfrd_if.route rf_b,
    fdsp_wport_if.dst wp_a_l,
    fdsp_wport_if.dst wp_a_s,
    fdsp_wport_if.dst wp_a_lf,
    fdsp_wport_if.dst wp_a_sf,
    fdsp_wport_if.dst wp_a_m,
    fdsp_wport_if.dst wp_a_d,
    fdsp_wport_if.dst wp_a_ld,
    fdsp_wport_if.dst wp_b_l,
    fdsp_wport_if.dst wp_b_s,
    fdsp_wport_if.dst wp_b_lf,
    fdsp_wport_if.dst wp_b_sf,
    fdsp_wport_if.dst wp_b_m,
    fdsp_wport_if.dst wp_b_d,
    fdsp_wport_if.dst wp_b_ld,
    fdsp_opnd_if.route op_l1,
    fdsp_opnd_if.route op_s1,
    fdsp_opnd_if.route op_m1,
    fdsp_opnd_if.route op_d1,
    fdsp_opnd_if.route op_l2,
    fdsp_opnd_if.route op_s2,
    fdsp_opnd_if.route op_m2,
    fdsp_opnd_if.route op_d2,
    fdsp_acc_if.route acc_m1,
    fdsp_acc_if.route acc_m2
);

  localparam int unsigned WORDS = 4;
  localparam int unsigned NUM_PREDS = 3;

  // Operands of one side
  localparam int unsigned OPERANDS = 9;
  localparam int unsigned O_L_RD1 = 0;
  localparam int unsigned O_L_RD2 = 1;
  localparam int unsigned O_S_RD1 = 2;
  localparam int unsigned O_S_RD2 = 3;
  localparam int unsigned O_M_RD1 = 4;
  localparam int unsigned O_M_RD2 = 5;
  localparam int unsigned O_D_RD1 = 6;
  localparam int unsigned O_D_RD2 = 7;
  localparam int unsigned O_D_RD3 = 8;

  // Register file read ports
  localparam int unsigned PAIR_L_RD1 = 0;
  localparam int unsigned PAIR_L_RD2 = 1;
  localparam int unsigned PAIR_S_RD1 = 2;
  localparam int unsigned PAIR_S_RD2 = 3;
  localparam int unsigned PAIR_D_RD3 = 4;
  localparam int unsigned PAIR_CROSS = 5;
  localparam int unsigned QUAD_M_RD1 = 0;
  localparam int unsigned QUAD_M_RD2 = 1;
  localparam int unsigned SINGLE_D_RD1 = 0;
  localparam int unsigned SINGLE_D_RD2 = 1;

  // Candidate result words of one side, by port and word
  typedef logic [NUM_WPORTS-1:0][WORDS-1:0] hits_t;
  typedef logic [NUM_WPORTS-1:0][WORDS-1:0][XLEN-1:0] cand_t;
  typedef logic [WORDS-1:0][XLEN-1:0] quad_t;

  // Result registers staged for the lat-4 and lat-5 ports
  typedef struct packed {
    wr_spec_t lf;
    wr_spec_t sf;
    wr_spec_t m;
    wr_spec_t ld;
  } long_t;

  wres_t [SIDES-1:0][NUM_WPORTS-1:0] wres;
  wr_spec_t [SIDES-1:0][NUM_WPORTS-1:0] next_spec;
  cand_t [SIDES-1:0] cand_data;
  hits_t [SIDES-1:0] cand_nonzero;

  logic [PACKET_UNITS-1:0] dc_valid;
  rd_spec_t [PACKET_UNITS-1:0] dc_rd1;
  rd_spec_t [PACKET_UNITS-1:0] dc_rd2;
  rd_spec_t [PACKET_UNITS-1:0] dc_rd3;
  logic [PACKET_UNITS-1:0] dc_cst;
  logic [PACKET_UNITS-1:0][XLEN-1:0] dc_cst_value;
  logic [PACKET_UNITS-1:0] e1_valid;
  logic [PACKET_UNITS-1:0] e1_commit;
  wr_spec_t [PACKET_UNITS-1:0] e1_wr;
  wr_spec_t [PACKET_UNITS-1:0] e1_wr_base;
  creg_e [PACKET_UNITS-1:0] e1_creg;
  logic [PACKET_UNITS-1:0] e1_z;

  // Result words that land with a short write, dropped when E1 is annulled
  localparam hits_t SHORT_WRITES = short_words();

  long_t [SIDES-1:0] e1_long;
  long_t [SIDES-1:0] e2_long;
  long_t [SIDES-1:0] e3_long;
  long_t [SIDES-1:0] e4_long;
  wr_spec_t [SIDES-1:0] e5_ld;

  logic [SIDES-1:0][5:0][1:0][XLEN-1:0] pair_data;
  quad_t [SIDES-1:0][1:0] quad_data;
  logic [SIDES-1:0][1:0][31:0] single_data;
  logic [SIDES-1:0][NUM_PREDS-1:0][31:0] pred_data;
  logic [SIDES-1:0][5:0][4:0] pair_addr;
  logic [SIDES-1:0][1:0][4:0] quad_addr;
  logic [SIDES-1:0][1:0][4:0] single_addr;
  logic [SIDES-1:0][4:0] cross_num;
  quad_t [SIDES-1:0][OPERANDS-1:0] own_file;

  quad_t [SIDES-1:0][OPERANDS-1:0] operand;
  logic [SIDES-1:0][NUM_PREDS-1:0] pred_nonzero;

  function automatic int unsigned opnd_words(input int unsigned o);
    case (o)
      O_M_RD1, O_M_RD2: return 4;
      O_D_RD1, O_D_RD2: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic logic opnd_crosses(input int unsigned o);
    return (o == O_L_RD2) || (o == O_S_RD2) || (o == O_M_RD2) || (o == O_D_RD3);
  endfunction

  function automatic int unsigned opnd_unit(input int unsigned o);
    case (o)
      O_L_RD1, O_L_RD2: return int'(UNIT_L);
      O_S_RD1, O_S_RD2: return int'(UNIT_S);
      O_M_RD1, O_M_RD2: return int'(UNIT_M);
      default: return int'(UNIT_D);
    endcase
  endfunction

  function automatic logic opnd_is_rd1(input int unsigned o);
    return (o == O_L_RD1) || (o == O_S_RD1) || (o == O_M_RD1) || (o == O_D_RD1);
  endfunction

  function automatic rd_spec_t opnd_spec(input rd_spec_t rd1, input rd_spec_t rd2,
                                         input rd_spec_t rd3, input int unsigned o);
    case (o)
      O_L_RD1, O_S_RD1, O_M_RD1, O_D_RD1: return rd1;
      O_D_RD3: return rd3;
      default: return rd2;
    endcase
  endfunction

  function automatic int unsigned width_words(input width_e width);
    case (width)
      W32: return 1;
      W64: return 2;
      W128: return 4;
      default: return 0;
    endcase
  endfunction

  // Register held in word w of a pair or quad read
  function automatic logic [4:0] word_reg(input logic [4:0] num, input int unsigned w);
    case (w)
      0: return num;
      1: return {num[4:1], 1'b1};
      default: return {num[4:2], 2'(w)};
    endcase
  endfunction

  // Result words of one side that hold register num
  function automatic hits_t side_hits(input wr_spec_t [NUM_WPORTS-1:0] spec, input logic [4:0] num);
    hits_t hits;
    for (int k = 0; k < NUM_WPORTS; k++) begin
      for (int j = 0; j < WORDS; j++) begin
        hits[k][j] = spec[k].en && (j < wport_words(wport_e'(k))) &&
            wres_holds(spec[k].reg_num, spec[k].width, num, 2'(j));
      end
    end
    return hits;
  endfunction

  function automatic hits_t short_words();
    hits_t words;
    words = '0;
    words[WP_L] = '1;
    words[WP_S] = '1;
    words[WP_D] = '1;
    return words;
  endfunction

  function automatic logic [XLEN-1:0] pick(input hits_t hits, input cand_t data);
    logic [XLEN-1:0] word;
    word = '0;
    for (int k = 0; k < NUM_WPORTS; k++) begin
      for (int j = 0; j < WORDS; j++) begin
        word = word | ({XLEN{hits[k][j]}} & data[k][j]);
      end
    end
    return word;
  endfunction

  function automatic wr_spec_t lat_spec(input logic valid, input wr_spec_t wr,
                                        input logic [2:0] lat);
    wr_spec_t spec;
    spec = wr;
    spec.en = valid && wr.en && (wr.lat == lat);
    return spec;
  endfunction

  // Gather write ports in wport_e order
  assign wres[0][WP_L] = wp_a_l.res;
  assign wres[0][WP_S] = wp_a_s.res;
  assign wres[0][WP_LF] = wp_a_lf.res;
  assign wres[0][WP_SF] = wp_a_sf.res;
  assign wres[0][WP_M] = wp_a_m.res;
  assign wres[0][WP_D] = wp_a_d.res;
  assign wres[0][WP_LD] = wp_a_ld.res;
  assign wres[1][WP_L] = wp_b_l.res;
  assign wres[1][WP_S] = wp_b_s.res;
  assign wres[1][WP_LF] = wp_b_lf.res;
  assign wres[1][WP_SF] = wp_b_sf.res;
  assign wres[1][WP_M] = wp_b_m.res;
  assign wres[1][WP_D] = wp_b_d.res;
  assign wres[1][WP_LD] = wp_b_ld.res;

  // Gather register file reads
  assign pair_data[0] = rf_a.pair_data;
  assign quad_data[0] = rf_a.quad_data;
  assign single_data[0] = rf_a.single_data;
  assign pred_data[0] = rf_a.pred_data;
  assign pair_data[1] = rf_b.pair_data;
  assign quad_data[1] = rf_b.quad_data;
  assign single_data[1] = rf_b.single_data;
  assign pred_data[1] = rf_b.pred_data;
  assign rf_a.pair_addr = pair_addr[0];
  assign rf_a.quad_addr = quad_addr[0];
  assign rf_a.single_addr = single_addr[0];
  assign rf_b.pair_addr = pair_addr[1];
  assign rf_b.quad_addr = quad_addr[1];
  assign rf_b.single_addr = single_addr[1];

  // Gather accumulator reads
  logic [SIDES-1:0] acc_req;
  logic [SIDES-1:0][4:0] acc_num;
  quad_t [SIDES-1:0] acc_file;
  quad_t [SIDES-1:0] acc_value;

  assign acc_req[0] = acc_m1.req;
  assign acc_req[1] = acc_m2.req;
  assign acc_num[0] = acc_m1.reg_num;
  assign acc_num[1] = acc_m2.reg_num;
  assign rf_a.acc_addr = acc_num[0];
  assign rf_b.acc_addr = acc_num[1];
  assign acc_file[0] = rf_a.acc_data;
  assign acc_file[1] = rf_b.acc_data;
  assign acc_m1.data = acc_value[0];
  assign acc_m2.data = acc_value[1];

  // Result registers as candidate words
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < NUM_WPORTS; k++) begin
        for (int j = 0; j < WORDS; j++) begin
          cand_data[s][k][j] = wres[s][k].data[j*XLEN+:XLEN];
          cand_nonzero[s][k][j] = wres[s][k].data[j*XLEN+:XLEN] != '0;
        end
      end
    end
  end

  // Fields of the DC and E1 packets
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      dc_valid[i] = issue.dc_pkt.valid && issue.dc_pkt.uop[i].valid;
      dc_rd1[i] = issue.dc_dec[i].rd1;
      dc_rd2[i] = issue.dc_dec[i].rd2;
      dc_rd3[i] = issue.dc_dec[i].rd3;
      dc_cst[i] = issue.dc_dec[i].src1_cst;
      dc_cst_value[i] = issue.dc_dec[i].cst;
      e1_valid[i] = issue.e1_pkt.valid && issue.e1_pkt.uop[i].valid;
      e1_commit[i] = issue.e1_pred[i] && !issue.e1_kill;
      e1_wr[i] = issue.e1_dec[i].wr;
      e1_wr_base[i] = issue.e1_dec[i].wr_base;
      e1_creg[i] = creg_e'(issue.e1_pkt.uop[i].instr[F_CREG_LO+:3]);
      e1_z[i] = issue.e1_pkt.uop[i].instr[F_Z];
    end
  end

  // Predict each result register load from the packets in E1, E4 and E5
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      int unsigned l;
      int unsigned m;
      int unsigned d;
      l = s * UNITS_PER_SIDE + int'(UNIT_L);
      m = s * UNITS_PER_SIDE + int'(UNIT_M);
      d = s * UNITS_PER_SIDE + int'(UNIT_D);

      e1_long[s].lf = lat_spec(e1_commit[l], e1_wr[l], 3'(LAT_FP));
      e1_long[s].sf = lat_spec(e1_commit[l+1], e1_wr[l+1], 3'(LAT_FP));
      e1_long[s].m = lat_spec(e1_commit[m], e1_wr[m], 3'(LAT_MUL));
      e1_long[s].ld = lat_spec(e1_commit[d], e1_wr[d], 3'(LAT_LOAD));

      // Short writes leave out e1_kill, which arrives too late for the match fan-out. An
      // annulled packet takes the DC packet with it, so nothing reads the false match.
      next_spec[s][WP_L] = lat_spec(issue.e1_pred[l], e1_wr[l], 3'(LAT_INT));
      next_spec[s][WP_S] = lat_spec(issue.e1_pred[l+1], e1_wr[l+1], 3'(LAT_INT));
      next_spec[s][WP_LF] = e4_long[s].lf;
      next_spec[s][WP_SF] = e4_long[s].sf;
      next_spec[s][WP_M] = e4_long[s].m;
      next_spec[s][WP_LD] = e5_ld[s];

      // The base update and the .D arithmetic result share wp_d
      if (e1_wr_base[d].en) begin
        next_spec[s][WP_D] = lat_spec(issue.e1_pred[d], e1_wr_base[d], 3'(LAT_INT));
      end else begin
        next_spec[s][WP_D] = lat_spec(issue.e1_pred[d], e1_wr[d], 3'(LAT_INT));
      end
    end
  end

  // Stage long-latency writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_long <= '0;
      e3_long <= '0;
      e4_long <= '0;
      e5_ld   <= '0;
    end else if (!issue.stall) begin
      e2_long <= e1_long;
      e3_long <= e2_long;
      e4_long <= e3_long;
      for (int s = 0; s < SIDES; s++) e5_ld[s] <= e4_long[s].ld;
    end
  end

  // Read addresses
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      int unsigned l;
      int unsigned m;
      int unsigned d;
      l = s * UNITS_PER_SIDE + int'(UNIT_L);
      m = s * UNITS_PER_SIDE + int'(UNIT_M);
      d = s * UNITS_PER_SIDE + int'(UNIT_D);

      pair_addr[s][PAIR_L_RD1] = dc_rd1[l].reg_num;
      pair_addr[s][PAIR_L_RD2] = dc_rd2[l].reg_num;
      pair_addr[s][PAIR_S_RD1] = dc_rd1[l+1].reg_num;
      pair_addr[s][PAIR_S_RD2] = dc_rd2[l+1].reg_num;
      pair_addr[s][PAIR_D_RD3] = dc_rd3[d].reg_num;
      quad_addr[s][QUAD_M_RD1] = dc_rd1[m].reg_num;
      quad_addr[s][QUAD_M_RD2] = dc_rd2[m].reg_num;
      single_addr[s][SINGLE_D_RD1] = dc_rd1[d].reg_num;
      single_addr[s][SINGLE_D_RD2] = dc_rd2[d].reg_num;

      // Dispatch allows one cross read per direction, so the first one found owns the path
      if (dc_rd2[l].xpath) cross_num[s] = dc_rd2[l].reg_num;
      else if (dc_rd2[l+1].xpath) cross_num[s] = dc_rd2[l+1].reg_num;
      else if (dc_rd2[m].xpath) cross_num[s] = dc_rd2[m].reg_num;
      else cross_num[s] = dc_rd3[d].reg_num;
    end
    pair_addr[0][PAIR_CROSS] = cross_num[1];
    pair_addr[1][PAIR_CROSS] = cross_num[0];
  end

  // File words of each operand
  always_comb begin
    own_file = '0;
    for (int s = 0; s < SIDES; s++) begin
      own_file[s][O_L_RD1][1:0] = pair_data[s][PAIR_L_RD1];
      own_file[s][O_L_RD2][1:0] = pair_data[s][PAIR_L_RD2];
      own_file[s][O_S_RD1][1:0] = pair_data[s][PAIR_S_RD1];
      own_file[s][O_S_RD2][1:0] = pair_data[s][PAIR_S_RD2];
      own_file[s][O_M_RD1] = quad_data[s][QUAD_M_RD1];
      own_file[s][O_M_RD2] = quad_data[s][QUAD_M_RD2];
      own_file[s][O_D_RD1][0] = single_data[s][SINGLE_D_RD1];
      own_file[s][O_D_RD2][0] = single_data[s][SINGLE_D_RD2];
      own_file[s][O_D_RD3][1:0] = pair_data[s][PAIR_D_RD3];
    end
  end

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    for (genvar o = 0; o < OPERANDS; o++) begin : g_opnd
      localparam int unsigned SLOT = s * UNITS_PER_SIDE + opnd_unit(o);
      localparam bit CROSSES = opnd_crosses(o);
      localparam bit TAKES_CST = opnd_is_rd1(o);

      rd_spec_t spec;
      logic xpath;
      logic cst;

      assign spec  = opnd_spec(dc_rd1[SLOT], dc_rd2[SLOT], dc_rd3[SLOT], o);
      assign xpath = CROSSES && spec.xpath;
      assign cst   = TAKES_CST && dc_valid[SLOT] && dc_cst[SLOT];

      for (genvar w = 0; w < WORDS; w++) begin : g_word
        if (w < opnd_words(o)) begin : g_used
          logic [4:0] num;
          logic active;
          logic [XLEN-1:0] file;
          logic [XLEN-1:0] dc_value;
          hits_t dc_own_sel;
          hits_t dc_other_sel;
          logic [XLEN-1:0] e1_value;
          hits_t e1_own_sel;
          hits_t e1_other_sel;
          logic e1_late;

          // Read in DC
          assign num = word_reg(spec.reg_num, w);
          assign active = dc_valid[SLOT] && spec.en && (w < width_words(spec.width));
          if (w < 2) begin : g_pair_word
            assign file = xpath ? pair_data[1-s][PAIR_CROSS][w] : own_file[s][o][w];
          end else begin : g_quad_word
            assign file = own_file[s][o][w];
          end

          always_comb begin
            if (cst) begin
              dc_value = (w == 0) ? dc_cst_value[SLOT] : '0;
            end else if (!active) begin
              dc_value = '0;
            end else begin
              dc_value = file;
            end
          end

          // Match the results that land at the end of DC, so E1 only has to select
          assign dc_own_sel   = (active && !cst && !xpath) ? side_hits(next_spec[s], num) : '0;
          assign dc_other_sel = (active && !cst && xpath) ? side_hits(next_spec[1-s], num) : '0;

          always_ff @(posedge clk) begin
            if (!issue.stall) e1_value <= dc_value;
          end

          always_ff @(posedge clk) begin
            if (!rst_n) begin
              e1_own_sel <= '0;
              e1_other_sel <= '0;
              e1_late <= 1'b0;
            end else if (!issue.stall) begin
              e1_own_sel <= dc_own_sel;
              e1_other_sel <= dc_other_sel;
              e1_late <= (dc_own_sel | dc_other_sel) != '0;
            end
          end

          // Late select in E1
          assign operand[s][o][w] = e1_late ? (pick(
              e1_own_sel, cand_data[s]
          ) | pick(
              e1_other_sel, cand_data[1-s]
          )) : e1_value;
        end else begin : g_unused
          assign operand[s][o][w] = '0;
        end
      end
    end

    // Accumulator quad, read in E3 like a DC operand and selected late in E4
    for (genvar w = 0; w < WORDS; w++) begin : g_acc_word
      hits_t e3_sel;
      logic [XLEN-1:0] e4_file;
      hits_t e4_sel;
      logic e4_late;

      // Unlike an E1 operand, the accumulating instruction outlives an annulled E1 packet, so
      // drop the short writes of that packet here.
      always_comb begin
        e3_sel = '0;
        if (acc_req[s]) e3_sel = side_hits(next_spec[s], {acc_num[s][4:2], 2'(w)});
        if (issue.e1_kill) e3_sel = e3_sel & ~SHORT_WRITES;
      end

      always_ff @(posedge clk) begin
        if (!issue.stall && acc_req[s]) e4_file <= acc_file[s][w];
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          e4_sel  <= '0;
          e4_late <= 1'b0;
        end else if (!issue.stall) begin
          e4_sel  <= e3_sel;
          e4_late <= e3_sel != '0;
        end
      end

      assign acc_value[s][w] = e4_late ? pick(e4_sel, cand_data[s]) : e4_file;
    end

    // Predicate registers
    for (genvar p = 0; p < NUM_PREDS; p++) begin : g_pred
      hits_t dc_sel;
      logic  e1_nonzero;
      hits_t e1_sel;
      logic  e1_late;

      assign dc_sel = side_hits(next_spec[s], 5'(p));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          e1_nonzero <= 1'b0;
          e1_sel <= '0;
          e1_late <= 1'b0;
        end else if (!issue.stall) begin
          e1_nonzero <= pred_data[s][p] != '0;
          e1_sel <= dc_sel;
          e1_late <= dc_sel != '0;
        end
      end

      assign pred_nonzero[s][p] = e1_late ? ((e1_sel & cand_nonzero[s]) != '0) : e1_nonzero;
    end
  end

  // Predicates
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      case (e1_creg[i])
        CREG_NONE: issue.e1_pred[i] = e1_valid[i];
        CREG_A0:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[0][0] ^ e1_z[i]);
        CREG_A1:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[0][1] ^ e1_z[i]);
        CREG_A2:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[0][2] ^ e1_z[i]);
        CREG_B0:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[1][0] ^ e1_z[i]);
        CREG_B1:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[1][1] ^ e1_z[i]);
        CREG_B2:   issue.e1_pred[i] = e1_valid[i] && (pred_nonzero[1][2] ^ e1_z[i]);
        default:   issue.e1_pred[i] = 1'b0;
      endcase
    end
  end

  // Operands per unit
  assign op_l1.src1 = {64'd0, operand[0][O_L_RD1][1:0]};
  assign op_l1.src2 = {64'd0, operand[0][O_L_RD2][1:0]};
  assign op_l1.src3 = '0;
  assign op_s1.src1 = {64'd0, operand[0][O_S_RD1][1:0]};
  assign op_s1.src2 = {64'd0, operand[0][O_S_RD2][1:0]};
  assign op_s1.src3 = '0;
  assign op_m1.src1 = operand[0][O_M_RD1];
  assign op_m1.src2 = operand[0][O_M_RD2];
  assign op_m1.src3 = '0;
  assign op_d1.src1 = {96'd0, operand[0][O_D_RD1][0]};
  assign op_d1.src2 = {96'd0, operand[0][O_D_RD2][0]};
  assign op_d1.src3 = operand[0][O_D_RD3][1:0];

  assign op_l2.src1 = {64'd0, operand[1][O_L_RD1][1:0]};
  assign op_l2.src2 = {64'd0, operand[1][O_L_RD2][1:0]};
  assign op_l2.src3 = '0;
  assign op_s2.src1 = {64'd0, operand[1][O_S_RD1][1:0]};
  assign op_s2.src2 = {64'd0, operand[1][O_S_RD2][1:0]};
  assign op_s2.src3 = '0;
  assign op_m2.src1 = operand[1][O_M_RD1];
  assign op_m2.src2 = operand[1][O_M_RD2];
  assign op_m2.src3 = '0;
  assign op_d2.src1 = {96'd0, operand[1][O_D_RD1][0]};
  assign op_d2.src2 = {96'd0, operand[1][O_D_RD2][0]};
  assign op_d2.src3 = operand[1][O_D_RD3][1:0];

endmodule
