// Write assembly of the floating-point unit: mask gathering, narrowing and flags of one result group.
module pv_fpu_result
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_i,
    input  logic                               valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker fields
    input  fpu_step_t                          step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [MASK_W-1:0]             active_i,
    input  logic      [MASK_W-1:0]             write_en_i,
    input  logic      [ LANES-1:0]             poison_i,
    input  logic      [  DLEN-1:0]             old_i,
    input  logic      [ LANES-1:0]             old_poison_i,
    input  logic      [ LANES-1:0][LANE_W-1:0] result_i,
    input  logic      [ LANES-1:0][       1:0] cmp_i,
    input  logic      [       4:0]             flags_i,
    output fpu_wb_t                            entry_o
);

  localparam int LANE_W_LOG = $clog2(LANE_W);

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

  // ELEMENT ENABLES
  /* verilator lint_off UNUSEDSIGNAL */  // operation fields live in the lanes
  fpu_ctl_t              ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [DLEN_B-1:0] elem_be;
  logic     [DLEN_B-1:0] lane_flag;

  assign ctl = step_i.ctl;

  always_comb begin
    for (int b = 0; b < DLEN_B; b++) elem_be[b] = write_en_i[b>>ctl.lew];
    lane_flag = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_flag[l*LANE_B] = cmp_i[l][0];
      if (LANE_B == 8) lane_flag[(l*LANE_B+4)%DLEN_B] = cmp_i[l][1];
    end
  end

  // MASK DESTINATION
  // Compare bits gather in one destination group, starting from its old
  // value, and the group is written once.
  logic [        DLEN-1:0]             mask_acc;
  logic [       LANES-1:0]             mask_acc_poison;
  logic [             3:0][MASK_W-1:0] flag_option;
  logic [      MASK_W-1:0]             cmp_bits;
  logic [        DLEN-1:0]             place_bits;
  logic [        DLEN-1:0]             place_en;
  logic [        DLEN-1:0]             mask_base;
  logic [       LANES-1:0]             mask_base_poison;
  logic [        DLEN-1:0]             mask_merged;
  logic [       LANES-1:0]             mask_merged_poison;
  logic [$clog2(DLEN)-1:0]             place_offset;

  always_comb begin
    flag_option = '0;
    for (int ew = 2; ew < 4; ew++) begin
      for (int i = 0; i < MASK_W; i++) begin
        if ((i << ew) < DLEN_B) flag_option[ew][i] = lane_flag[(i<<ew)%DLEN_B];
      end
    end
    cmp_bits           = flag_option[ctl.lew];
    place_offset       = $clog2(DLEN)'(step_i.mask_idx) << step_i.elem_log;
    place_bits         = DLEN'(cmp_bits & active_i) << place_offset;
    place_en           = DLEN'(active_i) << place_offset;

    mask_base          = step_i.grp_start ? old_i : mask_acc;
    mask_base_poison   = step_i.grp_start ? old_poison_i : mask_acc_poison;
    mask_merged        = (mask_base & ~place_en) | place_bits;
    mask_merged_poison = mask_base_poison;
    for (int l = 0; l < LANES; l++) begin
      if ((32'(place_offset) >> LANE_W_LOG) == l && |poison_i) mask_merged_poison[l] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && ctl.mask_dst) begin
      mask_acc        <= mask_merged;
      mask_acc_poison <= mask_merged_poison;
    end
  end

  // NARROWING
  logic [  DLEN/2-1:0] half_data;
  logic [  DLEN/2-1:0] half_be_bits;
  logic [  DLEN/2-1:0] half_poison_bits;
  logic [    DLEN-1:0] be_bits;
  logic [DLEN_B/2-1:0] half_be;

  always_comb begin
    for (int b = 0; b < DLEN_B; b++) be_bits[8*b+:8] = {8{elem_be[b]}};
    for (int b = 0; b < DLEN_B / 2; b++) half_be[b] = half_be_bits[8*b];
  end

  pv_alu_compact u_compact_data (
      .data_i(result_i),
      .lew_i (ctl.lew),
      .data_o(half_data)
  );

  pv_alu_compact u_compact_be (
      .data_i(be_bits),
      .lew_i (ctl.lew),
      .data_o(half_be_bits)
  );

  pv_alu_compact u_compact_poison (
      .data_i(expand_lanes(poison_i)),
      .lew_i (ctl.lew),
      .data_o(half_poison_bits)
  );

  // WRITE ASSEMBLY
  logic [4:0] flags_acc;

  always_comb begin
    entry_o        = '0;
    entry_o.grp    = step_i.grp;
    entry_o.last   = step_i.last;
    entry_o.fflags = flags_i | (step_i.first ? 5'd0 : flags_acc);

    if (ctl.mask_dst) begin
      entry_o.data   = mask_merged;
      entry_o.be     = '1;
      entry_o.poison = mask_merged_poison;
    end else if (ctl.narrow) begin
      entry_o.data = {half_data, half_data};
      entry_o.be = step_i.half ? {half_be, {(DLEN_B / 2) {1'b0}}} :
          {{(DLEN_B / 2) {1'b0}}, half_be};
      entry_o.poison = reduce_lanes({half_poison_bits, half_poison_bits}) & reduce_be(entry_o.be);
    end else begin
      entry_o.data   = result_i;
      entry_o.be     = elem_be;
      entry_o.poison = poison_i & reduce_be(elem_be);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) flags_acc <= '0;
    else if (valid_i) flags_acc <= entry_o.fflags;
  end

endmodule
