// Mask counts and scans, element indices and scalar moves.
module pv_perm_mask
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_i,
    input  logic                               valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fields of other operations
    input  perm_step_t                         step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [       2:0][ DLEN-1:0] data_i,
    input  logic       [       2:0][LANES-1:0] poison_i,
    input  logic       [MASK_W-1:0]            mask_i,
    input  logic                               mask_poison_i,
    output perm_wb_t                           entry_o,
    output logic                               wr_o
);

  localparam int NB = DLEN_B;
  localparam int NB_LOG = DLEN_B_LOG;
  localparam int LANE_W_LOG = $clog2(LANE_W);
  localparam int LANE_SEL_W = $clog2(LANES);

  /* verilator lint_off UNUSEDSIGNAL */
  perm_ctl_t ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] sew;
  logic [VL_W-1:0] elem_base;

  assign ctl       = step_i.ctl;
  assign sew       = ctl.sew;
  assign elem_base = VL_W'(step_i.j) << ctl.elem_log;

  function automatic logic [DLEN-1:0] place(input logic [NB-1:0][63:0] values,
                                            input logic [1:0] width);
    logic [DLEN-1:0] data;
    for (int b = 0; b < NB; b++) data[8*b+:8] = values[b>>width][8*(b&((1<<width)-1))+:8];
    return data;
  endfunction

  // RUNNING STATE
  logic [  VL_W:0] count_q;
  logic            found_q;
  logic [VL_W-1:0] first_q;
  logic            poison_q;
  logic [  VL_W:0] count_base;
  logic            found_base;
  logic            poison_base;

  assign count_base  = step_i.first ? '0 : count_q;
  assign found_base  = !step_i.first && found_q;
  assign poison_base = !step_i.first && poison_q;

  // MASK REGISTER SCANS
  // vcpop.m, vfirst.m and the set-before-first family take a whole group of
  // mask bits per step.
  logic [ DLEN-1:0] scan_active;
  logic [ DLEN-1:0] scan_bits;
  logic [ DLEN-1:0] seen_before;
  logic [ DLEN-1:0] scan_result;
  logic [   VL_W:0] scan_count;
  logic             scan_found;
  logic [ VL_W-1:0] scan_first;
  logic [LANES-1:0] scan_poison;  // per lane, including every lane below

  // The count, the first index and the bits seen before each position are
  // formed by trees, because running loops over 256 bits put one adder or
  // one OR per bit in series.
  always_comb begin
    logic seen;
    logic [LANES-1:0] source_poison;
    logic [DLEN-1:0] prefix;
    logic [DLEN-1:0] prefix_next;
    logic [DLEN-1:0][VL_W:0] tally;
    logic [DLEN_LOG-1:0] lowest;
    logic [DLEN-1:0] lowest_any;
    logic [DLEN-1:0][DLEN_LOG-1:0] lowest_index;
    for (int i = 0; i < DLEN; i++) begin
      scan_active[i] = (POS_W'(i) >= step_i.lo) && (POS_W'(i) < step_i.hi) &&
          (!ctl.masked || data_i[0][i]);
      scan_bits[i] = scan_active[i] && data_i[1][i];
    end

    // Bits seen before each position
    prefix = scan_bits;
    for (int distance = 1; distance < DLEN; distance = distance * 2) begin
      for (int i = 0; i < DLEN; i++) begin
        prefix_next[i] = (i >= distance) ? (prefix[i] || prefix[i-distance]) : prefix[i];
      end
      prefix = prefix_next;
    end
    for (int i = 0; i < DLEN; i++) seen_before[i] = found_base || ((i > 0) && prefix[i-1]);

    // Population count
    for (int i = 0; i < DLEN; i++) tally[i] = (VL_W + 1)'(scan_bits[i]);
    for (int width = DLEN / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) tally[i] = tally[2*i] + tally[2*i+1];
    end
    scan_count = tally[0];

    // Lowest set bit
    for (int i = 0; i < DLEN; i++) begin
      lowest_any[i]   = scan_bits[i];
      lowest_index[i] = DLEN_LOG'(i);
    end
    for (int width = DLEN / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        lowest_index[i] = lowest_any[2*i] ? lowest_index[2*i] : lowest_index[2*i+1];
        lowest_any[i]   = lowest_any[2*i] || lowest_any[2*i+1];
      end
    end
    lowest     = lowest_index[0];
    scan_found = lowest_any[0];
    scan_first = elem_base + VL_W'(lowest);

    for (int i = 0; i < DLEN; i++) begin
      unique case (ctl.mset_fn)
        MSET_SBF: scan_result[i] = !(seen_before[i] || scan_bits[i]);
        MSET_SIF: scan_result[i] = !seen_before[i];
        default:  scan_result[i] = !seen_before[i] && scan_bits[i];
      endcase
    end

    // Only words that hold body bits count
    source_poison = poison_i[1] | (ctl.masked ? poison_i[0] : '0);
    for (int l = 0; l < LANES; l++) begin
      logic body_lane;
      body_lane = 1'b0;
      for (int i = 0; i < LANE_W; i++) begin
        body_lane = body_lane || ((POS_W'(l * LANE_W + i) >= step_i.lo) &&
                                  (POS_W'(l * LANE_W + i) < step_i.hi));
      end
      source_poison[l] = source_poison[l] && body_lane;
    end
    seen = poison_base;
    for (int l = 0; l < LANES; l++) begin
      seen           = seen || source_poison[l];
      scan_poison[l] = seen;
    end
  end

  // IOTA AND ELEMENT INDEX
  logic [NB-1:0]       elem_active;
  logic [NB-1:0][63:0] iota_value;
  logic [NB-1:0][63:0] id_value;
  logic [VL_W:0]       iota_count;
  logic                iota_poison;

  // Counts below each element come from a log-depth scan
  always_comb begin
    logic [DLEN_LOG-1:0] bit_offset;
    logic [NB-1:0][NB_LOG:0] sum;
    logic [NB-1:0][NB_LOG:0] next;
    bit_offset = DLEN_LOG'(elem_base);
    for (int e = 0; e < NB; e++) begin
      elem_active[e] = (POS_W'(e) >= step_i.lo) && (POS_W'(e) < step_i.hi) &&
          (!ctl.masked || mask_i[e]);
      id_value[e] = 64'(elem_base) + 64'(e);
      sum[e] = (NB_LOG + 1)'(elem_active[e] && data_i[1][(32'(bit_offset)+e)%DLEN]);
    end
    for (int distance = 1; distance < NB; distance = distance * 2) begin
      for (int e = 0; e < NB; e++) next[e] = (e >= distance) ? sum[e] + sum[e-distance] : sum[e];
      sum = next;
    end
    for (int e = 0; e < NB; e++) begin
      iota_value[e] = 64'(count_base) + ((e == 0) ? 64'd0 : 64'(sum[e-1]));
    end
    iota_count  = count_base + (VL_W + 1)'(sum[NB-1]);
    iota_poison = poison_base || poison_i[1][LANE_SEL_W'(bit_offset>>LANE_W_LOG)];
  end

  // SCALAR MOVES
  logic [XLEN-1:0] move_value;

  always_comb begin
    unique case (sew)
      2'd0: move_value = XLEN'($signed(data_i[1][7:0]));
      2'd1: move_value = XLEN'($signed(data_i[1][15:0]));
      2'd2:
      move_value = ctl.fp ? {32'hffff_ffff, data_i[1][31:0]} : XLEN'($signed(data_i[1][31:0]));
      default: move_value = data_i[1][63:0];
    endcase
  end

  // STATE UPDATE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      count_q  <= '0;
      found_q  <= 1'b0;
      poison_q <= 1'b0;
    end else if (valid_i) begin
      unique case (ctl.op)
        POP_CPOP, POP_FIRST, POP_MSET: begin
          count_q  <= count_base + scan_count;
          found_q  <= found_base || scan_found;
          poison_q <= scan_poison[LANES-1];
        end
        POP_IOTA: begin
          count_q  <= iota_count;
          poison_q <= iota_poison || (ctl.masked && mask_poison_i);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && !found_base && scan_found) first_q <= scan_first;
  end

  // RESULT
  logic [NB-1:0] byte_active;
  logic [NB-1:0][63:0] scalar_values;

  always_comb begin
    logic [VL_W:0] total;
    logic found;
    logic [VL_W-1:0] first_index;
    for (int b = 0; b < NB; b++) byte_active[b] = elem_active[b>>sew];
    for (int e = 0; e < NB; e++) scalar_values[e] = ctl.scalar;
    total       = count_base + scan_count;
    found       = found_base || scan_found;
    first_index = found_base ? first_q : scan_first;

    entry_o     = '0;
    entry_o.grp = step_i.grp;
    wr_o        = 1'b1;
    unique case (ctl.op)
      POP_CPOP, POP_FIRST: begin
        wr_o               = 1'b0;
        entry_o.has_scalar = step_i.final_step;
        entry_o.trap       = scan_poison[LANES-1];
        if (ctl.op == POP_CPOP) entry_o.data = DLEN'(total);
        else entry_o.data = found ? DLEN'(first_index) : DLEN'({XLEN{1'b1}});
      end
      POP_MSET: begin
        entry_o.data = (data_i[2] & ~scan_active) | (scan_result & scan_active);
        entry_o.be = '1;
        entry_o.poison = poison_i[2] | scan_poison;
      end
      POP_IOTA: begin
        entry_o.data = place(iota_value, sew);
        entry_o.be   = byte_active;
        for (int l = 0; l < LANES; l++) begin
          entry_o.poison[l] = (iota_poison || (ctl.masked && mask_poison_i)) &&
              |byte_active[l*LANE_B+:LANE_B];
        end
      end
      POP_ID: begin
        entry_o.data = place(id_value, sew);
        entry_o.be   = byte_active;
        for (int l = 0; l < LANES; l++) begin
          entry_o.poison[l] = ctl.masked && mask_poison_i && |byte_active[l*LANE_B+:LANE_B];
        end
      end
      POP_MV_XS: begin
        wr_o               = 1'b0;
        entry_o.has_scalar = 1'b1;
        entry_o.trap       = poison_i[1][0];
        entry_o.data       = DLEN'(move_value);
      end
      POP_MV_SX: begin
        entry_o.data = place(scalar_values, sew);
        for (int b = 0; b < NB; b++) entry_o.be[b] = (b >> sew) == 0;
      end
      default: wr_o = 1'b0;
    endcase
  end

endmodule
