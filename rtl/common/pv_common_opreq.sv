// Registered operand request stage between a unit's step walker and the sequencer's read grant.
module pv_common_opreq
  import pv_pkg::*;
#(
    parameter  type step_t = logic,
    localparam int  NOPS   = 3
) (
    input logic clk_i,
    input logic rst_i,
    input logic squash_valid_i,
    input logic [SLOTS-1:0] squash_mask_i,
    input logic next_valid_i,  // prepared from registered state
    input logic next_read_i,  // the step reads operands
    input logic [SLOT_W-1:0] next_slot_i,
    input logic [NOPS-1:0] next_en_i,
    input logic [NOPS-1:0][GRP_W-1:0] next_grp_i,
    input logic [NOPS-1:0] next_last_i,
    input logic next_mask_en_i,
    input logic [ELEM_W-1:0] next_mask_elem_i,
    input step_t next_step_i,
    output logic take_o,
    output logic fire_o,  // the held step leaves for its operands
    output logic held_o,
    output step_t step_o,
    pv_opreq_if.fu op
);

  // HELD REQUEST
  logic                          held_valid;
  logic                          held_read;
  logic  [SLOT_W-1:0]            held_slot;
  logic  [  NOPS-1:0]            held_en;
  logic  [  NOPS-1:0][GRP_W-1:0] held_grp;
  logic  [  NOPS-1:0]            held_last;
  logic                          held_mask_en;
  logic  [ELEM_W-1:0]            held_mask_elem;
  step_t                         held_step;
  logic                          held_squashed;

  assign held_squashed = squash_valid_i && squash_mask_i[held_slot];

  // The grant only selects between the held request and the prepared one.
  assign fire_o = held_valid && !held_squashed && (!held_read || op.req_grant);
  assign take_o = next_valid_i && (!held_valid || fire_o || held_squashed);

  always_ff @(posedge clk_i) begin
    if (rst_i) held_valid <= 1'b0;
    else if (take_o) held_valid <= 1'b1;
    else if (fire_o || held_squashed) held_valid <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      held_read      <= next_read_i;
      held_slot      <= next_slot_i;
      held_en        <= next_en_i;
      held_grp       <= next_grp_i;
      held_last      <= next_last_i;
      held_mask_en   <= next_mask_en_i;
      held_mask_elem <= next_mask_elem_i;
      held_step      <= next_step_i;
    end
  end

  // REQUEST PORT
  assign op.req_valid     = held_valid && held_read && !held_squashed;
  assign op.req_slot      = held_slot;
  assign op.req_en        = held_en;
  assign op.req_grp       = held_grp;
  assign op.req_last      = held_last;
  assign op.req_mask_en   = held_mask_en;
  assign op.req_mask_elem = held_mask_elem;
  assign step_o           = held_step;
  assign held_o           = held_valid;

endmodule
