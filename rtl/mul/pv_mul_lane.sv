// One lane slice of the split multiplier, four stages from operands to result.
module pv_mul_lane
  import pv_pkg::*;
  import pv_mul_pkg::*;
(
    input  logic                   clk_i,
    input  lane_ctl_t              ctl_i,
    input  logic      [LANE_W-1:0] a_i,       // vs1 or scalar
    input  logic      [LANE_W-1:0] b_i,       // vs2, or vd for vmadd and vnmsub
    input  logic      [LANE_W-1:0] c_i,       // addend
    output logic      [LANE_W-1:0] result_o,
    output logic      [LANE_B-1:0] sat_o      // vsmul saturation per result byte
);

  localparam int BLOCKS = LANE_W / 16;
  localparam int ROWS = BLOCKS * BLOCKS + 4;
  localparam int EW_MAX = $clog2(LANE_B);

  // Rows left after a number of carry-save levels
  function automatic int rows_after(int levels);
    int count = ROWS;
    for (int k = 0; k < levels; k++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int tree_levels();
    int count = ROWS;
    int levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  // First bit of every product slot, where carries are dropped. The pattern
  // of each width is a constant, so the width only selects one of four.
  function automatic logic [PROD_W-1:0] slot_starts(input logic [1:0] ew);
    logic [3:0][PROD_W-1:0] starts;
    for (int width = 0; width < 4; width++) begin
      for (int k = 0; k < PROD_W; k++) starts[width][k] = (k % (16 << width)) == 0;
    end
    return starts[ew];
  endfunction

  // STAGE 1 OPERANDS
  lane_ctl_t              ctl1;
  logic      [LANE_W-1:0] a1;
  logic      [LANE_W-1:0] b1;
  logic      [LANE_W-1:0] c1;

  always_ff @(posedge clk_i) begin
    ctl1 <= ctl_i;
    a1   <= a_i;
    b1   <= b_i;
    c1   <= c_i;
  end

  // STAGE 1 BLOCK PRODUCTS
  // Blocks are 16 x 16 bits. Off-diagonal blocks count only inside one
  // element, and at SEW 8 a diagonal block drops its cross terms.
  logic [BLOCKS-1:0][BLOCKS-1:0][31:0] block;

  for (genvar i = 0; i < BLOCKS; i++) begin : g_row
    for (genvar j = 0; j < BLOCKS; j++) begin : g_col
      logic [7:0] a_lo;
      logic [7:0] a_hi;
      logic [7:0] b_lo;
      logic [7:0] b_hi;
      logic       same_element;
      logic       cross_terms;

      assign a_lo = a1[16*i+:8];
      assign a_hi = a1[16*i+8+:8];
      assign b_lo = b1[16*j+:8];
      assign b_hi = b1[16*j+8+:8];

      always_comb begin
        unique case (ctl1.ew)
          2'd3:    same_element = 1'b1;
          2'd2:    same_element = (i / 2) == (j / 2);
          default: same_element = (i == j);
        endcase
        cross_terms = (ctl1.ew != 2'd0);
        if (!same_element) block[i][j] = '0;
        else if (cross_terms) block[i][j] = {16'b0, a1[16*i+:16]} * {16'b0, b1[16*j+:16]};
        else block[i][j] = {16'(a_hi) * 16'(b_hi), 16'(a_lo) * 16'(b_lo)};
      end
    end
  end

  // STAGE 1 SIGN, ADDEND AND ROUNDING ROWS
  // A signed operand x of W bits is x_u - 2^W x_s, so each signed operand
  // adds 2^W times the other operand's complement plus one, modulo the slot.
  logic [3:0][PROD_W-1:0] fix_a_option;
  logic [3:0][PROD_W-1:0] fix_b_option;
  logic [3:0][PROD_W-1:0] const_option;
  logic [3:0][PROD_W-1:0] spread_option;
  logic [3:0][LANE_B-1:0] sat_option;
  logic [PROD_W-1:0] addend;

  for (genvar ew = 0; ew < 4; ew++) begin : g_ew
    localparam int W = 8 << ew;
    localparam int COUNT = LANE_W / W;

    if (ew <= EW_MAX) begin : g_on
      for (genvar e = 0; e < COUNT; e++) begin : g_elem
        logic [W-1:0] a_elem;
        logic [W-1:0] b_elem;
        logic         a_neg;
        logic         b_neg;
        logic         both_min;

        assign a_elem = a1[W*e+:W];
        assign b_elem = b1[W*e+:W];
        assign a_neg = ctl1.a_signed && a_elem[W-1];
        assign b_neg = ctl1.b_signed && b_elem[W-1];
        assign both_min = (a_elem == {1'b1, {(W - 1) {1'b0}}}) &&
            (b_elem == {1'b1, {(W - 1) {1'b0}}});

        always_comb begin
          fix_a_option[ew][2*W*e+:2*W] = {a_neg ? ~b_elem : {W{1'b0}}, {W{1'b0}}};
          fix_b_option[ew][2*W*e+:2*W] = {b_neg ? ~a_elem : {W{1'b0}}, {W{1'b0}}};
          const_option[ew][2*W*e+:2*W] = '0;
          const_option[ew][2*W*e+W+:2] = {a_neg && b_neg, a_neg ^ b_neg};
          if (ctl1.pick == PICK_ROUND && !ctl1.vxrm[1]) const_option[ew][2*W*e+W-2] = 1'b1;
          spread_option[ew][2*W*e+:2*W] = {{W{1'b0}}, c1[W*e+:W]};
          sat_option[ew][W/8*e+:W/8] = {(W / 8) {both_min && ctl1.pick == PICK_ROUND}};
        end
      end
    end else begin : g_off
      assign fix_a_option[ew]  = '0;
      assign fix_b_option[ew]  = '0;
      assign const_option[ew]  = '0;
      assign spread_option[ew] = '0;
      assign sat_option[ew]    = '0;
    end
  end

  // The negated forms use c - p = ~(p + ~c).
  always_comb begin
    if (!ctl1.add_en) addend = '0;
    else if (ctl1.pick == PICK_WIDE) addend = {{LANE_W{1'b0}}, c1};
    else addend = spread_option[ctl1.ew];
    if (ctl1.negate) addend = ~addend;
  end

  // STAGE 2 REGISTERS
  lane_ctl_t                                ctl2;
  logic      [BLOCKS-1:0][BLOCKS-1:0][31:0] block2;
  logic      [PROD_W-1:0]                   fix_a2;
  logic      [PROD_W-1:0]                   fix_b2;
  logic      [PROD_W-1:0]                   const2;
  logic      [PROD_W-1:0]                   addend2;
  logic      [LANE_B-1:0]                   sat2;

  always_ff @(posedge clk_i) begin
    ctl2    <= ctl1;
    block2  <= block;
    fix_a2  <= fix_a_option[ctl1.ew];
    fix_b2  <= fix_b_option[ctl1.ew];
    const2  <= const_option[ctl1.ew];
    addend2 <= addend;
    sat2    <= sat_option[ctl1.ew];
  end

  // STAGE 2 CARRY-SAVE TREE
  logic [PROD_W-1:0] kill2;
  logic [ROWS-1:0][PROD_W-1:0] tree_in;

  assign kill2 = slot_starts(ctl2.ew);

  always_comb begin
    for (int i = 0; i < BLOCKS; i++) begin
      for (int j = 0; j < BLOCKS; j++) begin
        tree_in[i*BLOCKS+j] = PROD_W'(block2[i][j]) << (16 * (i + j));
      end
    end
    tree_in[ROWS-4] = fix_a2;
    tree_in[ROWS-3] = fix_b2;
    tree_in[ROWS-2] = const2;
    tree_in[ROWS-1] = addend2;
  end

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int N = rows_after(level);
    logic [N-1:0][PROD_W-1:0] row;

    if (level == 0) begin : g_in
      assign row = tree_in;
    end else begin : g_csa
      localparam int M = rows_after(level - 1);
      localparam int G = M / 3;

      for (genvar g = 0; g < G; g++) begin : g_group
        logic [PROD_W-1:0] x;
        logic [PROD_W-1:0] y;
        logic [PROD_W-1:0] z;

        assign x = g_level[level-1].row[3*g];
        assign y = g_level[level-1].row[3*g+1];
        assign z = g_level[level-1].row[3*g+2];
        assign row[2*g] = x ^ y ^ z;
        assign row[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1 & ~kill2;
      end

      for (genvar r = 0; r < M % 3; r++) begin : g_pass
        assign row[2*G+r] = g_level[level-1].row[3*G+r];
      end
    end
  end

  // STAGE 3 REGISTERS
  /* verilator lint_off UNUSEDSIGNAL */  // fields of earlier stages
  lane_ctl_t              ctl3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [PROD_W-1:0] sum3;
  logic      [PROD_W-1:0] carry3;
  logic      [LANE_B-1:0] sat3;

  always_ff @(posedge clk_i) begin
    ctl3   <= ctl2;
    sum3   <= g_level[LEVELS].row[0];
    carry3 <= g_level[LEVELS].row[1];
    sat3   <= sat2;
  end

  // STAGE 3 FINAL ADD
  // Chunks of 16 bits with a spacer bit between them that passes or drops
  // the carry. The upper half is added for both carries and selected.
  localparam int CHUNKS = LANE_W / 16;
  localparam int SPACED_W = 17 * CHUNKS;

  function automatic logic [SPACED_W-1:0] spaced(input logic [LANE_W-1:0] value,
                                                 input logic [CHUNKS-1:0] pass);
    logic [SPACED_W-1:0] wide;
    for (int k = 0; k < CHUNKS; k++) begin
      wide[17*k+:16] = value[16*k+:16];
      wide[17*k+16]  = pass[k];
    end
    return wide;
  endfunction

  function automatic logic [LANE_W-1:0] unspaced(input logic [SPACED_W-1:0] wide);
    logic [LANE_W-1:0] value;
    for (int k = 0; k < CHUNKS; k++) value[16*k+:16] = wide[17*k+:16];
    return value;
  endfunction

  logic [  PROD_W-1:0] kill3;
  logic [  CHUNKS-1:0] pass_lo;
  logic [  CHUNKS-1:0] pass_hi;
  logic [SPACED_W-1:0] sum_lo;
  logic [SPACED_W-1:0] sum_hi0;
  logic [SPACED_W-1:0] sum_hi1;
  logic [  PROD_W-1:0] total;

  assign kill3 = slot_starts(ctl3.ew);

  always_comb begin
    for (int k = 0; k < CHUNKS; k++) begin
      pass_lo[k] = (k + 1 < CHUNKS) ? !kill3[16*(k+1)] : 1'b0;
      pass_hi[k] = (k + 1 < CHUNKS) ? !kill3[LANE_W+16*(k+1)] : 1'b0;
    end
    sum_lo = spaced(sum3[LANE_W-1:0], pass_lo) + spaced(carry3[LANE_W-1:0], '0);
    sum_hi0 = spaced(sum3[PROD_W-1:LANE_W], pass_hi) + spaced(carry3[PROD_W-1:LANE_W], '0);
    sum_hi1 = spaced(sum3[PROD_W-1:LANE_W], pass_hi) + spaced(carry3[PROD_W-1:LANE_W], '0) +
        SPACED_W'(1);
    total = {
      unspaced((sum_lo[SPACED_W-1] && !kill3[LANE_W]) ? sum_hi1 : sum_hi0), unspaced(sum_lo)
    };
    if (ctl3.negate) total = ~total;
  end

  // STAGE 3 LOW-BIT ZERO TEST
  // Bits of sum3 + carry3 below k are all zero exactly when the xor of the two
  // equals their or shifted up by one, so the test needs no carry chain.
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below each window
  logic [PROD_W-1:0] zero_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  assign zero_bit = ~((sum3 ^ carry3) ^ (((sum3 | carry3) << 1) & ~kill3));

  // STAGE 3 RESULT SELECTION
  logic [3:0][LANE_W-1:0] low_option;
  logic [3:0][LANE_W-1:0] high_option;
  logic [3:0][LANE_W-1:0] round_option;

  for (genvar ew = 0; ew < 4; ew++) begin : g_pick
    localparam int W = 8 << ew;
    localparam int COUNT = LANE_W / W;

    if (ew <= EW_MAX) begin : g_on
      for (genvar e = 0; e < COUNT; e++) begin : g_elem
        logic [W-1:0] window;
        logic         exact;

        assign window = total[2*W*e+W-1+:W];
        assign exact  = &zero_bit[2*W*e+:W-1];

        always_comb begin
          low_option[ew][W*e+:W]   = total[2*W*e+:W];
          high_option[ew][W*e+:W]  = total[2*W*e+W+:W];
          round_option[ew][W*e+:W] = window;
          if (ctl3.vxrm == 2'd1 && exact) round_option[ew][W*e] = 1'b0;
          if (ctl3.vxrm == 2'd3 && !exact) round_option[ew][W*e] = 1'b1;
          if (sat3[W/8*e]) round_option[ew][W*e+:W] = {1'b0, {(W - 1) {1'b1}}};
        end
      end
    end else begin : g_off
      assign low_option[ew]   = '0;
      assign high_option[ew]  = '0;
      assign round_option[ew] = '0;
    end
  end

  always_comb begin
    unique case (ctl3.pick)
      PICK_LOW:   result_o = low_option[ctl3.ew];
      PICK_HIGH:  result_o = high_option[ctl3.ew];
      PICK_ROUND: result_o = round_option[ctl3.ew];
      default:    result_o = total[LANE_W-1:0];
    endcase
  end

  assign sat_o = sat3;

endmodule
