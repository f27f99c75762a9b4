// Formal store side shared by the AXI and TCM harnesses: burst order, one tagged beat and its release.
module pv_store_fv
  import pv_pkg::*;
#(
    parameter bit COMMIT_RELEASE = 1'b0  // a burst of a committed store counts as released
) (
    input logic clk_i,
    input logic rst_i,

    // STORE BURSTS AND DATA
    input logic              sa_valid_i,
    input logic              sa_ready_i,
    input logic [       2:0] sa_beats_i,
    input logic [ MID_W-1:0] sa_mid_i,
    input logic              sd_valid_i,
    input logic              sd_ready_i,
    input logic              sd_tag_i,        // bit 0 of the beat's data
    input logic [ELEM_W-1:0] sd_elem_last_i,
    input logic              sd_last_i,
    input logic [ MID_W-1:0] sd_mid_i,
    input logic              pick_i,          // tag the store beat offered now

    // COMMIT SIDE
    input logic              rel_valid_i,
    input logic [SLOT_W-1:0] rel_slot_i,
    input logic [  VL_W-1:0] rel_count_i,
    input logic [  SLOT_W:0] head_ptr_i,
    input logic [  SLOT_W:0] tail_ptr_i,
    input logic [ SLOTS-1:0] committed_i,
    input logic [  MIDS-1:0] killed_i,

    // WRITE SIDE OF THE UNIT
    input logic beat_out_i,  // a store beat leaves the unit
    input logic beat_tag_i,  // bit 0 of its data
    input logic wr_idle_i
);

  // MEMORY IDS
  function automatic logic [MID_W-1:0] age_of(input logic [MID_W-1:0] mid);
    return mid - head_ptr_i;
  endfunction

  function automatic logic in_window(input logic [MID_W-1:0] mid);
    return age_of(mid) < MID_W'(tail_ptr_i - head_ptr_i);
  endfunction

  function automatic logic committed_id(input logic [MID_W-1:0] mid);
    return in_window(mid) && committed_i[mid[SLOT_W-1:0]];
  endfunction

  function automatic logic covers_all(input logic [MID_W-1:0] mid);
    return COMMIT_RELEASE && committed_id(mid);
  endfunction

  function automatic logic covers(input logic [MID_W-1:0] mid, input logic [ELEM_W-1:0] elem);
    return committed_id(mid) || (rel_valid_i && age_of(mid) < MID_W'(SLOTS) &&
                                 mid[SLOT_W-1:0] == rel_slot_i && rel_count_i > VL_W'(elem));
  endfunction

  // STORE BURST ORDER
  // Data beats follow the announced bursts in order, and no beat is offered
  // for a burst whose id has been squashed. The elements of a burst ascend,
  // so its last beat names its highest element. With COMMIT_RELEASE, a burst
  // whose store has been seen committed holds only committed elements from
  // then on, and a squash no longer drops it.
  localparam int BURSTS = AXI_MAX_BURSTS;
  localparam int IDX_W = $clog2(BURSTS);

  logic [BURSTS-1:0][MID_W-1:0] burst_mid;
  logic [BURSTS-1:0][      2:0] burst_beats;
  logic [BURSTS-1:0]            burst_dead;
  logic [BURSTS-1:0]            burst_committed;
  logic [   IDX_W:0]            burst_tail;
  logic [   IDX_W:0]            burst_fill;
  logic [       2:0]            burst_filled;
  logic [ELEM_W-1:0]            burst_elem;  // highest element of the beats taken so far
  logic                         fill_open;
  logic [ IDX_W-1:0]            fill_idx;
  logic                         sa_fire;
  logic                         sd_fire;
  logic                         sd_kept;

  assign sa_fire   = sa_valid_i && sa_ready_i;
  assign sd_fire   = sd_valid_i && sd_ready_i;
  assign sd_kept   = sd_fire && !killed_i[sd_mid_i];
  assign fill_open = burst_fill != burst_tail;
  assign fill_idx  = burst_fill[IDX_W-1:0];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      burst_tail      <= '0;
      burst_fill      <= '0;
      burst_filled    <= '0;
      burst_dead      <= '0;
      burst_committed <= '0;
    end else begin
      for (int i = 0; i < BURSTS; i++) begin
        if (covers_all(burst_mid[i]) && !burst_dead[i]) burst_committed[i] <= 1'b1;
        if (killed_i[burst_mid[i]] && !burst_committed[i] && !covers_all(burst_mid[i])) begin
          burst_dead[i] <= 1'b1;
        end
      end
      if (sa_fire) begin
        burst_mid[burst_tail[IDX_W-1:0]]       <= sa_mid_i;
        burst_beats[burst_tail[IDX_W-1:0]]     <= sa_beats_i;
        burst_dead[burst_tail[IDX_W-1:0]]      <= killed_i[sa_mid_i];
        burst_committed[burst_tail[IDX_W-1:0]] <= 1'b0;
        burst_tail                             <= burst_tail + 1'b1;
      end
      if (fill_open && burst_dead[fill_idx]) begin
        burst_fill   <= burst_fill + 1'b1;
        burst_filled <= '0;
      end else if (sd_kept && sd_last_i) begin
        burst_fill   <= burst_fill + 1'b1;
        burst_filled <= '0;
      end else if (sd_kept) begin
        burst_filled <= burst_filled + 1'b1;
      end
      if (sd_kept) burst_elem <= sd_elem_last_i;
    end
  end

  always_comb begin
    if (!rst_i && sa_valid_i) assume (sa_beats_i >= 3'd1 && sa_beats_i <= 3'(AXI_MAX_BEATS));
    if (!rst_i && sd_valid_i) begin
      assume (fill_open && !burst_dead[fill_idx]);
      assume (sd_mid_i == burst_mid[fill_idx]);
      assume (sd_last_i == (burst_filled == burst_beats[fill_idx] - 3'd1));
      if (burst_filled != '0) assume (sd_elem_last_i >= burst_elem);
    end
  end

  // TAGGED STORE BEAT
  // Exactly one kept store beat carries data bit 0 set. The tag follows it
  // through the buffer and tells its write apart from every other.
  logic              tag_now;
  logic              tag_taken;
  logic [ MID_W-1:0] tag_mid;
  logic [ELEM_W-1:0] tag_elem;
  logic              tag_last;
  logic [ IDX_W-1:0] tag_burst;
  logic              tag_released;  // its element has been released
  logic              tag_rel_late;  // released after the beat was taken
  logic              tag_dead;  // squashed before its release
  logic              tag_sent;
  logic              tag_out;

  assign tag_now = sd_kept && pick_i && !tag_taken;
  assign tag_out = beat_out_i && beat_tag_i;

  always_comb begin
    if (!rst_i && sd_valid_i) assume (sd_tag_i == (pick_i && !tag_taken));
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tag_taken    <= 1'b0;
      tag_released <= 1'b0;
      tag_rel_late <= 1'b0;
      tag_dead     <= 1'b0;
      tag_sent     <= 1'b0;
    end else begin
      if (tag_now) begin
        tag_taken    <= 1'b1;
        tag_mid      <= sd_mid_i;
        tag_elem     <= sd_elem_last_i;
        tag_last     <= sd_last_i;
        tag_burst    <= fill_idx;
        tag_released <= covers(sd_mid_i, sd_elem_last_i) || burst_committed[fill_idx];
      end
      if (tag_taken) begin
        if (covers(tag_mid, tag_elem) || burst_committed[tag_burst]) begin
          tag_released <= 1'b1;
          tag_rel_late <= 1'b1;
        end
        if (killed_i[tag_mid] && !tag_rel_late && !covers(
                tag_mid, tag_elem
            ) && !burst_committed[tag_burst]) begin
          tag_dead <= 1'b1;
        end
      end
      if (tag_out) tag_sent <= 1'b1;
    end
  end

`ifdef PV_FV_STORE_RELEASE
  // STORE RELEASE
  // The tagged beat leaves only once its element has been released.
  always_comb begin
    if (!rst_i && tag_out) begin
      a_store_release : assert (tag_taken && (tag_released || covers(tag_mid, tag_elem)));
    end
  end
`endif

`ifdef PV_FV_STORE_BUFFER
  // STORE BUFFER
  // The tagged beat leaves at most once and never after a squash has dropped
  // its burst. The last beat of a burst that is not dropped stays until it
  // has left, so the write side does not report idle before then.
  always_comb begin
    if (!rst_i && tag_out) begin
      a_store_once : assert (tag_taken && !tag_sent && !tag_dead);
    end
    if (!rst_i && tag_taken && tag_last && !tag_sent && !tag_dead) begin
      a_store_kept : assert (!wr_idle_i);
    end
  end
`endif

endmodule
