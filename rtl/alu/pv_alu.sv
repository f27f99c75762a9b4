// Integer and fixed-point functional unit: element-group walker, lanes and write-back.
module pv_alu
  import pv_pkg::*;
  import pv_alu_pkg::*;
(
    input logic    clk_i,
    input logic    rst_i,
    pv_fu_if.fu    fu,
    pv_opreq_if.fu op,
    pv_wb_if.fu    wb,
    pv_cpl_if.fu   cpl,
    pv_ctl_if.unit ctl
);

  localparam int LANE_W_LOG = $clog2(LANE_W);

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

  function automatic logic [DLEN-1:0] expand_lanes(input logic [LANES-1:0] word);
    logic [DLEN-1:0] bits;
    for (int l = 0; l < LANES; l++) bits[l*LANE_W+:LANE_W] = {LANE_W{word[l]}};
    return bits;
  endfunction

  function automatic logic [LANES-1:0] reduce_lanes(input logic [DLEN-1:0] bits);
    logic [LANES-1:0] word;
    for (int l = 0; l < LANES; l++) word[l] = |bits[l*LANE_W+:LANE_W];
    return word;
  endfunction

  function automatic logic [LANES-1:0] reduce_be(input logic [DLEN_B-1:0] be);
    logic [LANES-1:0] word;
    for (int l = 0; l < LANES; l++) word[l] = |be[l*LANE_B+:LANE_B];
    return word;
  endfunction

  // INSTRUCTION INTAKE
  alu_insn_t              decoded;
  alu_insn_t              cur_insn;
  logic                   step_valid;
  logic                   step_final;
  logic      [ELEM_W-1:0] step;
  logic                   take;
  logic                   issue;

  pv_alu_dec u_dec (
      .uop_i (fu.uop),
      .insn_o(decoded)
  );

  pv_common_walker #(
      .insn_t(alu_insn_t)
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

  // Register groups that one step reads and writes
  /* verilator lint_off UNUSEDSIGNAL */  // only the register and width fields are read
  function automatic logic [2:0][GRP_W-1:0] step_groups(input alu_insn_t insn,
                                                        input logic [ELEM_W-1:0] at);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [GRP_W-1:0] vd_base;
    logic [2:0][GRP_W-1:0] groups;
    vd_base   = GRP_W'(insn.vd) * GRP_W'(GROUPS_PER_REG);
    groups[0] = GRP_W'(insn.vs1) * GRP_W'(GROUPS_PER_REG) + GRP_W'(at >> insn.ctl.vs1_factor);
    groups[1] = GRP_W'(insn.vs2) * GRP_W'(GROUPS_PER_REG) + GRP_W'(at >> insn.ctl.vs2_factor);
    if (insn.ctl.mask_dst || insn.ctl.mask_logic)
      groups[2] = vd_base + GRP_W'(at >> insn.mask_grp_log);
    else if (insn.ctl.narrow) groups[2] = vd_base + GRP_W'(at >> 1);
    else groups[2] = vd_base + GRP_W'(at);
    return groups;
  endfunction

  // STEP GENERATION
  alu_ctl_t                             cur_ctl;
  alu_step_t                            new_step;
  alu_step_t                            issue_step;
  logic                                 mask_out;
  logic      [          2:0]            vs1_limit;
  logic      [          2:0]            vs2_limit;
  logic      [          5:0]            mask_limit;
  logic      [          2:0][GRP_W-1:0] groups;
  logic      [WBQ_IDX_W-1:0]            wbq_index;
  logic                                 wbq_room;

  assign cur_ctl  = cur_insn.ctl;
  assign mask_out = cur_ctl.mask_dst || cur_ctl.mask_logic;
  assign groups   = step_groups(cur_insn, step);

  always_comb begin
    vs1_limit = 3'((1 << cur_ctl.vs1_factor) - 1);
    vs2_limit = 3'((1 << cur_ctl.vs2_factor) - 1);
    mask_limit = 6'((1 << cur_insn.mask_grp_log) - 1);

    new_step = '0;
    new_step.ctl = cur_ctl;
    new_step.slot = cur_insn.slot;
    new_step.entry = wbq_index;
    new_step.vs1_part = 3'(step) & vs1_limit;
    new_step.vs2_part = 3'(step) & vs2_limit;
    new_step.half = step[0];
    new_step.elem_log = cur_insn.elem_log;
    new_step.mask_idx = 6'(step) & mask_limit;
    new_step.first = cur_insn.empty || (step == cur_insn.first_step);
    new_step.final_step = step_final;
    new_step.lo = (step == cur_insn.first_step) ? cur_insn.first_lo : '0;
    new_step.hi         = (step == cur_insn.final_step) ? cur_insn.final_hi :
                          STEP_ELEM_W'(1) << cur_insn.elem_log;
    new_step.grp_start = new_step.first || (new_step.mask_idx == '0);
    if (cur_insn.empty) begin
      new_step.lo = '0;
      new_step.hi = '0;
    end

    new_step.grp = groups[2];

    if (cur_insn.empty) new_step.wr = 1'b0;
    else if (mask_out) new_step.wr = new_step.final_step || (new_step.mask_idx == mask_limit);
    else new_step.wr = 1'b1;

    new_step.last   = !cur_ctl.narrow || new_step.final_step || step[0];
    new_step.credit = new_step.wr || cur_insn.empty;
  end

  // OPERAND REQUEST
  // A step that writes reserves its queue entry as it enters the request
  // stage, so the pipeline behind the grant never stalls.
  pv_common_opreq #(
      .step_t(alu_step_t)
  ) u_req (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i(ctl.squash_mask),
      .next_valid_i(step_valid && (wbq_room || !new_step.credit)),
      .next_read_i(!cur_insn.empty),
      .next_slot_i(cur_insn.slot),
      .next_en_i({mask_out && new_step.grp_start, cur_ctl.vs2_vec, cur_ctl.vs1_vec}),
      .next_grp_i(groups),
      .next_last_i({
        1'b1,
        new_step.final_step || (!cur_insn.late_last && new_step.vs2_part == vs2_limit),
        new_step.final_step || (!cur_insn.late_last && new_step.vs1_part == vs1_limit)
      }),
      .next_mask_en_i(cur_ctl.use_mask),
      .next_mask_elem_i(step << cur_insn.elem_log),
      .next_step_i(new_step),
      .take_o(take),
      .fire_o(issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .held_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .step_o(issue_step),
      .op(op)
  );

  // OPERAND WAIT
  // Steps wait here for their operands, which arrive RD_LAT cycles after the grant.
  alu_step_t [RD_LAT-1:0] wait_step;
  logic      [RD_LAT-1:0] wait_valid;
  logic      [RD_LAT-1:0] wait_alive;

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

  // STAGE 1 FRONT END
  alu_step_t              rd_step;
  /* verilator lint_off UNUSEDSIGNAL */  // fields used by later stages
  alu_ctl_t               rd_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rd_valid;
  logic                   rd_alive;
  logic      [  DLEN-1:0] b_source;
  logic      [  DLEN-1:0] a_spread;
  logic      [  DLEN-1:0] b_spread;
  logic      [  DLEN-1:0] a_poison_bits;
  logic      [  DLEN-1:0] b_poison_bits;
  logic      [ LANES-1:0] a_poison;
  logic      [ LANES-1:0] b_poison;
  logic      [ LANES-1:0] lane_poison;
  logic      [MASK_W-1:0] mask_bits;
  logic      [MASK_W-1:0] body;
  logic      [MASK_W-1:0] active;
  logic      [MASK_W-1:0] write_en;
  logic      [DLEN_B-1:0] lane_mask;

  assign rd_step  = wait_step[RD_LAT-1];
  assign rd_ctl   = rd_step.ctl;
  assign rd_valid = wait_valid[RD_LAT-1];
  assign rd_alive = wait_alive[RD_LAT-1] && !squashed(rd_step.slot);
  assign b_source = rd_ctl.vs1_vec ? op.rsp_data[0] : replicate(rd_ctl.scalar, rd_ctl.sew);

  pv_alu_spread u_spread_a (
      .data_i  (op.rsp_data[1]),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs2_factor),
      .part_i  (rd_step.vs2_part),
      .signed_i(rd_ctl.vs2_signed),
      .data_o  (a_spread)
  );

  pv_alu_spread u_spread_b (
      .data_i  (b_source),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs1_factor),
      .part_i  (rd_step.vs1_part),
      .signed_i(rd_ctl.vs1_signed),
      .data_o  (b_spread)
  );

  // Poison follows the same spread as the data, one bit per data bit.
  pv_alu_spread u_spread_a_poison (
      .data_i  (expand_lanes(op.rsp_poison[1])),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs2_factor),
      .part_i  (rd_step.vs2_part),
      .signed_i(1'b0),
      .data_o  (a_poison_bits)
  );

  pv_alu_spread u_spread_b_poison (
      .data_i  (expand_lanes(op.rsp_poison[0])),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs1_factor),
      .part_i  (rd_step.vs1_part),
      .signed_i(1'b0),
      .data_o  (b_poison_bits)
  );

  always_comb begin
    a_poison    = rd_ctl.vs2_vec ? reduce_lanes(a_poison_bits) : '0;
    b_poison    = rd_ctl.vs1_vec ? reduce_lanes(b_poison_bits) : '0;
    lane_poison = a_poison | b_poison | {LANES{rd_ctl.use_mask && op.rsp_mask_poison}};

    mask_bits = rd_ctl.use_mask ? op.rsp_mask : '0;
    for (int i = 0; i < MASK_W; i++) begin
      body[i] = (STEP_ELEM_W'(i) >= rd_step.lo) && (STEP_ELEM_W'(i) < rd_step.hi);
    end
    active = body & (rd_ctl.mask_wen ? mask_bits : '1);
    for (int b = 0; b < DLEN_B; b++) lane_mask[b] = mask_bits[b>>rd_ctl.lew];

    // A poisoned mask word cannot tell which elements are inactive, so every
    // body element is written and poisoned rather than left clean and stale.
    write_en = (rd_ctl.mask_wen && op.rsp_mask_poison) ? body : active;
  end

  // LANES
  logic [  DLEN-1:0] lane_result;
  logic [DLEN_B-1:0] lane_flag;
  logic [DLEN_B-1:0] lane_sat;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pv_alu_lane u_lane (
        .clk_i   (clk_i),
        .op_i    (rd_ctl.op),
        .lew_i   (rd_ctl.lew),
        .vxrm_i  (rd_ctl.vxrm),
        .a_i     (a_spread[l*LANE_W+:LANE_W]),
        .b_i     (b_spread[l*LANE_W+:LANE_W]),
        .mask_i  (lane_mask[l*LANE_B+:LANE_B]),
        .result_o(lane_result[l*LANE_W+:LANE_W]),
        .flag_o  (lane_flag[l*LANE_B+:LANE_B]),
        .sat_o   (lane_sat[l*LANE_B+:LANE_B])
    );
  end

  // STAGE 1 REGISTERS
  logic                   s1_valid;
  logic                   s1_alive;
  /* verilator lint_off UNUSEDSIGNAL */  // fields used by earlier stages
  alu_step_t              s1_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [MASK_W-1:0] s1_active;
  logic      [MASK_W-1:0] s1_write_en;
  logic      [ LANES-1:0] s1_poison;
  logic      [  DLEN-1:0] s1_old;
  logic      [ LANES-1:0] s1_old_poison;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_valid <= 1'b0;
      s1_alive <= 1'b0;
    end else begin
      s1_valid <= rd_valid;
      s1_alive <= rd_alive;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_step       <= rd_step;
    s1_active     <= active;
    s1_write_en   <= write_en;
    s1_poison     <= lane_poison;
    s1_old        <= op.rsp_data[2];
    s1_old_poison <= op.rsp_poison[2];
  end

  // STAGE 2 ELEMENT ENABLES
  /* verilator lint_off UNUSEDSIGNAL */  // operation fields live in the lanes
  alu_ctl_t              s1_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [DLEN_B-1:0] elem_be;
  logic     [DLEN_B-1:0] elem_active;
  logic                  step_sat;
  logic                  s2_alive;

  assign s1_ctl   = s1_step.ctl;
  assign s2_alive = s1_alive && !squashed(s1_step.slot);

  always_comb begin
    for (int b = 0; b < DLEN_B; b++) begin
      elem_be[b]     = s1_write_en[b>>s1_ctl.lew];
      elem_active[b] = s1_active[b>>s1_ctl.lew];
    end
    step_sat = |(lane_sat & elem_active);
  end

  // STAGE 2 NARROWING
  logic [DLEN/2-1:0] half_data;
  logic [DLEN/2-1:0] half_be_bits;
  logic [DLEN/2-1:0] half_poison_bits;
  logic [DLEN-1:0] be_bits;
  logic [DLEN_B/2-1:0] half_be;

  always_comb begin
    for (int b = 0; b < DLEN_B; b++) be_bits[8*b+:8] = {8{elem_be[b]}};
    for (int b = 0; b < DLEN_B / 2; b++) half_be[b] = half_be_bits[8*b];
  end

  pv_alu_compact u_compact_data (
      .data_i(lane_result),
      .lew_i (s1_ctl.lew),
      .data_o(half_data)
  );

  pv_alu_compact u_compact_be (
      .data_i(be_bits),
      .lew_i (s1_ctl.lew),
      .data_o(half_be_bits)
  );

  pv_alu_compact u_compact_poison (
      .data_i(expand_lanes(s1_poison)),
      .lew_i (s1_ctl.lew),
      .data_o(half_poison_bits)
  );

  // STAGE 2 MASK DESTINATION
  // Compare bits gather in one destination group, starting from its old
  // value, and the group is written once.
  logic [DLEN-1:0] mask_acc;
  logic [LANES-1:0] mask_acc_poison;
  logic [3:0][MASK_W-1:0] flag_option;
  logic [MASK_W-1:0] step_flags;
  logic [DLEN-1:0] place_bits;
  logic [DLEN-1:0] place_en;
  logic [DLEN-1:0] mask_base;
  logic [LANES-1:0] mask_base_poison;
  logic [DLEN-1:0] mask_merged;
  logic [LANES-1:0] mask_merged_poison;
  logic [$clog2(DLEN)-1:0] place_offset;
  logic [DLEN-1:0] logic_en;

  always_comb begin
    flag_option = '0;
    for (int ew = 0; ew < 4; ew++) begin
      for (int i = 0; i < MASK_W; i++) begin
        if ((i << ew) < DLEN_B) flag_option[ew][i] = lane_flag[(i<<ew)%DLEN_B];
      end
    end
    step_flags         = flag_option[s1_ctl.lew];
    place_offset       = $clog2(DLEN)'(s1_step.mask_idx) << s1_step.elem_log;
    place_bits         = DLEN'(step_flags & s1_active) << place_offset;
    place_en           = DLEN'(s1_active) << place_offset;

    mask_base          = s1_step.grp_start ? s1_old : mask_acc;
    mask_base_poison   = s1_step.grp_start ? s1_old_poison : mask_acc_poison;
    mask_merged        = (mask_base & ~place_en) | place_bits;
    mask_merged_poison = mask_base_poison;
    for (int l = 0; l < LANES; l++) begin
      if ((32'(place_offset) >> LANE_W_LOG) == l && |s1_poison) mask_merged_poison[l] = 1'b1;
    end

    logic_en = ({DLEN{1'b1}} << s1_step.lo) & ~({DLEN{1'b1}} << s1_step.hi);
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid && s1_ctl.mask_dst) begin
      mask_acc        <= mask_merged;
      mask_acc_poison <= mask_merged_poison;
    end
  end

  // STAGE 2 WRITE ASSEMBLY
  alu_wb_t entry;
  logic    sat_acc;

  always_comb begin
    entry       = '0;
    entry.grp   = s1_step.grp;
    entry.last  = s1_step.last;
    entry.vxsat = step_sat || (!s1_step.first && sat_acc);

    if (s1_ctl.mask_dst) begin
      entry.data   = mask_merged;
      entry.be     = '1;
      entry.poison = mask_merged_poison;
    end else if (s1_ctl.mask_logic) begin
      entry.data   = (s1_old & ~logic_en) | (lane_result & logic_en);
      entry.be     = '1;
      entry.poison = s1_poison | s1_old_poison;
    end else if (s1_ctl.narrow) begin
      entry.data = {half_data, half_data};
      entry.be = s1_step.half ? {half_be, {(DLEN_B / 2) {1'b0}}} : {{(DLEN_B / 2) {1'b0}}, half_be};
      entry.poison = reduce_lanes({half_poison_bits, half_poison_bits}) & reduce_be(entry.be);
    end else begin
      entry.data   = lane_result;
      entry.be     = elem_be;
      entry.poison = s1_poison & reduce_be(elem_be);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) sat_acc <= 1'b0;
    else if (s1_valid) sat_acc <= entry.vxsat;
  end

  // WRITE-BACK QUEUE
  pv_common_wbq #(
      .DEPTH (WBQ_DEPTH),
      .FLAG_W(1)
  ) u_wbq (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .reserve_i      (take && new_step.credit),
      .reserve_slot_i (cur_insn.slot),
      .reserve_index_o(wbq_index),
      .room_o         (wbq_room),
      .fill_i         (s1_valid && s1_step.credit && s2_alive),
      .fill_index_i   (s1_step.entry),
      .fill_grp_i     (entry.grp),
      .fill_data_i    (entry.data),
      .fill_be_i      (entry.be),
      .fill_poison_i  (entry.poison),
      .fill_last_i    (entry.last),
      .fill_live_i    (s1_step.wr),
      .fill_ends_i    (s1_step.final_step),
      .fill_first_i   (s1_step.first),
      .fill_flags_i   (entry.vxsat),
      .fill_scalar_i  (1'b0),
      .fill_trap_i    (1'b0),
      .squash_valid_i (ctl.squash_valid),
      .squash_mask_i  (ctl.squash_mask),
      .wb             (wb),
      .cpl            (cpl)
  );

endmodule
