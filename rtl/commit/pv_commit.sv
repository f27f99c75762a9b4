// In-order commit, trap and interrupt sequencing, and the response port.
module pv_commit
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // RESPONSE
    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output logic [      1:0] rsp_kind_o,
    output logic [TAG_W-1:0] rsp_tag_o,
    output logic [      1:0] rsp_status_o,
    output logic [ XLEN-1:0] rsp_scalar_o,
    output logic [     15:0] rsp_vl_o,
    output logic [      5:0] rsp_cause_o,
    output logic [ XLEN-1:0] rsp_tval_o,
    output logic [     15:0] rsp_vstart_o,
    output logic [      4:0] rsp_fflags_o,
    output logic             flags_pending_o,

    // INTERRUPTS AND FENCE
    input  logic             irq_req_i,
    input  logic             fence_req_i,
    input  logic             fence_has_tag_i,
    input  logic [TAG_W-1:0] fence_tag_i,
    output logic             fence_ack_o,

    // END OF A TRAPPED OR INTERRUPTED ACCESS
    output logic             trim_end_valid_o,
    output logic [TAG_W-1:0] trim_end_tag_o,

    pv_dispatch_if.mon     disp,
    pv_enter_if.mon        enter,
    pv_ctl_if.commit       ctl,
    pv_issue_ctl_if.commit ictl,
    pv_cpl_if.sink         cpl_alu,
    pv_cpl_if.sink         cpl_mul,
    pv_cpl_if.sink         cpl_fpu,
    pv_cpl_if.sink         cpl_perm,
    pv_cpl_if.sink         cpl_ld,
    pv_cpl_if.sink         cpl_st,
    pv_undo_if.commit      undo,
    pv_memctl_if.commit    mctl,
    pv_csr_if.slave        csr
);

  localparam int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS;  // most instructions the core can have outstanding
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int NUM_CPL = 6;
  localparam int DQ_CNT_W = $clog2(DQ_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_RUN,
    ST_SQUASH,
    ST_WAIT,
    ST_RESTORE,
    ST_RESPOND,
    ST_DRAIN
  } trap_state_e;

  // WINDOW SLOT STATE
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_committed;
  logic [SLOTS-1:0] slot_completed;
  logic [SLOTS-1:0] slot_responded;
  logic [SLOTS-1:0] slot_dead;  // trapped and answered
  logic [SLOTS-1:0] slot_prog_done;  // store fully translated
  logic [SLOTS-1:0] slot_ld_done;  // load fully translated and every beat returned
  logic [SLOTS-1:0] slot_load;
  logic [SLOTS-1:0] slot_store;
  logic [SLOTS-1:0] slot_scalar_ret;
  logic [SLOTS-1:0] slot_fp;
  logic [SLOTS-1:0] slot_illegal;
  logic [SLOTS-1:0] slot_trap;
  logic [SLOTS-1:0] slot_stopped;
  logic [SLOTS-1:0] slot_trim;
  logic [SLOTS-1:0] slot_late;  // answered before its slot, released at completion
  logic [SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic [SLOTS-1:0][VL_W-1:0] slot_prog_count;  // elements translated, stores only
  logic [SLOTS-1:0][RQ_W-1:0] slot_rq_index;
  logic [SLOTS-1:0][31:0] slot_insn;
  logic [SLOTS-1:0][5:0] slot_cause;
  logic [SLOTS-1:0][XLEN-1:0] slot_tval;
  logic [SLOTS-1:0][VL_W-1:0] slot_vstart;
  logic [SLOTS-1:0][XLEN-1:0] slot_scalar;
  logic [SLOT_W:0] head_ptr;
  logic [SLOTS-1:0][SLOT_W-1:0] head_age;
  logic [SLOTS-1:0][SLOTS-1:0] older;

  // RESPONSE QUEUE
  // Every dispatched instruction, slotted or not, in program order until its
  // retirement response leaves.
  logic [RQ_W-1:0] rq_head;
  logic [RQ_W-1:0] rq_tail;
  logic [RQ_CNT_W-1:0] rq_count;
  logic [RQ_DEPTH-1:0] rq_committed;
  logic [RQ_DEPTH-1:0] rq_early;  // early result still to send
  logic [RQ_DEPTH-1:0] rq_slotted;
  logic [RQ_DEPTH-1:0] rq_vset;
  logic [RQ_DEPTH-1:0] rq_csr;
  logic [RQ_DEPTH-1:0] rq_irq;
  logic [RQ_DEPTH-1:0] rq_load;
  logic [RQ_DEPTH-1:0] rq_store;
  logic [RQ_DEPTH-1:0] rq_scalar_ret;
  logic [RQ_DEPTH-1:0] rq_illegal;
  logic [RQ_DEPTH-1:0][31:0] rq_insn;
  logic [RQ_DEPTH-1:0] rq_windowed;  // holds its window slot
  logic [RQ_DEPTH-1:0][MID_W-1:0] rq_mid;
  logic [RQ_DEPTH-1:0][SLOT_W-1:0] rq_slot;
  logic [RQ_DEPTH-1:0][TAG_W-1:0] rq_tag;
  logic [RQ_DEPTH-1:0][XLEN-1:0] rq_result;
  logic [RQ_DEPTH-1:0][VL_W-1:0] rq_vl;
  vtype_t [RQ_DEPTH-1:0] rq_vtype;
  logic [RQ_DEPTH-1:0][ELEM_W-1:0] rq_vstart;

  // QUEUED INSTRUCTIONS
  logic [MIDS-1:0] mid_entered;
  logic [MIDS-1:0] mid_q_committed;
  logic [MIDS-1:0] mid_q_responded;
  logic [MIDS-1:0] mid_q_trimmed;  // trapped in the queue with elements still to write
  logic [MIDS-1:0] mid_fp;

  // ARCHITECTURAL STATE
  logic [VL_W-1:0] arch_vl;
  logic [ELEM_W-1:0] arch_vstart;

  // TRAP FLOW
  trap_state_e state;
  logic [1:0] wait_count;
  logic irq_hold;  // an interrupt stop entry is on its way to the commit point
  logic trap_slotted;
  logic [SLOT_W-1:0] trap_slot;
  logic [RQ_W-1:0] trap_index;
  ret_status_e trap_status;
  logic [5:0] trap_cause;
  logic [XLEN-1:0] trap_tval;
  logic [VL_W-1:0] trap_vstart;
  logic trap_keep_vstart;  // illegal instruction leaves vstart alone
  logic trap_cut;  // in its slot, keeps the slot to write its earlier elements
  logic [SLOTS-1:0] restore_mask;

  // RESTORE OF THE DISPATCH STATE
  logic restore_pulse;
  vtype_t restore_vtype;
  logic [VL_W-1:0] restore_vl;
  logic [ELEM_W-1:0] restore_vstart;

  // DISPATCH
  logic disp_fire;
  logic disp_vset;
  logic disp_irq;
  logic disp_csr;

  assign disp_fire = disp.valid && disp.ready;
  assign disp_irq  = disp.uop.no_slot && disp.uop.irq_stop;
  assign disp_vset = disp.uop.no_slot && !disp.uop.irq_stop && disp.uop.insn[6:0] == OPC_OP_V;
  assign disp_csr  = disp.uop.no_slot && !disp.uop.irq_stop && !disp_vset;

  // COMPLETIONS
  logic [NUM_CPL-1:0] cpl_valid;
  cpl_t [NUM_CPL-1:0] cpl_data;

  assign cpl_valid = {
    cpl_st.valid, cpl_ld.valid, cpl_perm.valid, cpl_fpu.valid, cpl_mul.valid, cpl_alu.valid
  };
  assign cpl_data = {cpl_st.cpl, cpl_ld.cpl, cpl_perm.cpl, cpl_fpu.cpl, cpl_mul.cpl, cpl_alu.cpl};

  // COMMIT SCAN AND EVENT SELECTION
  logic        [RQ_DEPTH-1:0][RQ_W-1:0] order_index;  // queue entry at each age
  logic        [RQ_DEPTH-1:0]           order_live;
  logic        [RQ_DEPTH-1:0]           entry_live;
  logic        [RQ_DEPTH-1:0][RQ_W-1:0] entry_age;
  logic        [RQ_DEPTH-1:0]           commit_now;  // by age
  logic        [RQ_DEPTH-1:0]           commit_open;  // by age, if the queued access is not done
  logic        [RQ_DEPTH-1:0]           commit_done;  // by age, if it is
  logic                                 rq_pop;
  logic                                 uc_live;
  logic                                 uc_valid;
  logic        [  SLOT_W-1:0]           uc_slot;
  logic                                 event_now;
  logic                                 event_in_queue;
  logic                                 end_full;
  ret_status_e                          event_status;
  logic        [         5:0]           event_cause;
  logic        [    XLEN-1:0]           event_tval;
  logic        [    VL_W-1:0]           event_vstart;
  logic                                 event_keep_vstart;
  logic                                 event_slotted;
  logic                                 event_queued;
  logic                                 event_drop;
  logic                                 event_cut;
  logic        [  SLOT_W-1:0]           event_slot;
  logic        [    RQ_W-1:0]           event_index;

  always_comb begin
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_slot[e] = rq_mid[e][SLOT_W-1:0];
      rq_windowed[e] = rq_slotted[e] && mid_entered[rq_mid[e]];
    end
  end

  // ACCESS AT THE COMMIT POINT
  logic q_ready;
  logic q_done;

  assign mid_entered = mid_window(head_ptr, ctl.tail_ptr);
  assign mctl.q_mid  = rq_mid[event_index];
  // A fault-only-first load whose first read error is known ends there, and
  // the beats still open behind it are dropped when it holds its slot.
  assign q_ready     = mctl.q_end &&
      (mctl.q_err || (!mctl.rd_open[mctl.q_mid] && !mctl.rd_fail[mctl.q_mid]));
  assign q_done      = q_ready && (mctl.q_clean || mctl.q_trim);

  pv_commit_scan #(
      .RQ_DEPTH(RQ_DEPTH)
  ) u_scan (
      .clk_i              (clk_i),
      .rst_i              (rst_i),
      .run_i              (state == ST_RUN),
      .rq_head_i          (rq_head),
      .rq_count_i         (rq_count),
      .rq_pop_i           (rq_pop),
      .rq_committed_i     (rq_committed),
      .rq_slotted_i       (rq_slotted),
      .rq_irq_i           (rq_irq),
      .rq_mid_i           (rq_mid),
      .rq_slot_i          (rq_slot),
      .rq_vstart_i        (rq_vstart),
      .rq_load_i          (rq_load),
      .rq_store_i         (rq_store),
      .rq_scalar_ret_i    (rq_scalar_ret),
      .rq_illegal_i       (rq_illegal),
      .rq_insn_i          (rq_insn),
      .irq_i              (irq_req_i),
      .q_started_i        (mctl.q_started),
      .q_done_i           (q_done),
      .q_trap_i           ((q_ready || mctl.q_err) && mctl.q_fault),
      .q_stop_i           (q_ready && mctl.q_stop),
      .q_cause_i          (mctl.q_cause),
      .q_tval_i           (mctl.q_tval),
      .q_vstart_i         (mctl.q_vstart),
      .end_full_i         (end_full),
      .head_ptr_i         (head_ptr),
      .tail_ptr_i         (ctl.tail_ptr),
      .slot_completed_i   (slot_completed),
      .slot_prog_done_i   (slot_prog_done),
      .slot_ld_done_i     (slot_ld_done),
      .slot_load_i        (slot_load),
      .slot_store_i       (slot_store),
      .slot_scalar_ret_i  (slot_scalar_ret),
      .slot_illegal_i     (slot_illegal),
      .slot_trap_i        (slot_trap),
      .slot_stopped_i     (slot_stopped),
      .slot_insn_i        (slot_insn),
      .slot_cause_i       (slot_cause),
      .slot_tval_i        (slot_tval),
      .slot_vstart_i      (slot_vstart),
      .st_prog_valid_i    (mctl.st_prog_valid),
      .st_prog_done_i     (mctl.st_prog_done),
      .st_prog_slot_i     (mctl.st_prog_slot),
      .ld_done_valid_i    (mctl.ld_done_valid),
      .ld_done_slot_i     (mctl.ld_done_slot),
      .order_index_o      (order_index),
      .order_live_o       (order_live),
      .entry_live_o       (entry_live),
      .entry_age_o        (entry_age),
      .commit_now_o       (commit_now),
      .commit_open_o      (commit_open),
      .commit_done_o      (commit_done),
      .uc_live_o          (uc_live),
      .event_now_o        (event_now),
      .event_in_queue_o   (event_in_queue),
      .event_status_o     (event_status),
      .event_cause_o      (event_cause),
      .event_tval_o       (event_tval),
      .event_vstart_o     (event_vstart),
      .event_keep_vstart_o(event_keep_vstart),
      .event_slotted_o    (event_slotted),
      .event_queued_o     (event_queued),
      .event_drop_o       (event_drop),
      .event_cut_o        (event_cut),
      .event_slot_o       (event_slot),
      .event_index_o      (event_index)
  );

  // SQUASH
  logic             squash_now;
  logic             squash_sent;  // the same pulse from a register of its own
  logic [SLOTS-1:0] squash_mask;

  assign squash_now = (state == ST_SQUASH) && trap_slotted;
  assign squash_mask = slot_valid & ~slot_committed & ~slot_dead &
      ~(trap_cut ? SLOTS'(1) << trap_slot : '0);

  // The broadcast gates the read requests of every unit, so it leaves a
  // register with no fanout inside the commit unit.
  always_ff @(posedge clk_i) begin
    if (rst_i) squash_sent <= 1'b0;
    else squash_sent <= event_now && event_slotted;
  end

  // A trap in the dispatch queue finds every slot committed, so it removes
  // only the queued instructions behind it. A trimmed load keeps its entry.
  // Ids past the dispatch-queue tail are never named. One released in this
  // cycle can still own read beats, buffer space or store bursts, and the
  // load buffer would fall back to its first beat.
  logic [MIDS-1:0] squash_mids;
  logic [MIDS-1:0] squash_mids_next;
  logic [MIDS-1:0] mid_queued;  // dispatched, no slot yet
  logic [MID_W-1:0] trap_mid;
  logic [MID_W-1:0] event_mid;
  logic [MID_W-1:0] event_age;  // id at the commit point from the window tail
  logic event_keep;
  logic event_may_cut;  // an event at the commit point would keep its slot
  logic trap_queued;
  logic trap_keep;

  assign event_mid  = rq_mid[event_index];
  assign event_age  = event_mid - ctl.tail_ptr;
  assign event_keep = event_queued && !event_drop;

  // Worked out from the slot state alone, so that the event does not reach
  // the id register. A slot that has not completed traps only from the queue
  // status, and then keeps running.
  always_comb begin
    logic [SLOT_W-1:0] s;
    s = rq_slot[event_index];
    event_may_cut = rq_windowed[event_index] && (slot_load[s] || slot_store[s]) &&
        !slot_completed[s];
  end

  // The ids are worked out at the commit point while the trap sequence is
  // idle and frozen when the event is taken, so the squash sends them from a
  // register. An id dispatched in the event cycle is younger than the trap
  // and is always removed. An instruction that enters its slot in that cycle
  // is counted here as queued, and is removed either way.
  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      logic [MID_W-1:0] age;
      age = MID_W'(m) - ctl.tail_ptr;
      mid_queued[m] = age < MID_W'(disp.alloc_mid - ctl.tail_ptr);
      if (event_queued) begin
        squash_mids_next[m] = mid_queued[m] &&
            (age > event_age || (age == event_age && !event_keep));
      end else begin
        squash_mids_next[m] = mid_queued[m] || (mid_entered[m] && squash_mask[m%SLOTS] &&
            !(event_may_cut && MID_W'(m) == event_mid));
      end
    end
    if (disp_fire && !disp.uop.no_slot) squash_mids_next[disp.alloc_mid] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (state == ST_RUN) squash_mids <= squash_mids_next;
  end

  // FAULT-ONLY-FIRST TRIM IN THE DISPATCH QUEUE
  // A fault-only-first load trimmed in the queue commits there and retires
  // with the trimmed vl from this record. Dispatch holds behind the load until
  // that retirement, so one record is enough.
  logic                          qtrim_valid;
  logic [    RQ_W-1:0]           qtrim_index;
  logic [    VL_W-1:0]           qtrim_vl;
  logic                          qtrim_now;
  logic                          qtrim_head;
  logic [RQ_DEPTH-1:0]           rsp_vset;
  logic [RQ_DEPTH-1:0][VL_W-1:0] rsp_vl;

  assign qtrim_now = (state == ST_RUN) && uc_live && rq_load[event_index] &&
      rq_slotted[event_index] && !rq_windowed[event_index] && !rq_illegal[event_index] &&
      q_ready && mctl.q_trim;
  assign qtrim_head = qtrim_valid && rq_head == qtrim_index;

  always_ff @(posedge clk_i) begin
    if (qtrim_now) begin
      qtrim_index <= event_index;
      qtrim_vl    <= mctl.q_vstart;
    end
  end

  // The response takes the trimmed vl like the new vl of a vsetvl
  always_comb begin
    rsp_vset = rq_vset;
    rsp_vl   = rq_vl;
    if (qtrim_valid) begin
      rsp_vset[qtrim_index] = 1'b1;
      rsp_vl[qtrim_index]   = qtrim_vl;
    end
  end

  // RESPONSES
  logic              retire_load;
  logic              trap_load;
  logic              early_load;
  logic [  RQ_W-1:0] early_index;
  logic [  RQ_W-1:0] head_index;
  logic [SLOT_W-1:0] head_slot;
  logic              retire_trim;
  logic [ELEM_W-1:0] retire_vstart;
  logic [VL_W-1:0] trap_vstart_final;
  logic              flags_full;
  logic              flags_push;
  logic [ TAG_W-1:0] flags_push_tag;
  logic [       4:0] flags_push_value;
  logic              trap_marks;  // the trap response owes an end event
  logic              end_access;  // the trap or stop ends a load or store
  logic              end_store;
  logic              end_late;  // trapped in the queue, writes when it has its slot
  logic              late_done;
  logic [ TAG_W-1:0] end_tag;

  assign trap_vstart_final = trap_keep_vstart ? VL_W'(arch_vstart) : trap_vstart;

  // Only a response that owes an end event waits for room
  assign trap_marks = trap_queued ? trap_keep :
      trap_slotted && (slot_load[trap_slot] || slot_store[trap_slot]);

  pv_commit_rsp #(
      .RQ_DEPTH(RQ_DEPTH)
  ) u_rsp (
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
      .flags_pending_o(flags_pending_o),
      .early_enable_i(state != ST_SQUASH),
      .respond_i((state == ST_RESPOND) && !(end_full && trap_marks)),
      .trap_index_i(trap_index),
      .trap_status_i(trap_status),
      .trap_cause_i(trap_cause),
      .trap_tval_i(trap_tval),
      .trap_vstart_i(trap_vstart_final),
      .rq_head_i(rq_head),
      .order_index_i(order_index),
      .order_live_i(order_live),
      .rq_early_i(rq_early),
      .rq_committed_i(rq_committed),
      .rq_slotted_i(rq_windowed),
      .rq_vset_i(rsp_vset),
      .rq_csr_i(rq_csr),
      .rq_slot_i(rq_slot),
      .rq_tag_i(rq_tag),
      .rq_result_i(rq_result),
      .rq_vl_i(rsp_vl),
      .slot_trim_i(slot_trim),
      .slot_scalar_ret_i(slot_scalar_ret),
      .slot_vstart_i(slot_vstart),
      .slot_scalar_i(slot_scalar),
      .fp_committed_i    ((|(slot_valid & slot_committed & slot_fp)) ||
                          (|(mid_q_committed & mid_fp & ~mid_entered))),
      .arch_vl_i(arch_vl),
      .arch_vstart_i(arch_vstart),
      .flags_push_i(flags_push),
      .flags_push_tag_i(flags_push_tag),
      .flags_push_value_i(flags_push_value),
      .flags_full_o(flags_full),
      .retire_load_o(retire_load),
      .trap_load_o(trap_load),
      .early_load_o(early_load),
      .early_index_o(early_index),
      .head_index_o(head_index),
      .head_slot_o(head_slot),
      .retire_trim_o(retire_trim),
      .retire_vstart_o(retire_vstart)
  );

  // The record is left when the load retires
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      qtrim_valid <= 1'b0;
    end else if (qtrim_now) begin
      qtrim_valid <= 1'b1;
    end else if (retire_load && qtrim_head) begin
      qtrim_valid <= 1'b0;
    end
  end

  // SLOT STATE AND RELEASE
  logic [SLOTS-1:0] release_now;  // by slot
  logic             vxsat_set;

  pv_commit_slot #(
      .RQ_DEPTH(RQ_DEPTH),
      .NUM_CPL (NUM_CPL)
  ) u_slot (
      .clk_i             (clk_i),
      .rst_i             (rst_i),
      .disp_fire_i       (disp_fire && !disp.uop.no_slot),
      .disp_fp_i         (disp.uop.is_fp && !disp.uop.illegal),
      .disp_mid_i        (disp.alloc_mid),
      .rq_tail_i         (rq_tail),
      .enter             (enter),
      .mid_entered_i     (mid_entered),
      .cpl_valid_i       (cpl_valid),
      .cpl_data_i        (cpl_data),
      .st_prog_valid_i   (mctl.st_prog_valid),
      .st_prog_done_i    (mctl.st_prog_done),
      .st_prog_slot_i    (mctl.st_prog_slot),
      .st_prog_count_i   (mctl.st_prog_count),
      .ld_done_valid_i   (mctl.ld_done_valid),
      .ld_done_slot_i    (mctl.ld_done_slot),
      .commit_open_i     (commit_open),
      .commit_done_i     (commit_done),
      .q_done_i          (q_done),
      .order_index_i     (order_index),
      .rq_slotted_i      (rq_slotted),
      .rq_windowed_i     (rq_windowed),
      .rq_mid_i          (rq_mid),
      .retire_i          (retire_load),
      .head_index_i      (head_index),
      .head_slot_i       (head_slot),
      .trap_sent_i       (trap_load),
      .trap_slotted_i    (trap_slotted),
      .trap_queued_i     (trap_queued),
      .trap_keep_i       (trap_keep),
      .trap_cut_i        (trap_cut),
      .trap_slot_i       (trap_slot),
      .trap_mid_i        (trap_mid),
      .squash_now_i      (squash_now),
      .squash_mask_i     (squash_mask),
      .squash_mids_i     (squash_mids),
      .flags_full_i      (flags_full),
      .late_hold_i       (state == ST_DRAIN),
      .release_now_o     (release_now),
      .flags_push_o      (flags_push),
      .flags_push_tag_o  (flags_push_tag),
      .flags_push_value_o(flags_push_value),
      .vxsat_set_o       (vxsat_set),
      .head_ptr_o        (head_ptr),
      .head_age_o        (head_age),
      .older_o           (older),
      .uc_valid_o        (uc_valid),
      .uc_slot_o         (uc_slot),
      .slot_valid_o      (slot_valid),
      .slot_committed_o  (slot_committed),
      .slot_completed_o  (slot_completed),
      .slot_responded_o  (slot_responded),
      .slot_dead_o       (slot_dead),
      .slot_prog_done_o  (slot_prog_done),
      .slot_ld_done_o    (slot_ld_done),
      .slot_load_o       (slot_load),
      .slot_store_o      (slot_store),
      .slot_scalar_ret_o (slot_scalar_ret),
      .slot_fp_o         (slot_fp),
      .slot_illegal_o    (slot_illegal),
      .slot_trap_o       (slot_trap),
      .slot_stopped_o    (slot_stopped),
      .slot_trim_o       (slot_trim),
      .slot_late_o       (slot_late),
      .slot_tag_o        (slot_tag),
      .slot_prog_count_o (slot_prog_count),
      .slot_rq_index_o   (slot_rq_index),
      .slot_insn_o       (slot_insn),
      .slot_cause_o      (slot_cause),
      .slot_tval_o       (slot_tval),
      .slot_vstart_o     (slot_vstart),
      .slot_scalar_o     (slot_scalar),
      .mid_q_committed_o (mid_q_committed),
      .mid_q_responded_o (mid_q_responded),
      .mid_q_trimmed_o   (mid_q_trimmed),
      .mid_fp_o          (mid_fp)
  );

  // END EVENTS
  // The mark is taken when the trap response is transferred, because the
  // event must not come before the response.
  always_ff @(posedge clk_i) begin
    if (trap_load) begin
      end_access <= trap_marks;
      end_store <= trap_queued ? rq_store[trap_index] : slot_store[trap_slot];
      end_late <= trap_queued || trap_cut;
      end_tag <= rq_tag[trap_index];
    end
  end

  always_comb begin
    late_done = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (release_now[s] && slot_late[s]) late_done = 1'b1;
    end
  end

  pv_commit_end u_end (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .mark_i        ((state == ST_DRAIN) && rsp_ready_i && end_access),
      .mark_tag_i    (end_tag),
      .mark_store_i  (end_store),
      .mark_late_i   (end_late),
      .late_done_i   (late_done),
      .full_o        (end_full),
      .wr_unsent_i   (mctl.wr_unsent),
      .wr_burst_out_i(mctl.wr_burst_out),
      .wr_beat_held_i(mctl.wr_beat_held),
      .end_valid_o   (trim_end_valid_o),
      .end_tag_o     (trim_end_tag_o)
  );

  // RESPONSE QUEUE
  assign rq_pop = retire_load || trap_load;

  pv_commit_rq #(
      .RQ_DEPTH(RQ_DEPTH)
  ) u_rq (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .disp_fire_i     (disp_fire),
      .disp_uop_i      (disp.uop),
      .disp_mid_i      (disp.alloc_mid),
      .disp_vset_i     (disp_vset),
      .disp_csr_i      (disp_csr),
      .disp_irq_i      (disp_irq),
      .commit_now_i    (commit_now),
      .order_index_i   (order_index),
      .early_sent_i    (early_load),
      .early_index_i   (early_index),
      .pop_i           (rq_pop),
      .squash_i        (state == ST_SQUASH),
      .trap_index_i    (trap_index),
      .head_o          (rq_head),
      .tail_o          (rq_tail),
      .count_o         (rq_count),
      .committed_o     (rq_committed),
      .early_o         (rq_early),
      .slotted_o       (rq_slotted),
      .vset_o          (rq_vset),
      .csr_o           (rq_csr),
      .irq_o           (rq_irq),
      .load_o          (rq_load),
      .store_o         (rq_store),
      .scalar_ret_o    (rq_scalar_ret),
      .illegal_o       (rq_illegal),
      .insn_o          (rq_insn),
      .mid_o           (rq_mid),
      .tag_o           (rq_tag),
      .result_o        (rq_result),
      .vl_o            (rq_vl),
      .vtype_o         (rq_vtype),
      .vstart_o        (rq_vstart)
  );

  // TRAP SEQUENCE
  logic restore_done;
  logic keep_entries;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state        <= ST_RUN;
      wait_count   <= '0;
      irq_hold     <= 1'b0;
      trap_slotted <= 1'b0;
      trap_slot    <= '0;
      trap_index   <= '0;
      trap_queued  <= 1'b0;
      trap_keep    <= 1'b0;
      trap_cut     <= 1'b0;
      trap_mid     <= '0;
    end else begin
      if (disp_fire && disp_irq) irq_hold <= 1'b1;
      unique case (state)
        ST_RUN: begin
          if (event_now) begin
            state        <= ST_SQUASH;
            irq_hold     <= 1'b0;
            trap_slotted <= event_slotted;
            trap_slot    <= event_slot;
            trap_index   <= event_index;
            trap_queued  <= event_queued;
            trap_keep    <= event_keep;
            trap_cut     <= event_cut;
            trap_mid     <= event_mid;
          end
        end
        ST_SQUASH: begin
          state      <= ST_WAIT;
          wait_count <= '0;
        end
        ST_WAIT: begin
          // captures of writes granted up to the squash arrive within three cycles
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd2) state <= ST_RESTORE;
        end
        ST_RESTORE: begin
          if (restore_done) state <= ST_RESPOND;
        end
        ST_RESPOND: begin
          if (trap_load) state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (rsp_ready_i) begin
            state    <= ST_RUN;
            trap_cut <= 1'b0;
          end
        end
        default: state <= ST_RUN;
      endcase
    end
  end

  // The trap details follow the commit point every cycle in ST_RUN and freeze
  // when the event is taken, which keeps the event out of their load enable.
  always_ff @(posedge clk_i) begin
    if (state == ST_RUN) begin
      trap_status      <= event_status;
      trap_cause       <= event_cause;
      trap_tval        <= event_tval;
      trap_vstart      <= event_vstart;
      trap_keep_vstart <= event_keep_vstart;
    end
    if (state == ST_SQUASH) restore_mask <= squash_mask & ~(SLOTS'(1) << trap_slot);
  end

  // UNDO LOG

  assign keep_entries = (state == ST_WAIT) || (state == ST_RESTORE);

  pv_commit_undo u_undo (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .undo             (undo),
      .slot_alloc_i     (slot_valid),
      .slot_committed_i (slot_valid & slot_committed),
      .oldest_uc_valid_i(uc_valid),
      .oldest_uc_slot_i (uc_slot),
      .keep_i           (keep_entries),
      .keep_mask_i      (keep_entries ? restore_mask : '0),
      .restore_en_i     (state == ST_RESTORE),
      .restore_done_o   (restore_done)
  );

  // ARCHITECTURAL STATE AND DISPATCH RESTORE
  pv_commit_arch u_arch (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .csr             (csr),
      .retire_load_i   (retire_load),
      .retire_vset_i   (rq_vset[head_index]),
      .retire_vtype_i  (rq_vtype[head_index]),
      .retire_vl_i     (rq_vl[head_index]),
      .retire_vstart_i (retire_vstart),
      .retire_trim_i   (retire_trim || qtrim_head),
      .trim_vl_i       (qtrim_head ? qtrim_vl : slot_vstart[head_slot]),
      .vxsat_set_i     (vxsat_set),
      .trap_load_i     (trap_load),
      .trap_vstart_i   (ELEM_W'(trap_vstart_final)),
      .arch_vl_o       (arch_vl),
      .arch_vstart_o   (arch_vstart),
      .restore_pulse_o (restore_pulse),
      .restore_vtype_o (restore_vtype),
      .restore_vl_o    (restore_vl),
      .restore_vstart_o(restore_vstart)
  );

  // CONTROL BROADCAST
  assign ctl.head_ptr = head_ptr;
  assign ctl.head_age = head_age;
  assign ctl.older = older;
  assign ctl.oldest_uc_valid = uc_valid;
  assign ctl.oldest_uc_slot = uc_slot;
  assign ctl.committed = slot_valid & slot_committed;
  assign ctl.squash_valid = squash_sent;
  assign ctl.squash_slot = trap_slot;
  assign ctl.squash_mask = squash_sent ? squash_mask : '0;
  assign ctl.squash_queued = trap_queued;
  assign ctl.squash_dq_keep = DQ_CNT_W'(MID_W'(trap_mid - ctl.tail_ptr)) + DQ_CNT_W'(trap_keep);
  assign ctl.squash_mids = squash_sent ? squash_mids : '0;

  // Entry stops in the event cycle of a queued instruction and in the squash
  // cycle. Later in the sequence the queue holds only older committed
  // instructions, which must enter because a fence can wait for them while
  // the trap response waits behind held ones. A kept trapping access enters
  // only after its response.
  logic trap_at_queue_head;

  assign trap_at_queue_head = trap_queued && (ctl.tail_ptr == trap_mid);
  assign ctl.enter_hold = event_in_queue || (state == ST_SQUASH) ||
      ((state != ST_RUN) && trap_at_queue_head);

  // INTERRUPT STOP
  // A load or store at the commit point that still waits in the dispatch
  // queue behind a window of committed instructions is stopped in its
  // run-ahead.
  logic              stop_queued;
  logic              stop_now;
  logic [ MID_W-1:0] stop_now_mid;
  logic              stop_sent;
  logic [ MID_W-1:0] stop_sent_mid;
  logic [SLOT_W-1:0] stop_sent_slot;

  assign stop_queued = !uc_valid && uc_live && (rq_load[event_index] || rq_store[event_index]) &&
      rq_slotted[event_index] && !rq_windowed[event_index];
  assign stop_now = irq_req_i && (state == ST_RUN) && !event_now &&
      ((uc_valid && (slot_load[uc_slot] || slot_store[uc_slot])) || stop_queued);
  assign stop_now_mid = stop_queued ? rq_mid[event_index] : slot_mid(uc_slot, head_ptr);

  // The stop leaves registers, because address generation steps the index
  // stage with it. It reaches the load-store unit a cycle after the commit
  // point asks, which may let one more request of the access out before the
  // unit picks and reports its stop point. An event at the commit point takes
  // the same instruction, so it ends the stop in its own cycle. The slot is
  // taken from the memory id, because a queued access may have entered the
  // window by the time the stop is seen.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stop_sent      <= 1'b0;
      stop_sent_mid  <= '0;
      stop_sent_slot <= '0;
    end else begin
      stop_sent      <= stop_now;
      stop_sent_mid  <= stop_now_mid;
      stop_sent_slot <= stop_now_mid[SLOT_W-1:0];
    end
  end

  assign ctl.stop_valid = stop_sent;
  assign ctl.stop_mid = stop_sent_mid;
  assign ctl.stop_slot = stop_sent_slot;


  // The issue port only counts its own queue, so vsetvl and CSR instructions
  // behind a full window could otherwise push the response queue past its depth.
  // While an interrupt request waits for the oldest uncommitted instruction,
  // nothing else is dispatched, because it would only start run-ahead work
  // that the stop must then wait for or squash.
  assign ictl.hold = (state != ST_RUN) || irq_hold || (rq_count == RQ_CNT_W'(RQ_DEPTH)) ||
      (irq_req_i && !ictl.irq_stop_next);
  assign ictl.flush = (state != ST_RUN);
  assign ictl.irq_stop_next = irq_req_i && (state == ST_RUN) && !irq_hold && !uc_valid && !uc_live;
  assign ictl.window_empty = (state == ST_RUN) && (slot_valid == '0) && (rq_count == '0) &&
      (mid_q_responded == '0) && (mid_q_trimmed == '0);
  assign ictl.restore = restore_pulse;
  assign ictl.arch_vtype = restore_vtype;
  assign ictl.arch_vl = restore_vl;
  assign ictl.arch_vstart = restore_vstart;

  // STORE RELEASE
  // While the store is the oldest uncommitted instruction its translated
  // elements are released, live from the memory path or from the count kept
  // per slot once the memory path has moved on. A store that reaches the
  // commit point with a trap or stop at element k releases elements below k
  // in that cycle, ahead of the squash. Once it commits, the committed mask
  // releases the rest.
  logic [VL_W-1:0] prog_now;

  assign prog_now = (mctl.st_prog_valid && mctl.st_prog_slot == uc_slot) ? mctl.st_prog_count :
                    slot_prog_count[uc_slot];

  assign mctl.rel_valid = (state == ST_RUN) && uc_valid && slot_store[uc_slot];
  assign mctl.rel_slot = uc_slot;
  assign mctl.rel_count = (slot_completed[uc_slot] && (slot_trap[uc_slot] || slot_stopped[uc_slot])) ?
                          slot_vstart[uc_slot] : prog_now;

  // FENCE
  logic [SLOTS-1:0][SLOT_W-1:0] slot_order;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_order[s] = slot_age(SLOT_W'(s), head_ptr[SLOT_W-1:0]);
    end
  end

  pv_commit_fence #(
      .RQ_DEPTH(RQ_DEPTH)
  ) u_fence (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .fence_req_i    (fence_req_i),
      .fence_has_tag_i(fence_has_tag_i),
      .fence_tag_i    (fence_tag_i),
      .fence_ack_o    (fence_ack_o),
      .slot_valid_i   (slot_valid),
      .slot_commit_i  (slot_committed),
      .slot_settled_i (slot_dead | (slot_committed & slot_completed)),
      .slot_in_rq_i   (~slot_responded & ~slot_dead),
      .slot_tag_i     (slot_tag),
      .slot_age_i     (slot_order),
      .slot_rq_index_i(slot_rq_index),
      .rq_live_i      (entry_live),
      .rq_tag_i       (rq_tag),
      .rq_age_i       (entry_age),
      .rq_slotted_i   (rq_slotted),
      .rq_mid_i       (rq_mid),
      .rq_pop_i       (rq_pop),
      .rq_head_i      (rq_head),
      .rsp_valid_i    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_retire_i   (rsp_kind_o == RSP_RETIRE),
      .rsp_tag_i      (rsp_tag_o),
      .iq_tag_i       (ictl.queue_tag),
      .iq_head_i      (ictl.queue_head),
      .iq_count_i     (ictl.queue_count),
      .disp_fire_i    (disp_fire),
      .disp_tag_i     (disp.uop.tag),
      .disp_slotted_i (!disp.uop.no_slot),
      .disp_rq_index_i(rq_tail),
      .disp_mid_i     (disp.alloc_mid),
      .killed_i       (ictl.accept_killed),
      .killed_tag_i   (ictl.accept_killed_tag),
      .mid_queued_i   (mid_queued),
      .mid_committed_i(mid_q_committed | mid_q_trimmed),
      .enter_valid_i  (enter.valid),
      .enter_mid_i    (enter.mid),
      .enter_slot_i   (enter.uop.slot),
      .squash_mids_i  (ctl.squash_mids),
      .trap_busy_i    (state != ST_RUN),
      .squash_i       (state == ST_SQUASH),
      .trap_index_i   (trap_index),
      .wr_owed_i      (mctl.wr_owed)
  );

endmodule
