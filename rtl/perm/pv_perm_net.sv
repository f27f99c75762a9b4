// Cross-lane byte network for slides, gathers and compress, with their per-step state.
module pv_perm_net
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
  localparam int LANE_SEL_W = $clog2(LANES);

  /* verilator lint_off UNUSEDSIGNAL */
  perm_ctl_t ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] sew;
  logic [NB_LOG:0] elems;  // elements per group
  logic [VL_W-1:0] elem_base;

  assign ctl       = step_i.ctl;
  assign sew       = ctl.sew;
  assign elems     = (NB_LOG + 1)'(NB) >> sew;
  assign elem_base = VL_W'(step_i.j) << ctl.elem_log;

  function automatic logic [NB-1:0] lane_bytes(input logic [LANES-1:0] word);
    logic [NB-1:0] bytes;
    for (int b = 0; b < NB; b++) bytes[b] = word[b>>LANE_B_LOG];
    return bytes;
  endfunction

  function automatic logic [63:0] element(input logic [DLEN-1:0] data, input int e,
                                          input logic [1:0] width);
    logic [63:0] value;
    value = '0;
    unique case (width)
      2'd0: if (e < NB) value = 64'(data[8*e+:8]);
      2'd1: if (e < NB / 2) value = 64'(data[16*e+:16]);
      2'd2: if (e < NB / 4) value = 64'(data[32*e+:32]);
      default: if (e < NB / 8) value = data[64*e+:64];
    endcase
    return value;
  endfunction

  // ELEMENT ENABLES
  logic [NB-1:0] body;
  logic [NB-1:0] active;
  logic [NB-1:0] byte_active;

  always_comb begin
    for (int e = 0; e < NB; e++) begin
      body[e]   = (POS_W'(e) >= step_i.lo) && (POS_W'(e) < step_i.hi);
      active[e] = body[e] && (!ctl.masked || mask_i[e]);
    end
    for (int b = 0; b < NB; b++) byte_active[b] = active[b>>sew];
  end

  // SLIDES
  // The two source groups form a window that is shifted by whole elements.
  logic [2*DLEN-1:0] window;
  logic [  2*NB-1:0] window_poison;
  logic [  NB_LOG:0] rest;
  logic [NB_LOG+1:0] shift_bytes;
  logic [  DLEN-1:0] slid;
  logic [    NB-1:0] slid_poison;
  logic [  DLEN-1:0] slide_data;
  logic [    NB-1:0] slide_poison;

  always_comb begin
    // The upper half of the shifted window is not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*DLEN-1:0] shifted;
    logic [  2*NB-1:0] shifted_poison;
    /* verilator lint_on UNUSEDSIGNAL */
    window = {data_i[2], data_i[1]};
    window_poison = {
      step_i.rd_en[2] ? lane_bytes(poison_i[2]) : '0, step_i.rd_en[1] ? lane_bytes(poison_i[1]) : '0
    };
    rest = (NB_LOG + 1)'(ctl.offset) & (elems - 1'b1);
    if (ctl.op == POP_SLIDEUP) shift_bytes = (NB_LOG + 2)'(elems - rest) << sew;
    else shift_bytes = (NB_LOG + 2)'(rest) << sew;
    shifted        = window >> {shift_bytes, 3'b000};
    shifted_poison = window_poison >> shift_bytes;
    slid           = shifted[DLEN-1:0];
    slid_poison    = shifted_poison[NB-1:0];

    for (int b = 0; b < NB; b++) begin
      logic [VL_W:0] index;
      logic insert;
      logic beyond;
      index = (VL_W + 1)'(elem_base) + (VL_W + 1)'(b >> sew);
      insert = ctl.one && ((ctl.op == POP_SLIDEUP) ? (index == '0) :
          (index == (VL_W + 1)'(ctl.vl) - 1'b1));
      beyond = (ctl.op == POP_SLIDEDN) && (index + (VL_W + 1)'(ctl.offset) >= (VL_W + 1)'(ctl.vlmax));
      slide_data[8*b+:8] = insert ? ctl.scalar[8*(b&((1<<sew)-1))+:8] :
          (beyond ? 8'h00 : slid[8*b+:8]);
      slide_poison[b] = !insert && !beyond && slid_poison[b];
    end
  end

  // GATHERS
  // Indices are taken with the first source group of each destination group
  // and held while the other source groups go by.
  logic [  NB-1:0][VL_W-1:0] index_q;
  logic [  NB-1:0]           index_poison_q;
  logic [  NB-1:0][VL_W-1:0] index_now;
  logic [  NB-1:0]           index_poison_now;
  logic [DLEN-1:0]           gather_q;
  logic [  NB-1:0]           gather_poison_q;
  logic [DLEN-1:0]           gather_data;
  logic [  NB-1:0]           gather_poison;
  logic [  NB-1:0]           hit;

  always_comb begin
    logic [ 2*DLEN-1:0] index_window;
    logic [2*LANES-1:0] index_window_poison;
    logic [ NB_LOG-1:0] half_offset;
    index_window        = {data_i[2], data_i[0]};
    index_window_poison = {step_i.rd_en[2] ? poison_i[2] : '0, poison_i[0]};
    half_offset         = NB_LOG'(elem_base) & NB_LOG'(NB / 2 - 1);
    for (int e = 0; e < NB; e++) begin
      logic [63:0] raw;
      logic [NB_LOG+1:0] at;  // byte position of the index element
      if (ctl.ei16) begin
        at  = (NB_LOG + 2)'((32'(half_offset) + e) * 2);
        raw = 64'(index_window[8*at+:16]);
      end else begin
        at  = (NB_LOG + 2)'(e) << sew;
        raw = element(data_i[0], e, sew);
      end
      if (!ctl.index_vec) begin
        index_now[e]        = ctl.offset;
        index_poison_now[e] = 1'b0;
      end else begin
        index_now[e]        = (raw >= 64'(ctl.vlmax)) ? ctl.vlmax : VL_W'(raw);
        index_poison_now[e] = index_window_poison[(LANE_SEL_W+1)'(at>>LANE_B_LOG)];
      end
      if (!step_i.first_k) begin
        index_now[e]        = index_q[e];
        index_poison_now[e] = index_poison_q[e];
      end
      hit[e] = (index_now[e] < ctl.vlmax) &&
          ((index_now[e] >> ctl.elem_log) == VL_W'(step_i.k)) && step_i.rd_en[1];
    end

    for (int b = 0; b < NB; b++) begin
      logic [NB_LOG-1:0] source;
      logic [NB_LOG-1:0] position;
      position = NB_LOG'(index_now[b>>sew]) & NB_LOG'(elems - 1'b1);
      source   = NB_LOG'((32'(position) << sew) | (b & ((1 << sew) - 1)));
      if (hit[b>>sew]) begin
        gather_data[8*b+:8] = data_i[1][8*source+:8];
        gather_poison[b]    = poison_i[1][LANE_SEL_W'(source >> LANE_B_LOG)];
      end else begin
        gather_data[8*b+:8] = step_i.first_k ? 8'h00 : gather_q[8*b+:8];
        gather_poison[b]    = !step_i.first_k && gather_poison_q[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && ctl.op == POP_GATHER) begin
      index_q         <= index_now;
      index_poison_q  <= index_poison_now;
      gather_q        <= gather_data;
      gather_poison_q <= gather_poison;
    end
  end

  // COMPRESS
  // Selected elements are first packed to the bottom of a group by their
  // prefix count and then moved up behind the elements already held. A full
  // group is written and the overflow is kept for the next group.
  logic [  DLEN-1:0]           pack_q;
  logic [    NB-1:0]           pack_poison_q;
  logic [  NB_LOG:0]           fill_q;
  logic [ IDX_W-1:0]           out_q;
  logic                        select_poison_q;
  logic [    NB-1:0]           select;
  logic [    NB-1:0][NB_LOG:0] preceding;
  logic [  NB_LOG:0]           count;
  logic [  DLEN-1:0]           compact;
  logic [    NB-1:0]           compact_poison;
  logic [  NB_LOG:0]           total;
  logic [2*DLEN-1:0]           packed_window;
  logic [  2*NB-1:0]           packed_poison;
  logic [  NB_LOG:0]           fill;
  logic                        select_poison;
  logic                        pack_full;

  // Prefix count
  // A log-depth scan, because a running count would put one adder per
  // element in series.
  always_comb begin
    logic [DLEN_LOG-1:0] bit_offset;
    logic [NB-1:0][NB_LOG:0] sum;
    logic [NB-1:0][NB_LOG:0] next;
    bit_offset = DLEN_LOG'(elem_base);
    for (int e = 0; e < NB; e++) begin
      select[e] = !step_i.flush && body[e] && data_i[0][(32'(bit_offset)+e)%DLEN];
      sum[e]    = (NB_LOG + 1)'(select[e]);
    end
    for (int distance = 1; distance < NB; distance = distance * 2) begin
      for (int e = 0; e < NB; e++) next[e] = (e >= distance) ? sum[e] + sum[e-distance] : sum[e];
      sum = next;
    end
    for (int e = 0; e < NB; e++) preceding[e] = (e == 0) ? '0 : sum[e-1];
    count = sum[NB-1];
  end

  // Packing to the bottom
  // At most one source byte matches each destination byte, so the bytes are
  // ORed together rather than chained through a priority.
  always_comb begin
    logic [NB-1:0] low_bits;
    low_bits = NB'((1 << sew) - 1);
    for (int m = 0; m < NB; m++) begin
      compact[8*m+:8]   = '0;
      compact_poison[m] = 1'b0;
      for (int s = 0; s < NB; s++) begin
        logic match;
        match = select[s>>sew] && (preceding[s>>sew] == (NB_LOG + 1)'(m >> sew)) &&
            ((NB'(s ^ m) & low_bits) == '0);
        if (match) begin
          compact[8*m+:8]   = compact[8*m+:8] | data_i[1][8*s+:8];
          compact_poison[m] = compact_poison[m] | poison_i[1][s>>LANE_B_LOG];
        end
      end
    end
  end

  // Placing behind the held elements
  always_comb begin
    logic [2*DLEN-1:0] moved;
    logic [  2*NB-1:0] moved_poison;
    logic [NB_LOG+1:0] shift;
    fill = step_i.first ? '0 : fill_q;
    select_poison = (!step_i.first && select_poison_q) ||
        (!step_i.flush && poison_i[0][LANE_SEL_W'(DLEN_LOG'(elem_base) >> $clog2(LANE_W))]);
    total = fill + count;
    shift = (NB_LOG + 2)'(fill) << sew;
    moved = {{DLEN{1'b0}}, compact} << {shift, 3'b000};
    moved_poison = {{NB{1'b0}}, compact_poison} << shift;
    for (int m = 0; m < 2 * NB; m++) begin
      packed_window[8*m+:8] = moved[8*m+:8];
      packed_poison[m]      = moved_poison[m];
      if (m < NB && (m >> sew) < 32'(fill)) begin
        packed_window[8*m+:8] = pack_q[8*(m%NB)+:8];
        packed_poison[m]      = pack_poison_q[m%NB];
      end
    end
    pack_full = !step_i.flush && (total >= elems);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fill_q <= '0;
      out_q  <= '0;
    end else if (valid_i && ctl.op == POP_COMPRESS) begin
      fill_q <= pack_full ? total - elems : total;
      out_q  <= (step_i.first ? '0 : out_q) + IDX_W'(pack_full);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && ctl.op == POP_COMPRESS) begin
      pack_q          <= pack_full ? packed_window[2*DLEN-1:DLEN] : packed_window[DLEN-1:0];
      pack_poison_q   <= pack_full ? packed_poison[2*NB-1:NB] : packed_poison[NB-1:0];
      select_poison_q <= select_poison;
    end
  end

  // RESULT
  logic [NB-1:0] byte_en;
  logic [NB-1:0] byte_poison;

  always_comb begin
    entry_o     = '0;
    entry_o.grp = step_i.grp;
    byte_en     = byte_active;
    unique case (ctl.op)
      POP_GATHER: begin
        entry_o.data = gather_data;
        byte_poison  = gather_poison | spread_elements(index_poison_now, sew);
        wr_o         = step_i.last_k;
      end
      POP_COMPRESS: begin
        entry_o.grp  = step_i.vd_grp + GRP_W'(step_i.first ? '0 : out_q);
        entry_o.data = step_i.flush ? pack_q : packed_window[DLEN-1:0];
        byte_poison  = (step_i.flush ? pack_poison_q : packed_poison[NB-1:0]) | {NB{select_poison}};
        for (int b = 0; b < NB; b++) begin
          byte_en[b] = step_i.flush ? ((b >> sew) < 32'(fill)) : 1'b1;
        end
        wr_o = step_i.flush ? (fill != '0) : pack_full;
      end
      default: begin
        entry_o.data = slide_data;
        byte_poison  = slide_poison;
        wr_o         = 1'b1;
      end
    endcase

    // Gather and slide results also depend on the mask
    if (ctl.masked && mask_poison_i && ctl.op != POP_COMPRESS) byte_poison = '1;
    entry_o.be = byte_en;
    for (int l = 0; l < LANES; l++) begin
      entry_o.poison[l] = |(byte_poison[l*LANE_B+:LANE_B] & byte_en[l*LANE_B+:LANE_B]);
    end
  end

  function automatic logic [NB-1:0] spread_elements(input logic [NB-1:0] per_elem,
                                                    input logic [1:0] width);
    logic [NB-1:0] bytes;
    for (int b = 0; b < NB; b++) bytes[b] = per_elem[b>>width];
    return bytes;
  endfunction

endmodule
