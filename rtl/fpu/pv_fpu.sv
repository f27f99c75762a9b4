// Floating-point functional unit: element-group walker, lanes and write-back.
module pv_fpu
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input logic    clk_i,
    input logic    rst_i,
    pv_fu_if.fu    fu,
    pv_opreq_if.fu op,
    pv_wb_if.fu    wb,
    pv_cpl_if.fu   cpl,
    pv_ctl_if.unit ctl
);

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return ctl.squash_valid && ctl.squash_mask[slot];
  endfunction

  function automatic logic iterative(input fp_class_e cls, input logic wr);
    return cls == CLS_DIV && wr;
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

  // Scalar operand in every element position of the group
  function automatic logic [DLEN-1:0] scalar_group(input logic [XLEN-1:0] value, input logic fp64,
                                                   input logic narrow);
    logic [31:0] single;
    single = unbox_s(value);
    if (fp64 && narrow) return {(DLEN / 64) {32'd0, single}};
    if (fp64) return {(DLEN / 64) {value[63:0]}};
    return {(DLEN / 32) {single}};
  endfunction

  // INSTRUCTION INTAKE
  fpu_insn_t              decoded;
  fpu_insn_t              cur_insn;
  logic                   step_valid;
  logic                   step_final;
  logic      [ELEM_W-1:0] step;
  logic                   take;
  logic                   issue;

  pv_fpu_dec u_dec (
      .uop_i (fu.uop),
      .insn_o(decoded)
  );

  pv_common_walker #(
      .insn_t(fpu_insn_t)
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
  fpu_ctl_t                  cur_ctl;
  fpu_step_t                 new_step;
  fpu_step_t                 issue_step;
  logic      [          2:0] vs1_limit;
  logic      [          2:0] vs2_limit;
  logic      [          5:0] mask_limit;
  logic      [    GRP_W-1:0] vd_base;
  logic      [    GRP_W-1:0] vs1_base;
  logic      [    GRP_W-1:0] vs2_base;
  logic      [    GRP_W-1:0] vs1_grp;
  logic      [    GRP_W-1:0] vs2_grp;
  logic      [WBQ_IDX_W-1:0] wbq_index;
  logic                      wbq_room;

  assign cur_ctl = cur_insn.ctl;

  always_comb begin
    vs1_limit = 3'((1 << cur_ctl.vs1_factor) - 1);
    vs2_limit = 3'((1 << cur_ctl.vs2_factor) - 1);
    mask_limit = 6'((1 << cur_insn.mask_grp_log) - 1);
    vd_base = GRP_W'(cur_insn.vd) * GRP_W'(GROUPS_PER_REG);
    vs1_base = GRP_W'(cur_insn.vs1) * GRP_W'(GROUPS_PER_REG);
    vs2_base = GRP_W'(cur_insn.vs2) * GRP_W'(GROUPS_PER_REG);
    vs1_grp = vs1_base + GRP_W'(step >> cur_ctl.vs1_factor);
    vs2_grp = vs2_base + GRP_W'(step >> cur_ctl.vs2_factor);

    new_step = '0;
    new_step.ctl = cur_ctl;
    new_step.slot = cur_insn.slot;
    new_step.entry = wbq_index;
    new_step.vs1_part = 3'(step) & vs1_limit;
    new_step.vs2_part = 3'(step) & vs2_limit;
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

    if (cur_ctl.mask_dst) new_step.grp = vd_base + GRP_W'(step >> cur_insn.mask_grp_log);
    else if (cur_ctl.narrow) new_step.grp = vd_base + GRP_W'(step >> 1);
    else new_step.grp = vd_base + GRP_W'(step);
    new_step.half = step[0];

    if (cur_insn.empty) new_step.wr = 1'b0;
    else if (cur_ctl.mask_dst)
      new_step.wr = new_step.final_step || (new_step.mask_idx == mask_limit);
    else new_step.wr = 1'b1;

    new_step.last   = !cur_ctl.narrow || new_step.final_step || step[0];
    new_step.credit = new_step.wr || cur_insn.empty;
  end

  // OPERAND REQUEST
  // A divide step enters the request stage only behind an empty stage and
  // pipeline, and other steps only while no divide is in flight, so the two
  // paths never fill the write-back queue in the same cycle. A step that
  // writes reserves its queue entry as it enters.
  logic held;
  logic pipe_idle;
  logic div_inflight;
  logic step_ok;

  always_comb begin
    step_ok = step_valid && (wbq_room || !new_step.credit);
    if (iterative(cur_ctl.cls, new_step.wr)) step_ok = step_ok && pipe_idle && !held;
    else step_ok = step_ok && !div_inflight;
  end

  pv_common_opreq #(
      .step_t(fpu_step_t)
  ) u_req (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i(ctl.squash_mask),
      .next_valid_i(step_ok),
      .next_read_i(!cur_insn.empty),
      .next_slot_i(cur_insn.slot),
      .next_en_i({
        cur_ctl.vd_read || (cur_ctl.mask_dst && new_step.grp_start),
        cur_ctl.vs2_vec,
        cur_ctl.vs1_vec
      }),
      .next_grp_i({new_step.grp, vs2_grp, vs1_grp}),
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
      .held_o(held),
      .step_o(issue_step),
      .op(op)
  );

  // OPERAND WAIT
  fpu_step_t [RD_LAT-1:0] wait_step;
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

  // FRONT END
  fpu_step_t              rd_step;
  /* verilator lint_off UNUSEDSIGNAL */  // fields used by later stages
  fpu_ctl_t               rd_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rd_valid;
  logic                   rd_alive;
  logic      [  DLEN-1:0] x_group;
  logic      [  DLEN-1:0] y_spread;
  logic      [  DLEN-1:0] y_group;
  logic      [  DLEN-1:0] x_poison_bits;
  logic      [  DLEN-1:0] y_poison_bits;
  logic      [ LANES-1:0] lane_poison;
  logic      [MASK_W-1:0] mask_bits;
  logic      [MASK_W-1:0] body;
  logic      [MASK_W-1:0] active;
  logic      [MASK_W-1:0] write_en;
  logic      [  DLEN-1:0] one_group;

  assign rd_step  = wait_step[RD_LAT-1];
  assign rd_ctl   = rd_step.ctl;
  assign rd_valid = wait_valid[RD_LAT-1];
  assign rd_alive = wait_alive[RD_LAT-1] && !squashed(rd_step.slot);

  pv_alu_spread u_spread_x (
      .data_i  (op.rsp_data[1]),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs2_factor),
      .part_i  (rd_step.vs2_part),
      .signed_i(1'b0),
      .data_o  (x_group)
  );

  pv_alu_spread u_spread_y (
      .data_i  (op.rsp_data[0]),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs1_factor),
      .part_i  (rd_step.vs1_part),
      .signed_i(1'b0),
      .data_o  (y_spread)
  );

  pv_alu_spread u_spread_x_poison (
      .data_i  (expand_lanes(op.rsp_poison[1])),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs2_factor),
      .part_i  (rd_step.vs2_part),
      .signed_i(1'b0),
      .data_o  (x_poison_bits)
  );

  pv_alu_spread u_spread_y_poison (
      .data_i  (expand_lanes(op.rsp_poison[0])),
      .lew_i   (rd_ctl.lew),
      .factor_i(rd_ctl.vs1_factor),
      .part_i  (rd_step.vs1_part),
      .signed_i(1'b0),
      .data_o  (y_poison_bits)
  );

  always_comb begin
    y_group = rd_ctl.vs1_vec ? y_spread : scalar_group(rd_ctl.scalar, rd_ctl.fp64, rd_ctl.y_narrow);
    one_group = rd_ctl.fp64 ? {(DLEN / 64) {ONE_D}} : {(DLEN / 32) {ONE_S}};

    lane_poison = (rd_ctl.vs2_vec ? reduce_lanes(x_poison_bits) : '0) |
        (rd_ctl.vs1_vec ? reduce_lanes(y_poison_bits) : '0) |
        (rd_ctl.vd_read ? op.rsp_poison[2] : '0) | {LANES{rd_ctl.use_mask && op.rsp_mask_poison}};

    mask_bits = rd_ctl.use_mask ? op.rsp_mask : '0;
    for (int i = 0; i < MASK_W; i++) begin
      body[i] = (STEP_ELEM_W'(i) >= rd_step.lo) && (STEP_ELEM_W'(i) < rd_step.hi);
    end
    active   = body & (rd_ctl.mask_wen ? mask_bits : '1);

    // A poisoned mask word cannot tell which elements are inactive, so every
    // body element is written and poisoned rather than left clean and stale.
    write_en = (rd_ctl.mask_wen && op.rsp_mask_poison) ? body : active;
  end

  // OPERAND STAGE
  // Operands are routed per lane and registered before the FMA front end.
  logic      [ LANES-1:0][LANE_W-1:0] s0_a;
  logic      [ LANES-1:0][LANE_W-1:0] s0_b;
  logic      [ LANES-1:0][LANE_W-1:0] s0_c;
  logic      [ LANES-1:0][LANE_W-1:0] s0_x;
  logic      [ LANES-1:0][LANE_W-1:0] s0_y;
  logic      [ LANES-1:0][       1:0] s0_mask;
  logic      [ LANES-1:0][       1:0] s0_en;
  logic      [ LANES-1:0][       7:0] s0_byte_en;
  logic      [       2:0]             s0_narrow;
  logic                               s0_valid;
  logic                               s0_alive;
  fpu_step_t                          s0_step;
  logic      [MASK_W-1:0]             s0_active;
  logic      [MASK_W-1:0]             s0_write_en;
  logic      [ LANES-1:0]             s0_poison;
  logic      [  DLEN-1:0]             s0_old;
  logic      [ LANES-1:0]             s0_old_poison;

  function automatic logic [DLEN-1:0] pick(input fma_src_e source, input logic [DLEN-1:0] x,
                                           input logic [DLEN-1:0] y, input logic [DLEN-1:0] z,
                                           input logic [DLEN-1:0] one);
    unique case (source)
      SRC_X:   return x;
      SRC_Y:   return y;
      SRC_Z:   return z;
      default: return one;
    endcase
  endfunction

  function automatic logic narrow_source(input fma_src_e source, input logic x_narrow,
                                         input logic y_narrow);
    return (source == SRC_X && x_narrow) || (source == SRC_Y && y_narrow);
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s0_valid <= 1'b0;
      s0_alive <= 1'b0;
    end else begin
      s0_valid <= rd_valid;
      s0_alive <= rd_alive;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_a <= pick(rd_ctl.a_src, x_group, y_group, op.rsp_data[2], one_group);
    s0_b <= pick(rd_ctl.b_src, x_group, y_group, op.rsp_data[2], one_group);
    s0_c <= pick(rd_ctl.c_src, x_group, y_group, op.rsp_data[2], one_group);
    s0_x <= x_group;
    s0_y <= y_group;
    s0_narrow <= {
      narrow_source(rd_ctl.c_src, rd_ctl.x_narrow, rd_ctl.y_narrow),
      narrow_source(rd_ctl.b_src, rd_ctl.x_narrow, rd_ctl.y_narrow),
      narrow_source(rd_ctl.a_src, rd_ctl.x_narrow, rd_ctl.y_narrow)
    };
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < 2; h++) begin
        if (rd_ctl.fp64) begin
          s0_en[l][h]   <= (h == 0) && rd_valid && active[l];
          s0_mask[l][h] <= (h == 0) && op.rsp_mask[l];
        end else begin
          s0_en[l][h]   <= (h < HALVES) && rd_valid && active[(l*HALVES+h)%MASK_W];
          s0_mask[l][h] <= (h < HALVES) && op.rsp_mask[(l*HALVES+h)%MASK_W];
        end
      end
    end
    // A conversion position is enabled through the byte enable of its lowest byte
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < 8; b++) begin
        s0_byte_en[l][b] <= (b < LANE_B) && rd_valid &&
            ((b & ((1 << rd_ctl.lew) - 1)) == 0) && active[((l*LANE_B+b)>>rd_ctl.lew)%MASK_W];
      end
    end
    s0_step       <= rd_step;
    s0_active     <= active;
    s0_write_en   <= write_en;
    s0_poison     <= lane_poison;
    s0_old        <= op.rsp_data[2];
    s0_old_poison <= op.rsp_poison[2];
  end

  // LANES
  /* verilator lint_off UNUSEDSIGNAL */  // walker fields
  fpu_ctl_t                         s0_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [LANES-1:0][LANE_W-1:0] lane_result;
  logic     [LANES-1:0][       1:0] lane_cmp;
  logic     [LANES-1:0][       4:0] lane_flags;

  assign s0_ctl = s0_step.ctl;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pv_fpu_lane u_lane (
        .clk_i     (clk_i),
        .rst_i     (rst_i),
        .valid_i   (s0_valid),
        .cls_i     (s0_ctl.cls),
        .fop_i     (s0_ctl.fop),
        .fp64_i    (s0_ctl.fp64),
        .rm_i      (s0_ctl.rm),
        .neg_prod_i(s0_ctl.neg_prod),
        .neg_add_i (s0_ctl.neg_add),
        .no_add_i  (s0_ctl.no_add),
        .a_i       (s0_a[l]),
        .b_i       (s0_b[l]),
        .c_i       (s0_c[l]),
        .narrow_i  (s0_narrow),
        .x_i       (s0_x[l]),
        .y_i       (s0_y[l]),
        .mask_i    (s0_mask[l]),
        .en_i      (s0_en[l]),
        .cvt_op_i  (s0_ctl.cvt_op),
        .sew_i     (s0_ctl.sew),
        .byte_en_i (s0_byte_en[l]),
        .rsqrt_i   (s0_ctl.sqrt),
        .result_o  (lane_result[l]),
        .cmp_o     (lane_cmp[l]),
        .flags_o   (lane_flags[l])
    );
  end

  // STEP PIPE ALONG THE LANES
  fpu_step_t [FMA_LATENCY-1:0]             pipe_step;
  logic      [FMA_LATENCY-1:0]             pipe_valid;
  logic      [FMA_LATENCY-1:0]             pipe_alive;
  logic      [FMA_LATENCY-1:0][MASK_W-1:0] pipe_active;
  logic      [FMA_LATENCY-1:0][MASK_W-1:0] pipe_write_en;
  logic      [FMA_LATENCY-1:0][ LANES-1:0] pipe_poison;
  logic      [FMA_LATENCY-1:0][  DLEN-1:0] pipe_old;
  logic      [FMA_LATENCY-1:0][ LANES-1:0] pipe_old_poison;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pipe_valid <= '0;
      pipe_alive <= '0;
    end else begin
      pipe_valid[0] <= s0_valid && !iterative(s0_step.ctl.cls, s0_step.wr);
      pipe_alive[0] <= s0_alive && !squashed(s0_step.slot);
      for (int i = 1; i < FMA_LATENCY; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_alive[i] <= pipe_alive[i-1] && !squashed(pipe_step[i-1].slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_step[0]       <= s0_step;
    pipe_active[0]     <= s0_active;
    pipe_write_en[0]   <= s0_write_en;
    pipe_poison[0]     <= s0_poison;
    pipe_old[0]        <= s0_old;
    pipe_old_poison[0] <= s0_old_poison;
    for (int i = 1; i < FMA_LATENCY; i++) begin
      pipe_step[i]       <= pipe_step[i-1];
      pipe_active[i]     <= pipe_active[i-1];
      pipe_write_en[i]   <= pipe_write_en[i-1];
      pipe_poison[i]     <= pipe_poison[i-1];
      pipe_old[i]        <= pipe_old[i-1];
      pipe_old_poison[i] <= pipe_old_poison[i-1];
    end
  end

  // DIVIDE AND SQUARE ROOT
  // A divide step leaves the operand stage into per-lane iterative blocks.
  // The group is pushed once every lane has finished its elements.
  logic                               div_busy;
  logic                               div_alive;
  fpu_step_t                          div_step;
  logic      [MASK_W-1:0]             div_active;
  logic      [MASK_W-1:0]             div_write_en;
  logic      [ LANES-1:0]             div_poison;
  logic                               div_load;
  logic                               div_load_alive;
  logic                               div_kill;
  logic                               div_push;
  logic      [ LANES-1:0]             div_lane_done;
  logic      [ LANES-1:0][LANE_W-1:0] div_result;
  logic      [ LANES-1:0][       4:0] div_flags;

  assign div_load       = s0_valid && iterative(s0_step.ctl.cls, s0_step.wr);
  assign div_load_alive = s0_alive && !squashed(s0_step.slot);
  assign div_kill       = div_busy && squashed(div_step.slot);

  for (genvar l = 0; l < LANES; l++) begin : g_iter
    pv_fpu_iter u_iter (
        .clk_i   (clk_i),
        .rst_i   (rst_i),
        .kill_i  (div_kill),
        .load_i  (div_load),
        .sqrt_i  (s0_ctl.sqrt),
        .fp64_i  (s0_ctl.fp64),
        .rm_i    (s0_ctl.rm),
        .a_i     (s0_a[l]),
        .b_i     (s0_b[l]),
        .en_i    (s0_en[l] & {2{div_load_alive}}),
        .done_o  (div_lane_done[l]),
        .result_o(div_result[l]),
        .flags_o (div_flags[l])
    );
  end

  // The group leaves one cycle after its last lane is done, from a register,
  // so the lanes' pending bits stay out of the result and queue paths. The
  // lane results hold until the next load.
  always_ff @(posedge clk_i) begin
    if (rst_i || div_load || div_push) div_push <= 1'b0;
    else div_push <= div_busy && (&div_lane_done);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      div_busy  <= 1'b0;
      div_alive <= 1'b0;
    end else if (div_load) begin
      div_busy  <= 1'b1;
      div_alive <= div_load_alive;
    end else begin
      if (div_push) div_busy <= 1'b0;
      if (div_kill) div_alive <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_load) begin
      div_step <= s0_step;
      div_active <= s0_active;
      div_write_en <= s0_write_en;
      div_poison <= s0_poison;
    end
  end

  always_comb begin
    pipe_idle = !(|wait_valid) && !s0_valid && !(|pipe_valid) && !div_busy;
    div_inflight = div_busy || (s0_valid && iterative(s0_step.ctl.cls, s0_step.wr)) ||
        (held && iterative(issue_step.ctl.cls, issue_step.wr));
    for (int i = 0; i < RD_LAT; i++) begin
      if (wait_valid[i] && iterative(wait_step[i].ctl.cls, wait_step[i].wr)) div_inflight = 1'b1;
    end
  end

  // RESULT STAGE
  /* verilator lint_off UNUSEDSIGNAL */  // fields used by earlier stages
  fpu_step_t                          out_step;
  fpu_ctl_t                           out_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               out_valid;
  logic                               out_alive;
  logic      [MASK_W-1:0]             out_active;
  logic      [MASK_W-1:0]             out_write_en;
  logic      [ LANES-1:0]             out_poison;
  logic      [  DLEN-1:0]             out_old;
  logic      [ LANES-1:0]             out_old_poison;
  logic      [       4:0]             step_flags;

  logic      [ LANES-1:0][LANE_W-1:0] group_result;

  assign out_step = div_push ? div_step : pipe_step[FMA_LATENCY-1];
  assign out_ctl = out_step.ctl;
  assign out_valid = pipe_valid[FMA_LATENCY-1] || div_push;
  assign out_alive = (div_push ? div_alive : pipe_alive[FMA_LATENCY-1]) && !squashed(out_step.slot);
  assign out_active = div_push ? div_active : pipe_active[FMA_LATENCY-1];
  assign out_write_en = div_push ? div_write_en : pipe_write_en[FMA_LATENCY-1];
  assign out_poison = div_push ? div_poison : pipe_poison[FMA_LATENCY-1];
  assign group_result = div_push ? div_result : lane_result;
  assign out_old = pipe_old[FMA_LATENCY-1];
  assign out_old_poison = pipe_old_poison[FMA_LATENCY-1];

  always_comb begin
    step_flags = '0;
    for (int l = 0; l < LANES; l++) step_flags |= div_push ? div_flags[l] : lane_flags[l];
  end

  // WRITE ASSEMBLY
  fpu_wb_t entry;

  pv_fpu_result u_result (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .valid_i     (out_valid),
      .step_i      (out_step),
      .active_i    (out_active),
      .write_en_i  (out_write_en),
      .poison_i    (out_poison),
      .old_i       (out_old),
      .old_poison_i(out_old_poison),
      .result_i    (group_result),
      .cmp_i       (lane_cmp),
      .flags_i     (step_flags),
      .entry_o     (entry)
  );

  // WRITE-BACK QUEUE
  pv_common_wbq #(
      .DEPTH (WBQ_DEPTH),
      .FLAG_W(5)
  ) u_wbq (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .reserve_i      (take && new_step.credit),
      .reserve_slot_i (cur_insn.slot),
      .reserve_index_o(wbq_index),
      .room_o         (wbq_room),
      .fill_i         (out_valid && out_step.credit && out_alive),
      .fill_index_i   (out_step.entry),
      .fill_grp_i     (entry.grp),
      .fill_data_i    (entry.data),
      .fill_be_i      (entry.be),
      .fill_poison_i  (entry.poison),
      .fill_last_i    (entry.last),
      .fill_live_i    (out_step.wr),
      .fill_ends_i    (out_step.final_step),
      .fill_first_i   (out_step.first),
      .fill_flags_i   (entry.fflags),
      .fill_scalar_i  (1'b0),
      .fill_trap_i    (1'b0),
      .squash_valid_i (ctl.squash_valid),
      .squash_mask_i  (ctl.squash_mask),
      .wb             (wb),
      .cpl            (cpl)
  );

  logic unused_ctl;
  assign unused_ctl = ^{ctl.head_ptr, ctl.tail_ptr, ctl.oldest_uc_valid, ctl.oldest_uc_slot,
                        ctl.committed, ctl.squash_slot, ctl.stop_valid, ctl.stop_slot};

endmodule
