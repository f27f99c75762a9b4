// Cover points of the memory access forms taken by the load-store unit.
module pv_lsu_cov
  import pv_pkg::*;
(
    input logic       clk_i,
    input logic       rst_i,
    input logic       accepted,
    input logic       store,
    input logic [1:0] mop,
    input logic [4:0] umop,
    input logic [2:0] nf,
    input logic       vm
);

  typedef enum logic [3:0] {
    FORM_UNIT,
    FORM_STRIDED,
    FORM_INDEXED_UNORDERED,
    FORM_INDEXED_ORDERED,
    FORM_WHOLE,
    FORM_MASK,
    FORM_FIRST_FAULT,
    FORM_SEGMENT_UNIT,
    FORM_SEGMENT_STRIDED,
    FORM_SEGMENT_FIRST_FAULT,
    FORM_OTHER
  } form_e;

  form_e form;

  always_comb begin
    unique case (mop)
      MOP_STRIDE: form = (nf != '0) ? FORM_SEGMENT_STRIDED : FORM_STRIDED;
      MOP_INDEX_UO: form = FORM_INDEXED_UNORDERED;
      MOP_INDEX_O: form = FORM_INDEXED_ORDERED;
      default: begin
        if (umop == LUMOP_WHOLE) form = FORM_WHOLE;
        else if (umop == LUMOP_MASK) form = FORM_MASK;
        else if (umop == LUMOP_FF) form = (nf != '0) ? FORM_SEGMENT_FIRST_FAULT : FORM_FIRST_FAULT;
        else if (umop == LUMOP_UNIT) form = (nf != '0) ? FORM_SEGMENT_UNIT : FORM_UNIT;
        else form = FORM_OTHER;
      end
    endcase
  end

  // ACCESS FORMS
  covergroup cg_lsu_form @(posedge clk_i);
    cp_form: coverpoint form iff (!rst_i && accepted) {
      bins unit = {FORM_UNIT};
      bins strided = {FORM_STRIDED};
      bins indexed_unordered = {FORM_INDEXED_UNORDERED};
      bins indexed_ordered = {FORM_INDEXED_ORDERED};
      bins whole = {FORM_WHOLE};
      bins mask = {FORM_MASK};
      bins first_fault = {FORM_FIRST_FAULT};
      bins segment_unit = {FORM_SEGMENT_UNIT};
      bins segment_strided = {FORM_SEGMENT_STRIDED};
      bins segment_first_fault = {FORM_SEGMENT_FIRST_FAULT};
    }
    cp_direction: coverpoint store iff (!rst_i && accepted) {
      bins load = {1'b0};
      bins store = {1'b1};
    }
    cp_masked: coverpoint vm iff (!rst_i && accepted) {
      bins masked = {1'b0};
      bins unmasked = {1'b1};
    }
    x_form_direction: cross cp_form, cp_direction;
    x_form_masked: cross cp_form, cp_masked;
  endgroup

  cg_lsu_form u_form = new();

endmodule

bind pv_lsu pv_lsu_cov u_lsu_cov (
    .clk_i   (clk_i),
    .rst_i   (rst_i),
    .accepted(mdisp.valid && mdisp.ready),
    .store   (mdisp.uop.fu == FU_ST),
    .mop     (mdisp.uop.mop),
    .umop    (mdisp.uop.umop),
    .nf      (mdisp.uop.nf),
    .vm      (mdisp.uop.vm)
);
