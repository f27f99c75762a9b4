// Fence handshake that waits for the named instruction, everything older and the memory side.
module pv_commit_fence
  import pv_pkg::*;
#(
    parameter int RQ_DEPTH = IQ_DEPTH + SLOTS,
    localparam int RQ_W = $clog2(RQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_i,

    input logic fence_req_i,
    input logic fence_has_tag_i,
    input logic [TAG_W-1:0] fence_tag_i,
    output logic fence_ack_o,

    // WINDOW SLOTS
    input logic [SLOTS-1:0]             slot_valid_i,
    input logic [SLOTS-1:0]             slot_commit_i,
    input logic [SLOTS-1:0]             slot_settled_i,  // committed and completed, or trapped
    input logic [SLOTS-1:0]             slot_in_rq_i,    // retirement response still queued
    input logic [SLOTS-1:0][ TAG_W-1:0] slot_tag_i,
    input logic [SLOTS-1:0][SLOT_W-1:0] slot_age_i,
    input logic [SLOTS-1:0][  RQ_W-1:0] slot_rq_index_i,

    // RESPONSE QUEUE
    input logic [RQ_DEPTH-1:0]            rq_live_i,
    input logic [RQ_DEPTH-1:0][TAG_W-1:0] rq_tag_i,
    input logic [RQ_DEPTH-1:0][ RQ_W-1:0] rq_age_i,
    input logic [RQ_DEPTH-1:0]            rq_slotted_i,
    input logic [RQ_DEPTH-1:0][MID_W-1:0] rq_mid_i,
    input logic                           rq_pop_i,      // head loaded into the response register
    input logic [    RQ_W-1:0]            rq_head_i,

    // RESPONSE REGISTER
    input logic             rsp_valid_i,
    input logic             rsp_ready_i,
    input logic             rsp_retire_i,
    input logic [TAG_W-1:0] rsp_tag_i,

    // ISSUE QUEUE AND DISPATCH
    input logic [IQ_DEPTH-1:0][TAG_W-1:0] iq_tag_i,
    input logic [IQ_PTR_W-1:0]            iq_head_i,
    input logic [IQ_CNT_W-1:0]            iq_count_i,
    input logic                           disp_fire_i,
    input logic [   TAG_W-1:0]            disp_tag_i,
    input logic                           disp_slotted_i,
    input logic [    RQ_W-1:0]            disp_rq_index_i,
    input logic [   MID_W-1:0]            disp_mid_i,
    input logic                           killed_i,         // accepted and killed at once
    input logic [   TAG_W-1:0]            killed_tag_i,

    // DISPATCH QUEUE
    input logic [  MIDS-1:0] mid_queued_i,     // dispatched, no slot yet
    input logic [  MIDS-1:0] mid_committed_i,  // committed or trimmed there
    input logic              enter_valid_i,
    input logic [ MID_W-1:0] enter_mid_i,
    input logic [SLOT_W-1:0] enter_slot_i,
    input logic [  MIDS-1:0] squash_mids_i,

    // TRAP FLOW AND MEMORY SIDE
    input logic            trap_busy_i,   // trap or stop sequence, issue queue flushed
    input logic            squash_i,      // entries behind the trapping one leave the queue
    input logic [RQ_W-1:0] trap_index_i,
    input logic            wr_owed_i      // released writes await their responses
);

  // A trap or stop holds the ack only through the waits below, that is only
  // when it is at the named instruction or an older one. Read data of
  // squashed loads is not waited for, and completed loads have all their data.
  logic                           armed;
  logic                           fresh;  // second cycle of a tagged request
  logic [   SLOTS-1:0]            slot_wait;
  logic [RQ_DEPTH-1:0]            rq_wait;
  logic                           rsp_wait;  // waited retirement response in the response register
  logic [    MIDS-1:0]            mid_wait;  // queued, waited for once it holds a slot
  logic [IQ_CNT_W-1:0]            iq_wait;  // oldest issue queue entries still to dispatch

  // TAG REUSE
  // The core may give a tag to a new instruction once the earlier holder has
  // retired, while that holder still runs in its slot or waits in the
  // dispatch queue. The dispatch of the new holder marks the earlier one,
  // which is then never taken for the named instruction, so at most one
  // unmarked slot holds a tag. Until that dispatch the new holder is found in
  // the issue queue, which wins anyway.
  logic [    MIDS-1:0][TAG_W-1:0] mid_tag;
  logic [    MIDS-1:0]            mid_reused;
  logic [    MIDS-1:0]            mid_reused_next;
  logic [   SLOTS-1:0]            slot_reused;
  logic [   SLOTS-1:0]            slot_reused_next;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_reused_next[m] = mid_queued_i[m] &&
          (mid_reused[m] || (disp_fire_i && mid_tag[m] == disp_tag_i));
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_reused_next[s] = slot_valid_i[s] &&
          (slot_reused[s] || (disp_fire_i && slot_tag_i[s] == disp_tag_i));
    end
    if (enter_valid_i) slot_reused_next[enter_slot_i] = mid_reused_next[enter_mid_i];
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mid_reused  <= '0;
      slot_reused <= '0;
    end else begin
      mid_reused  <= mid_reused_next;
      slot_reused <= slot_reused_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_fire_i && disp_slotted_i) mid_tag[disp_mid_i] <= disp_tag_i;
  end

  // LOCATE THE NAMED INSTRUCTION
  // A tag can sit in a slot whose response has gone and, reused, in a younger
  // entry of the response queue or the issue queue. The youngest place wins.
  // The issue queue shows an instruction one cycle after it is accepted, and
  // the named one may be accepted in the first cycle of the request, so the
  // issue queue is searched again in the second cycle.
  logic                found_iq;
  logic                found_rq;
  logic                found_slot;
  logic [IQ_CNT_W-1:0] tag_iq_age;
  logic [    RQ_W-1:0] tag_rq_age;
  logic [  SLOT_W-1:0] tag_slot_age;

  always_comb begin
    found_iq     = 1'b0;
    found_rq     = 1'b0;
    found_slot   = 1'b0;
    tag_iq_age   = '0;
    tag_rq_age   = '0;
    tag_slot_age = '0;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      logic [IQ_PTR_W-1:0] age;
      age = IQ_PTR_W'(i) - iq_head_i;
      if (fence_has_tag_i && IQ_CNT_W'(age) < iq_count_i && iq_tag_i[i] == fence_tag_i) begin
        found_iq   = 1'b1;
        tag_iq_age = IQ_CNT_W'(age);
      end
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (fence_has_tag_i && rq_live_i[e] && rq_tag_i[e] == fence_tag_i) begin
        found_rq   = 1'b1;
        tag_rq_age = rq_age_i[e];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (fence_has_tag_i && slot_valid_i[s] && !slot_in_rq_i[s] && !slot_reused[s] &&
          slot_tag_i[s] == fence_tag_i) begin
        found_slot   = 1'b1;
        tag_slot_age = slot_age_i[s];
      end
    end
  end

  // A named instruction that is accepted and killed in the first cycle never
  // reaches the issue queue. It was the youngest instruction accepted, so in
  // the second cycle everything held, the whole issue queue included, is
  // older. The tag compare is registered to keep fence_tag_i off the ack path.
  logic named_killed;
  logic late_kill;
  logic late_dead;

  always_ff @(posedge clk_i) begin
    if (rst_i) named_killed <= 1'b0;
    else named_killed <= killed_i && killed_tag_i == fence_tag_i;
  end

  // DEAD TAGS
  // A trap sequence removes instructions without a response: response-queue
  // entries behind the trapping one, the issue queue and whatever is accepted
  // while it is flushed. A fence that names one of them waits for the trap,
  // which is older, but finds the tag nowhere and would take it as retired.
  // The tags are therefore kept until the trap response has been transferred.
  localparam int NUM_TAGS = 1 << TAG_W;

  logic [NUM_TAGS-1:0] dead_tag;
  logic [NUM_TAGS-1:0] dead_next;
  logic                named_dead;

  always_comb begin
    logic [RQ_W-1:0] trap_age;
    trap_age  = rq_age_i[trap_index_i];
    dead_next = dead_tag;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (squash_i && rq_live_i[e] && rq_age_i[e] > trap_age) dead_next[rq_tag_i[e]] = 1'b1;
    end
    for (int i = 0; i < IQ_DEPTH; i++) begin
      logic [IQ_PTR_W-1:0] age;
      age = IQ_PTR_W'(i) - iq_head_i;
      if (IQ_CNT_W'(age) < iq_count_i) dead_next[iq_tag_i[i]] = 1'b1;
    end
    if (killed_i) dead_next[killed_tag_i] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || !trap_busy_i) dead_tag <= '0;
    else dead_tag <= dead_next;
  end

  // Taken only inside the sequence, because the second cycle then holds
  // nothing dispatched after the first, and registered like the kill. The
  // issue queue is flushed then, so its entries are dead and not waited for.
  always_ff @(posedge clk_i) begin
    if (rst_i) named_dead <= 1'b0;
    else named_dead <= fence_has_tag_i && trap_busy_i && dead_tag[fence_tag_i];
  end

  assign late_kill = fresh && named_killed;
  assign late_dead = fresh && named_dead;

  // SNAPSHOT OF WHAT THE FENCE WAITS FOR
  // Without a tag, or with a tag still in the issue queue, everything
  // dispatched is older than the fence. A tag found in the issue queue in the
  // second cycle, killed as it was accepted or made dead by the trap in
  // progress adds everything dispatched then. A tag that is no longer held
  // has retired, so every retirement response still owed is younger and is
  // not waited for, because the core may hold it back until the ack. Older
  // instructions may still run in their slots or wait in the dispatch queue,
  // and all of them have committed. Uncommitted ones are younger and are left
  // out, because one that traps or stops settles only once its response has
  // left the response queue, which can wait behind the held ones.
  logic late_find;
  logic late_add;
  logic take_all;

  assign late_find = fresh && found_iq;
  assign late_add  = late_find || late_kill || late_dead;
  assign take_all  = found_iq || late_kill || late_dead;

  logic [   SLOTS-1:0] slot_older;
  logic [RQ_DEPTH-1:0] rq_older;
  logic [    MIDS-1:0] mid_older;

  always_comb begin
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (take_all) rq_older[e] = rq_live_i[e];
      else if (found_rq) rq_older[e] = rq_live_i[e] && rq_age_i[e] <= tag_rq_age;
      else if (fence_has_tag_i) rq_older[e] = 1'b0;
      else rq_older[e] = rq_live_i[e];
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (take_all) begin
        slot_older[s] = slot_valid_i[s];
      end else if (found_rq) begin
        slot_older[s] = slot_valid_i[s] &&
            (!slot_in_rq_i[s] || rq_age_i[slot_rq_index_i[s]] <= tag_rq_age);
      end else if (found_slot) begin
        slot_older[s] = slot_valid_i[s] && slot_age_i[s] <= tag_slot_age;
      end else if (fence_has_tag_i) begin
        slot_older[s] = slot_valid_i[s] && slot_commit_i[s];
      end else begin
        slot_older[s] = slot_valid_i[s];
      end
    end
  end

  // The response register holds the newest instruction to leave the response
  // queue. With the named one answered already, it belongs to the fence only
  // if it is the named one.
  logic rsp_older;

  assign rsp_older = rsp_valid_i && rsp_retire_i &&
      (take_all || found_rq || !fence_has_tag_i || rsp_tag_i == fence_tag_i);

  // A queued instruction can commit and respond before it takes its slot,
  // and it completes only in the window. It is older than the named one when
  // it has responded already or its queue entry is not younger.
  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      logic in_rq;
      logic rq_before;
      in_rq     = 1'b0;
      rq_before = 1'b0;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (rq_live_i[e] && rq_slotted_i[e] && rq_mid_i[e] == MID_W'(m)) begin
          in_rq     = 1'b1;
          rq_before = rq_age_i[e] <= tag_rq_age;
        end
      end
      if (take_all) mid_older[m] = mid_queued_i[m];
      else if (found_rq) mid_older[m] = mid_queued_i[m] && (!in_rq || rq_before);
      else if (found_slot) mid_older[m] = 1'b0;
      else if (fence_has_tag_i) mid_older[m] = mid_queued_i[m] && mid_committed_i[m];
      else mid_older[m] = mid_queued_i[m];
    end
  end

  // ISSUE QUEUE
  // The named instruction and the entries ahead of it are waited for as they
  // dispatch, and from then on in the response queue and by memory id. A kill
  // or a trap flush shortens the queue from the young end, which the count
  // shows one cycle later, so the wait is clipped to it.
  logic [IQ_CNT_W-1:0] iq_start;
  logic [IQ_CNT_W-1:0] iq_held;
  logic [IQ_CNT_W-1:0] iq_left;
  logic                disp_waited;
  logic [RQ_DEPTH-1:0] disp_rq;
  logic [    MIDS-1:0] disp_mid;

  always_comb begin
    if (late_kill) iq_start = iq_count_i;
    else if (found_iq) iq_start = tag_iq_age + 1'b1;
    else iq_start = '0;
  end

  assign iq_held = (iq_wait < iq_count_i) ? iq_wait : iq_count_i;
  assign iq_left = (!armed || late_add) ? iq_start : iq_held;
  assign disp_waited = disp_fire_i && (iq_left != '0);
  assign disp_rq = disp_waited ? RQ_DEPTH'(1) << disp_rq_index_i : '0;
  assign disp_mid = (disp_waited && disp_slotted_i) ? MIDS'(1) << disp_mid_i : '0;

  // A waited id that enters the window hands its wait to its slot. A
  // squashed id never enters and is dropped.
  logic [SLOTS-1:0] enter_slot;
  logic [ MIDS-1:0] enter_mid;

  assign enter_slot = enter_valid_i ? SLOTS'(1) << enter_slot_i : '0;
  assign enter_mid  = enter_valid_i ? MIDS'(1) << enter_mid_i : '0;

  // WAIT MASKS
  // Bits only ever clear while armed, so a slot or queue entry that is freed
  // and reused by a younger instruction is not waited for. An instruction can
  // be dispatched and enter its slot in one cycle. A waited response queue
  // entry passes its wait to the response register when it leaves the queue,
  // and the wait ends only when the core takes the retirement response.
  logic [    MIDS-1:0] mid_snap;
  logic [    MIDS-1:0] mid_next;
  logic [RQ_DEPTH-1:0] rq_snap;
  logic                rsp_snap;
  logic                rsp_next;

  assign mid_snap = armed ? mid_wait | disp_mid | (late_add ? mid_older : '0) :
      mid_older | disp_mid;
  assign mid_next = mid_snap & ~enter_mid & ~squash_mids_i;
  assign rq_snap = armed ? rq_wait | (late_add ? rq_older : '0) : rq_older;
  assign rsp_snap = armed ? rsp_wait || (late_add && rsp_older) : rsp_older;
  assign rsp_next = (rsp_snap && !(rsp_valid_i && rsp_ready_i)) || (rq_pop_i && rq_snap[rq_head_i]);

  // No ack in the second cycle of a tagged fence, whose search may still add
  // waits. This also keeps fence_tag_i off the path to fence_ack_o. The
  // registers clear only at the first edge of a reset, so the ack is gated
  // with the reset itself.
  logic ready_to_ack;

  assign ready_to_ack = armed && !fresh && (slot_wait == '0) && (rq_wait == '0) && !rsp_wait &&
      (mid_wait == '0) && (iq_held == '0) && !wr_owed_i;
  assign fence_ack_o = ready_to_ack && !rst_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      armed     <= 1'b0;
      fresh     <= 1'b0;
      slot_wait <= '0;
      rq_wait   <= '0;
      rsp_wait  <= 1'b0;
      mid_wait  <= '0;
      iq_wait   <= '0;
    end else if (!armed) begin
      if (fence_req_i) begin
        armed <= 1'b1;
        fresh <= fence_has_tag_i;
        slot_wait <= (slot_older & ~slot_settled_i) | ((|(enter_mid & mid_snap)) ? enter_slot : '0);
        rq_wait <= rq_snap | disp_rq;
        rsp_wait <= rsp_next;
        mid_wait <= mid_next;
        iq_wait <= iq_left - IQ_CNT_W'(disp_waited);
      end
    end else begin
      if (ready_to_ack) armed <= 1'b0;
      fresh <= 1'b0;
      slot_wait <= (slot_wait & slot_valid_i & ~slot_settled_i) |
          (late_add ? slot_older & ~slot_settled_i : '0) |
          ((|(enter_mid & mid_snap)) ? enter_slot : '0);
      rq_wait <= (rq_snap & rq_live_i) | disp_rq;
      rsp_wait <= rsp_next;
      mid_wait <= mid_next;
      iq_wait <= iq_left - IQ_CNT_W'(disp_waited);
    end
  end

endmodule
