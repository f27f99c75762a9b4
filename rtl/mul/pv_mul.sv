// Multiply and divide unit: in-order group walker, split multiplier lanes, divider and write-back.
module pv_mul
  import pv_pkg::*;
  import pv_mul_pkg::*;
(
    input logic    clk_i,
    input logic    rst_i,
    pv_fu_if.fu    fu,
    pv_opreq_if.fu op,
    pv_wb_if.fu    wb,
    pv_cpl_if.fu   cpl,
    /* verilator lint_off UNUSEDSIGNAL */  // only the squash is used
    pv_ctl_if.unit ctl
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [WBQ_IDX_W-1:0] entry;
    logic [GRP_W-1:0]     grp;
    logic [DLEN_B-1:0]    be;
    logic [DLEN_B-1:0]    active;  // saturation counts only these bytes
    logic [LANES-1:0]     poison;
    logic                 live;
    logic                 ends;
    logic                 first;
  } record_t;

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return ctl.squash_valid && ctl.squash_mask[slot];
  endfunction

  function automatic logic [DLEN-1:0] replicate(input logic [XLEN-1:0] value,
                                                input logic [1:0] sew);
    unique case (sew)
      2'd0:    return {(DLEN / 8) {value[7:0]}};
      2'd1:    return {(DLEN / 16) {value[15:0]}};
      2'd2:    return {(DLEN / 32) {value[31:0]}};
      default: return {(DLEN / 64) {value[63:0]}};
    endcase
  endfunction

  // INSTRUCTION INTAKE
  mul_insn_t              decoded;
  mul_insn_t              next_insn;
  mul_insn_t              cur_insn;
  logic                   next_valid;
  logic                   cur_valid;
  logic      [ELEM_W-1:0] step;
  logic                   issue;
  logic                   cur_finish;
  logic                   load_cur;

  pv_mul_dec u_dec (
      .uop_i (fu.uop),
      .insn_o(decoded)
  );

  assign fu.ready   = !next_valid && !rst_i;
  assign cur_finish = issue && (cur_insn.empty || step == cur_insn.final_step);
  assign load_cur   = next_valid && (!cur_valid || cur_finish) && !squashed(next_insn.slot);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      next_valid <= 1'b0;
      cur_valid  <= 1'b0;
      step       <= '0;
    end else begin
      if (load_cur || squashed(next_insn.slot)) next_valid <= 1'b0;
      if (fu.valid && fu.ready && !squashed(fu.uop.slot)) next_valid <= 1'b1;

      if (load_cur) begin
        cur_valid <= 1'b1;
        step      <= next_insn.first_step;
      end else if (cur_finish || squashed(cur_insn.slot)) begin
        cur_valid <= 1'b0;
      end else if (issue) begin
        step <= step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fu.valid && fu.ready) next_insn <= decoded;
    if (load_cur) cur_insn <= next_insn;
  end

  // STEP GENERATION
  mul_ctl_t                  cur_ctl;
  mul_step_t                 new_step;
  logic      [    GRP_W-1:0] src_offset;
  logic      [    GRP_W-1:0] vd_grp;
  logic      [    GRP_W-1:0] vs1_grp;
  logic      [    GRP_W-1:0] vs2_grp;
  logic                      src_last;
  logic      [ CREDIT_W-1:0] credits;
  logic      [WBQ_IDX_W-1:0] entry;
  logic                      div_busy;
  logic                      step_ok;

  assign cur_ctl = cur_insn.ctl;

  always_comb begin
    src_offset = cur_ctl.widen ? GRP_W'(step >> 1) : GRP_W'(step);
    vd_grp = GRP_W'(cur_insn.vd) * GRP_W'(GROUPS_PER_REG) + GRP_W'(step);
    vs1_grp = GRP_W'(cur_insn.vs1) * GRP_W'(GROUPS_PER_REG) + src_offset;
    vs2_grp = GRP_W'(cur_insn.vs2) * GRP_W'(GROUPS_PER_REG) + src_offset;

    new_step = '0;
    new_step.ctl = cur_ctl;
    new_step.slot = cur_insn.slot;
    new_step.entry = entry;
    new_step.grp = vd_grp;
    new_step.half = step[0];
    new_step.first = cur_insn.empty || (step == cur_insn.first_step);
    new_step.final_step = cur_insn.empty || (step == cur_insn.final_step);
    new_step.lo = (step == cur_insn.first_step) ? cur_insn.first_lo : '0;
    new_step.hi         = (step == cur_insn.final_step) ? cur_insn.final_hi :
                          STEP_ELEM_W'(1) << cur_insn.elem_log;
    new_step.wr = !cur_insn.empty;

    // A widening step reads half of each source group, so the group is
    // released by its odd step or by the final one.
    src_last = !cur_ctl.widen || step[0] || new_step.final_step;
  end

  // OPERAND REQUEST
  // A divide step goes out only when the divider and the read pipeline hold
  // no other divide step.
  assign step_ok = cur_valid && !squashed(
      cur_insn.slot
  ) && (credits != '0) && !(cur_ctl.div && !cur_insn.empty && div_busy);

  always_comb begin
    op.req_valid     = step_ok && !cur_insn.empty;
    op.req_slot      = cur_insn.slot;
    op.req_en        = {cur_ctl.vd_rd, 1'b1, cur_ctl.vs1_vec};
    op.req_grp       = {vd_grp, vs2_grp, vs1_grp};
    op.req_last      = {1'b1, src_last, src_last};
    op.req_mask_en   = cur_ctl.use_mask;
    op.req_mask_elem = step << cur_insn.elem_log;

    issue            = (op.req_valid && op.req_grant) || (step_ok && cur_insn.empty);
  end

  // OPERAND WAIT
  mul_step_t [RD_LAT-1:0] wait_step;
  logic      [RD_LAT-1:0] wait_valid;
  logic      [RD_LAT-1:0] wait_alive;
  logic      [RD_LAT-1:0] wait_div;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_valid <= '0;
      wait_alive <= '0;
    end else begin
      wait_valid[0] <= issue;
      wait_alive[0] <= issue;
      for (int i = 1; i < RD_LAT; i++) begin
        wait_valid[i] <= wait_valid[i-1];
        wait_alive[i] <= wait_alive[i-1] && !squashed(wait_step[i-1].slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wait_step[0] <= new_step;
    for (int i = 1; i < RD_LAT; i++) wait_step[i] <= wait_step[i-1];
  end

  always_comb begin
    for (int i = 0; i < RD_LAT; i++) begin
      wait_div[i] = wait_valid[i] && wait_step[i].ctl.div && wait_step[i].wr;
    end
  end

  // OPERAND STAGE
  mul_step_t              rd_step;
  /* verilator lint_off UNUSEDSIGNAL */  // walker fields
  mul_ctl_t               rd_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rd_valid;
  logic                   rd_alive;
  logic                   rd_div;
  logic      [  DLEN-1:0] a_source;
  logic      [  DLEN-1:0] b_source;
  logic      [  DLEN-1:0] c_source;
  logic      [ LANES-1:0] a_poison_source;
  logic      [ LANES-1:0] b_poison_source;
  logic      [ LANES-1:0] c_poison_source;
  logic      [  DLEN-1:0] a_lanes;
  logic      [  DLEN-1:0] b_lanes;
  logic      [ LANES-1:0] lane_poison;
  logic      [       1:0] lew;
  logic      [MASK_W-1:0] body;
  logic      [MASK_W-1:0] active;
  logic      [DLEN_B-1:0] elem_be;
  logic      [DLEN_B-1:0] elem_active;
  record_t                rd_record;

  assign rd_step  = wait_step[RD_LAT-1];
  assign rd_ctl   = rd_step.ctl;
  assign rd_valid = wait_valid[RD_LAT-1];
  assign rd_alive = wait_alive[RD_LAT-1] && !squashed(rd_step.slot);
  assign rd_div   = wait_div[RD_LAT-1];

  always_comb begin
    a_source = rd_ctl.vs1_vec ? op.rsp_data[0] : replicate(rd_ctl.scalar, rd_ctl.lane.ew);
    b_source = rd_ctl.vd_product ? op.rsp_data[2] : op.rsp_data[1];
    c_source = rd_ctl.vd_product ? op.rsp_data[1] : op.rsp_data[2];
    a_poison_source = rd_ctl.vs1_vec ? op.rsp_poison[0] : '0;
    b_poison_source = rd_ctl.vd_product ? op.rsp_poison[2] : op.rsp_poison[1];
    c_poison_source = !rd_ctl.lane.add_en ? '0 :
        rd_ctl.vd_product ? op.rsp_poison[1] : op.rsp_poison[2];

    // Widening sources take half a group, packed in the low half of each lane
    for (int l = 0; l < LANES; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      int source_lane;
      /* verilator lint_on UNUSEDSIGNAL */
      source_lane = rd_ctl.widen ? (int'(rd_step.half) * LANES + l) >> 1 : l;
      if (rd_ctl.widen) begin
        a_lanes[l*LANE_W+:LANE_W] = {
          {(LANE_W / 2) {1'b0}}, a_source[(int'(rd_step.half)*LANES+l)*LANE_W/2+:LANE_W/2]
        };
        b_lanes[l*LANE_W+:LANE_W] = {
          {(LANE_W / 2) {1'b0}}, b_source[(int'(rd_step.half)*LANES+l)*LANE_W/2+:LANE_W/2]
        };
      end else begin
        a_lanes[l*LANE_W+:LANE_W] = a_source[l*LANE_W+:LANE_W];
        b_lanes[l*LANE_W+:LANE_W] = b_source[l*LANE_W+:LANE_W];
      end
      lane_poison[l] = a_poison_source[source_lane] || b_poison_source[source_lane] ||
          c_poison_source[l] || (rd_ctl.use_mask && op.rsp_mask_poison);
    end

    lew = rd_ctl.lane.ew + 2'(rd_ctl.widen);
    for (int i = 0; i < MASK_W; i++) begin
      body[i] = (STEP_ELEM_W'(i) >= rd_step.lo) && (STEP_ELEM_W'(i) < rd_step.hi);
    end
    active = body & (rd_ctl.use_mask ? op.rsp_mask : '1);

    // A poisoned mask word cannot tell which elements are inactive, so every
    // body element is written and poisoned rather than left clean and stale.
    for (int b = 0; b < DLEN_B; b++) begin
      elem_active[b] = active[b>>lew];
      elem_be[b]     = (rd_ctl.use_mask && op.rsp_mask_poison) ? body[b>>lew] : active[b>>lew];
    end

    rd_record       = '0;
    rd_record.slot  = rd_step.slot;
    rd_record.entry = rd_step.entry;
    rd_record.grp   = rd_step.grp;
    rd_record.be    = elem_be;
    rd_record.active = elem_active;
    rd_record.live  = rd_step.wr;
    rd_record.ends  = rd_step.final_step;
    rd_record.first = rd_step.first;
    for (int l = 0; l < LANES; l++) begin
      rd_record.poison[l] = lane_poison[l] && (elem_be[l*LANE_B+:LANE_B] != '0);
    end
  end

  // MULTIPLIER LANES
  logic [  DLEN-1:0] mul_result;
  logic [DLEN_B-1:0] mul_sat;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pv_mul_lane u_lane (
        .clk_i   (clk_i),
        .ctl_i   (rd_ctl.lane),
        .a_i     (a_lanes[l*LANE_W+:LANE_W]),
        .b_i     (b_lanes[l*LANE_W+:LANE_W]),
        .c_i     (c_source[l*LANE_W+:LANE_W]),
        .result_o(mul_result[l*LANE_W+:LANE_W]),
        .sat_o   (mul_sat[l*LANE_B+:LANE_B])
    );
  end

  // MULTIPLIER RECORDS
  // Each step's bookkeeping travels beside the lanes and fills its queue
  // entry in the cycle the lanes present the result.
  record_t [MUL_STAGES-2:0] mul_record;
  logic    [MUL_STAGES-2:0] mul_valid;
  logic    [MUL_STAGES-2:0] mul_alive;
  record_t                  out_record;
  logic                     out_alive;
  mul_wb_t                  mul_entry;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mul_valid <= '0;
      mul_alive <= '0;
    end else begin
      mul_valid[0] <= rd_valid && !rd_div;
      mul_alive[0] <= rd_valid && !rd_div && rd_alive;
      for (int i = 1; i < MUL_STAGES - 1; i++) begin
        mul_valid[i] <= mul_valid[i-1];
        mul_alive[i] <= mul_alive[i-1] && !squashed(mul_record[i-1].slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mul_record[0] <= rd_record;
    for (int i = 1; i < MUL_STAGES - 1; i++) mul_record[i] <= mul_record[i-1];
  end

  assign out_record = mul_record[MUL_STAGES-2];
  assign out_alive  = mul_alive[MUL_STAGES-2] && !squashed(out_record.slot);

  always_comb begin
    mul_entry        = '0;
    mul_entry.grp    = out_record.grp;
    mul_entry.data   = mul_result;
    mul_entry.be     = out_record.be;
    mul_entry.poison = out_record.poison;
    mul_entry.live   = out_record.live;
    mul_entry.ends   = out_record.ends;
    mul_entry.first  = out_record.first;
    mul_entry.vxsat  = |(mul_sat & out_record.active);
  end

  // DIVIDER
  /* verilator lint_off UNUSEDSIGNAL */  // a divide step always writes
  record_t div_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    div_start;
  logic    div_kill;
  logic    div_running;
  logic    div_done;
  logic    [DLEN-1:0] div_result;
  mul_wb_t div_entry;

  assign div_start = rd_valid && rd_div && rd_alive;
  assign div_kill  = div_running && squashed(div_record.slot);

  always_ff @(posedge clk_i) begin
    if (div_start) div_record <= rd_record;
  end

  pv_div u_div (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .start_i   (div_start),
      .kill_i    (div_kill),
      .sew_i     (rd_ctl.lane.ew),
      .signed_i  (rd_ctl.div_signed),
      .rem_i     (rd_ctl.rem),
      .dividend_i(op.rsp_data[1]),
      .divisor_i (a_source),
      .active_i  (elem_be),
      .busy_o    (div_running),
      .done_o    (div_done),
      .result_o  (div_result)
  );

  assign div_busy = div_running || (wait_div != '0);

  always_comb begin
    div_entry        = '0;
    div_entry.grp    = div_record.grp;
    div_entry.data   = div_result;
    div_entry.be     = div_record.be;
    div_entry.poison = div_record.poison;
    div_entry.live   = 1'b1;
    div_entry.ends   = div_record.ends;
    div_entry.first  = div_record.first;
  end

  // WRITE-BACK QUEUE
  logic                wbq_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic [CREDIT_W-1:0] wbq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (rst_i) credits <= CREDIT_W'(WBQ_DEPTH);
    else credits <= credits - CREDIT_W'(issue) + CREDIT_W'(wbq_pop);
  end

  pv_mul_wbq u_wbq (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .reserve_i       (issue),
      .reserve_slot_i  (cur_insn.slot),
      .reserve_index_o (entry),
      .fill_mul_i      (mul_valid[MUL_STAGES-2] && out_alive),
      .fill_mul_index_i(out_record.entry),
      .fill_mul_data_i (mul_entry),
      .fill_div_i      (div_done && !squashed(div_record.slot)),
      .fill_div_index_i(div_record.entry),
      .fill_div_data_i (div_entry),
      .pop_o           (wbq_pop),
      .count_o         (wbq_count),
      .squash_valid_i  (ctl.squash_valid),
      .squash_mask_i   (ctl.squash_mask),
      .wb              (wb),
      .cpl             (cpl)
  );

endmodule
