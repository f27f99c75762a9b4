// Vtype-dependent legality and register ranges of the instruction at the queue head.
module pv_issue_legal
  import pv_pkg::*;
  import pv_issue_pkg::*;
(
    input  predecode_t              pd_i,
    input  logic       [      31:0] insn_i,
    input  vtype_t                  vtype_i,
    input  logic       [  VL_W-1:0] vl_i,
    input  logic       [ELEM_W-1:0] vstart_i,
    input  logic       [       2:0] frm_i,
    output check_t                  check_o
);

  localparam int ELEN_LOG = $clog2(ELEN / 8);

  // Register groups are counted in 8-bit arithmetic so that segment spans past v31 stay visible.
  typedef logic [7:0] regnum_t;

  typedef struct packed {
    logic signed [4:0] emul;      // log2 of EMUL
    logic              in_range;
    logic [3:0]        nregs;
    logic              aligned;
  } group_t;

  // FIELDS
  logic       vm;
  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic [2:0] nf;

  assign vm  = insn_i[25];
  assign vd  = insn_i[11:7];
  assign vs1 = insn_i[19:15];
  assign vs2 = insn_i[24:20];
  assign nf  = insn_i[31:29];

  logic        [2:0] sew;
  logic signed [4:0] lmul;

  assign sew  = vtype_i.vsew;
  assign lmul = 5'(lmul_log2(vtype_i.vlmul));

  // GROUP SIZE
  function automatic group_t group_of(input shape_t shape_in, input logic [4:0] base);
    group_t g;
    unique case (shape_in.mode)
      EMUL_FIXED: g.emul = 5'(shape_in.delta);
      EMUL_EEW:   g.emul = lmul + $signed({2'b00, pd_i.eew}) - $signed({2'b00, sew});
      default:    g.emul = lmul + 5'(shape_in.delta);
    endcase
    g.in_range = (g.emul >= -5'sd3) && (g.emul <= 5'sd3);
    g.nregs    = (g.emul > 0) ? 4'(1 << g.emul[1:0]) : 4'd1;
    g.aligned  = ((base & 5'(g.nregs - 4'd1)) == 5'd0);
    return g;
  endfunction

  function automatic logic overlaps(input logic [4:0] a_base, input regnum_t a_count,
                                    input logic [4:0] b_base, input regnum_t b_count);
    return (regnum_t'(a_base) < regnum_t'(b_base) + b_count) &&
        (regnum_t'(b_base) < regnum_t'(a_base) + a_count);
  endfunction

  group_t vd_group;
  group_t vs2_group;
  group_t vs1_group;

  assign vd_group  = group_of(pd_i.vd_shape, vd);
  assign vs2_group = group_of(pd_i.vs2_shape, vs2);
  assign vs1_group = group_of(pd_i.vs1_shape, vs1);

  // SEGMENT SPAN
  logic    [3:0] fields;
  regnum_t       vd_span;
  logic          span_ok;

  assign fields  = pd_i.vd_seg ? ({1'b0, nf} + 4'd1) : 4'd1;
  assign vd_span = regnum_t'(fields) << ((vd_group.emul > 0) ? vd_group.emul[1:0] : 2'd0);
  assign span_ok = (vd_span <= 8'd8) && (regnum_t'(vd) + vd_span <= 8'd32);

  // OVERLAP RULES
  function automatic logic overlap_ok(input ovl_e rule_in, input logic [4:0] base,
                                      input logic signed [4:0] emul, input logic [3:0] nregs);
    logic hit;
    ovl_e rule;
    hit  = overlaps(vd, vd_span, base, regnum_t'(nregs));
    rule = rule_in;
    if (rule == OVL_INDEX) begin
      if (nf != 3'd0) rule = OVL_NONE;
      else if (pd_i.eew > sew) rule = OVL_LOW;
      else if (pd_i.eew < sew) rule = OVL_HIGH;
      else rule = OVL_FREE;
    end
    unique case (rule)
      OVL_NONE: return !hit;
      OVL_LOW: return !hit || (vd == base);
      OVL_HIGH:
      return !hit || (emul >= 0 && regnum_t'(base) + regnum_t'(nregs) == regnum_t'(vd) + vd_span);
      default: return 1'b1;
    endcase
  endfunction

  logic vs2_overlap_ok;
  logic vs1_overlap_ok;
  logic v0_ok;

  assign vs2_overlap_ok = !(pd_i.vd_wr && pd_i.vs2_rd) || overlap_ok(
      pd_i.vs2_ovl, vs2, vs2_group.emul, vs2_group.nregs
  );
  assign vs1_overlap_ok = !(pd_i.vd_wr && pd_i.vs1_rd) || overlap_ok(
      pd_i.vs1_ovl, vs1, vs1_group.emul, vs1_group.nregs
  );
  // A masked store from a data group at v0 reads v0 both as the mask and as
  // data, two EEWs for one register, which is reserved.
  assign v0_ok = !(!vm && vd == 5'd0 &&
      ((pd_i.vd_wr && !pd_i.v0_dest_ok) || (pd_i.is_store && pd_i.vd_rd)));

  // INDEXED SOURCES
  // One register read at two EEWs is reserved, and a mask counts as EEW 1. So
  // a masked access cannot take its indices from v0, and a store cannot take
  // data and indices of different widths from one register.
  logic indexed;
  logic index_in_v0;
  logic index_in_data;
  logic index_ok;

  assign indexed = (pd_i.is_load || pd_i.is_store) && pd_i.vs2_rd;
  assign index_in_v0 = !vm && vs2 == 5'd0;
  assign index_in_data = pd_i.is_store && pd_i.eew != sew && overlaps(
      vd, vd_span, vs2, regnum_t'(vs2_group.nregs)
  );
  assign index_ok = !indexed || !(index_in_v0 || index_in_data);

  // VTYPE RULES
  logic fp_sew;
  logic fp_wide;
  logic fp_ok;
  logic vtype_ok;

  assign fp_sew  = (sew == 3'(SEW_32)) || (HAS_FP64 && sew == 3'(SEW_64));
  assign fp_wide = (sew == 3'(SEW_16)) || (HAS_FP64 && sew == 3'(SEW_32));

  always_comb begin
    unique case (pd_i.fpw)
      FPW_SEW:  fp_ok = fp_sew;
      FPW_WIDE: fp_ok = fp_wide;
      FPW_BOTH: fp_ok = fp_sew && fp_wide;
      default:  fp_ok = 1'b1;
    endcase
  end

  assign vtype_ok = !vtype_i.vill && (sew >= 3'(pd_i.sew_min)) && fp_ok &&
      !((pd_i.wide_vd || pd_i.wide_vs2) && sew >= 3'(ELEN_LOG));

  // OPERAND RULES
  logic vd_ok;
  logic vs2_ok;
  logic vs1_ok;
  logic dynamic_ok;

  assign vd_ok = !(pd_i.vd_wr || pd_i.vd_rd) || (vd_group.in_range && vd_group.aligned && span_ok);
  assign vs2_ok = !pd_i.vs2_rd || (vs2_group.in_range && vs2_group.aligned);
  assign vs1_ok = !pd_i.vs1_rd || (vs1_group.in_range && vs1_group.aligned);

  // Every OPFVV and OPFVF encoding is reserved under frm 5 to 7, whether it rounds or not.
  logic fp_encoding;
  logic frm_ok;

  assign fp_encoding = (insn_i[6:0] == 7'h57) && (insn_i[13:12] == 2'b01);
  assign frm_ok      = !fp_encoding || (frm_i <= 3'd4);

  assign dynamic_ok = (!pd_i.uses_vtype || vtype_ok) && vd_ok && vs2_ok && vs1_ok &&
      vs2_overlap_ok && vs1_overlap_ok && v0_ok && index_ok && frm_ok &&
      !(pd_i.vstart_zero && vstart_i != '0);

  // RESULT
  check_t check;

  always_comb begin
    check         = '0;
    check.illegal = pd_i.illegal || (pd_i.cls == CLS_VEC && !dynamic_ok);
    check.cfg_vl  = pd_i.cfg_vl;
    if (pd_i.avl == AVL_KEEP) check.cfg_vl = (vl_i > pd_i.cfg_vlmax) ? pd_i.cfg_vlmax : vl_i;

    if (pd_i.cls == CLS_VEC && !check.illegal) begin
      if (pd_i.vd_wr) check.rd_vd = '{en: 1'b1, base: vd, nregs: vd_span[3:0]};
      if (pd_i.vd_rd) check.rs_vd = '{en: 1'b1, base: vd, nregs: vd_span[3:0]};
      if (pd_i.vs2_rd) check.rs_vs2 = '{en: 1'b1, base: vs2, nregs: vs2_group.nregs};
      if (pd_i.vs1_rd) check.rs_vs1 = '{en: 1'b1, base: vs1, nregs: vs1_group.nregs};
      check.rs_v0 = pd_i.v0_rd;
    end
  end

  assign check_o = check;

  // Fields that only the dispatch stage uses
  logic unused_inputs;
  assign unused_inputs = ^{pd_i, insn_i, vtype_i, vd_group.nregs};

endmodule
