// Slide results of the network against its M28 mutant, for element indices below VLMAX_MAX.
module pv_perm_m28_equiv
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_i,
    input perm_step_t                         step_i,
    input logic       [       2:0][ DLEN-1:0] data_i,
    input logic       [       2:0][LANES-1:0] poison_i,
    input logic       [MASK_W-1:0]            mask_i,
    input logic                               mask_poison_i
);

  perm_wb_t gold_entry;
  perm_wb_t mutant_entry;
  logic     gold_wr;
  logic     mutant_wr;
  logic     slide;

  pv_perm_net u_gold (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .valid_i      (1'b0),
      .step_i       (step_i),
      .data_i       (data_i),
      .poison_i     (poison_i),
      .mask_i       (mask_i),
      .mask_poison_i(mask_poison_i),
      .entry_o      (gold_entry),
      .wr_o         (gold_wr)
  );

  pv_perm_net_m28 u_mutant (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .valid_i      (1'b0),
      .step_i       (step_i),
      .data_i       (data_i),
      .poison_i     (poison_i),
      .mask_i       (mask_i),
      .mask_poison_i(mask_poison_i),
      .entry_o      (mutant_entry),
      .wr_o         (mutant_wr)
  );

  // A slide step holds elements below vl, and vl never exceeds VLMAX_MAX.
  assign slide = (step_i.ctl.op == POP_SLIDEUP || step_i.ctl.op == POP_SLIDEDN) &&
      ((VL_W'(step_i.j) << step_i.ctl.elem_log) < VL_W'(VLMAX_MAX));

  always_comb begin
    if (slide) assert (gold_entry == mutant_entry && gold_wr == mutant_wr);
  end

endmodule
