// Assertions on the store side of a memory interface: burst order, release before write and no lost beat.
module pv_store_chk
  import pv_pkg::*;
#(
    parameter bit COMMIT_RELEASE = 1'b0  // a burst of a committed store counts as released
) (
    input logic              clk_i,
    input logic              rst_i,
    input logic [ MID_W-1:0] head_ptr,
    input logic [ MID_W-1:0] tail_ptr,
    input logic [ SLOTS-1:0] committed,
    input logic              squash_valid,
    input logic [ SLOTS-1:0] squash_mask,
    input logic              squash_queued,
    input logic [ MID_W-1:0] squash_dq_keep,
    input logic              rel_valid,
    input logic [SLOT_W-1:0] rel_slot,
    input logic [  VL_W-1:0] rel_count,
    input logic              wr_idle,
    input logic              sa_valid,
    input logic              sa_ready,
    input logic [ MID_W-1:0] sa_mid,
    input logic [       2:0] sa_beats,
    input logic              sd_valid,
    input logic              sd_ready,
    input logic [ MID_W-1:0] sd_mid,
    input logic [ELEM_W-1:0] sd_elem_last,
    input logic              sd_last,
    input logic              beat_out,        // a store beat leaves the unit

    output logic [MIDS-1:0] killed_o
);

  // MEMORY IDS AT THE PORTS
  function automatic logic [MID_W-1:0] age_of(input logic [MID_W-1:0] mid);
    return mid - head_ptr;
  endfunction

  function automatic logic in_window(input logic [MID_W-1:0] mid);
    return age_of(mid) < MID_W'(tail_ptr - head_ptr);
  endfunction

  // A trap in the dispatch queue kills only the queued ids from squash_dq_keep on.
  function automatic logic killed(input logic [MID_W-1:0] mid);
    if (squash_queued) return squash_valid && !in_window(mid) && mid - tail_ptr >= squash_dq_keep;
    return squash_valid && (!in_window(mid) || squash_mask[mid[SLOT_W-1:0]]);
  endfunction

  always_comb begin
    for (int m = 0; m < MIDS; m++) killed_o[m] = killed(MID_W'(m));
  end

  function automatic logic committed_id(input logic [MID_W-1:0] mid);
    return in_window(mid) && committed[mid[SLOT_W-1:0]];
  endfunction

  function automatic logic covers_all(input logic [MID_W-1:0] mid);
    return COMMIT_RELEASE && committed_id(mid);
  endfunction

  function automatic logic covers(input logic [MID_W-1:0] mid, input logic [ELEM_W-1:0] elem);
    return committed_id(mid) || (rel_valid && age_of(mid) < MID_W'(SLOTS) &&
                                 mid[SLOT_W-1:0] == rel_slot && rel_count > VL_W'(elem));
  endfunction

  // STORE BURSTS SEEN AT THE PORTS
  // Each announced burst collects the elements of its data beats. It is
  // released once all its data is in and its last element is released, or
  // with COMMIT_RELEASE once its store has committed. It is dropped when its
  // id is squashed before that. Beats that leave are matched to the bursts in
  // order, past the dropped ones.
  localparam int SB = AXI_MAX_BURSTS;
  localparam int SB_W = $clog2(SB);

  logic [  SB-1:0][ MID_W-1:0] sb_mid;
  logic [  SB-1:0][       2:0] sb_beats;
  logic [  SB-1:0][       2:0] sb_filled;
  logic [  SB-1:0][       2:0] sb_sent;
  logic [  SB-1:0][ELEM_W-1:0] sb_elem;  // element of the last beat taken
  logic [  SB-1:0]             sb_complete;
  logic [  SB-1:0]             sb_released;
  logic [  SB-1:0]             sb_dead;
  logic [  SB_W:0]             sb_tail;
  logic [  SB_W:0]             sb_send;  // oldest burst with beats still to send
  logic [  SB_W:0]             sb_count;
  logic                        sb_fill_found;
  logic [SB_W-1:0]             sb_fill;
  logic                        sb_next_found;
  logic [SB_W-1:0]             sb_next;
  logic [  SB_W:0]             sb_next_ptr;
  logic                        sb_pending;
  logic                        sa_fire_port;
  logic                        sd_kept_port;

  assign sa_fire_port = sa_valid && sa_ready;
  assign sd_kept_port = sd_valid && sd_ready && !killed(sd_mid);
  assign sb_count = sb_tail - sb_send;

  always_comb begin
    sb_fill_found = 1'b0;
    sb_fill       = '0;
    sb_next_found = 1'b0;
    sb_next       = '0;
    sb_next_ptr   = sb_tail;
    sb_pending    = 1'b0;
    for (int k = SB - 1; k >= 0; k--) begin
      logic [SB_W:0] ptr;
      ptr = sb_send + (SB_W + 1)'(k);
      if ((SB_W + 1)'(k) < sb_count) begin
        if (!sb_complete[ptr[SB_W-1:0]] && !sb_dead[ptr[SB_W-1:0]]) begin
          sb_fill_found = 1'b1;
          sb_fill       = ptr[SB_W-1:0];
        end
        if (!sb_dead[ptr[SB_W-1:0]]) begin
          sb_next_found = 1'b1;
          sb_next       = ptr[SB_W-1:0];
          sb_next_ptr   = ptr;
          sb_pending    = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sb_tail <= '0;
      sb_send <= '0;
    end else begin
      for (int i = 0; i < SB; i++) begin
        logic rel_now;
        rel_now = sb_released[i] || (!sb_dead[i] && covers_all(sb_mid[i])) ||
            (sb_complete[i] && covers(sb_mid[i], sb_elem[i]));
        if (rel_now) sb_released[i] <= 1'b1;
        if (killed(sb_mid[i]) && !rel_now) sb_dead[i] <= 1'b1;
      end
      if (sd_kept_port && sb_fill_found) begin
        sb_elem[sb_fill]   <= sd_elem_last;
        sb_filled[sb_fill] <= sb_filled[sb_fill] + 1'b1;
        if (sd_last) sb_complete[sb_fill] <= 1'b1;
      end
      if (beat_out && sb_next_found) begin
        sb_sent[sb_next] <= sb_sent[sb_next] + 1'b1;
        sb_send <= (sb_sent[sb_next] + 1'b1 == sb_beats[sb_next]) ? sb_next_ptr + 1'b1 : sb_next_ptr;
      end else if (!sb_next_found) begin
        sb_send <= sb_tail;
      end
      if (sa_fire_port) begin
        sb_mid[sb_tail[SB_W-1:0]]      <= sa_mid;
        sb_beats[sb_tail[SB_W-1:0]]    <= sa_beats;
        sb_filled[sb_tail[SB_W-1:0]]   <= '0;
        sb_sent[sb_tail[SB_W-1:0]]     <= '0;
        sb_complete[sb_tail[SB_W-1:0]] <= 1'b0;
        sb_released[sb_tail[SB_W-1:0]] <= 1'b0;
        sb_dead[sb_tail[SB_W-1:0]]     <= killed(sa_mid);
        sb_tail                        <= sb_tail + 1'b1;
      end
    end
  end

  // Store data follows the announced bursts in order.
  sd_in_order :
  assert property (@(posedge clk_i) disable iff (rst_i)
      sd_kept_port |-> sb_fill_found && sd_mid == sb_mid[sb_fill]);

  // STORE RELEASE
  // A beat that leaves belongs to a released burst that was not dropped, and
  // its data is in.
  store_release :
  assert property (@(posedge clk_i) disable iff (rst_i)
      beat_out |-> sb_next_found && sb_released[sb_next] && sb_sent[sb_next] < sb_filled[sb_next]);

  // STORE BUFFER
  // Every beat of a burst that is not dropped leaves exactly once, so
  // the write side is idle only once no such beat is left.
  store_kept :
  assert property (@(posedge clk_i) disable iff (rst_i) wr_idle |-> !sb_pending);

endmodule
