// Cluster monitor against the reference model

module fdsp_monitor
  import fdsp_pkg::*;
  import fdsp_asm_pkg::*;
  import fdsp_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,

    // Issue stage
    input logic stall,
    input logic e1_valid,
    input logic e1_kill,
    input logic [31:0] e1_addr,

    // Register-file write ports
    input wres_t write_a_l,
    input wres_t write_a_s,
    input wres_t write_a_lf,
    input wres_t write_a_sf,
    input wres_t write_a_m,
    input wres_t write_a_d,
    input wres_t write_a_ld,
    input wres_t write_b_l,
    input wres_t write_b_s,
    input wres_t write_b_lf,
    input wres_t write_b_sf,
    input wres_t write_b_m,
    input wres_t write_b_d,
    input wres_t write_b_ld,

    // Data ports
    input logic da_req,
    input logic da_gnt,
    input logic da_we,
    input logic [31:3] da_addr,
    input logic [7:0] da_be,
    input logic [63:0] da_wdata,
    input logic db_req,
    input logic db_gnt,
    input logic db_we,
    input logic [31:3] db_addr,
    input logic [7:0] db_be,
    input logic [63:0] db_wdata,

    input logic [NUM_IRQ-1:0] irq,
    input logic nmi
);

  localparam int MAX_REPORTED = 20;

  fdsp_ref_model model;
  longint clock_count;
  bit in_reset;
  bit announced;
  logic [NUM_IRQ-1:0] irq_last;
  logic nmi_last;

  // Report one mismatch
  function automatic void mismatch(string what);
    fdsp_check::mismatches++;
    if (fdsp_check::planted)
      $display("monitor: planted fault seen at issue cycle %0d: %s", model.cycle, what);
    else if (fdsp_check::mismatches <= MAX_REPORTED)
      $error("monitor: issue cycle %0d (clock %0d): %s", model.cycle, clock_count, what);
    else if (fdsp_check::mismatches == MAX_REPORTED + 1)
      $error("monitor: further mismatches are counted, not printed");
  endfunction

  function automatic string width_name(int width);
    case (width)
      WIDTH_32: return "W32";
      WIDTH_64: return "W64";
      default:  return "W128";
    endcase
  endfunction

  function automatic bit [127:0] width_mask(int width);
    case (width)
      WIDTH_32: return 128'hFFFF_FFFF;
      WIDTH_64: return 128'hFFFF_FFFF_FFFF_FFFF;
      default:  return '1;
    endcase
  endfunction

  function automatic string write_text(reg_write_t w);
    return $sformatf(
        "%s%0d %s %h",
        w.side ? "B" : "A",
        w.reg_num,
        width_name(
            w.width
        ),
        w.data & width_mask(
            w.width
        )
    );
  endfunction

  // Collect the design's writes of this cycle
  function automatic void take_port(ref reg_write_t seen[$], input wres_t res, input bit side);
    reg_write_t w;
    if (res.valid !== 1'b1) return;
    w.land = model.cycle;
    w.side = side;
    w.reg_num = res.reg_num;
    w.width = res.width;
    w.data = res.data;
    seen.push_back(w);
  endfunction

  // Collect the design's register writes of this cycle
  function automatic void collect_writes(ref reg_write_t seen[$]);
    take_port(seen, write_a_l, 0);
    take_port(seen, write_a_s, 0);
    take_port(seen, write_a_lf, 0);
    take_port(seen, write_a_sf, 0);
    take_port(seen, write_a_m, 0);
    take_port(seen, write_a_d, 0);
    take_port(seen, write_a_ld, 0);
    take_port(seen, write_b_l, 1);
    take_port(seen, write_b_s, 1);
    take_port(seen, write_b_lf, 1);
    take_port(seen, write_b_sf, 1);
    take_port(seen, write_b_m, 1);
    take_port(seen, write_b_d, 1);
    take_port(seen, write_b_ld, 1);
  endfunction

  // A load that met a store of the other side in its packet may return either order's
  // data. Let the model follow the design's choice before the writes land.
  function automatic void choose_outcomes();
    reg_write_t seen[$];
    collect_writes(seen);
    foreach (seen[i]) model.either_choose(seen[i]);
  endfunction

  // Compare register writes landing in this cycle
  function automatic void check_writes();
    reg_write_t seen[$];
    reg_write_t expected[$];
    int found;
    collect_writes(seen);
    expected = model.landed;

    foreach (seen[i]) begin
      found = -1;
      foreach (expected[j]) begin
        if (expected[j].side == seen[i].side && expected[j].reg_num == seen[i].reg_num &&
            expected[j].width == seen[i].width) begin
          found = j;
          break;
        end
      end
      if (found < 0) begin
        mismatch($sformatf("unexpected register write %s", write_text(seen[i])));
      end else begin
        if ((expected[found].data & width_mask(
                seen[i].width
            )) != (seen[i].data & width_mask(
                seen[i].width
            )))
          mismatch($sformatf(
                   "register write expected %s, seen %s",
                   write_text(
                       expected[found]
                   ),
                   write_text(
                       seen[i]
                   )
                   ));
        else fdsp_check::writes_checked++;
        expected.delete(found);
      end
    end
    foreach (expected[j])
    mismatch($sformatf("register write expected %s, not seen", write_text(expected[j])));
  endfunction

  // Compare the packet the design issues with the model's
  function automatic void check_issue();
    bit issued;
    string problem;

    // Interrupt entry at a boundary that the design chose
    if (model.irq_follow(e1_valid, e1_kill, e1_addr, problem)) begin
      if (problem != "") mismatch(problem);
      else fdsp_check::packets_checked++;
      return;
    end
    if (problem != "") mismatch(problem);

    issued = e1_valid && !e1_kill;
    case (model.expected)
      EXP_NOP: model.run_nop();

      EXP_WAIT: begin
        if (issued) begin
          if (e1_addr != model.expected_addr)
            mismatch($sformatf("packet expected %h, seen %h", model.expected_addr, e1_addr));
          else if (!model.may_leave_wait())
            mismatch($sformatf("packet %h issued while earlier writes are in flight", e1_addr));
          else if (model.expected_cause != EXC_NONE)
            mismatch($sformatf(
                     "packet %h issued, expected exception cause %0d", e1_addr, model.expected_cause
                     ));
          else fdsp_check::packets_checked++;
          model.run_packet();
        end else if (e1_valid && e1_addr == model.expected_addr &&
                     model.expected_cause != EXC_NONE && model.may_leave_wait()) begin
          fdsp_check::packets_checked++;
          model.run_packet();
        end else model.run_empty();
      end

      EXP_ISSUE: begin
        if (!issued)
          mismatch($sformatf(
                   "packet expected %h, none issued (valid %b kill %b)",
                   model.expected_addr,
                   e1_valid,
                   e1_kill
                   ));
        else if (e1_addr != model.expected_addr)
          mismatch($sformatf("packet expected %h, seen %h", model.expected_addr, e1_addr));
        else fdsp_check::packets_checked++;
        model.run_packet();
      end

      default: begin
        if (issued)
          mismatch($sformatf(
                   "packet %h issued, expected exception cause %0d", e1_addr, model.expected_cause
                   ));
        else if (e1_valid && e1_addr != model.expected_addr)
          mismatch($sformatf("annulled packet expected %h, seen %h", model.expected_addr, e1_addr));
        else fdsp_check::packets_checked++;
        model.run_packet();
      end
    endcase
  endfunction

  // Compare one store transfer with the model's next on that side
  function automatic void check_store(bit side, logic [31:3] addr, logic [7:0] be,
                                      logic [63:0] data);
    store_xfer_t exp;
    bit [63:0] mask;
    string name;
    name = side ? "B" : "A";
    if (model.stores[side].size() == 0) begin
      mismatch($sformatf(
               "store on port %s at %h be %h data %h, none expected", name, {addr, 3'b000}, be, data
               ));
      return;
    end
    exp = model.stores[side].pop_front();
    for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{exp.be[i]}};
    if (exp.addr != addr || exp.be != be || (exp.data & mask) != (data & mask))
      mismatch($sformatf(
               "store on port %s expected %h be %h data %h, seen %h be %h data %h",
               name,
               {
                 exp.addr, 3'b000
               },
               exp.be,
               exp.data & mask,
               {
                 addr, 3'b000
               },
               be,
               data & mask
               ));
    else fdsp_check::stores_checked++;
  endfunction

  // Start the model at the end of reset
  function automatic void start_model();
    if (fdsp_check::program_image == null) begin
      if (!announced) $display("monitor: no program handed over, checking is off");
      announced = 1;
      return;
    end
    if (model == null) begin
      if (fdsp_check::data_image == null) fdsp_check::data_image = new();
      model = new(fdsp_check::program_image, fdsp_check::data_image.clone(), boot_addr);
      fdsp_check::model = model;
      model.trace = $test$plusargs("model_trace");
      $display("monitor: model started at %h", {boot_addr, 9'd0});
    end else begin
      model.boot_addr = boot_addr;
      model.reset();
      $display("monitor: model reset at clock %0d", clock_count);
    end
  endfunction

  // Sample every clock
  always @(posedge clk) begin
    bit [31:0] edges;
    int dropped;
    clock_count++;
    fdsp_check::events = 0;
    if (!rst_n) begin
      // Stores not transferred by now never reach the memory
      if (model != null && !in_reset) begin
        dropped = model.drop_stores();
        $display("monitor: reset at clock %0d, %0d store transfers in flight dropped",
                 clock_count, dropped);
      end
      in_reset = 1;
    end else begin
      if (in_reset) start_model();
      in_reset = 0;
      if (model != null) begin
        if (stall === 1'b0) begin
          choose_outcomes();
          model.begin_cycle();
          check_writes();
          check_issue();
          model.stalled = 0;
        end else if (stall === 1'b1) model.stalled = 1;
        else mismatch("stall is unknown");
        if (da_req && da_gnt && da_we) check_store(0, da_addr, da_be, da_wdata);
        if (db_req && db_gnt && db_we) check_store(1, db_addr, db_be, db_wdata);
        edges = 0;
        edges[NUM_IRQ+3:4] = irq & ~irq_last;
        edges[1] = nmi & ~nmi_last;
        model.irq_edges(edges);

        // Hand the cover events of this clock over
        fdsp_check::events = model.events;
        model.events = 0;
      end
    end
    irq_last <= irq;
    nmi_last <= nmi;
  end

  initial begin
    clock_count = 0;
    in_reset = 1;
    announced = 0;
  end

endmodule
