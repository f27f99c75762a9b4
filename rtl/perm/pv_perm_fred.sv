// FP reduction engine that walks one element at a time through a shared lane adder.
module pv_perm_fred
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
    output logic                               taken_o,
    output logic                               push_o,
    output logic                               alive_o,
    output perm_wb_t                           entry_o
);

  localparam int NB = DLEN_B;
  localparam int ELEMS = NB / 4;  // FP32 elements in a group
  localparam int ELEM_LOG = $clog2(ELEMS);
  localparam int DEPTH = VL_W + 1;  // one node per tree level
  localparam int LEVEL_W = $clog2(VL_W + 1);
  localparam int SP_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [63:0]        value;
    logic               present;
    logic [LEVEL_W-1:0] level;
  } node_t;

  // Controls of a group waiting for the engine
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GRP_W-1:0]  grp;
    red_fn_e           red_fn;
    logic              ordered;
    logic              widen;
    logic              fp64;
    logic [2:0]        rm;
    logic              first;
    logic              final_step;
  } pend_t;

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_RUN,
    FR_COLLAPSE,
    FR_FINAL,
    FR_DONE
  } fred_state_e;

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return squash_valid_i && squash_mask_i[slot];
  endfunction

  // FP32 to FP64 is exact, a subnormal input becomes a normal result
  function automatic logic [63:0] widen(input logic [31:0] bits);
    logic [10:0] exponent;
    logic [22:0] fraction;
    int          lead;
    fraction = bits[22:0];
    if (bits[30:23] == '1) return {bits[31], 11'h7ff, fraction, 29'd0};
    if (bits[30:23] != '0) return {bits[31], 11'(bits[30:23]) + 11'd896, fraction, 29'd0};
    if (fraction == '0) return {bits[31], 63'd0};
    lead = 0;
    for (int b = 0; b < 23; b++) if (fraction[b]) lead = b;
    exponent = 11'(lead + 874);
    fraction = fraction << (23 - lead);
    return {bits[31], exponent, fraction, 29'd0};
  endfunction

  // Minimum and maximum with -0 below +0 and a NaN input ignored
  function automatic logic [63:0] min_max(input logic [63:0] a, input logic [63:0] b,
                                          input logic fp64, input logic max, output logic invalid);
    logic        a_nan;
    logic        b_nan;
    logic        a_sign;
    logic        b_sign;
    logic [62:0] a_mag;
    logic [62:0] b_mag;
    logic        a_less;
    if (fp64) begin
      a_nan   = (a[62:52] == '1) && (a[51:0] != '0);
      b_nan   = (b[62:52] == '1) && (b[51:0] != '0);
      invalid = (a_nan && !a[51]) || (b_nan && !b[51]);
      a_sign  = a[63];
      b_sign  = b[63];
      a_mag   = a[62:0];
      b_mag   = b[62:0];
    end else begin
      a_nan   = (a[30:23] == '1) && (a[22:0] != '0);
      b_nan   = (b[30:23] == '1) && (b[22:0] != '0);
      invalid = (a_nan && !a[22]) || (b_nan && !b[22]);
      a_sign  = a[31];
      b_sign  = b[31];
      a_mag   = 63'(a[30:0]);
      b_mag   = 63'(b[30:0]);
    end
    if (a_nan && b_nan) return fp64 ? pv_fpu_pkg::QNAN_D : 64'(pv_fpu_pkg::QNAN_S);
    if (a_nan) return b;
    if (b_nan) return a;
    if (a_sign != b_sign) a_less = a_sign;
    else a_less = a_sign ? (a_mag > b_mag) : (a_mag < b_mag);
    return (a_less != max) ? a : b;
  endfunction

  // GROUP BUFFER
  logic        [  DLEN-1:0] elems_q;
  logic        [ ELEMS-1:0] present_q;
  logic        [ELEM_LOG:0] count_q;
  logic        [ELEM_LOG:0] index_q;
  logic                     final_q;
  logic        [SLOT_W-1:0] slot_q;
  logic        [ GRP_W-1:0] grp_q;
  red_fn_e                  red_fn_q;
  logic                     ordered_q;
  logic                     widen_q;
  logic                     fp64_q;
  logic        [       2:0] rm_q;
  logic        [      63:0] init_q;
  logic                     poison_q;
  logic                     alive_q;
  logic        [       4:0] flags_q;
  fred_state_e              state_q;

  logic        [    NB-1:0] active;
  logic        [ LANES-1:0] used_lanes;
  logic                     step_poison;

  always_comb begin
    used_lanes = '0;
    for (int e = 0; e < NB; e++) begin
      active[e] = (e < (NB >> step_i.ctl.sew)) && (POS_W'(e) >= step_i.lo) &&
          (POS_W'(e) < step_i.hi) && (!step_i.ctl.masked || mask_i[e]) && alive_i;
      if (active[e]) used_lanes[$clog2(LANES)'((e<<step_i.ctl.sew)>>LANE_B_LOG)] = 1'b1;
    end
    step_poison = |(poison_i[1] & used_lanes) || (step_i.ctl.masked && mask_poison_i) ||
        (step_i.first && poison_i[0][0]);
  end

  // PENDING GROUP
  // The next group is read while the current one is reduced and waits here.
  logic               pend_valid_q;
  logic  [  DLEN-1:0] pend_elems_q;
  logic  [ ELEMS-1:0] pend_present_q;
  logic  [ELEM_LOG:0] pend_count_q;
  logic  [      63:0] pend_init_q;
  logic               pend_poison_q;
  logic               pend_alive_q;
  pend_t              pend_q;
  logic               load;

  always_ff @(posedge clk_i) begin
    if (rst_i) pend_valid_q <= 1'b0;
    else if (valid_i) pend_valid_q <= 1'b1;
    else if (load) pend_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (squashed(pend_q.slot)) pend_alive_q <= 1'b0;
    if (valid_i) begin
      pend_elems_q <= data_i[1];
      pend_present_q <= active[ELEMS-1:0];
      pend_count_q <= (ELEM_LOG + 1)'(NB >> step_i.ctl.sew);
      pend_init_q    <= (step_i.ctl.sew + 2'(step_i.ctl.widen)) == 2'(SEW_64) ? data_i[0][63:0] :
          64'(data_i[0][31:0]);
      pend_poison_q <= step_poison;
      pend_alive_q <= alive_i;
      pend_q.slot <= step_i.slot;
      pend_q.grp <= step_i.vd_grp;
      pend_q.red_fn <= step_i.ctl.red_fn;
      pend_q.ordered <= step_i.ctl.ordered;
      pend_q.widen <= step_i.ctl.widen;
      pend_q.fp64 <= (step_i.ctl.sew + 2'(step_i.ctl.widen)) == 2'(SEW_64);
      pend_q.rm <= step_i.ctl.rm;
      pend_q.first <= step_i.first;
      pend_q.final_step <= step_i.final_step;
    end
  end

  // LEAVES
  logic [63:0] leaf_value;
  logic        leaf_present;

  always_comb begin
    logic [31:0] single;
    logic [ELEM_LOG:0] double_index;
    single = elems_q[32*ELEM_LOG'(index_q)+:32];
    double_index = index_q & (ELEM_LOG + 1)'(NB / 8 - 1);
    if (fp64_q && !widen_q) leaf_value = elems_q[64*double_index+:64];
    else if (widen_q) leaf_value = widen(single);
    else leaf_value = 64'(single);
    leaf_present = present_q[ELEM_LOG'(index_q)];
  end

  // TREE STACK
  // Each entry is a finished subtree. A new leaf merges with the top while
  // their levels match, which forms the tree sum in index order.
  node_t [DEPTH-1:0] stack_q;
  logic  [ SP_W-1:0] sp_q;
  node_t             node_q;
  logic              node_valid_q;
  node_t             top;
  node_t             top_q;
  node_t             below_top;

  // The top entry is kept in its own register, loaded on every push and pop,
  // so that no stack read lies in front of the adder and the compare.
  assign top       = top_q;
  assign below_top = stack_q[sp_q-SP_W'(2)];

  // ADDER
  logic        add_start;
  logic [63:0] add_a;
  logic [63:0] add_c;
  logic        add_valid;
  logic [63:0] add_result;
  logic [ 4:0] add_flags;
  logic        waiting_q;

  pv_fpu_fma u_add (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .valid_i   (add_start),
      .fp64_i    (fp64_q),
      .rm_i      (rm_q),
      .neg_prod_i(1'b0),
      .neg_add_i (1'b0),
      .a_i       (add_a),
      .b_i       (fp64_q ? pv_fpu_pkg::ONE_D : 64'(pv_fpu_pkg::ONE_S)),
      .c_i       (add_c),
      .no_add_i  (1'b0),
      .en_i      (2'b01),
      .valid_o   (add_valid),
      .result_o  (add_result),
      .flags_o   (add_flags)
  );

  // A returning sum is used in the cycle it arrives
  node_t       node_now;
  logic        busy;
  logic  [4:0] flags_now;

  always_comb begin
    node_now = node_q;
    if (add_valid) node_now.value = fp64_q ? add_result : 64'(add_result[31:0]);
  end

  assign busy      = waiting_q && !add_valid;
  assign flags_now = add_valid ? flags_q | add_flags : flags_q;

  // COMBINE
  // Two present inputs are added or compared, one present input passes unchanged.
  logic  combine_go;
  /* verilator lint_off UNUSEDSIGNAL */  // the left level is not read
  node_t combine_left;
  /* verilator lint_on UNUSEDSIGNAL */
  node_t combine_right;
  node_t combined;
  logic  combine_invalid;

  always_comb begin
    logic invalid;
    invalid          = 1'b0;
    combined         = combine_right;
    combine_invalid  = 1'b0;
    add_start        = 1'b0;
    add_a            = combine_left.value;
    add_c            = combine_right.value;
    combined.level   = combine_right.level + 1'b1;
    combined.present = combine_left.present || combine_right.present;
    if (combine_left.present && !combine_right.present) combined.value = combine_left.value;
    if (combine_left.present && combine_right.present) begin
      if (red_fn_q == RED_SUM) begin
        add_start = combine_go;
      end else begin
        combined.value =
            min_max(combine_left.value, combine_right.value, fp64_q, red_fn_q == RED_MAX, invalid);
        combine_invalid = invalid;
      end
    end
  end

  // SEQUENCER
  logic group_end;
  logic leaves_left;

  assign leaves_left = (index_q < count_q);

  always_comb begin
    node_t leaf;
    leaf.value    = leaf_value;
    leaf.present  = leaf_present;
    leaf.level    = '0;

    combine_go    = 1'b0;
    combine_left  = node_now;
    combine_right = leaf;
    group_end     = 1'b0;

    unique case (state_q)
      FR_RUN: begin
        if (ordered_q) begin
          combine_go = !busy && leaves_left;
          group_end  = !busy && !leaves_left;
        end else if (node_valid_q) begin
          combine_left  = top;
          combine_right = node_now;
          combine_go    = !busy && (sp_q != '0) && (top.level == node_now.level);
        end else begin
          group_end = !busy && !leaves_left;
        end
      end
      FR_COLLAPSE: begin
        combine_left  = top;
        combine_right = node_now;
        combine_go    = !busy && node_valid_q && (sp_q != '0);
      end
      FR_FINAL: begin
        combine_left.value   = init_q;
        combine_left.present = 1'b1;
        combine_right        = node_now;
        combine_go           = !busy;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q      <= FR_IDLE;
      waiting_q    <= 1'b0;
      node_valid_q <= 1'b0;
      sp_q         <= '0;
    end else begin
      if (squashed(slot_q)) alive_q <= 1'b0;

      if (add_valid) begin
        waiting_q    <= 1'b0;
        node_q.value <= fp64_q ? add_result : 64'(add_result[31:0]);
        flags_q      <= flags_q | add_flags;
      end

      unique case (state_q)
        FR_IDLE: ;

        FR_RUN: begin
          if (ordered_q) begin
            if (combine_go) begin
              index_q <= index_q + 1'b1;
              if (leaf_present) begin
                node_q.value <= combined.value;
                waiting_q    <= add_start;
              end
            end
          end else if (node_valid_q) begin
            if (combine_go) begin
              node_q    <= combined;
              waiting_q <= add_start;
              flags_q   <= flags_now | {combine_invalid, 4'd0};
              sp_q      <= sp_q - 1'b1;
              top_q     <= below_top;
            end else if (!busy) begin
              stack_q[sp_q] <= node_now;
              sp_q          <= sp_q + 1'b1;
              top_q         <= node_now;
              node_valid_q  <= 1'b0;
            end
          end else if (leaves_left) begin
            node_q.value   <= leaf_value;
            node_q.present <= leaf_present;
            node_q.level   <= '0;
            node_valid_q   <= 1'b1;
            index_q        <= index_q + 1'b1;
          end
          if (group_end) state_q <= !final_q ? FR_IDLE : ordered_q ? FR_DONE : FR_COLLAPSE;
        end

        // Leaves past the last group are absent, so the remaining subtrees
        // fold from the top of the stack.
        FR_COLLAPSE: begin
          if (!busy) begin
            if (!node_valid_q) begin
              if (sp_q != '0) begin
                node_q       <= top;
                sp_q         <= sp_q - 1'b1;
                top_q        <= below_top;
                node_valid_q <= 1'b1;
              end else begin
                node_q.present <= 1'b0;
                node_valid_q   <= 1'b1;
              end
            end else if (combine_go) begin
              node_q    <= combined;
              waiting_q <= add_start;
              flags_q   <= flags_now | {combine_invalid, 4'd0};
              sp_q      <= sp_q - 1'b1;
              top_q     <= below_top;
            end else begin
              state_q <= FR_FINAL;
            end
          end
        end

        FR_FINAL: begin
          if (!busy) begin
            if (node_now.present) begin
              node_q    <= combined;
              waiting_q <= add_start;
              flags_q   <= flags_now | {combine_invalid, 4'd0};
            end else begin
              node_q.value <= init_q;
            end
            state_q <= FR_DONE;
          end
        end

        FR_DONE: if (!busy) state_q <= FR_IDLE;

        default: state_q <= FR_IDLE;
      endcase

      // GROUP LOAD
      if (load) begin
        state_q   <= FR_RUN;
        index_q   <= '0;
        count_q   <= pend_count_q;
        elems_q   <= pend_elems_q;
        present_q <= pend_present_q;
        final_q   <= pend_q.final_step;
        slot_q    <= pend_q.slot;
        grp_q     <= pend_q.grp;
        red_fn_q  <= pend_q.red_fn;
        ordered_q <= pend_q.ordered;
        widen_q   <= pend_q.widen;
        fp64_q    <= pend_q.fp64;
        rm_q      <= pend_q.rm;
        if (pend_q.first) begin
          init_q         <= pend_init_q;
          poison_q       <= pend_poison_q;
          alive_q        <= pend_alive_q && !squashed(pend_q.slot);
          flags_q        <= '0;
          sp_q           <= '0;
          node_q.value   <= pend_init_q;
          node_q.present <= 1'b1;
          node_valid_q   <= 1'b0;
        end else begin
          poison_q <= poison_q || pend_poison_q;
          alive_q  <= alive_q && pend_alive_q && !squashed(pend_q.slot);
        end
      end
    end
  end

  // RESULT
  logic done;

  assign done    = (state_q == FR_DONE) && !busy;
  assign load    = pend_valid_q && ((state_q == FR_IDLE) || (group_end && !final_q));
  assign taken_o = load;

  always_comb begin
    push_o            = done;
    alive_o           = alive_q && !squashed(slot_q);
    entry_o           = '0;
    entry_o.slot      = slot_q;
    entry_o.grp       = grp_q;
    entry_o.data      = DLEN'(node_now.value);
    entry_o.be        = fp64_q ? DLEN_B'(8'hff) : DLEN_B'(4'hf);
    entry_o.poison[0] = poison_q;
    entry_o.fflags    = flags_now;
  end

endmodule
