// One lane slice of the integer and fixed-point datapath, two stages deep.
module pv_alu_lane
  import pv_pkg::*;
  import pv_alu_pkg::*;
(
    input  logic                  clk_i,
    input  lane_op_e              op_i,
    input  logic     [       1:0] lew_i,
    input  logic     [       1:0] vxrm_i,
    input  logic     [LANE_W-1:0] a_i,       // vs2 side
    input  logic     [LANE_W-1:0] b_i,       // vs1, scalar or immediate
    input  logic     [LANE_B-1:0] mask_i,    // v0 bit of the element holding each byte
    output logic     [LANE_W-1:0] result_o,
    output logic     [LANE_B-1:0] flag_o,    // compare or carry-out bit per element
    output logic     [LANE_B-1:0] sat_o      // saturation per element
);

  localparam int SUM_W = 9 * LANE_B;

  // ELEMENT GEOMETRY
  function automatic logic [LANE_B-1:0] top_bytes(input logic [1:0] lew);
    logic [LANE_B-1:0] top;
    for (int i = 0; i < LANE_B; i++) begin
      top[i] = ((i & ((1 << lew) - 1)) == ((1 << lew) - 1));
    end
    return top;
  endfunction

  function automatic logic [LANE_B-1:0] low_bytes(input logic [1:0] lew);
    logic [LANE_B-1:0] low;
    for (int i = 0; i < LANE_B; i++) begin
      low[i] = ((i & ((1 << lew) - 1)) == 0);
    end
    return low;
  endfunction

  // Value of the element's top byte, broadcast to all of its bytes
  function automatic logic [LANE_B-1:0] from_top(input logic [LANE_B-1:0] value,
                                                 input logic [1:0] lew);
    logic [LANE_B-1:0] result;
    for (int i = 0; i < LANE_B; i++) begin
      result[i] = value[(i|((1<<lew)-1))%LANE_B];
    end
    return result;
  endfunction

  function automatic logic [LANE_B-1:0] from_low(input logic [LANE_B-1:0] value,
                                                 input logic [1:0] lew);
    logic [LANE_B-1:0] result;
    for (int i = 0; i < LANE_B; i++) begin
      result[i] = value[(i&~((1<<lew)-1))%LANE_B];
    end
    return result;
  endfunction

  function automatic logic [LANE_B-1:0] elem_and(input logic [LANE_B-1:0] value,
                                                 input logic [1:0] lew);
    logic [LANE_B-1:0] result;
    for (int i = 0; i < LANE_B; i++) begin
      result[i] = 1'b1;
      for (int k = 0; k < LANE_B; k++) begin
        if ((k & ~((1 << lew) - 1)) == (i & ~((1 << lew) - 1))) result[i] &= value[k];
      end
    end
    return result;
  endfunction

  // Segmented adder: one spacer bit per byte kills the carry at element
  // boundaries and injects the next element's carry-in.
  function automatic logic [SUM_W-1:0] seg_add(
      input logic [LANE_W-1:0] x, input logic [LANE_W-1:0] y, input logic [LANE_B-1:0] cin,
      input logic [LANE_B-1:0] top);
    logic [SUM_W-1:0] wide_x;
    logic [SUM_W-1:0] wide_y;
    logic             next;
    for (int i = 0; i < LANE_B; i++) begin
      next = (i + 1 < LANE_B) ? cin[(i+1)%LANE_B] : 1'b0;
      wide_x[9*i+:8] = x[8*i+:8];
      wide_y[9*i+:8] = y[8*i+:8];
      wide_x[9*i+8] = top[i] ? next : 1'b1;
      wide_y[9*i+8] = top[i] ? next : 1'b0;
    end
    return wide_x + wide_y + SUM_W'(cin[0]);
  endfunction

  function automatic logic round_bit(input logic [1:0] vxrm, input logic lsb, input logic half,
                                     input logic sticky);
    unique case (vxrm)
      2'd0:    return half;
      2'd1:    return half & (sticky | lsb);
      2'd2:    return 1'b0;
      default: return !lsb & (half | sticky);
    endcase
  endfunction

  // STAGE 1 ADDER
  logic              swap;
  logic              subtract;
  logic              signed_op;
  logic [LANE_W-1:0] add_x;
  logic [LANE_W-1:0] add_y;
  logic [LANE_B-1:0] carry_in;
  logic [ SUM_W-1:0] add_out;
  logic [LANE_W-1:0] sum;
  logic [LANE_B-1:0] carry_out;
  logic [LANE_B-1:0] x_sign;
  logic [LANE_B-1:0] y_sign;

  always_comb begin
    swap = (op_i == LOP_RSUB);

    unique case (op_i)
      LOP_SUB, LOP_RSUB, LOP_SBC, LOP_MSBC, LOP_SSUBU, LOP_SSUB, LOP_ASUBU, LOP_ASUB,
      LOP_MINU, LOP_MIN, LOP_MAXU, LOP_MAX,
      LOP_SEQ, LOP_SNE, LOP_SLTU, LOP_SLT, LOP_SLEU, LOP_SLE, LOP_SGTU, LOP_SGT:
      subtract = 1'b1;
      default: subtract = 1'b0;
    endcase

    unique case (op_i)
      LOP_MIN, LOP_MAX, LOP_SLT, LOP_SLE, LOP_SGT, LOP_SADD, LOP_SSUB, LOP_AADD, LOP_ASUB:
      signed_op = 1'b1;
      default: signed_op = 1'b0;
    endcase

    add_x = swap ? b_i : a_i;
    add_y = swap ? a_i : b_i;
    if (subtract) add_y = ~add_y;

    unique case (op_i)
      LOP_ADC, LOP_MADC: carry_in = mask_i;
      LOP_SBC, LOP_MSBC: carry_in = ~mask_i;
      default:           carry_in = {LANE_B{subtract}};
    endcase

    add_out = seg_add(add_x, add_y, carry_in, top_bytes(lew_i));
    for (int i = 0; i < LANE_B; i++) begin
      sum[8*i+:8]  = add_out[9*i+:8];
      carry_out[i] = add_out[9*i+8];
      x_sign[i]    = add_x[8*i+7];
      y_sign[i]    = add_y[8*i+7];
    end
  end

  // STAGE 1 SHIFTER
  // Every element width has its own shifter, and the rounding increment of
  // the scaling shifts is decided here from the bits shifted out.
  logic                          shift_arith;
  logic [       3:0][LANE_W-1:0] shl_option;
  logic [       3:0][LANE_W-1:0] shr_option;
  logic [       3:0][LANE_B-1:0] round_option;
  logic [LANE_W-1:0]             shift_out;
  logic [LANE_B-1:0]             round_inc;

  assign shift_arith = (op_i == LOP_SRA) || (op_i == LOP_SSRA) || (op_i == LOP_NCLIP);

  for (genvar ew = 0; ew < 4; ew++) begin : g_shift
    localparam int ElemW = 8 << ew;
    localparam int AmtW = $clog2(ElemW);
    localparam int Count = LANE_W / ElemW;

    if (ElemW <= LANE_W) begin : g_on
      for (genvar j = 0; j < Count; j++) begin : g_elem
        logic [ElemW-1:0] value;
        logic [ AmtW-1:0] amount;
        logic [ElemW-1:0] below;
        logic             half;
        logic             sticky;

        always_comb begin
          value = a_i[j*ElemW+:ElemW];
          amount = b_i[j*ElemW+:AmtW];
          below = ~({ElemW{1'b1}} << amount);
          half = |(value & (below ^ (below >> 1)));
          sticky = |(value & (below >> 1));
          shl_option[ew][j*ElemW+:ElemW] = value << amount;
          if (shift_arith) shr_option[ew][j*ElemW+:ElemW] = $signed(value) >>> amount;
          else shr_option[ew][j*ElemW+:ElemW] = value >> amount;
          round_option[ew][j*(ElemW/8)+:ElemW/8] =
              {(ElemW / 8) {round_bit(vxrm_i, value[amount], half, sticky)}};
        end
      end
    end else begin : g_off
      assign shl_option[ew]   = '0;
      assign shr_option[ew]   = '0;
      assign round_option[ew] = '0;
    end
  end

  assign shift_out = (op_i == LOP_SLL) ? shl_option[lew_i] : shr_option[lew_i];
  assign round_inc = round_option[lew_i];

  // STAGE 1 REGISTERS
  lane_op_e              s1_op;
  logic     [       1:0] s1_lew;
  logic     [       1:0] s1_vxrm;
  logic                  s1_subtract;
  logic                  s1_signed;
  logic     [LANE_W-1:0] s1_a;
  logic     [LANE_W-1:0] s1_b;
  logic     [LANE_B-1:0] s1_mask;
  logic     [LANE_W-1:0] s1_sum;
  logic     [LANE_B-1:0] s1_carry;
  logic     [LANE_B-1:0] s1_x_sign;
  logic     [LANE_B-1:0] s1_y_sign;
  logic     [LANE_W-1:0] s1_shift;
  logic     [LANE_B-1:0] s1_round;

  always_ff @(posedge clk_i) begin
    s1_op       <= op_i;
    s1_lew      <= lew_i;
    s1_vxrm     <= vxrm_i;
    s1_subtract <= subtract;
    s1_signed   <= signed_op;
    s1_a        <= a_i;
    s1_b        <= b_i;
    s1_mask     <= mask_i;
    s1_sum      <= sum;
    s1_carry    <= carry_out;
    s1_x_sign   <= x_sign;
    s1_y_sign   <= y_sign;
    s1_shift    <= shift_out;
    s1_round    <= round_inc;
  end

  // STAGE 2 ELEMENT FLAGS
  logic [LANE_B-1:0] top;
  logic [LANE_B-1:0] carry_el;
  logic [LANE_B-1:0] x_sign_el;
  logic [LANE_B-1:0] y_sign_el;
  logic [LANE_B-1:0] sum_sign_el;
  logic [LANE_B-1:0] ext_el;  // bit SEW of the exact sum or difference
  logic [LANE_B-1:0] zero_el;
  logic [LANE_B-1:0] less_el;
  logic [LANE_B-1:0] byte_zero;
  logic [LANE_B-1:0] sum_sign;

  always_comb begin
    top = top_bytes(s1_lew);
    for (int i = 0; i < LANE_B; i++) begin
      byte_zero[i] = (s1_sum[8*i+:8] == 8'd0);
      sum_sign[i]  = s1_sum[8*i+7];
    end
    carry_el    = from_top(s1_carry, s1_lew);
    x_sign_el   = from_top(s1_x_sign, s1_lew);
    y_sign_el   = from_top(s1_y_sign, s1_lew);
    sum_sign_el = from_top(sum_sign, s1_lew);
    zero_el     = elem_and(byte_zero, s1_lew);
    if (s1_signed) ext_el = x_sign_el ^ y_sign_el ^ carry_el;
    else ext_el = {LANE_B{s1_subtract}} ^ carry_el;
    less_el = ext_el;
  end

  // STAGE 2 SATURATING ADD
  logic [LANE_B-1:0] add_sat;
  logic [LANE_W-1:0] add_sat_value;

  always_comb begin
    for (int i = 0; i < LANE_B; i++) begin
      unique case (s1_op)
        LOP_SADDU: begin
          add_sat[i]            = carry_el[i];
          add_sat_value[8*i+:8] = 8'hff;
        end
        LOP_SSUBU: begin
          add_sat[i]            = !carry_el[i];
          add_sat_value[8*i+:8] = 8'h00;
        end
        LOP_SADD, LOP_SSUB: begin
          add_sat[i] = (x_sign_el[i] == y_sign_el[i]) && (sum_sign_el[i] != x_sign_el[i]);
          if (top[i]) add_sat_value[8*i+:8] = x_sign_el[i] ? 8'h80 : 8'h7f;
          else add_sat_value[8*i+:8] = x_sign_el[i] ? 8'h00 : 8'hff;
        end
        default: begin
          add_sat[i]            = 1'b0;
          add_sat_value[8*i+:8] = 8'h00;
        end
      endcase
    end
  end

  // STAGE 2 ROUNDING INCREMENT
  // Averaging ops round the exact sum shifted right by one, scaling shifts and
  // clips round the shifter output.
  logic              averaging;
  logic [LANE_W-1:0] halved;
  logic [LANE_B-1:0] avg_lsb;
  logic [LANE_B-1:0] avg_half;
  logic [LANE_B-1:0] avg_round;
  logic [LANE_W-1:0] inc_in;
  logic [LANE_B-1:0] inc_carry;
  logic [ SUM_W-1:0] inc_out;
  logic [LANE_W-1:0] rounded;

  assign averaging = (s1_op == LOP_AADDU) || (s1_op == LOP_AADD) ||
                     (s1_op == LOP_ASUBU) || (s1_op == LOP_ASUB);

  always_comb begin
    for (int i = 0; i < LANE_B; i++) begin
      halved[8*i+:7] = s1_sum[8*i+1+:7];
      if (top[i]) halved[8*i+7] = ext_el[i];
      else halved[8*i+7] = s1_sum[(8*i+8)%LANE_W];
      avg_half[i] = s1_sum[8*i];
      avg_lsb[i]  = s1_sum[8*i+1];
    end
    avg_half = from_low(avg_half, s1_lew);
    avg_lsb  = from_low(avg_lsb, s1_lew);
    for (int i = 0; i < LANE_B; i++) begin
      avg_round[i] = round_bit(s1_vxrm, avg_lsb[i], avg_half[i], 1'b0);
    end

    inc_in    = averaging ? halved : s1_shift;
    inc_carry = averaging ? avg_round : s1_round;
    inc_out   = seg_add(inc_in, '0, inc_carry, top);
    for (int i = 0; i < LANE_B; i++) rounded[8*i+:8] = inc_out[9*i+:8];
  end

  // STAGE 2 NARROWING CLIP
  // The lane works at twice SEW here. Saturation is decided from the value
  // before rounding so that it does not wait for the increment. The value
  // just above the largest result and the one just below the smallest
  // saturate or not depending on the rounding increment.
  logic [3:0][LANE_W-1:0] clip_option;
  logic [3:0][LANE_B-1:0] clip_sat_option;

  assign clip_option[0]     = '0;
  assign clip_sat_option[0] = '0;

  for (genvar ew = 1; ew < 4; ew++) begin : g_clip
    localparam int ElemW = 8 << ew;
    localparam int HalfW = ElemW / 2;
    localparam int Count = LANE_W / ElemW;

    if (ElemW <= LANE_W) begin : g_on
      for (genvar j = 0; j < Count; j++) begin : g_elem
        logic [ElemW-1:0] value;
        logic [HalfW-1:0] round_value;
        logic             inc;
        logic             sat_high;
        logic             sat_low;
        logic [HalfW-1:0] clipped;

        always_comb begin
          value       = s1_shift[j*ElemW+:ElemW];
          round_value = rounded[j*ElemW+:HalfW];
          inc         = s1_round[j*(ElemW/8)];
          if (s1_op == LOP_NCLIP) begin
            sat_low = value[ElemW-1] && !(&value[ElemW-1:HalfW-1]) &&
                      !(inc && (&value[ElemW-1:HalfW]) && !value[HalfW-1] && (&value[HalfW-2:0]));
            sat_high = !value[ElemW-1] &&
                       ((|value[ElemW-1:HalfW-1]) || (inc && (&value[HalfW-2:0])));
            if (sat_high) clipped = {1'b0, {(HalfW - 1) {1'b1}}};
            else if (sat_low) clipped = {1'b1, {(HalfW - 1) {1'b0}}};
            else clipped = round_value;
          end else begin
            sat_low  = 1'b0;
            sat_high = (|value[ElemW-1:HalfW]) || (inc && (&value[HalfW-1:0]));
            clipped  = sat_high ? {HalfW{1'b1}} : round_value;
          end
          clip_option[ew][j*ElemW+:ElemW] = {{HalfW{1'b0}}, clipped};
          clip_sat_option[ew][j*(ElemW/8)+:ElemW/8] = {(ElemW / 8) {sat_high | sat_low}};
        end
      end
    end else begin : g_off
      assign clip_option[ew]     = '0;
      assign clip_sat_option[ew] = '0;
    end
  end

  // STAGE 2 RESULT SELECT
  logic [LANE_W-1:0] select_a;

  always_comb begin
    for (int i = 0; i < LANE_B; i++) begin
      unique case (s1_op)
        LOP_MINU, LOP_MIN: select_a[8*i+:8] = {8{less_el[i]}};
        LOP_MAXU, LOP_MAX: select_a[8*i+:8] = {8{!less_el[i]}};
        LOP_MERGE:         select_a[8*i+:8] = {8{!s1_mask[i]}};
        default:           select_a[8*i+:8] = 8'hff;
      endcase
    end

    unique case (s1_op)
      LOP_ADD, LOP_SUB, LOP_RSUB, LOP_ADC, LOP_SBC: result_o = s1_sum;
      LOP_AND, LOP_MAND: result_o = s1_a & s1_b;
      LOP_OR, LOP_MOR: result_o = s1_a | s1_b;
      LOP_XOR, LOP_MXOR: result_o = s1_a ^ s1_b;
      LOP_MANDN: result_o = s1_a & ~s1_b;
      LOP_MORN: result_o = s1_a | ~s1_b;
      LOP_MNAND: result_o = ~(s1_a & s1_b);
      LOP_MNOR: result_o = ~(s1_a | s1_b);
      LOP_MXNOR: result_o = ~(s1_a ^ s1_b);
      LOP_SLL, LOP_SRL, LOP_SRA: result_o = s1_shift;
      LOP_MINU, LOP_MIN, LOP_MAXU, LOP_MAX, LOP_MERGE:
      result_o = (s1_a & select_a) | (s1_b & ~select_a);
      LOP_MOVB: result_o = s1_b;
      LOP_SADDU, LOP_SADD, LOP_SSUBU, LOP_SSUB: begin
        for (int i = 0; i < LANE_B; i++) begin
          result_o[8*i+:8] = add_sat[i] ? add_sat_value[8*i+:8] : s1_sum[8*i+:8];
        end
      end
      LOP_AADDU, LOP_AADD, LOP_ASUBU, LOP_ASUB, LOP_SSRL, LOP_SSRA: result_o = rounded;
      LOP_NCLIPU, LOP_NCLIP: result_o = clip_option[s1_lew];
      default: result_o = s1_a;
    endcase

    unique case (s1_op)
      LOP_SEQ:           flag_o = zero_el;
      LOP_SNE:           flag_o = ~zero_el;
      LOP_SLTU, LOP_SLT: flag_o = less_el;
      LOP_SLEU, LOP_SLE: flag_o = less_el | zero_el;
      LOP_SGTU, LOP_SGT: flag_o = ~(less_el | zero_el);
      LOP_MADC:          flag_o = carry_el;
      LOP_MSBC:          flag_o = ~carry_el;
      default:           flag_o = '0;
    endcase

    unique case (s1_op)
      LOP_SADDU, LOP_SADD, LOP_SSUBU, LOP_SSUB: sat_o = add_sat;
      LOP_NCLIPU, LOP_NCLIP:                    sat_o = clip_sat_option[s1_lew];
      default:                                  sat_o = '0;
    endcase
  end

endmodule
