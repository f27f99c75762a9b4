// Protocol and invariant checks bound into pv_commit.
module pv_commit_chk
  import pv_pkg::*;
#(
    parameter int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS
) (
    input logic clk_i,
    input logic rst_i,

    // RESPONSE
    input logic             rsp_valid_o,
    input logic             rsp_ready_i,
    input logic [      1:0] rsp_kind_o,
    input logic [TAG_W-1:0] rsp_tag_o,
    input logic [      1:0] rsp_status_o,
    input logic [ XLEN-1:0] rsp_scalar_o,
    input logic [     15:0] rsp_vl_o,
    input logic [      5:0] rsp_cause_o,
    input logic [ XLEN-1:0] rsp_tval_o,
    input logic [     15:0] rsp_vstart_o,
    input logic [      4:0] rsp_fflags_o,

    // DISPATCH
    input logic              disp_fire,
    input logic              disp_vset,
    input logic [ TAG_W-1:0] disp_tag,
    input logic              enter_valid,
    input logic [SLOT_W-1:0] enter_slot,

    // WINDOW AND STORE RELEASE
    input logic [ SLOTS-1:0] committed,
    input logic              squash_valid,
    input logic              st_prog_valid,
    input logic [SLOT_W-1:0] st_prog_slot,
    input logic [  VL_W-1:0] st_prog_count,
    input logic              rel_valid,
    input logic [SLOT_W-1:0] rel_slot,
    input logic [  VL_W-1:0] rel_count,
    input logic              cpl_st_valid,
    input logic [SLOT_W-1:0] cpl_st_slot,
    input logic              cpl_st_end,     // trap or stop
    input logic [  VL_W-1:0] cpl_st_vstart,

    // UNDO LOG
    input logic [     BANKS-1:0]             undo_alloc,
    input logic [     BANKS-1:0]             undo_cap_valid,
    input logic [     BANKS-1:0][SLOT_W-1:0] undo_cap_slot,
    input logic [     SLOTS-1:0]             restore_mask,
    input logic [           3:0]             undo_free_count,
    input logic [           3:0]             undo_reserved,
    input logic [UNDO_DEPTH-1:0]             undo_entry_valid,
    input logic                              restoring,

    // QUEUE AND FENCE
    input logic [$clog2(RQ_DEPTH+1)-1:0]                       rq_count,
    input logic                                                fence_req_i,
    input logic                                                fence_has_tag_i,
    input logic [             TAG_W-1:0]                       fence_tag_i,
    input logic                                                fence_ack_o,
    input logic [          IQ_DEPTH-1:0][           TAG_W-1:0] iq_tag,
    input logic [          IQ_PTR_W-1:0]                       iq_head,
    input logic [          IQ_CNT_W-1:0]                       iq_count,
    input logic                                                accept_killed,
    input logic [             TAG_W-1:0]                       accept_killed_tag,
    input logic                                                trap_flush,
    input logic [          RQ_DEPTH-1:0]                       rq_live,
    input logic [          RQ_DEPTH-1:0][           TAG_W-1:0] rq_tag,
    input logic [          RQ_DEPTH-1:0]                       commit_now,       // by age
    input logic [          RQ_DEPTH-1:0][$clog2(RQ_DEPTH)-1:0] order_index,
    input logic [  $clog2(RQ_DEPTH)-1:0]                       uc_index,
    input logic [  $clog2(RQ_DEPTH)-1:0]                       uc_age,
    input logic                                                uc_live,
    input logic [          RQ_DEPTH-1:0]                       rq_slotted,
    input logic [          RQ_DEPTH-1:0]                       rq_store,
    input logic [          RQ_DEPTH-1:0]                       rq_scalar_ret,
    input logic [          RQ_DEPTH-1:0][           MID_W-1:0] rq_mid,
    input logic [             MID_W-1:0]                       head_ptr,
    input logic [             SLOTS-1:0][          SLOT_W-1:0] head_age,
    input logic [             SLOTS-1:0][           SLOTS-1:0] older,
    input logic [             MID_W-1:0]                       tail_ptr,

    // PROGRESS
    input logic enter_waits,  // commits once completed or its memory is done
    input logic enter_illegal,
    input logic [NUM_FU-1:0] cpl_valid,
    input logic [NUM_FU-1:0][SLOT_W-1:0] cpl_slot,
    input logic ld_done_valid,
    input logic [SLOT_W-1:0] ld_done_slot,
    input logic st_prog_done,
    input logic [SLOTS-1:0] squash_mask,
    input logic [SLOT_W-1:0] squash_slot,

    // COMMIT POINT
    input logic [ SLOTS-1:0]            slot_valid,
    input logic [ SLOTS-1:0][TAG_W-1:0] slot_tag,
    input logic [ SLOTS-1:0]            slot_reused,  // its tag is held by a younger instruction
    input logic [ SLOTS-1:0]            slot_dead,
    input logic                         uc_valid,
    input logic [SLOT_W-1:0]            uc_slot,

    // SQUASHED IDS
    input logic [ MIDS-1:0] squash_mids,
    input logic             trap_queued,
    input logic             trap_keep,
    input logic [MID_W-1:0] trap_mid,
    input logic [MID_W-1:0] alloc_mid,
    input logic [MID_W-1:0] enter_mid,
    input logic [ MIDS-1:0] mid_done,   // committed or trimmed in the dispatch queue

    // EVENT AT A QUEUED INSTRUCTION
    input logic event_now,
    input logic event_queued,
    input logic event_in_queue,
    input logic squash_now,

    // FAULT-ONLY-FIRST TRIM IN THE DISPATCH QUEUE
    input logic qtrim_now,
    input logic qtrim_valid,

    // LOADS ANSWERED AHEAD OF THEIR COMPLETION
    input logic                       trap_sent,     // trap or stop response transferred
    input logic                       trap_late,     // kept to finish behind the response
    input logic                       trap_is_trap,
    input logic [ VL_W-1:0]           trap_vstart,
    input logic [SLOTS-1:0]           release_now,
    input logic [SLOTS-1:0]           slot_late,
    input logic [SLOTS-1:0]           slot_load,
    input logic [SLOTS-1:0]           slot_trap,
    input logic [SLOTS-1:0][VL_W-1:0] slot_vstart
);

  // RESPONSE HANDSHAKE
  property p_rsp_stable;
    @(posedge clk_i) disable iff (rst_i) rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
        {rsp_kind_o, rsp_tag_o, rsp_status_o, rsp_scalar_o, rsp_vl_o, rsp_cause_o,
                 rsp_tval_o, rsp_vstart_o, rsp_fflags_o}
    );
  endproperty
  a_rsp_stable :
  assert property (p_rsp_stable)
  else $error("response changed while stalled");

  // SQUASH AND FENCE PULSES
  a_squash_pulse :
  assert property (@(posedge clk_i) disable iff (rst_i) squash_valid |=> !squash_valid)
  else $error("squash longer than one cycle");
  a_fence_ack :
  assert property (@(posedge clk_i) disable iff (rst_i) fence_ack_o |-> fence_req_i)
  else $error("fence ack without request");

  // QUIET OUTPUTS IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> !fence_ack_o && !rsp_valid_o)
  else $error("fence ack or response valid while reset is high");

  // FENCE ON AN INSTRUCTION NOT YET RETIRED
  // The named instruction is followed from the issue queue through the
  // response queue and the response register until its retirement response
  // is transferred, and the ack may come in that cycle. Tracking ends there,
  // because the tag may be reused once the instruction has retired. The issue
  // queue shows an instruction one cycle after it is accepted, so the named
  // one is taken from the first two cycles of the request.
  logic fence_open;
  logic fence_second;
  logic named_track;
  logic named_owed;

  always_comb begin
    named_owed = 1'b0;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      if (IQ_CNT_W'(IQ_PTR_W'(i) - iq_head) < iq_count && iq_tag[i] == fence_tag_i)
        named_owed = 1'b1;
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_live[e] && rq_tag[e] == fence_tag_i) named_owed = 1'b1;
    end
    if (rsp_valid_o && rsp_kind_o == RSP_RETIRE && rsp_tag_o == fence_tag_i)
      named_owed = !rsp_ready_i;
    named_owed = named_owed && fence_has_tag_i;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fence_open   <= 1'b0;
      fence_second <= 1'b0;
      named_track  <= 1'b0;
    end else if (!fence_open) begin
      fence_open   <= fence_req_i && !fence_ack_o;
      fence_second <= fence_req_i && !fence_ack_o;
      named_track  <= named_owed;
    end else begin
      if (fence_ack_o) fence_open <= 1'b0;
      fence_second <= 1'b0;
      named_track  <= named_owed && (named_track || fence_second);
    end
  end

  a_fence_named_retired :
  assert property (@(posedge clk_i) disable iff (rst_i)
      fence_ack_o |-> !(named_owed && (!fence_open || fence_second || named_track)))
  else $error("fence ack before the retirement response of its named instruction");

  // FENCE ON A NAMED INSTRUCTION KILLED AS IT IS ACCEPTED
  // The killed instruction was the youngest held, so every instruction in the
  // issue queue or owing a retirement response in the second cycle of the
  // request is older. They are followed by tag until they retire or leave the
  // issue queue without dispatch. A trap response ends every one still owed.
  localparam int NUM_TAGS = 1 << TAG_W;

  logic                killed_first;  // named instruction accepted and killed in the first cycle
  logic                killed_track;
  logic [NUM_TAGS-1:0] older_queued;
  logic [NUM_TAGS-1:0] older_owed;
  logic [NUM_TAGS-1:0] iq_present;
  logic [NUM_TAGS-1:0] owed_now;
  logic [NUM_TAGS-1:0] retired_now;
  logic [NUM_TAGS-1:0] disp_bit;
  logic [NUM_TAGS-1:0] queued_base;
  logic [NUM_TAGS-1:0] owed_base;
  logic                killed_check;

  always_comb begin
    iq_present = '0;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      if (IQ_CNT_W'(IQ_PTR_W'(i) - iq_head) < iq_count) iq_present[iq_tag[i]] = 1'b1;
    end
    owed_now = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_live[e]) owed_now[rq_tag[e]] = 1'b1;
    end
    if (rsp_valid_o && rsp_kind_o == RSP_RETIRE) owed_now[rsp_tag_o] = 1'b1;
    retired_now = '0;
    if (rsp_valid_o && rsp_ready_i && rsp_kind_o == RSP_RETIRE)
      retired_now = (rsp_status_o == RET_DONE) ? NUM_TAGS'(1) << rsp_tag_o : '1;
    disp_bit = disp_fire ? NUM_TAGS'(1) << disp_tag : '0;
    queued_base = (killed_track ? older_queued : '1) & iq_present & ~retired_now;
    owed_base = (killed_track ? older_owed : owed_now) & ~retired_now;
    killed_check = killed_track || (fence_second && killed_first);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      killed_first <= 1'b0;
      killed_track <= 1'b0;
      older_queued <= '0;
      older_owed   <= '0;
    end else if (!fence_open) begin
      killed_first <= fence_req_i && fence_has_tag_i && accept_killed &&
          accept_killed_tag == fence_tag_i;
      killed_track <= 1'b0;
    end else begin
      killed_track <= killed_check && !fence_ack_o;
      older_queued <= queued_base & ~disp_bit;
      older_owed   <= owed_base | (queued_base & disp_bit);
    end
  end

  a_fence_killed_older :
  assert property (@(posedge clk_i) disable iff (rst_i)
      fence_ack_o && killed_check |-> queued_base == '0 && owed_base == '0)
  else $error("fence on a killed named instruction acknowledged before an older one retired");

  // FENCE ON A NAMED INSTRUCTION MADE DEAD BY A TRAP
  // A trap or stop sequence removes instructions from the issue queue and the
  // response queue without a response, and drops those accepted while it
  // lasts. The trapping instruction is older than all of them, so a fence
  // that names one inside the sequence waits for every retirement response
  // owed in its second cycle, the trap response included. The issue queue is
  // left out, because the sequence flushes it.
  logic [NUM_TAGS-1:0] held_last;
  logic [NUM_TAGS-1:0] dead_tags;
  logic                dead_first;
  logic                dead_track;
  logic [NUM_TAGS-1:0] dead_owed;
  logic [NUM_TAGS-1:0] dead_base;
  logic                dead_check;

  always_comb begin
    dead_base  = (dead_track ? dead_owed : owed_now) & ~retired_now;
    dead_check = dead_track || (fence_second && dead_first);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      held_last  <= '0;
      dead_tags  <= '0;
      dead_first <= 1'b0;
      dead_track <= 1'b0;
      dead_owed  <= '0;
    end else begin
      held_last <= (iq_present | owed_now) & ~retired_now;
      if (!trap_flush) begin
        dead_tags <= '0;
      end else begin
        dead_tags <= dead_tags | (held_last & ~(iq_present | owed_now));
        if (accept_killed) dead_tags[accept_killed_tag] <= 1'b1;
      end
      if (!fence_open) begin
        dead_first <= fence_req_i && fence_has_tag_i && trap_flush && dead_tags[fence_tag_i];
        dead_track <= 1'b0;
      end else begin
        dead_track <= dead_check && !fence_ack_o;
        dead_owed  <= dead_base;
      end
    end
  end

  a_fence_dead_older :
  assert property (@(posedge clk_i) disable iff (rst_i) fence_ack_o && dead_check |-> dead_base == '0)
  else $error("fence on a dead named instruction acknowledged before an older one retired");

  // REUSED TAGS
  // The core gives a tag again only once its holder has retired, and the
  // dispatch of the new holder marks the old one in the fence. Unmarked slots
  // therefore never share a tag, which the fence relies on when it looks for
  // the named slot.
  logic slot_tags_unique;

  always_comb begin
    slot_tags_unique = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = s + 1; t < SLOTS; t++) begin
        if (slot_valid[s] && slot_valid[t] && !slot_reused[s] && !slot_reused[t] &&
            slot_tag[s] == slot_tag[t])
          slot_tags_unique = 1'b0;
      end
    end
  end

  a_slot_tag_unique :
  assert property (@(posedge clk_i) disable iff (rst_i) slot_tags_unique)
  else $error("two unmarked slots hold one tag");

  // RESPONSE QUEUE
  a_rq_room :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_fire |-> rq_count < ($clog2(
      RQ_DEPTH + 1
  ))'(RQ_DEPTH))
  else $error("response queue overflow");

  // UNDO ACCOUNTING
  logic [3:0] used;
  logic [1:0] alloc_count;

  always_comb begin
    used = '0;
    for (int i = 0; i < UNDO_DEPTH; i++) used = used + 4'(undo_entry_valid[i]);
    alloc_count = 2'(undo_alloc[0]) + 2'(undo_alloc[1]);
  end

  // The free count may lag a release by a cycle but never runs ahead
  a_undo_sum :
  assert property (@(posedge clk_i) disable iff (rst_i)
      5'(undo_free_count) + 5'(undo_reserved) + 5'(used) <= 5'(UNDO_DEPTH))
  else
    $error("undo free count %0d + reserved %0d + used %0d", undo_free_count, undo_reserved, used);
  a_undo_alloc :
  assert property (@(posedge clk_i) disable iff (rst_i) 4'(alloc_count) <= undo_free_count)
  else $error("undo reservation beyond free count");
  a_undo_cap :
  assert property (@(posedge clk_i) disable iff (rst_i)
      4'(undo_cap_valid[0]) + 4'(undo_cap_valid[1]) <= undo_reserved)
  else $error("undo capture without reservation");
  // Committed writers may still log during a restore, squashed ones never
  a_undo_quiet :
  assert property (@(posedge clk_i) disable iff (rst_i)
      restoring |-> !(undo_cap_valid[0] && restore_mask[undo_cap_slot[0]]) &&
                    !(undo_cap_valid[1] && restore_mask[undo_cap_slot[1]]))
  else $error("undo capture of a squashed writer during restore");

  // STORE RELEASE
  // The release count of an uncommitted store never passes the elements known
  // to be translated. Two sources say so: the progress count, and the vstart
  // of a store completion with trap or stop, which names the first element not
  // translated. The progress count can stay behind that vstart when the elements
  // below it are inactive or when the faulting request is the first one.
  logic [SLOTS-1:0][VL_W-1:0] prog_max;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      prog_max <= '0;
    end else begin
      if (st_prog_valid && st_prog_count > prog_max[st_prog_slot])
        prog_max[st_prog_slot] <= st_prog_count;
      if (cpl_st_valid && cpl_st_end && VL_W'(cpl_st_vstart) > prog_max[cpl_st_slot])
        prog_max[cpl_st_slot] <= VL_W'(cpl_st_vstart);
      if (enter_valid) prog_max[enter_slot] <= '0;
    end
  end

  logic [VL_W-1:0] prog_now;

  assign prog_now = (st_prog_valid && st_prog_slot == rel_slot && st_prog_count > prog_max[rel_slot]) ?
                    st_prog_count : prog_max[rel_slot];

  a_release :
  assert property (@(posedge clk_i) disable iff (rst_i)
      rel_valid && !committed[rel_slot] |-> rel_count <= prog_now)
  else $error("store release %0d past translated count %0d", rel_count, prog_now);

  // REGISTERED COMMIT POINT
  // The registered oldest uncommitted slot equals the oldest slot that is
  // allocated, uncommitted and not dead in the current slot state.
  logic              uc_found;
  logic [SLOT_W-1:0] uc_oldest;

  always_comb begin
    uc_found  = 1'b0;
    uc_oldest = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = head_ptr[SLOT_W-1:0] + SLOT_W'(k);
      if (slot_valid[s] && !committed[s] && !slot_dead[s]) begin
        uc_found  = 1'b1;
        uc_oldest = s;
      end
    end
  end

  a_uc_slot :
  assert property (@(posedge clk_i) disable iff (rst_i)
      {uc_valid, uc_slot} == {uc_found, uc_oldest})
  else $error("commit point %0d/%0d, slot state gives %0d/%0d", uc_valid, uc_slot, uc_found,
              uc_oldest);

  // COMMIT POINT AGE
  // The scan keeps the age of the commit point in a register beside its
  // queue index, and finds from the age alone whether the entry is live.
  a_uc_age :
  assert property (@(posedge clk_i) disable iff (rst_i)
      order_index[uc_age] == uc_index && uc_live == rq_live[uc_index])
  else $error("commit point %0d at age %0d, live %0d", uc_index, uc_age, uc_live);

  // REGISTERED SQUASHED IDS
  // The ids taken at the event are those of the squash cycle: behind the
  // trapping id up to the next id to dispatch, and for a window trap the
  // slots of the squash mask too.
  logic [MIDS-1:0] mids_now;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      logic [MID_W-1:0] age;
      logic [MID_W-1:0] trap_age;
      logic             queued;
      logic             entered;
      age      = MID_W'(m) - tail_ptr;
      trap_age = trap_mid - tail_ptr;
      queued   = age < MID_W'(alloc_mid - tail_ptr);
      entered  = MID_W'(MID_W'(m) - head_ptr) < MID_W'(tail_ptr - head_ptr);
      if (trap_queued) mids_now[m] = queued && (age > trap_age || (age == trap_age && !trap_keep));
      else mids_now[m] = queued || (entered && squash_mask[m%SLOTS]);
    end
  end

  a_squash_mids :
  assert property (@(posedge clk_i) disable iff (rst_i)
      squash_valid |-> squash_mids == mids_now)
  else $error("squashed ids %h, squash cycle gives %h", squash_mids, mids_now);

  // The hold of window entry sees the queued event without the slot state
  a_event_in_queue :
  assert property (@(posedge clk_i) disable iff (rst_i)
      event_in_queue == (event_now && event_queued))
  else $error("queued event %0d, event %0d queued %0d", event_in_queue, event_now, event_queued);

  a_squash_sent :
  assert property (@(posedge clk_i) disable iff (rst_i) squash_valid == squash_now)
  else $error("squash broadcast %0d, trap sequence %0d", squash_valid, squash_now);

  // Only committed instructions older than the trap take slots while it is taken
  a_enter_in_trap :
  assert property (@(posedge clk_i) disable iff (rst_i)
      enter_valid && trap_flush |-> mid_done[enter_mid] && !(trap_queued && enter_mid == trap_mid))
  else $error("memory id %0d entered uncommitted or as the trapping access during a trap", enter_mid);

  // PROGRAM ORDER AND ONE RESPONSE PER TAG
  // Retirement responses follow dispatch order. A trap or interrupt removes
  // every younger tag, which must not answer afterwards.
  logic [TAG_W-1:0] order_q    [$];
  logic [     31:0] early_owed;
  logic [     31:0] early_sent;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      order_q.delete();
      early_owed <= '0;
      early_sent <= '0;
    end else begin
      if (rsp_valid_o && rsp_ready_i) begin
        if (rsp_kind_o == RSP_RETIRE) begin
          if (order_q.size() == 0 || order_q[0] != rsp_tag_o) begin
            $error("retirement of tag %0d out of program order", rsp_tag_o);
          end else begin
            void'(order_q.pop_front());
            if (early_owed[rsp_tag_o] && !early_sent[rsp_tag_o])
              $error("tag %0d retired before its early result", rsp_tag_o);
            early_owed[rsp_tag_o] <= 1'b0;
            early_sent[rsp_tag_o] <= 1'b0;
            if (rsp_status_o != RET_DONE) begin
              foreach (order_q[i]) begin
                early_owed[order_q[i]] <= 1'b0;
                early_sent[order_q[i]] <= 1'b0;
              end
              order_q.delete();
            end
          end
        end else if (rsp_kind_o == RSP_EARLY) begin
          if (!early_owed[rsp_tag_o] || early_sent[rsp_tag_o])
            $error("early result for tag %0d not owed", rsp_tag_o);
          early_sent[rsp_tag_o] <= 1'b1;
        end
      end
      if (disp_fire) begin
        foreach (order_q[i]) begin
          if (order_q[i] == disp_tag) $error("tag %0d dispatched while outstanding", disp_tag);
        end
        order_q.push_back(disp_tag);
        if (disp_vset) early_owed[disp_tag] <= 1'b1;
      end
    end
  end

  // NO SCALAR RESULT COMMITS OUTSIDE THE WINDOW
  // A queued instruction may commit unless it returns a scalar, which needs
  // its window slot to read its sources first.
  logic queued_commit_ok;

  always_comb begin
    queued_commit_ok = 1'b1;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      if (commit_now[k] && rq_slotted[order_index[k]] &&
          MID_W'(rq_mid[order_index[k]] - head_ptr) >= MID_W'(tail_ptr - head_ptr) &&
          rq_scalar_ret[order_index[k]]) begin
        queued_commit_ok = 1'b0;
      end
    end
  end

  a_queued_commit :
  assert property (@(posedge clk_i) disable iff (rst_i) queued_commit_ok)
  else $error("a queued scalar-returning instruction committed without a window slot");

  // PROGRESS
  // Once the oldest uncommitted slot can commit or trap (completed, or its
  // memory work is done, or it never waits), it commits, or the squash of
  // its trap or stop comes, within PROGRESS_BOUND cycles. Slots that a squash
  // removed, and the trapping slot, no longer count.
  localparam int PROGRESS_BOUND = 8;

  logic [ SLOTS-1:0] pg_entered;
  logic [ SLOTS-1:0] pg_waits;
  logic [ SLOTS-1:0] pg_ready;
  logic [ SLOTS-1:0] pg_gone;
  logic              pg_found;
  logic [SLOT_W-1:0] pg_slot;
  logic [       5:0] pg_cycles;
  logic [SLOT_W-1:0] pg_cycles_slot;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pg_entered <= '0;
      pg_gone    <= '0;
    end else begin
      for (int u = 0; u < NUM_FU; u++) begin
        if (cpl_valid[u]) pg_ready[cpl_slot[u]] <= 1'b1;
      end
      if (ld_done_valid) pg_ready[ld_done_slot] <= 1'b1;
      if (st_prog_valid && st_prog_done) pg_ready[st_prog_slot] <= 1'b1;
      // A slot that traps ahead of its completion is not squashed, but it
      // commits with its response.
      if (squash_valid) begin
        pg_gone <= pg_gone | squash_mask | (trap_queued ? '0 : SLOTS'(1) << squash_slot);
      end
      if (enter_valid) begin
        pg_entered[enter_slot] <= 1'b1;
        pg_waits[enter_slot]   <= enter_waits && !enter_illegal;
        pg_ready[enter_slot]   <= 1'b0;
        pg_gone[enter_slot]    <= 1'b0;
      end
    end
  end

  always_comb begin
    pg_found = 1'b0;
    pg_slot  = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = head_ptr[SLOT_W-1:0] + SLOT_W'(k);
      if (pg_entered[s] && MID_W'(k) < MID_W'(tail_ptr - head_ptr) && !committed[s] &&
          !pg_gone[s]) begin
        pg_found = 1'b1;
        pg_slot  = s;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pg_cycles <= '0;
    end else if (pg_found && (!pg_waits[pg_slot] || pg_ready[pg_slot]) &&
                 (pg_cycles == '0 || pg_cycles_slot == pg_slot)) begin
      pg_cycles      <= pg_cycles + 1'b1;
      pg_cycles_slot <= pg_slot;
    end else begin
      pg_cycles <= '0;
    end
  end

  a_progress :
  assert property (@(posedge clk_i) disable iff (rst_i) pg_cycles < 6'(PROGRESS_BOUND))
  else $error("oldest uncommitted slot ready but neither committed nor trapped");

  // Dispatch holds behind a fault-only-first load, so its trim record is
  // free whenever another load is trimmed in the queue.
  a_qtrim_single :
  assert property (@(posedge clk_i) disable iff (rst_i) qtrim_now |-> !qtrim_valid)
  else $error("second fault-only-first trim in the dispatch queue before the first retired");

  // The registered ages follow the head pointer
  logic head_age_ok;

  always_comb begin
    head_age_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (head_age[s] != slot_age(SLOT_W'(s), head_ptr[SLOT_W-1:0])) head_age_ok = 1'b0;
      for (int t = 0; t < SLOTS; t++) begin
        if (older[s][t] != (head_age[t] < head_age[s])) head_age_ok = 1'b0;
      end
    end
  end

  a_head_age :
  assert property (@(posedge clk_i) disable iff (rst_i) head_age_ok)
  else $error("slot age differs from the head pointer");

  // LOADS ANSWERED AHEAD OF THEIR COMPLETION
  // A load that traps before it completes, in the dispatch queue or in its
  // slot, later writes its elements behind the response. Its completion must
  // end those writes where the response put vstart.
  logic [ MIDS-1:0]            late_trap;
  logic [ MIDS-1:0][ VL_W-1:0] late_vstart;
  logic [SLOTS-1:0][MID_W-1:0] slot_mids;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) slot_mids[s] = slot_mid(SLOT_W'(s), head_ptr);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      late_trap <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (release_now[s] && slot_late[s]) late_trap[slot_mids[s]] <= 1'b0;
      end
      if (trap_sent && trap_late && trap_is_trap) late_trap[trap_mid] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trap_sent) late_vstart[trap_mid] <= trap_vstart;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_late_end
    late_load_end :
    assert property (@(posedge clk_i) disable iff (rst_i)
        release_now[s] && slot_late[s] && slot_load[s] && late_trap[slot_mids[s]] |->
        slot_trap[s] && slot_vstart[s] == late_vstart[slot_mids[s]]);
  end

endmodule

bind pv_commit pv_commit_chk u_commit_chk (
    .commit_now(commit_now),
    .order_index(order_index),
    .uc_index(event_index),
    .uc_age(u_scan.uc_age),
    .uc_live(uc_live),
    .rq_slotted(rq_slotted),
    .rq_store(rq_store),
    .rq_scalar_ret(rq_scalar_ret),
    .rq_mid(rq_mid),
    .head_ptr(head_ptr),
    .head_age(head_age),
    .older(older),
    .tail_ptr(ctl.tail_ptr),
    .enter_waits(enter.uop.is_load || enter.uop.is_store || enter.uop.scalar_ret),
    .enter_illegal(enter.uop.illegal),
    .cpl_valid(cpl_valid),
    .cpl_slot({
      cpl_st.cpl.slot,
      cpl_ld.cpl.slot,
      cpl_perm.cpl.slot,
      cpl_fpu.cpl.slot,
      cpl_mul.cpl.slot,
      cpl_alu.cpl.slot
    }),
    .ld_done_valid(mctl.ld_done_valid),
    .ld_done_slot(mctl.ld_done_slot),
    .st_prog_done(mctl.st_prog_done),
    .squash_mask(ctl.squash_mask),
    .squash_slot(ctl.squash_slot),
    .slot_valid(slot_valid),
    .slot_tag(slot_tag),
    .slot_reused(u_fence.slot_reused),
    .slot_dead(slot_dead),
    .uc_valid(uc_valid),
    .uc_slot(uc_slot),
    .squash_mids(ctl.squash_mids),
    .trap_queued(trap_queued),
    .trap_keep(trap_keep),
    .trap_mid(trap_mid),
    .alloc_mid(disp.alloc_mid),
    .enter_mid(enter.mid),
    .mid_done(mid_q_committed | mid_q_trimmed),
    .event_now(event_now),
    .event_queued(event_queued),
    .event_in_queue(event_in_queue),
    .squash_now(squash_now),
    .qtrim_now(qtrim_now),
    .qtrim_valid(qtrim_valid),
    .trap_sent(trap_load),
    .trap_late(trap_queued ? trap_keep : trap_cut),
    .trap_is_trap(trap_status == RET_TRAP),
    .trap_vstart(trap_vstart_final),
    .release_now(release_now),
    .slot_late(slot_late),
    .slot_load(slot_load),
    .slot_trap(slot_trap),
    .slot_vstart(slot_vstart),
    .clk_i(clk_i),
    .rst_i(rst_i),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_kind_o(rsp_kind_o),
    .rsp_tag_o(rsp_tag_o),
    .rsp_status_o(rsp_status_o),
    .rsp_scalar_o(rsp_scalar_o),
    .rsp_vl_o(rsp_vl_o),
    .rsp_cause_o(rsp_cause_o),
    .rsp_tval_o(rsp_tval_o),
    .rsp_vstart_o(rsp_vstart_o),
    .rsp_fflags_o(rsp_fflags_o),
    .disp_fire(disp_fire),
    .disp_vset(disp_vset),
    .disp_tag(disp.uop.tag),
    .enter_valid(enter.valid),
    .enter_slot(enter.uop.slot),
    .committed(ctl.committed),
    .squash_valid(ctl.squash_valid),
    .st_prog_valid(mctl.st_prog_valid),
    .st_prog_slot(mctl.st_prog_slot),
    .st_prog_count(mctl.st_prog_count),
    .rel_valid(mctl.rel_valid),
    .rel_slot(mctl.rel_slot),
    .rel_count(mctl.rel_count),
    .cpl_st_valid(cpl_st.valid),
    .cpl_st_slot(cpl_st.cpl.slot),
    .cpl_st_end(cpl_st.cpl.trap || cpl_st.cpl.stopped),
    .cpl_st_vstart(cpl_st.cpl.vstart),
    .undo_alloc(undo.alloc),
    .undo_cap_valid(undo.cap_valid),
    .undo_cap_slot(undo.cap_slot),
    .restore_mask(restore_mask),
    .undo_free_count(undo.free_count),
    .undo_reserved(u_undo.reserved),
    .undo_entry_valid(u_undo.entry_valid),
    .restoring(state == ST_RESTORE),
    .rq_count(rq_count),
    .fence_req_i(fence_req_i),
    .fence_has_tag_i(fence_has_tag_i),
    .fence_tag_i(fence_tag_i),
    .fence_ack_o(fence_ack_o),
    .iq_tag(ictl.queue_tag),
    .iq_head(ictl.queue_head),
    .iq_count(ictl.queue_count),
    .accept_killed(ictl.accept_killed),
    .accept_killed_tag(ictl.accept_killed_tag),
    .trap_flush(ictl.flush),
    .rq_live(entry_live),
    .rq_tag(rq_tag)
);
