// Read-modify-write of one vector or custom CSR at dispatch.
module pv_issue_csr
  import pv_pkg::*;
  import pv_issue_pkg::*;
(
    input  logic                   access_i,
    input  logic      [      31:0] insn_i,
    input  logic      [  XLEN-1:0] rs1_i,
    input  csr_port_e              port_i,
    input  logic                   wen_i,
    input  vtype_t                 vtype_i,
    input  logic      [  VL_W-1:0] vl_i,
    input  logic      [       1:0] vxrm_i,
    input  logic      [  XLEN-1:0] commit_rdata_i,
    input  logic      [  XLEN-1:0] vrf_rdata_i,
    input  logic      [  XLEN-1:0] err_rdata_i,
    input  logic      [  XLEN-1:0] range_rdata_i,
    output logic                   commit_valid_o,
    output logic                   vrf_valid_o,
    output logic                   err_valid_o,
    output logic                   range_valid_o,
    output logic      [      11:0] addr_o,
    output logic                   wen_o,
    output logic      [  XLEN-1:0] wdata_o,
    output logic      [  XLEN-1:0] result_o,
    output logic                   vxrm_we_o,
    output logic      [       1:0] vxrm_o,
    output logic                   vstart_we_o,
    output logic      [ELEM_W-1:0] vstart_o
);

  logic [    11:0] addr;
  logic [     2:0] funct3;
  logic [XLEN-1:0] source;
  logic [XLEN-1:0] old_value;
  logic [XLEN-1:0] new_value;
  logic [XLEN-1:0] vtype_value;

  assign addr   = insn_i[31:20];
  assign funct3 = insn_i[14:12];
  assign source = funct3[2] ? XLEN'(insn_i[19:15]) : rs1_i;

  // vill sits in the top bit of vtype, the other fields at their vsetvli positions.
  always_comb begin
    vtype_value         = '0;
    vtype_value[XLEN-1] = vtype_i.vill;
    vtype_value[7]      = vtype_i.vma;
    vtype_value[6]      = vtype_i.vta;
    vtype_value[5:3]    = vtype_i.vsew;
    vtype_value[2:0]    = vtype_i.vlmul;
  end

  // OLD VALUE
  always_comb begin
    old_value = '0;
    unique case (port_i)
      CSRP_OWN: begin
        unique case (addr)
          CSR_VL:    old_value = XLEN'(vl_i);
          CSR_VTYPE: old_value = vtype_value;
          CSR_VLENB: old_value = XLEN'(VLEN / 8);
          default:   old_value = XLEN'(vxrm_i);
        endcase
      end
      CSRP_COMMIT: begin
        old_value = commit_rdata_i;
        if (addr == CSR_VCSR) old_value = {{(XLEN - 3) {1'b0}}, vxrm_i, commit_rdata_i[0]};
      end
      CSRP_VRF:   old_value = vrf_rdata_i;
      CSRP_RANGE: old_value = range_rdata_i;
      default:    old_value = err_rdata_i;
    endcase
  end

  // NEW VALUE
  always_comb begin
    unique case (funct3[1:0])
      2'b10:   new_value = old_value | source;
      2'b11:   new_value = old_value & ~source;
      default: new_value = source;
    endcase
  end

  // PORTS
  assign commit_valid_o = access_i && (port_i == CSRP_COMMIT);
  assign vrf_valid_o    = access_i && (port_i == CSRP_VRF);
  assign err_valid_o    = access_i && (port_i == CSRP_ERR);
  assign range_valid_o  = access_i && (port_i == CSRP_RANGE);
  assign addr_o         = addr;
  assign wen_o          = wen_i;
  assign wdata_o        = new_value;
  assign result_o       = old_value;

  // STATE KEPT IN THE ISSUE UNIT
  assign vxrm_we_o      = access_i && wen_i && (addr == CSR_VXRM || addr == CSR_VCSR);
  assign vxrm_o         = (addr == CSR_VCSR) ? new_value[2:1] : new_value[1:0];
  assign vstart_we_o    = access_i && wen_i && (addr == CSR_VSTART);
  assign vstart_o       = new_value[ELEM_W-1:0];

  logic unused_insn;
  assign unused_insn = ^insn_i[11:0];

endmodule
