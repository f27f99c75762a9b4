// Architectural vtype, vl, vstart and vxsat, their CSR port and the dispatch-state restore.
module pv_commit_arch
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_csr_if.slave csr,

    // RETIREMENT
    input logic                retire_load_i,
    input logic                retire_vset_i,
    input vtype_t              retire_vtype_i,
    input logic   [  VL_W-1:0] retire_vl_i,      // vl of a vsetvl-family instruction
    input logic   [ELEM_W-1:0] retire_vstart_i,
    input logic                retire_trim_i,
    input logic   [  VL_W-1:0] trim_vl_i,
    input logic                vxsat_set_i,

    // TRAP
    input logic              trap_load_i,
    input logic [ELEM_W-1:0] trap_vstart_i,

    // STATE
    output logic   [  VL_W-1:0] arch_vl_o,
    output logic   [ELEM_W-1:0] arch_vstart_o,
    output logic                restore_pulse_o,
    output vtype_t              restore_vtype_o,
    output logic   [  VL_W-1:0] restore_vl_o,
    output logic   [ELEM_W-1:0] restore_vstart_o
);

  vtype_t              arch_vtype;
  logic   [  VL_W-1:0] arch_vl;
  logic   [ELEM_W-1:0] arch_vstart;
  logic                arch_vxsat;
  logic                csr_write;

  assign csr_write = csr.valid && csr.wen;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      arch_vtype       <= '{vill: 1'b1, default: '0};
      arch_vl          <= '0;
      arch_vstart      <= '0;
      arch_vxsat       <= 1'b0;
      restore_pulse_o  <= 1'b0;
      restore_vtype_o  <= '{vill: 1'b1, default: '0};
      restore_vl_o     <= '0;
      restore_vstart_o <= '0;
    end else begin
      restore_pulse_o <= 1'b0;
      if (vxsat_set_i) arch_vxsat <= 1'b1;
      if (csr_write && (csr.addr == CSR_VXSAT || csr.addr == CSR_VCSR)) arch_vxsat <= csr.wdata[0];
      if (csr_write && csr.addr == CSR_VSTART) arch_vstart <= csr.wdata[ELEM_W-1:0];

      if (retire_load_i) begin
        arch_vstart <= retire_vstart_i;
        if (retire_vset_i) begin
          arch_vtype <= retire_vtype_i;
          arch_vl    <= retire_vl_i;
        end
        if (retire_trim_i) begin
          // A fault-only-first trim moves only vl, because dispatch waited for it
          arch_vl          <= trim_vl_i;
          restore_pulse_o  <= 1'b1;
          restore_vtype_o  <= arch_vtype;
          restore_vl_o     <= trim_vl_i;
          restore_vstart_o <= '0;
        end
      end

      if (trap_load_i) begin
        arch_vstart      <= trap_vstart_i;
        restore_pulse_o  <= 1'b1;
        restore_vtype_o  <= arch_vtype;
        restore_vl_o     <= arch_vl;
        restore_vstart_o <= trap_vstart_i;
      end
    end
  end

  assign arch_vl_o     = arch_vl;
  assign arch_vstart_o = arch_vstart;

  // CSR PORT
  // Of vcsr this unit answers bit 0 (vxsat) and the issue unit the vxrm field.
  // The issue unit merges the two hits.
  always_comb begin
    csr.hit   = 1'b0;
    csr.rdata = '0;
    if (csr.valid) begin
      unique case (csr.addr)
        CSR_VSTART: begin
          csr.hit   = 1'b1;
          csr.rdata = XLEN'(arch_vstart);
        end
        CSR_VXSAT, CSR_VCSR: begin
          csr.hit   = 1'b1;
          csr.rdata = XLEN'(arch_vxsat);
        end
        default: ;
      endcase
    end
  end

endmodule
