// Burst requests of masked unit-stride accesses, one run of active beats at a time.
module pv_lsu_mask
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // INSTRUCTION
    input logic [                 1:0] eew_i,
    input logic                        store_i,
    input logic [            VL_W-1:0] evl_i,
    input logic [            VA_W-1:0] base_i,
    input logic [       VLMAX_MAX-1:0] mask_i,
    input logic [VLMAX_MAX/MASK_W-1:0] poison_i,  // per mask chunk
    input logic                        place_i,   // the cursor holds the first chunk
    input logic                        clear_i,   // squash of the instruction

    // CURRENT CHUNK
    input logic                 run_i,
    input logic      [VA_W-1:0] va_i,         // first body byte
    input logic      [RO_W-1:0] ro_i,         // its register offset
    input logic      [     7:0] len_i,        // body bytes in the chunk
    input logic                 last_i,       // last chunk of the body
    input logic                 stop_i,
    input lsu_desc_t            chunk_desc_i,

    // REQUESTS
    output logic                 req_o,
    output lsu_desc_t            desc_o,
    output logic      [VA_W-1:0] xl_va_o,
    output logic      [     7:0] xl_bytes_o,
    input  logic                 room_i,
    output logic                 adv_o,          // cursor moves to the next chunk
    output logic                 end_o,
    output logic      [VL_W-1:0] end_limit_o,
    output logic                 end_stopped_o,
    output logic                 end_poison_o,

    // DROPPED STORE ELEMENTS
    output logic            drop_pend_o,
    output logic [VA_W-1:0] drop_va_o,
    input  logic            drop_ack_i
);

  localparam int NB = CHUNK_B / MEM_DB;  // beats in a chunk
  localparam int MASK_CHUNKS = VLMAX_MAX / MASK_W;
  localparam int NB_W = $clog2(NB);
  localparam int LOG_MW = $clog2(MASK_W);
  localparam int WIN_W = VLMAX_MAX + CHUNK_B;  // one chunk of elements below element 0
  localparam int SH_W = $clog2(WIN_W);
  localparam int EC_W = VL_W + 2;  // signed element index
  localparam int NSEG = (MASK_W + CHUNK_B - 2) / MASK_W + 1;  // mask chunks one data chunk can touch
  localparam int EXP_W = CHUNK_B + 8;

  typedef enum logic [2:0] {
    MB_IDLE,
    MB_FILL,
    MB_TAKE,
    MB_SCAN,
    MB_HOLD,
    MB_EMIT
  } mb_state_e;

  // y[i] is set when any of x[i:0] is
  function automatic logic [CHUNK_B-1:0] or_upward(input logic [CHUNK_B-1:0] x);
    logic [CHUNK_B-1:0] y;
    y = x;
    for (int s = 1; s < CHUNK_B; s = s * 2) y = y | (y << s);
    return y;
  endfunction

  function automatic logic [CHUNK_W-1:0] lowest(input logic [CHUNK_B-1:0] x);
    logic [CHUNK_B-1:0] one;
    logic [CHUNK_W-1:0] index;
    one   = x & ~(or_upward(x) << 1);
    index = '0;
    for (int i = 0; i < CHUNK_B; i++) if (one[i]) index = index | CHUNK_W'(i);
    return index;
  endfunction

  // ================================================================
  // DECLARATIONS
  // ================================================================

  mb_state_e                           mb_state;
  logic        [  WIN_W-1:0]           win;  // mask bits from the element at chunk byte 0
  logic        [   SH_W-1:0]           win_shift;
  logic signed [   EC_W-1:0]           ecur;  // element at chunk byte 0
  logic signed [   EC_W-1:0]           ecur_next;
  logic        [        2:0]           mis;  // bytes of that element below the chunk
  logic        [        7:0]           chunk_elems;
  logic        [   NSEG-1:0]           seg_poison;  // mask chunks from the one of ecur on

  // Chunk taken from the cursor
  logic        [CHUNK_W-1:0]           lo;
  logic        [  CHUNK_W:0]           hi;
  logic        [CHUNK_W-1:0]           lo_q;
  logic        [  CHUNK_W:0]           hi_q;
  logic        [  CHUNK_W:0]           r_lo_q;  // elements with a body byte in the chunk
  logic        [  CHUNK_W:0]           r_hi_q;
  logic        [   RO_W-1:0]           ro_q;
  logic                                last_q;

  // Scan
  logic        [ LOG_MW-1:0]           q;
  logic        [CHUNK_B-1:0]           body_e;
  logic        [CHUNK_B-1:0]           pw;
  logic        [CHUNK_B-1:0]           pb;
  logic        [CHUNK_B-1:0]           pb_upto;
  logic        [CHUNK_B-1:0]           ea;
  logic        [  EXP_W-1:0]           ex;
  logic        [CHUNK_B-1:0]           act;
  logic        [     NB-1:0]           beat_act;
  logic        [   VL_W-1:0]           poison_elem;

  // Chunk held for emission
  logic        [CHUNK_B-1:0]           act_q;
  logic        [     NB-1:0]           left_q;
  logic        [     NB-1:0][VL_W-1:0] first_q;  // first active element of each beat
  logic                                pstop_q;  // load stops at a poisoned mask chunk
  logic        [   VL_W-1:0]           pelem_q;

  // Run
  logic        [     NB-1:0]           run;
  logic        [   NB_W-1:0]           k0;
  logic        [   NB_W-1:0]           k1;
  logic        [  CHUNK_W:0]           run_lo;
  logic        [  CHUNK_W:0]           run_hi;
  logic                                run_rest;  // the run takes every beat left
  logic                                fire;
  logic        [   VL_W-1:0]           run_first;

  logic                                drop_seen;
  logic        [   VL_W-1:0]           drop_elem;

  // ================================================================
  // MASK WINDOW
  // ================================================================

  // Register offset of chunk byte 0 can be below zero when the base is not
  // chunk-aligned, so the window keeps one chunk of empty elements below element 0.
  assign ecur_next = ecur + EC_W'(chunk_elems);

  always_ff @(posedge clk_i) begin
    if (place_i) begin
      logic signed [RO_W+1:0] ro_base;
      logic signed [RO_W+1:0] e_base;
      ro_base = $signed({2'b00, ro_i}) - $signed((RO_W + 2)'(va_i[CHUNK_W-1:0]));
      e_base  = ro_base >>> eew_i;
      ecur      <= EC_W'(e_base);
      win_shift <= SH_W'(e_base + (RO_W + 2)'(CHUNK_B));
      mis       <= 3'(ro_base) & ((3'd1 << eew_i) - 3'd1);
    end else if (adv_o) begin
      ecur <= ecur_next;
    end
    if (mb_state == MB_FILL) begin
      win        <= WIN_W'({mask_i, CHUNK_B'(0)} >> win_shift);
      seg_poison <= chunks_from(ecur);
    end else if (adv_o) begin
      win        <= win >> chunk_elems;
      seg_poison <= chunks_from(ecur_next);
    end
  end

  assign chunk_elems = 8'(CHUNK_B >> eew_i);

  // Poison flags of the mask chunks that hold element e and the ones above it
  function automatic logic [NSEG-1:0] chunks_from(input logic signed [EC_W-1:0] e);
    logic signed [EC_W-1:0] first;
    logic signed [EC_W-1:0] chunk;
    logic [NSEG-1:0] flags;
    first = e >>> LOG_MW;
    for (int k = 0; k < NSEG; k++) begin
      chunk = first + EC_W'(k);
      flags[k] = chunk >= 0 && chunk < EC_W'(MASK_CHUNKS) &&
          poison_i[chunk[$clog2(MASK_CHUNKS)-1:0]];
    end
    return flags;
  endfunction

  // ================================================================
  // CHUNK TAKE
  // ================================================================

  assign lo = va_i[CHUNK_W-1:0];
  assign hi = (CHUNK_W + 1)'(9'(lo) + 9'(len_i));

  always_ff @(posedge clk_i) begin
    if (mb_state == MB_TAKE) begin
      lo_q   <= lo;
      hi_q   <= hi;
      r_lo_q <= ((CHUNK_W + 1)'(lo) + (CHUNK_W + 1)'(mis)) >> eew_i;
      r_hi_q <= (hi - 1'b1 + (CHUNK_W + 1)'(mis)) >> eew_i;
      ro_q   <= ro_i;
      last_q <= last_i;
    end
  end

  // ================================================================
  // SCAN
  // ================================================================

  assign q = ecur[LOG_MW-1:0];

  always_comb begin
    for (int r = 0; r < CHUNK_B; r++) begin
      body_e[r] = (CHUNK_W + 1)'(r) >= r_lo_q && (CHUNK_W + 1)'(r) <= r_hi_q;
      pw[r]     = seg_poison[(int'(q)+r)>>LOG_MW];
    end
  end

  // A load takes no element from the first poisoned one on, a store only
  // skips the poisoned ones.
  assign pb      = pw & body_e;
  assign pb_upto = or_upward(pb);
  assign ea      = win[CHUNK_B-1:0] & ~pw & (store_i ? '1 : ~pb_upto);

  always_comb begin
    for (int k = 0; k < EXP_W; k++) ex[k] = ea[CHUNK_W'(k>>eew_i)] && (k >> eew_i) < CHUNK_B;
    for (int p = 0; p < CHUNK_B; p++) begin
      act[p] = ex[p+int'(mis)] && (CHUNK_W + 1)'(p) >= (CHUNK_W + 1)'(lo_q) &&
          (CHUNK_W + 1)'(p) < hi_q;
    end
    for (int b = 0; b < NB; b++) beat_act[b] = |act[b*MEM_DB+:MEM_DB];
  end

  assign poison_elem = VL_W'(ecur + EC_W'(lowest(pb)));

  always_ff @(posedge clk_i) begin
    if (mb_state == MB_SCAN) begin
      act_q   <= act;
      pstop_q <= pb != '0 && !store_i;
      pelem_q <= poison_elem;
    end
  end

  // The first active element of each beat is found a cycle after the scan
  always_ff @(posedge clk_i) begin
    if (mb_state == MB_HOLD) begin
      for (int b = 0; b < NB; b++) begin
        first_q[b] <= VL_W'(ecur + EC_W'((b * MEM_DB + int'(lowest(CHUNK_B'(act_q[b*MEM_DB+:MEM_DB])
                                                            )) + int'(mis)) >> eew_i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mb_state == MB_SCAN) begin
      left_q <= beat_act;
    end else if (fire) begin
      left_q <= left_q & ~run;
    end
  end

  // ================================================================
  // CHUNK STATE
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      mb_state <= MB_IDLE;
    end else if (place_i) begin
      mb_state <= MB_FILL;
    end else if (run_i) begin
      case (mb_state)
        MB_FILL: mb_state <= MB_TAKE;
        MB_TAKE: mb_state <= end_o ? MB_IDLE : MB_SCAN;
        MB_SCAN: mb_state <= MB_HOLD;
        MB_HOLD: begin
          if (end_o) mb_state <= MB_IDLE;
          else if (adv_o) mb_state <= MB_TAKE;
          else mb_state <= MB_EMIT;
        end
        MB_EMIT: begin
          if (end_o) mb_state <= MB_IDLE;
          else if (adv_o) mb_state <= MB_TAKE;
        end
        default: mb_state <= MB_IDLE;
      endcase
    end
  end

  // ================================================================
  // RUN OF ACTIVE BEATS
  // ================================================================

  always_comb begin
    logic open;
    k0   = '0;
    k1   = '0;
    run  = '0;
    open = 1'b0;
    for (int b = NB - 1; b >= 0; b--) if (left_q[b]) k0 = NB_W'(b);
    for (int b = 0; b < NB; b++) begin
      if (left_q[b] && (NB_W'(b) == k0 || open)) begin
        run[b] = 1'b1;
        k1     = NB_W'(b);
        open   = 1'b1;
      end else begin
        open = 1'b0;
      end
    end
  end

  assign run_lo    = ((CHUNK_W + 1)'(k0) << BEAT_W) > (CHUNK_W + 1)'(lo_q)
                   ? ((CHUNK_W + 1)'(k0) << BEAT_W) : (CHUNK_W + 1)'(lo_q);
  assign run_hi    = ((CHUNK_W + 1)'(k1) << BEAT_W) + (CHUNK_W + 1)'(MEM_DB) < hi_q
                   ? ((CHUNK_W + 1)'(k1) << BEAT_W) + (CHUNK_W + 1)'(MEM_DB) : hi_q;
  assign run_rest = (left_q & ~run) == '0;
  assign run_first = first_q[k0];

  always_comb begin
    desc_o          = chunk_desc_i;
    desc_o.masked   = 1'b1;
    desc_o.beats    = 3'(k1 - k0) + 3'd1;
    desc_o.bo_first = BEAT_W'(run_lo);
    desc_o.end_last = (BEAT_W + 1)'(run_hi - ((CHUNK_W + 1)'(k1) << BEAT_W));
    desc_o.ro_lo    = ro_q + RO_W'(run_lo - (CHUNK_W + 1)'(lo_q));
    desc_o.ro_hi    = ro_q + RO_W'(run_hi - (CHUNK_W + 1)'(lo_q));
    desc_o.e_first  = ELEM_W'(run_first);
    desc_o.front    = VL_W'(desc_o.ro_hi >> eew_i);
    desc_o.va       = {va_i[VA_W-1:CHUNK_W], CHUNK_W'(run_lo)};
    desc_o.tval     = base_i + (VA_W'(run_first) << eew_i);
    desc_o.act      = act_q >> (MEM_DB * int'(k0));
  end

  assign xl_va_o    = desc_o.va;
  assign xl_bytes_o = 8'(run_hi - run_lo);

  // ================================================================
  // HANDSHAKE
  // ================================================================

  assign req_o = run_i && mb_state == MB_EMIT;
  assign fire  = req_o && room_i;

  // An interrupt stops the access only between chunks
  always_comb begin
    adv_o         = 1'b0;
    end_o         = 1'b0;
    end_limit_o   = evl_i;
    end_stopped_o = 1'b0;
    end_poison_o  = 1'b0;
    if (run_i && mb_state == MB_TAKE && stop_i) begin
      end_o         = 1'b1;
      end_limit_o   = VL_W'(ro_i >> eew_i);
      end_stopped_o = 1'b1;
    end else if ((run_i && mb_state == MB_HOLD && left_q == '0) || (fire && run_rest)) begin
      if (pstop_q) begin
        end_o        = 1'b1;
        end_limit_o  = pelem_q;
        end_poison_o = 1'b1;
      end else if (last_q) begin
        end_o = 1'b1;
      end else begin
        adv_o = 1'b1;
      end
    end
  end

  // ================================================================
  // DROPPED STORE ELEMENTS
  // ================================================================

  // The first element dropped for a poisoned mask chunk is logged once per
  // execution of the store.
  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i || place_i) begin
      drop_pend_o <= 1'b0;
      drop_seen   <= 1'b0;
    end else if (mb_state == MB_SCAN && store_i && pb != '0 && !drop_seen) begin
      drop_pend_o <= 1'b1;
      drop_seen   <= 1'b1;
    end else if (drop_ack_i) begin
      drop_pend_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mb_state == MB_SCAN && !drop_seen) drop_elem <= poison_elem;
  end

  assign drop_va_o = base_i + (VA_W'(drop_elem) << eew_i);

endmodule
