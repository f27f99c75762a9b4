// FP reduction engine with interleaved partial sums in the lane adders and a fixed combine tree.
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
  localparam int WORDS = DLEN / 32;  // FP32 elements in a group
  localparam int INDEX_W = $clog2(WORDS);
  localparam int PART_W = $clog2(FADD_STAGES);
  localparam int PTR_W = $clog2(FRED_DEPTH);
  localparam int EPOCH_W = 2;

  typedef struct packed {
    logic [DLEN-1:0]   data;
    logic [WORDS-1:0]  present;     // per 32-bit word, both words of an FP64 element
    logic              first;
    logic              final_step;
    logic              alive;
    logic              poison;
    logic              paced;       // counted against the walker's group credits
    logic [SLOT_W-1:0] slot;
  } group_t;

  typedef enum logic [2:0] {
    FR_ACC,
    FR_DRAIN,
    FR_PAIR,
    FR_STREAM,
    FR_SLOT,
    FR_LANE_PAIR,
    FR_LANE_TOTAL,
    FR_INIT
  } fred_state_e;

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return squash_valid_i && squash_mask_i[slot];
  endfunction

  // FP32 to FP64 is exact, and a signalling NaN stays signalling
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

  // ARRIVAL
  logic   [   NB-1:0] active;
  logic   [LANES-1:0] used_lanes;
  group_t             arriving;

  always_comb begin
    used_lanes = '0;
    for (int e = 0; e < NB; e++) begin
      active[e] = (e < (NB >> step_i.ctl.sew)) && (POS_W'(e) >= step_i.lo) &&
          (POS_W'(e) < step_i.hi) && (!step_i.ctl.masked || mask_i[e]) && alive_i;
      if (active[e]) used_lanes[$clog2(LANES)'((e<<step_i.ctl.sew)>>LANE_B_LOG)] = 1'b1;
    end
    arriving.data = data_i[1];
    for (int w = 0; w < WORDS; w++)
    arriving.present[w] = (step_i.ctl.sew == 2'(SEW_64)) ? active[w/2] : active[w];
    arriving.first = step_i.first;
    arriving.final_step = step_i.final_step;
    arriving.alive = alive_i;
    arriving.poison = |(poison_i[1] & used_lanes) || (step_i.ctl.masked && mask_poison_i) ||
        (step_i.first && poison_i[0][0]);
    arriving.paced = step_i.ctl.ordered || step_i.ctl.widen;
    arriving.slot = step_i.slot;
  end

  // INSTRUCTION CONTROLS
  // Taken from the first group as it arrives. Only one live reduction is in
  // the engine at a time, and groups of a squashed one are dropped unread.
  logic     [     63:0] init_q;
  fadd_op_e             op_q;
  logic                 ordered_q;
  logic                 widen_q;
  logic                 fp64_q;
  logic     [      2:0] rm_q;
  logic     [GRP_W-1:0] grp_q;

  always_ff @(posedge clk_i) begin
    if (valid_i && step_i.first) begin
      init_q    <= (step_i.ctl.sew + 2'(step_i.ctl.widen)) == 2'(SEW_64) ? data_i[0][63:0] :
          64'(data_i[0][31:0]);
      op_q      <= (step_i.ctl.red_fn == RED_MIN) ? FADD_MIN :
          (step_i.ctl.red_fn == RED_MAX) ? FADD_MAX : FADD_ADD;
      ordered_q <= step_i.ctl.ordered;
      widen_q <= step_i.ctl.widen;
      fp64_q <= (step_i.ctl.sew + 2'(step_i.ctl.widen)) == 2'(SEW_64);
      rm_q <= step_i.ctl.rm;
      grp_q <= step_i.vd_grp;
    end
  end

  // GROUP BUFFER
  group_t [   FRED_DEPTH-1:0] buffer_q;
  logic   [        PTR_W-1:0] head_q;
  logic   [        PTR_W-1:0] tail_q;
  logic   [FRED_CREDIT_W-1:0] count_q;
  group_t                     head;
  logic                       head_valid;
  logic                       head_dead;
  logic                       pop;

  assign head       = buffer_q[head_q];
  assign head_valid = (count_q != '0);
  assign head_dead  = !head.alive || squashed(head.slot);
  assign taken_o    = pop && head.paced;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (valid_i) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + FRED_CREDIT_W'(valid_i) - FRED_CREDIT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < FRED_DEPTH; i++) if (squashed(buffer_q[i].slot)) buffer_q[i].alive <= 1'b0;
    if (valid_i) buffer_q[tail_q] <= arriving;
  end

  // PIPELINE TRACKING
  // Results of a squashed reduction can still leave the adders after the
  // next one has started, so every issue carries the epoch of its reduction.
  logic [FADD_STAGES-1:0]              flight_valid_q;
  logic [FADD_STAGES-1:0][ PART_W-1:0] flight_tag_q;
  logic [FADD_STAGES-1:0][EPOCH_W-1:0] flight_epoch_q;
  logic [    EPOCH_W-1:0]              epoch_q;
  logic [FADD_STAGES-1:0]              flight_live;
  logic [FADD_STAGES-1:0]              tag_busy;  // in the adder and not leaving it
  logic                                in_flight;  // results not yet leaving the adders
  logic                                result_now;

  always_comb begin
    tag_busy = '0;
    for (int i = 0; i < FADD_STAGES; i++) begin
      flight_live[i] = flight_valid_q[i] && (flight_epoch_q[i] == epoch_q);
      if (flight_live[i] && i < FADD_STAGES - 1) tag_busy[flight_tag_q[i]] = 1'b1;
    end
    in_flight  = |flight_live[FADD_STAGES-2:0];
    result_now = flight_live[FADD_STAGES-1];
  end

  // LANE ADDERS
  logic [ LANES-1:0]             lane_valid;
  logic [ LANES-1:0][LANE_W-1:0] lane_a;
  logic [ LANES-1:0][HALVES-1:0] lane_a_present;
  logic [ LANES-1:0][LANE_W-1:0] lane_b;
  logic [ LANES-1:0][HALVES-1:0] lane_b_present;
  logic [ LANES-1:0]             out_valid;
  logic [ LANES-1:0][LANE_W-1:0] out_value;
  logic [ LANES-1:0][HALVES-1:0] out_present;
  logic [ LANES-1:0][       4:0] out_flags;
  logic                          issue;
  logic [PART_W-1:0]             issue_tag;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pv_perm_fadd u_fadd (
        .clk_i      (clk_i),
        .rst_i      (rst_i),
        .valid_i    (lane_valid[l]),
        .fp64_i     (fp64_q),
        .op_i       (op_q),
        .rm_i       (rm_q),
        .a_i        (lane_a[l]),
        .a_present_i(lane_a_present[l]),
        .b_i        (lane_b[l]),
        .b_present_i(lane_b_present[l]),
        .valid_o    (out_valid[l]),
        .result_o   (out_value[l]),
        .present_o  (out_present[l]),
        .flags_o    (out_flags[l])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[FADD_STAGES-2:0], issue};
    end
  end


  // PARTIAL VALUES
  // Four per adder stream. An FP32 lane word holds the partial values of
  // its two streams side by side. A result is used in the cycle it leaves
  // the adder, which keeps one entry per cycle going into each stream.
  logic [LANES-1:0][FADD_STAGES-1:0][LANE_W-1:0] partial_q;
  logic [LANES-1:0][FADD_STAGES-1:0][HALVES-1:0] partial_present_q;
  logic [LANES-1:0][FADD_STAGES-1:0][LANE_W-1:0] partial;
  logic [LANES-1:0][FADD_STAGES-1:0][HALVES-1:0] partial_present;

  always_comb begin
    partial = partial_q;
    partial_present = partial_present_q;
    for (int l = 0; l < LANES; l++) begin
      if (result_now && out_valid[l]) begin
        partial[l][flight_tag_q[FADD_STAGES-1]] = out_value[l];
        partial_present[l][flight_tag_q[FADD_STAGES-1]] = out_present[l];
      end
    end
  end

  // ENGINE STATE
  fred_state_e               state_q;
  logic                      issued_q;
  logic                      second_q;  // second issue of FR_PAIR, second half of a widening group
  logic                      begun_q;  // the head group has been started
  logic        [ PART_W-1:0] entry_q;
  logic        [INDEX_W-1:0] index_q;
  logic        [        4:0] flags_q;
  logic                      poison_q;
  logic                      alive_q;
  logic                      done_q;
  logic        [ SLOT_W-1:0] slot_q;

  // ELEMENT SELECTION
  logic                      fresh;  // first cycle of a reduction
  logic        [INDEX_W-1:0] index_last;
  logic        [       63:0] element;
  logic                      element_present;
  logic                      running_ready;

  always_comb begin
    fresh           = head.first && !begun_q;
    index_last      = fp64_q && !widen_q ? INDEX_W'(WORDS / 2 - 1) : INDEX_W'(WORDS - 1);
    element         = widen_q ? widen(head.data[32*index_q+:32]) : 64'(head.data[32*index_q+:32]);
    element_present = head.present[index_q];
    if (fp64_q && !widen_q) begin
      element         = 64'(head.data >> (64 * index_q));
      element_present = head.present[2*index_q];
    end
    running_ready = !tag_busy[0];
  end

  // The first issue of a reduction already belongs to its new epoch
  logic fresh_epoch;

  assign fresh_epoch = (state_q == FR_ACC) && fresh && head_valid && !head_dead;

  always_ff @(posedge clk_i) begin
    flight_tag_q   <= {flight_tag_q[FADD_STAGES-2:0], issue_tag};
    flight_epoch_q <= {flight_epoch_q[FADD_STAGES-2:0], fresh_epoch ? epoch_q + 1'b1 : epoch_q};
  end

  // ISSUE
  always_comb begin
    lane_valid     = '0;
    lane_a         = '0;
    lane_a_present = '0;
    lane_b         = '0;
    lane_b_present = '0;
    issue_tag      = entry_q;
    pop            = 1'b0;

    unique case (state_q)
      FR_ACC: begin
        if (head_valid && head_dead) begin
          pop = 1'b1;
        end else if (head_valid && ordered_q) begin
          issue_tag = '0;
          lane_a[0] = fresh ? LANE_W'(init_q) : partial[0][0];
          lane_a_present[0] = HALVES'(1);
          lane_b[0] = LANE_W'(element);
          lane_b_present[0] = HALVES'(1);
          lane_valid[0] = element_present && (fresh || running_ready);
          pop = (index_q == index_last) && (!element_present || fresh || running_ready);
        end else if (head_valid && (fresh || !tag_busy[entry_q])) begin
          if (fresh) issue_tag = '0;
          for (int l = 0; l < LANES; l++) begin
            lane_valid[l] = 1'b1;
            lane_a[l] = partial[l][issue_tag];
            lane_a_present[l] = fresh ? '0 : partial_present[l][issue_tag];
            lane_b[l] = head.data[LANE_W*l+:LANE_W];
            lane_b_present[l] = fp64_q ? HALVES'(head.present[2*l]) : head.present[HALVES*l+:HALVES];
            if (widen_q) begin
              lane_b[l]         = LANE_W'(widen(head.data[LANE_W*l+32*second_q+:32]));
              lane_b_present[l] = HALVES'(head.present[2*l+second_q]);
            end
          end
          pop = !widen_q || second_q;
        end
      end
      FR_PAIR: begin
        issue_tag = second_q ? PART_W'(2) : '0;
        for (int l = 0; l < LANES; l++) begin
          lane_valid[l]     = !issued_q;
          lane_a[l]         = partial_q[l][issue_tag];
          lane_a_present[l] = partial_present_q[l][issue_tag];
          lane_b[l]         = partial_q[l][issue_tag+1];
          lane_b_present[l] = partial_present_q[l][issue_tag+1];
        end
      end
      FR_STREAM: begin
        issue_tag = '0;
        for (int l = 0; l < LANES; l++) begin
          lane_valid[l]     = !issued_q;
          lane_a[l]         = partial_q[l][0];
          lane_a_present[l] = partial_present_q[l][0];
          lane_b[l]         = partial_q[l][2];
          lane_b_present[l] = partial_present_q[l][2];
        end
      end
      FR_SLOT: begin
        issue_tag = '0;
        for (int l = 0; l < LANES; l++) begin
          lane_valid[l]     = !issued_q;
          lane_a[l]         = LANE_W'(partial_q[l][0][31:0]);
          lane_a_present[l] = HALVES'(partial_present_q[l][0][0]);
          lane_b[l]         = LANE_W'(partial_q[l][0][32*(HALVES-1)+:32]);
          lane_b_present[l] = HALVES'(partial_present_q[l][0][HALVES-1]);
        end
      end
      FR_LANE_PAIR: begin
        issue_tag = '0;
        for (int l = 0; l < LANES; l += 2) begin
          lane_valid[l]     = !issued_q;
          lane_a[l]         = partial_q[l][0];
          lane_a_present[l] = partial_present_q[l][0];
          lane_b[l]         = partial_q[l+1][0];
          lane_b_present[l] = partial_present_q[l+1][0];
        end
      end
      FR_LANE_TOTAL: begin
        issue_tag         = '0;
        lane_valid[0]     = !issued_q;
        lane_a[0]         = partial_q[0][0];
        lane_a_present[0] = partial_present_q[0][0];
        lane_b[0]         = partial_q[LANES/2][0];
        lane_b_present[0] = partial_present_q[LANES/2][0];
      end
      FR_INIT: begin
        issue_tag         = '0;
        lane_valid[0]     = !issued_q;
        lane_a[0]         = LANE_W'(init_q);
        lane_a_present[0] = HALVES'(1);
        lane_b[0]         = partial_q[0][0];
        lane_b_present[0] = partial_present_q[0][0];
      end
      default: ;
    endcase
    if (done_q) lane_valid = '0;
    issue = |lane_valid;
  end

  // SEQUENCE
  logic [4:0] result_flags;

  always_comb begin
    result_flags = '0;
    for (int l = 0; l < LANES; l++) if (out_valid[l]) result_flags |= out_flags[l];
  end

  fred_state_e after_stream;
  fred_state_e after_lane_pair;

  assign after_stream    = (HALVES == 2 && !fp64_q) ? FR_SLOT : FR_LANE_PAIR;
  assign after_lane_pair = (LANES == 4) ? FR_LANE_TOTAL : FR_INIT;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q  <= FR_ACC;
      issued_q <= 1'b0;
      second_q <= 1'b0;
      begun_q  <= 1'b0;
      done_q   <= 1'b0;
      epoch_q  <= '0;
      alive_q  <= 1'b0;
      entry_q  <= '0;
      index_q  <= '0;
      slot_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (squashed(slot_q)) alive_q <= 1'b0;

      // Results
      if (result_now) flags_q <= flags_q | result_flags;

      unique case (state_q)
        FR_ACC: begin
          if (head_valid && !head_dead && (issue || pop || fresh || (ordered_q && !element_present))) begin
            begun_q <= 1'b1;
            if (widen_q && !ordered_q && issue) second_q <= !second_q;
            if (!ordered_q && issue) entry_q <= issue_tag + 1'b1;
            if (ordered_q && (issue || !element_present)) index_q <= index_q + 1'b1;
            poison_q <= poison_q || head.poison;
          end
          if (fresh && head_valid && !head_dead) begin
            epoch_q  <= epoch_q + 1'b1;
            flags_q  <= '0;
            alive_q  <= 1'b1;
            poison_q <= head.poison;
            slot_q   <= head.slot;
          end
          // Group state is cleared on every pop, because a group of a
          // squashed reduction can be dropped after its first half issued.
          if (pop) begin
            begun_q  <= 1'b0;
            second_q <= 1'b0;
            index_q  <= '0;
            if (head.final_step) begin
              if (head_dead) begin
                slot_q  <= head.slot;
                alive_q <= 1'b0;
                done_q  <= 1'b1;
              end else begin
                state_q <= FR_DRAIN;
              end
            end
          end
        end

        FR_DRAIN: if (!in_flight) state_q <= ordered_q ? FR_ACC : FR_PAIR;

        FR_PAIR: begin
          if (!second_q && !issued_q) second_q <= 1'b1;
          else if (!issued_q) begin
            second_q <= 1'b0;
            issued_q <= 1'b1;
          end else if (!in_flight) begin
            issued_q <= 1'b0;
            state_q  <= FR_STREAM;
          end
        end

        FR_STREAM, FR_SLOT, FR_LANE_PAIR, FR_LANE_TOTAL, FR_INIT: begin
          if (!issued_q) begin
            issued_q <= 1'b1;
          end else if (!in_flight) begin
            issued_q <= 1'b0;
            unique case (state_q)
              FR_STREAM:     state_q <= after_stream;
              FR_SLOT:       state_q <= FR_LANE_PAIR;
              FR_LANE_PAIR:  state_q <= after_lane_pair;
              FR_LANE_TOTAL: state_q <= FR_INIT;
              default:       state_q <= FR_ACC;
            endcase
          end
        end

        default: state_q <= FR_ACC;
      endcase

      if (state_q == FR_DRAIN && !in_flight && ordered_q) done_q <= 1'b1;
      if (state_q == FR_INIT && issued_q && !in_flight) done_q <= 1'b1;
    end
  end

  // PARTIAL VALUE WRITES
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      if (result_now && out_valid[l]) begin
        partial_q[l][flight_tag_q[FADD_STAGES-1]] <= out_value[l];
        partial_present_q[l][flight_tag_q[FADD_STAGES-1]] <= out_present[l];
      end
    end
    if (state_q == FR_ACC && fresh && head_valid && !head_dead) begin
      partial_present_q <= '0;
      if (ordered_q) begin
        partial_q[0][0] <= LANE_W'(init_q);
        partial_present_q[0][0] <= HALVES'(1);
      end
    end
  end

  if (LANE_W < 64) begin : g_narrow
    logic unused_wide;
    assign unused_wide = ^{init_q[63:LANE_W], element[63:LANE_W]};
  end

  // RESULT
  always_comb begin
    push_o            = done_q;
    alive_o           = alive_q && !squashed(slot_q);
    entry_o           = '0;
    entry_o.slot      = slot_q;
    entry_o.grp       = grp_q;
    entry_o.data      = fp64_q ? DLEN'(partial_q[0][0]) : DLEN'(partial_q[0][0][31:0]);
    entry_o.be        = fp64_q ? DLEN_B'(8'hff) : DLEN_B'(4'hf);
    entry_o.poison[0] = poison_q;
    entry_o.fflags    = flags_q;
  end

endmodule
