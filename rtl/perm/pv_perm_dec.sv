// Decode of a permute instruction into its operation and its walk over element groups.
module pv_perm_dec
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // memory and scoreboard fields
    input  uop_t       uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output perm_insn_t insn_o
);

  localparam int VLENB_LOG = $clog2(VLEN / 8);

  perm_ctl_t op_ctl;
  perm_ctl_t ctl;
  logic      known;
  logic      is_vv;
  logic      is_imm;
  logic      fp_scalar;

  assign is_vv  = (uop_i.funct3 == OPIVV) || (uop_i.funct3 == OPMVV) || (uop_i.funct3 == OPFVV);
  assign is_imm = (uop_i.funct3 == OPIVI);

  // OPERATION
  always_comb begin
    op_ctl        = '0;
    op_ctl.sew    = uop_i.vtype.vsew[1:0];
    op_ctl.masked = !uop_i.vm;
    op_ctl.rm     = uop_i.frm;
    known         = 1'b1;
    fp_scalar     = 1'b0;

    unique case (uop_i.funct3)
      OPIVV, OPIVX, OPIVI: begin
        unique case (uop_i.funct6)
          F6_VRGATHER: begin
            op_ctl.op        = POP_GATHER;
            op_ctl.index_vec = is_vv;
          end
          F6_VSLIDEUP: begin
            op_ctl.op        = is_vv ? POP_GATHER : POP_SLIDEUP;
            op_ctl.ei16      = is_vv;
            op_ctl.index_vec = is_vv;
          end
          F6_VSLIDEDOWN: op_ctl.op = POP_SLIDEDN;
          F6_VWREDSUMU, F6_VWREDSUM: begin
            op_ctl.op         = POP_RED;
            op_ctl.red_fn     = RED_SUM;
            op_ctl.widen      = 1'b1;
            op_ctl.red_signed = uop_i.funct6[0];
          end
          default:       known = 1'b0;
        endcase
      end

      OPMVV, OPMVX: begin
        unique casez (uop_i.funct6)
          6'b000???: begin
            op_ctl.op         = POP_RED;
            op_ctl.red_fn     = red_fn_e'(uop_i.funct6[2:0]);
            op_ctl.red_signed = (uop_i.funct6[2:0] == 3'd5) || (uop_i.funct6[2:0] == 3'd7);
          end
          F6_VSLIDE1UP: begin
            op_ctl.op  = POP_SLIDEUP;
            op_ctl.one = 1'b1;
          end
          F6_VSLIDE1DN: begin
            op_ctl.op  = POP_SLIDEDN;
            op_ctl.one = 1'b1;
          end
          F6_VWXUNARY0: begin
            if (!is_vv) op_ctl.op = POP_MV_SX;
            else if (uop_i.vs1 == 5'b10000) op_ctl.op = POP_CPOP;
            else if (uop_i.vs1 == 5'b10001) op_ctl.op = POP_FIRST;
            else op_ctl.op = POP_MV_XS;
          end
          F6_VMUNARY0: begin
            if (uop_i.vs1 == 5'b10000) op_ctl.op = POP_IOTA;
            else if (uop_i.vs1 == 5'b10001) op_ctl.op = POP_ID;
            else op_ctl.op = POP_MSET;
            op_ctl.mset_fn = mset_fn_e'(uop_i.vs1[1:0]);
          end
          F6_VCOMPRESS: op_ctl.op = POP_COMPRESS;
          default: known = 1'b0;
        endcase
      end

      OPFVV, OPFVF: begin
        unique case (uop_i.funct6)
          F6_VFSLIDE1UP: begin
            op_ctl.op  = POP_SLIDEUP;
            op_ctl.one = 1'b1;
            fp_scalar  = 1'b1;
          end
          F6_VFSLIDE1DN: begin
            op_ctl.op  = POP_SLIDEDN;
            op_ctl.one = 1'b1;
            fp_scalar  = 1'b1;
          end
          F6_VWFUNARY0: begin
            op_ctl.op = is_vv ? POP_MV_XS : POP_MV_SX;
            fp_scalar = 1'b1;
          end
          F6_VFREDUSUM, F6_VFREDOSUM, F6_VFREDMIN, F6_VFREDMAX, F6_VFWREDUSUM, F6_VFWREDOSUM: begin
            op_ctl.op = POP_RED;
            op_ctl.fp_red = 1'b1;
            op_ctl.ordered = (uop_i.funct6 == F6_VFREDOSUM) || (uop_i.funct6 == F6_VFWREDOSUM);
            op_ctl.widen = (uop_i.funct6 == F6_VFWREDUSUM) || (uop_i.funct6 == F6_VFWREDOSUM);
            if (uop_i.funct6 == F6_VFREDMIN) op_ctl.red_fn = RED_MIN;
            else if (uop_i.funct6 == F6_VFREDMAX) op_ctl.red_fn = RED_MAX;
            else op_ctl.red_fn = RED_SUM;
            known = is_vv && PERM_FP_REDUCE;
          end
          default: known = 1'b0;
        endcase
      end

      default: known = 1'b0;
    endcase

    if (!known || uop_i.illegal) op_ctl.op = POP_NONE;
    op_ctl.fp = fp_scalar;
  end

  // SCALAR OPERAND
  // An FP32 scalar that is not NaN-boxed reads as the canonical NaN.
  logic [XLEN-1:0] scalar;

  always_comb begin
    if (fp_scalar && op_ctl.sew == 2'(SEW_32) && uop_i.rs1_val[XLEN-1:32] != '1) begin
      scalar = XLEN'(32'h7fc0_0000);
    end else begin
      scalar = uop_i.rs1_val;
    end
  end

  // VLMAX AND OFFSETS
  logic signed [      4:0] lmul;
  logic signed [      5:0] vlmax_log;
  logic        [      3:0] elem_log;
  logic        [ VL_W-1:0] vlmax;
  logic        [ XLEN-1:0] raw_offset;
  logic        [ VL_W-1:0] offset;
  logic        [IDX_W-1:0] src_groups_log;
  logic                    mask_bits;

  assign mask_bits = (op_ctl.op == POP_CPOP) || (op_ctl.op == POP_FIRST) || (op_ctl.op == POP_MSET);

  always_comb begin
    lmul      = 5'($signed(uop_i.vtype.vlmul));
    vlmax_log = 6'(VLENB_LOG) - 6'(op_ctl.sew) + 6'(lmul);
    elem_log  = mask_bits ? 4'(DLEN_LOG) : 4'(DLEN_B_LOG) - 4'(op_ctl.sew);
    vlmax     = VL_W'(1) << vlmax_log;

    if (op_ctl.one) raw_offset = XLEN'(1);
    else if (is_imm) raw_offset = XLEN'(uop_i.vs1);
    else raw_offset = uop_i.rs1_val;
    offset = (raw_offset >= XLEN'(vlmax)) ? vlmax : VL_W'(raw_offset);

    src_groups_log = (vlmax_log > 6'($signed({1'b0, elem_log}))) ?
        IDX_W'(vlmax_log - 6'($signed({1'b0, elem_log}))) : '0;
  end

  always_comb begin
    ctl          = op_ctl;
    ctl.scalar   = scalar;
    ctl.vlmax    = vlmax;
    ctl.vl       = uop_i.vl;
    ctl.elem_log = elem_log;
    ctl.offset   = offset;
  end

  // ELEMENT WALK
  // Destination groups are walked as j, and gather source groups as k inside j.
  logic [ VL_W-1:0] start;
  logic [ VL_W-1:0] stop;
  logic [ VL_W-1:0] stop_minus_one;
  logic             empty;
  logic [IDX_W-1:0] src_last;

  always_comb begin
    start = VL_W'(uop_i.vstart);
    stop  = uop_i.vl;
    unique case (op_ctl.op)
      POP_SLIDEUP: if (!op_ctl.one && offset > start) start = offset;
      POP_MV_XS, POP_MV_SX: begin
        start = '0;
        stop  = VL_W'(1);
      end
      default: ;
    endcase

    unique case (op_ctl.op)
      POP_NONE:  empty = 1'b1;
      POP_MV_XS: empty = 1'b0;
      POP_MV_SX: empty = (VL_W'(uop_i.vstart) >= uop_i.vl);
      default:   empty = (start >= stop);
    endcase

    src_last       = (IDX_W'(1) << src_groups_log) - 1'b1;
    stop_minus_one = stop - 1'b1;
  end

  always_comb begin
    insn_o = '0;
    insn_o.ctl = ctl;
    insn_o.slot = uop_i.slot;
    insn_o.vd = uop_i.vd;
    insn_o.vs1 = uop_i.vs1;
    insn_o.vs2 = uop_i.vs2;
    insn_o.empty = empty;
    // A group read as vs1 and again as vs2 keeps its pending-read bit until
    // the final step. Any overlap within one aligned block of eight counts.
    insn_o.late_last = (ctl.op inside {POP_GATHER, POP_COMPRESS, POP_RED}) &&
        (uop_i.vs1[4:3] == uop_i.vs2[4:3]);
    insn_o.start = start;
    insn_o.stop = stop;
    insn_o.src_last = src_last;
    insn_o.j_first = IDX_W'(start >> elem_log);
    insn_o.j_last = IDX_W'(stop_minus_one >> elem_log);

    // Every destination group of a vector-indexed gather visits every source group
    if (ctl.op == POP_GATHER && ctl.index_vec) begin
      insn_o.k_last = src_last;
    end else if (ctl.op == POP_GATHER && offset < ctl.vlmax) begin
      insn_o.k_first = IDX_W'(offset >> elem_log);
      insn_o.k_last  = IDX_W'(offset >> elem_log);
    end

    // Compress ends with one step that writes the partial group
    if (ctl.op == POP_COMPRESS) insn_o.j_last = insn_o.j_last + 1'b1;
  end

endmodule
