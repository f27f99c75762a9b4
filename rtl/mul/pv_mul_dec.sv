// Decode of a multiply or divide instruction into unit controls and its group range.
module pv_mul_dec
  import pv_pkg::*;
  import pv_mul_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // memory and scoreboard fields
    input  uop_t      uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mul_insn_t insn_o
);

  localparam int DLEN_B_LOG = $clog2(DLEN_B);

  mul_ctl_t            ctl;
  logic                known;
  logic     [     1:0] lew;
  logic     [     3:0] elem_log;
  logic     [VL_W-1:0] vl_minus_one;
  logic     [VL_W-1:0] elem_mask;

  // OPERATION
  always_comb begin
    ctl           = '0;
    ctl.lane.ew   = uop_i.vtype.vsew[1:0];
    ctl.lane.pick = PICK_LOW;
    ctl.lane.vxrm = uop_i.vxrm;
    ctl.vs1_vec   = (uop_i.funct3 == OPIVV) || (uop_i.funct3 == OPMVV);
    ctl.use_mask  = !uop_i.vm;
    ctl.scalar    = uop_i.rs1_val;
    known         = 1'b1;

    unique case (uop_i.funct3)
      OPIVV, OPIVX: begin
        if (uop_i.funct6 == F6_VSMUL) begin
          ctl.lane.pick     = PICK_ROUND;
          ctl.lane.a_signed = 1'b1;
          ctl.lane.b_signed = 1'b1;
        end else begin
          known = 1'b0;
        end
      end

      OPMVV, OPMVX: begin
        unique case (uop_i.funct6)
          F6_VDIVU, F6_VDIV, F6_VREMU, F6_VREM: begin
            ctl.div        = 1'b1;
            ctl.rem        = uop_i.funct6[1];
            ctl.div_signed = uop_i.funct6[0];
          end
          F6_VMUL:   ;
          F6_VMULHU: ctl.lane.pick = PICK_HIGH;
          F6_VMULHSU: begin
            ctl.lane.pick     = PICK_HIGH;
            ctl.lane.b_signed = 1'b1;
          end
          F6_VMULH: begin
            ctl.lane.pick     = PICK_HIGH;
            ctl.lane.a_signed = 1'b1;
            ctl.lane.b_signed = 1'b1;
          end
          F6_VMADD, F6_VNMSUB, F6_VMACC, F6_VNMSAC: begin
            ctl.lane.add_en = 1'b1;
            ctl.lane.negate = uop_i.funct6[1];
            ctl.vd_rd       = 1'b1;
            ctl.vd_product  = !uop_i.funct6[2];
          end
          F6_VWMULU, F6_VWMULSU, F6_VWMUL: begin
            ctl.lane.pick     = PICK_WIDE;
            ctl.widen         = 1'b1;
            ctl.lane.a_signed = uop_i.funct6[0];
            ctl.lane.b_signed = uop_i.funct6[0] || uop_i.funct6[1];
          end
          F6_VWMACCU, F6_VWMACC, F6_VWMACCUS, F6_VWMACCSU: begin
            ctl.lane.pick     = PICK_WIDE;
            ctl.widen         = 1'b1;
            ctl.lane.add_en   = 1'b1;
            ctl.vd_rd         = 1'b1;
            ctl.lane.a_signed = (uop_i.funct6 == F6_VWMACC) || (uop_i.funct6 == F6_VWMACCSU);
            ctl.lane.b_signed = (uop_i.funct6 == F6_VWMACC) || (uop_i.funct6 == F6_VWMACCUS);
          end
          default:   known = 1'b0;
        endcase
      end

      default: known = 1'b0;
    endcase
  end

  // ELEMENT RANGE
  always_comb begin
    lew          = ctl.lane.ew + 2'(ctl.widen);
    elem_log     = 4'(DLEN_B_LOG) - 4'(lew);
    vl_minus_one = uop_i.vl - 1'b1;
    elem_mask    = ~({VL_W{1'b1}} << elem_log);
  end

  always_comb begin
    insn_o            = '0;
    insn_o.ctl        = ctl;
    insn_o.slot       = uop_i.slot;
    insn_o.vd         = uop_i.vd;
    insn_o.vs1        = uop_i.vs1;
    insn_o.vs2        = uop_i.vs2;
    insn_o.empty      = !known || (VL_W'(uop_i.vstart) >= uop_i.vl);
    insn_o.first_step = ELEM_W'(VL_W'(uop_i.vstart) >> elem_log);
    insn_o.final_step = ELEM_W'(vl_minus_one >> elem_log);
    insn_o.first_lo   = STEP_ELEM_W'(VL_W'(uop_i.vstart) & elem_mask);
    insn_o.final_hi   = STEP_ELEM_W'(vl_minus_one & elem_mask) + 1'b1;
    insn_o.elem_log   = elem_log;
  end

endmodule
