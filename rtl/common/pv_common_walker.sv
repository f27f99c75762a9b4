// Instruction intake and element-group step counter of a functional unit.
module pv_common_walker
  import pv_pkg::*;
#(
    parameter type insn_t = logic
) (
    input  logic               clk_i,
    input  logic               rst_i,
    input  logic               fu_valid_i,
    output logic               fu_ready_o,
    input  logic  [SLOT_W-1:0] fu_slot_i,
    input  insn_t              decoded_i,
    input  logic               squash_valid_i,
    input  logic  [ SLOTS-1:0] squash_mask_i,
    input  logic               take_i,          // the current step enters the request stage
    output logic               step_valid_o,
    output logic               step_final_o,    // the current step ends its instruction
    output insn_t              cur_insn_o,
    output logic  [ELEM_W-1:0] step_o
);

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return squash_valid_i && squash_mask_i[slot];
  endfunction

  // INSTRUCTION INTAKE
  // One decoded instruction waits behind the one being walked, so ready
  // never depends on the operand grant.
  insn_t              next_insn;
  insn_t              cur_insn;
  logic               next_valid;
  logic               cur_valid;
  logic  [ELEM_W-1:0] step;
  logic               cur_finish;
  logic               load_cur;

  assign fu_ready_o = !next_valid && !rst_i;
  assign step_final_o = cur_insn.empty || step == cur_insn.final_step;
  assign cur_finish = take_i && step_final_o;
  assign load_cur = next_valid && (!cur_valid || cur_finish) && !squashed(next_insn.slot);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      next_valid <= 1'b0;
      cur_valid  <= 1'b0;
      step       <= '0;
    end else begin
      if (load_cur || squashed(next_insn.slot)) next_valid <= 1'b0;
      if (fu_valid_i && fu_ready_o && !squashed(fu_slot_i)) next_valid <= 1'b1;

      if (load_cur) begin
        cur_valid <= 1'b1;
        step      <= next_insn.first_step;
      end else if (cur_finish || squashed(cur_insn.slot)) begin
        cur_valid <= 1'b0;
      end else if (take_i) begin
        step <= step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fu_valid_i && fu_ready_o) next_insn <= decoded_i;
    if (load_cur) cur_insn <= next_insn;
  end

  assign step_valid_o = cur_valid && !squashed(cur_insn.slot);
  assign cur_insn_o   = cur_insn;
  assign step_o       = step;

endmodule
