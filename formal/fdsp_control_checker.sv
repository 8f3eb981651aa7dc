// Control register checker

module fdsp_control_checker
  import fdsp_pkg::*;
#(
    parameter bit CHECK_HOLD_AND_ANNUL = 1'b1,
    parameter bit CHECK_INTERNAL_ERROR = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input logic redirect,
    input logic [31:0] redirect_addr,
    input logic [31:0] e1_addr,
    input logic [4:0] rd_num,
    input logic [31:0] rd_data
);

  localparam logic [31:0] CSR_BITS = 32'b111;
  localparam logic [31:0] LMR_STICKY = 32'(1) << LMR_SATF;
  localparam logic [31:0] FPCR_STICKY = 32'(4'hf) << FPCR_FLAGS_LO;
  localparam logic [31:0] EFR_CAUSES = 32'(5'h1f) << EFR_UNDEF;
  localparam logic [31:0] EFR_NEST_BIT = 32'(1) << EFR_NEST;
  localparam logic [31:0] EFR_IERR_BIT = 32'(1) << EFR_IERR;

  logic valid_q;
  logic stall_q;
  logic kill_q;
  logic [4:0] num_q;
  logic [31:0] data_q;
  logic [31:0] addr_q;
  logic same;
  logic [3:0] vector;
  logic to_irp_level;
  logic to_nrp_level;
  logic [31:0] may_rise;
  logic [31:0] may_fall;
  logic [31:0] taken_flag;
  logic value_fixed;
  logic csr_ok;
  logic entry_ok;
  logic [31:0] stall_free;
  logic stall_ok;
  logic ierr_kept;

  // Keep last cycle's read and packet
  always_ff @(posedge clk) begin
    valid_q   <= rst_n;
    stall_q   <= stall;
    kill_q    <= kill;
    num_q     <= rd_num;
    data_q    <= rd_data;
    addr_q    <= e1_addr;
  end

  assign same = valid_q && rd_num == num_q;
  assign vector = redirect_addr[8:5];
  assign to_irp_level = vector >= 4'(VEC_INT_FIRST);
  assign to_nrp_level = vector == 4'(VEC_NMI) || vector == 4'(VEC_EXC);
  assign taken_flag = to_irp_level ? 32'(1) << vector : vector == 4'(VEC_NMI) ? 32'(1) << IFR_NMI : '0;

  // Bits the entry of an annulled packet may set or clear in the register read
  always_comb begin
    may_rise = '0;
    may_fall = '0;
    value_fixed = 1'b0;
    case (rd_num)
      CR_IFR: begin
        may_rise = '1;
        may_fall = taken_flag;
      end
      CR_LMR: may_rise = LMR_STICKY;
      CR_FPCR: may_rise = FPCR_STICKY;
      CR_EFR: may_rise = EFR_IERR_BIT | (vector == 4'(VEC_EXC) ? EFR_CAUSES | EFR_NEST_BIT : '0);
      CR_CSR: begin
        may_rise = CSR_BITS;
        may_fall = CSR_BITS;
      end
      CR_IRP: value_fixed = to_irp_level;
      CR_NRP: value_fixed = to_nrp_level;
      CR_IRQS, CR_IRQT0, CR_IRQT1, CR_IRQT2, CR_IRQT3, CR_IRQT4: begin
        may_rise = to_irp_level ? '1 : '0;
        may_fall = may_rise;
      end
      CR_NRQS, CR_NRQT0, CR_NRQT1, CR_NRQT2, CR_NRQT3, CR_NRQT4: begin
        may_rise = to_nrp_level ? '1 : '0;
        may_fall = may_rise;
      end
      default: ;
    endcase
  end

  // Allow GIE, PGIE and NMIE only the entry's update and a return landing at the boundary
  always_comb begin
    csr_ok = 1'b1;
    if (rd_num == CR_CSR) begin
      if (to_irp_level) begin
        csr_ok = !rd_data[CSR_GIE] &&
            (rd_data[CSR_PGIE] == data_q[CSR_GIE] || rd_data[CSR_PGIE] == data_q[CSR_PGIE]) &&
            (rd_data[CSR_NMIE] == data_q[CSR_NMIE] || rd_data[CSR_NMIE]);
      end else begin
        csr_ok = !rd_data[CSR_NMIE] && rd_data[CSR_PGIE] == data_q[CSR_PGIE] &&
            (rd_data[CSR_GIE] == data_q[CSR_GIE] || rd_data[CSR_GIE] == data_q[CSR_PGIE]);
      end
    end
  end

  assign entry_ok = value_fixed ? rd_data == {addr_q[31:1], 1'b0} :
      ((rd_data & ~data_q & ~may_rise) == '0 && (data_q & ~rd_data & ~may_fall) == '0 && csr_ok);

  // Leave the edge-set interrupt flags free in a stall cycle, and the internal error bit to its own property
  assign stall_free = rd_num == CR_IFR ? '1 : rd_num == CR_EFR ? EFR_IERR_BIT : '0;
  assign stall_ok = ((rd_data ^ data_q) & ~stall_free) == '0;
  assign ierr_kept = rd_num != CR_EFR || rd_data[EFR_IERR] == data_q[EFR_IERR];

  if (CHECK_HOLD_AND_ANNUL) begin : g_hold_and_annul
`ifdef FORMAL
    stall_holds_control_registers :
    assert property (@(posedge clk) !rst_n || !(same && stall_q) || stall_ok);

    annulled_changes_no_control_register :
    assert property (@(posedge clk) !rst_n || !(same && kill_q && !stall_q) ||
        redirect && entry_ok);
`else
    stall_holds_control_registers :
    assert property (@(posedge clk) disable iff (!rst_n) same && stall_q |-> stall_ok);

    annulled_changes_no_control_register :
    assert property (@(posedge clk) disable iff (!rst_n)
        same && kill_q && !stall_q |-> redirect && entry_ok);
`endif
  end

  if (CHECK_INTERNAL_ERROR) begin : g_internal_error
`ifdef FORMAL
    stall_holds_internal_error :
    assert property (@(posedge clk) !rst_n || !(same && stall_q) || ierr_kept);
`else
    stall_holds_internal_error :
    assert property (@(posedge clk) disable iff (!rst_n) same && stall_q |-> ierr_kept);
`endif
  end

endmodule
