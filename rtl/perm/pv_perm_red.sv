// Integer reduction tree, one level per stage, and the running accumulator.
module pv_perm_red
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_i,
    input  logic                               valid_i,
    input  logic                               alive_i,
    /* verilator lint_off UNUSEDSIGNAL */  // vd and the third operand are not read
    input  perm_step_t                         step_i,
    input  logic       [       2:0][ DLEN-1:0] data_i,
    input  logic       [       2:0][LANES-1:0] poison_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [MASK_W-1:0]            mask_i,
    input  logic                               mask_poison_i,
    input  logic                               squash_valid_i,
    input  logic       [ SLOTS-1:0]            squash_mask_i,
    output logic                               push_o,
    output logic                               alive_o,
    output perm_wb_t                           entry_o
);

  localparam int NB = DLEN_B;

  typedef logic [RED_W-1:0] value_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GRP_W-1:0]  grp;
    red_fn_e           fn;
    logic [1:0]        acc_sew;
    logic              first;
    logic              final_step;
    logic              poison;
    value_t            init;        // vs1[0], extended
  } red_meta_t;

  function automatic value_t extend(input logic [63:0] raw, input logic [1:0] width,
                                    input logic sign);
    value_t value;
    unique case (width)
      2'd0: value = sign ? RED_W'($signed(raw[7:0])) : RED_W'(raw[7:0]);
      2'd1: value = sign ? RED_W'($signed(raw[15:0])) : RED_W'(raw[15:0]);
      2'd2: value = sign ? RED_W'($signed(raw[31:0])) : RED_W'(raw[31:0]);
      default: value = RED_W'(raw);
    endcase
    return value;
  endfunction

  function automatic value_t identity(input red_fn_e fn);
    unique case (fn)
      RED_AND, RED_MINU: return '1;
      RED_MIN: return {1'b0, {(RED_W - 1) {1'b1}}};
      RED_MAX: return {1'b1, {(RED_W - 1) {1'b0}}};
      default: return '0;
    endcase
  endfunction

  function automatic value_t combine(input red_fn_e fn, input value_t a, input value_t b);
    unique case (fn)
      RED_AND:  return a & b;
      RED_OR:   return a | b;
      RED_XOR:  return a ^ b;
      RED_MINU: return (a < b) ? a : b;
      RED_MIN:  return ($signed(a) < $signed(b)) ? a : b;
      RED_MAXU: return (a > b) ? a : b;
      RED_MAX:  return ($signed(a) > $signed(b)) ? a : b;
      default:  return a + b;
    endcase
  endfunction

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return squash_valid_i && squash_mask_i[slot];
  endfunction

  // LEAVES
  // Missing and inactive elements enter as the identity of the operation.
  /* verilator lint_off UNUSEDSIGNAL */
  perm_ctl_t ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  value_t [NB-1:0] leaf;
  red_meta_t leaf_meta;

  assign ctl = step_i.ctl;

  always_comb begin
    logic [1:0] acc_sew;
    logic [NB-1:0] active;
    logic [LANES-1:0] used_lanes;
    acc_sew = ctl.sew + 2'(ctl.widen);
    used_lanes = '0;
    for (int e = 0; e < NB; e++) begin
      logic [63:0] raw;
      active[e] = (e < (NB >> ctl.sew)) && (POS_W'(e) >= step_i.lo) &&
          (POS_W'(e) < step_i.hi) && (!ctl.masked || mask_i[e]);
      unique case (ctl.sew)
        2'd0: raw = 64'(data_i[1][8*e+:8]);
        2'd1: raw = (e < NB / 2) ? 64'(data_i[1][16*e+:16]) : '0;
        2'd2: raw = (e < NB / 4) ? 64'(data_i[1][32*e+:32]) : '0;
        default: raw = (e < NB / 8) ? 64'(data_i[1][64*e+:64]) : '0;
      endcase
      leaf[e] = active[e] ? extend(raw, ctl.sew, ctl.red_signed) : identity(ctl.red_fn);
      if (active[e]) used_lanes[$clog2(LANES)'((e<<ctl.sew)>>LANE_B_LOG)] = 1'b1;
    end

    leaf_meta = '0;
    leaf_meta.slot = step_i.slot;
    leaf_meta.grp = step_i.vd_grp;
    leaf_meta.fn = ctl.red_fn;
    leaf_meta.acc_sew = acc_sew;
    leaf_meta.first = step_i.first;
    leaf_meta.final_step = step_i.final_step;
    leaf_meta.init = extend(data_i[0][63:0], acc_sew, ctl.red_signed);
    leaf_meta.poison     = |(poison_i[1] & used_lanes) || (ctl.masked && mask_poison_i) ||
        (step_i.first && poison_i[0][0]);
  end

  // TREE
  // Level 0 holds the leaves and level TREE_LEVELS the sum of the group.
  // A squashed final step still comes out, without a write, to return its credit.
  value_t    [TREE_LEVELS:0][NB-1:0] level_q;
  red_meta_t [TREE_LEVELS:0]         meta_q;
  logic      [TREE_LEVELS:0]         valid_q;
  logic      [TREE_LEVELS:0]         alive_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
      alive_q <= '0;
    end else begin
      valid_q[0] <= valid_i;
      alive_q[0] <= valid_i && alive_i;
      for (int l = 1; l <= TREE_LEVELS; l++) begin
        valid_q[l] <= valid_q[l-1];
        alive_q[l] <= alive_q[l-1] && !squashed(meta_q[l-1].slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    level_q[0] <= leaf;
    meta_q[0]  <= leaf_meta;
    for (int l = 1; l <= TREE_LEVELS; l++) begin
      meta_q[l]  <= meta_q[l-1];
      level_q[l] <= '0;
      for (int i = 0; i < (NB >> l); i++) begin
        level_q[l][i] <= combine(meta_q[l-1].fn, level_q[l-1][2*i], level_q[l-1][2*i+1]);
      end
    end
  end

  // ACCUMULATOR
  red_meta_t tail_meta;
  value_t    acc_q;
  logic      acc_poison_q;
  value_t    acc_next;
  logic      acc_poison;
  logic      tail_valid;

  assign tail_meta = meta_q[TREE_LEVELS];
  assign tail_valid = alive_q[TREE_LEVELS] && !squashed(tail_meta.slot);
  assign acc_next = combine(
      tail_meta.fn, tail_meta.first ? tail_meta.init : acc_q, level_q[TREE_LEVELS][0]
  );
  assign acc_poison = tail_meta.poison || (!tail_meta.first && acc_poison_q);

  always_ff @(posedge clk_i) begin
    if (tail_valid) begin
      acc_q        <= acc_next;
      acc_poison_q <= acc_poison;
    end
  end

  // RESULT
  always_comb begin
    push_o            = valid_q[TREE_LEVELS] && tail_meta.final_step;
    alive_o           = tail_valid;
    entry_o           = '0;
    entry_o.slot      = tail_meta.slot;
    entry_o.grp       = tail_meta.grp;
    entry_o.data      = DLEN'(acc_next);
    entry_o.be        = DLEN_B'((1 << (1 << tail_meta.acc_sew)) - 1);
    entry_o.poison[0] = acc_poison;
  end

endmodule
