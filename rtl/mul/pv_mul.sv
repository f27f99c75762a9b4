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
  mul_insn_t              cur_insn;
  logic                   step_valid;
  logic                   step_final;
  logic      [ELEM_W-1:0] step;
  logic                   take;
  logic                   issue;

  pv_mul_dec u_dec (
      .uop_i (fu.uop),
      .insn_o(decoded)
  );

  pv_common_walker #(
      .insn_t(mul_insn_t)
  ) u_walker (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .fu_valid_i    (fu.valid),
      .fu_ready_o    (fu.ready),
      .fu_slot_i     (fu.uop.slot),
      .decoded_i     (decoded),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (ctl.squash_mask),
      .take_i        (take),
      .step_valid_o  (step_valid),
      .step_final_o  (step_final),
      .cur_insn_o    (cur_insn),
      .step_o        (step)
  );

  // STEP GENERATION
  mul_ctl_t                  cur_ctl;
  mul_step_t                 new_step;
  mul_step_t                 issue_step;
  logic      [    GRP_W-1:0] src_offset;
  logic      [    GRP_W-1:0] vd_grp;
  logic      [    GRP_W-1:0] vs1_grp;
  logic      [    GRP_W-1:0] vs2_grp;
  logic                      src_last;
  logic      [WBQ_IDX_W-1:0] wbq_index;
  logic                      wbq_room;
  logic                      div_busy;
  logic                      held;
  logic                      div_held;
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
    new_step.entry = wbq_index;
    new_step.grp = vd_grp;
    new_step.half = step[0];
    new_step.first = cur_insn.empty || (step == cur_insn.first_step);
    new_step.final_step = step_final;
    new_step.lo = (step == cur_insn.first_step) ? cur_insn.first_lo : '0;
    new_step.hi         = (step == cur_insn.final_step) ? cur_insn.final_hi :
                          STEP_ELEM_W'(1) << cur_insn.elem_log;
    new_step.wr = !cur_insn.empty;

    // A widening step reads half of each source group, so the group is
    // released by its odd step or by the final one.
    src_last = !cur_ctl.widen || step[0] || new_step.final_step;
  end

  // OPERAND REQUEST
  // Every step reserves its queue entry as it enters the request stage. A
  // divide step enters only when the divider, the read pipeline and the
  // request stage hold no other divide step.
  assign div_held = held && issue_step.ctl.div && issue_step.wr;
  assign step_ok = step_valid && wbq_room && !(cur_ctl.div && !cur_insn.empty && (div_busy || div_held));

  pv_common_opreq #(
      .step_t(mul_step_t)
  ) u_req (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (ctl.squash_valid),
      .squash_mask_i   (ctl.squash_mask),
      .next_valid_i    (step_ok),
      .next_read_i     (!cur_insn.empty),
      .next_slot_i     (cur_insn.slot),
      .next_en_i       ({cur_ctl.vd_rd, 1'b1, cur_ctl.vs1_vec}),
      .next_grp_i      ({vd_grp, vs2_grp, vs1_grp}),
      .next_last_i     ({1'b1, src_last, src_last}),
      .next_mask_en_i  (cur_ctl.use_mask),
      .next_mask_elem_i(step << cur_insn.elem_log),
      .next_step_i     (new_step),
      .take_o          (take),
      .fire_o          (issue),
      .held_o          (held),
      .step_o          (issue_step),
      .op              (op)
  );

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
    wait_step[0] <= issue_step;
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

    rd_record        = '0;
    rd_record.slot   = rd_step.slot;
    rd_record.entry  = rd_step.entry;
    rd_record.grp    = rd_step.grp;
    rd_record.be     = elem_be;
    rd_record.active = elem_active;
    rd_record.live   = rd_step.wr;
    rd_record.ends   = rd_step.final_step;
    rd_record.first  = rd_step.first;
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
  pv_common_wbq #(
      .DEPTH    (WBQ_DEPTH),
      .FILLS    (2),
      .FLAG_W   (1),
      .RUN_FLAGS(1'b1)
  ) u_wbq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .reserve_i(take),
      .reserve_slot_i(cur_insn.slot),
      .reserve_index_o(wbq_index),
      .room_o(wbq_room),
      .fill_i({div_done && !squashed(div_record.slot), mul_valid[MUL_STAGES-2] && out_alive}),
      .fill_index_i({div_record.entry, out_record.entry}),
      .fill_grp_i({div_entry.grp, mul_entry.grp}),
      .fill_data_i({div_entry.data, mul_entry.data}),
      .fill_be_i({div_entry.be, mul_entry.be}),
      .fill_poison_i({div_entry.poison, mul_entry.poison}),
      .fill_last_i(2'b11),
      .fill_live_i({div_entry.live, mul_entry.live}),
      .fill_ends_i({div_entry.ends, mul_entry.ends}),
      .fill_first_i({div_entry.first, mul_entry.first}),
      .fill_flags_i({div_entry.vxsat, mul_entry.vxsat}),
      .fill_scalar_i(2'b00),
      .fill_trap_i(2'b00),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i(ctl.squash_mask),
      .wb(wb),
      .cpl(cpl)
  );

endmodule
