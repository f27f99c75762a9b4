// Window slot state of the commit unit, the queued state kept per memory id, and slot release.
module pv_commit_slot
  import pv_pkg::*;
#(
    parameter  int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS,
    parameter  int NUM_CPL  = 6,
    localparam int RQ_W     = $clog2(RQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_i,

    // DISPATCH AND WINDOW ENTRY
    input logic                   disp_fire_i,  // a slotted instruction is dispatched
    input logic                   disp_fp_i,
    input logic       [MID_W-1:0] disp_mid_i,
    input logic       [ RQ_W-1:0] rq_tail_i,
    pv_enter_if.mon               enter,
    input logic       [ MIDS-1:0] mid_entered_i,

    // COMPLETIONS
    input logic [NUM_CPL-1:0] cpl_valid_i,
    input cpl_t [NUM_CPL-1:0] cpl_data_i,

    // MEMORY PROGRESS
    input logic              st_prog_valid_i,
    input logic              st_prog_done_i,
    input logic [SLOT_W-1:0] st_prog_slot_i,
    input logic [  VL_W-1:0] st_prog_count_i,
    input logic              ld_done_valid_i,
    input logic [SLOT_W-1:0] ld_done_slot_i,

    // COMMIT AND RESPONSES
    input logic [RQ_DEPTH-1:0]             commit_open_i,  // by age, if q_done_i is low
    input logic [RQ_DEPTH-1:0]             commit_done_i,  // by age, if q_done_i is high
    input logic                            q_done_i,       // queued access at the commit point done
    input logic [RQ_DEPTH-1:0][  RQ_W-1:0] order_index_i,
    input logic [RQ_DEPTH-1:0]             rq_slotted_i,
    input logic [RQ_DEPTH-1:0]             rq_windowed_i,
    input logic [RQ_DEPTH-1:0][ MID_W-1:0] rq_mid_i,
    input logic                            retire_i,
    input logic [    RQ_W-1:0]             head_index_i,
    input logic [  SLOT_W-1:0]             head_slot_i,

    // TRAP AND SQUASH
    input logic                  trap_sent_i,    // trap response transferred
    input logic                  trap_slotted_i,
    input logic                  trap_queued_i,
    input logic                  trap_keep_i,
    input logic                  trap_cut_i,     // in its slot, answered ahead of its completion
    input logic [  SLOT_W-1:0]   trap_slot_i,
    input logic [   MID_W-1:0]   trap_mid_i,
    input logic                  squash_now_i,
    input logic [   SLOTS-1:0]   squash_mask_i,
    input logic [    MIDS-1:0]   squash_mids_i,

    // SLOT RELEASE AND FLAGS
    input  logic                flags_full_i,
    input  logic                late_hold_i,    // the end event of a late slot is not yet marked
    output logic [   SLOTS-1:0] release_now_o,
    output logic                flags_push_o,
    output logic [   TAG_W-1:0] flags_push_tag_o,
    output logic [         4:0] flags_push_value_o,
    output logic                vxsat_set_o,

    // WINDOW SLOTS
    output logic [SLOT_W:0]                   head_ptr_o,
    output logic [ SLOTS-1:0][  SLOT_W-1:0]   head_age_o,         // age of each slot from the head
    output logic [ SLOTS-1:0][   SLOTS-1:0]   older_o,            // [s][t]: slot t is older than s
    output logic                              uc_valid_o,         // oldest uncommitted slot
    output logic [SLOT_W-1:0]                 uc_slot_o,
    output logic [ SLOTS-1:0]                 slot_valid_o,
    output logic [ SLOTS-1:0]                 slot_committed_o,
    output logic [ SLOTS-1:0]                 slot_completed_o,
    output logic [ SLOTS-1:0]                 slot_responded_o,
    output logic [ SLOTS-1:0]                 slot_dead_o,        // trapped and answered
    output logic [ SLOTS-1:0]                 slot_prog_done_o,   // store fully translated
    output logic [ SLOTS-1:0]                 slot_ld_done_o,     // every beat returned
    output logic [ SLOTS-1:0]                 slot_load_o,
    output logic [ SLOTS-1:0]                 slot_store_o,
    output logic [ SLOTS-1:0]                 slot_scalar_ret_o,
    output logic [ SLOTS-1:0]                 slot_fp_o,
    output logic [ SLOTS-1:0]                 slot_illegal_o,
    output logic [ SLOTS-1:0]                 slot_trap_o,
    output logic [ SLOTS-1:0]                 slot_stopped_o,
    output logic [ SLOTS-1:0]                 slot_trim_o,
    output logic [ SLOTS-1:0]                 slot_late_o,        // answered before its slot
    output logic [ SLOTS-1:0][   TAG_W-1:0]   slot_tag_o,
    output logic [ SLOTS-1:0][    VL_W-1:0]   slot_prog_count_o,
    output logic [ SLOTS-1:0][    RQ_W-1:0]   slot_rq_index_o,
    output logic [ SLOTS-1:0][        31:0]   slot_insn_o,
    output logic [ SLOTS-1:0][         5:0]   slot_cause_o,
    output logic [ SLOTS-1:0][    XLEN-1:0]   slot_tval_o,
    output logic [ SLOTS-1:0][    VL_W-1:0]   slot_vstart_o,
    output logic [ SLOTS-1:0][    XLEN-1:0]   slot_scalar_o,

    // QUEUED STATE
    output logic [MIDS-1:0] mid_q_committed_o,
    output logic [MIDS-1:0] mid_q_responded_o,
    output logic [MIDS-1:0] mid_q_trimmed_o,    // trapped in the queue with elements still to write
    output logic [MIDS-1:0] mid_fp_o
);

  logic [SLOTS-1:0][4:0] slot_fflags;
  logic [SLOTS-1:0] slot_vxsat;
  logic [MIDS-1:0][RQ_W-1:0] mid_rq_index;
  logic [MIDS-1:0] mid_commit_now;
  logic [MIDS-1:0] mid_retire_now;
  logic [SLOT_W:0] release_count;
  logic [SLOTS-1:0] commit_slot;  // commits in this cycle, by slot
  logic [1:0][SLOTS-1:0] commit_slot_case;  // by the value of q_done_i
  logic [1:0][MIDS-1:0] mid_commit_case;

  // SLOT RELEASE
  // The head slot leaves once it has committed, completed and answered, or
  // once it has trapped and answered. At most one FP slot leaves per cycle
  // because each pushes one flags update, and at most one slot of an access
  // answered ahead of its completion, because each ends one mark of the end
  // events. Such a slot also waits while a trap response is offered, because
  // a slot that traps in the window is marked only when its response leaves.
  // Late slots must still leave before that, to free room for the mark.
  always_comb begin
    logic prefix;
    logic fp_taken;
    logic late_taken;
    prefix             = 1'b1;
    fp_taken           = 1'b0;
    late_taken         = 1'b0;
    release_now_o      = '0;
    release_count      = '0;
    flags_push_o       = 1'b0;
    flags_push_tag_o   = '0;
    flags_push_value_o = '0;
    vxsat_set_o        = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [SLOT_W-1:0] s;
      logic              done;
      logic              needs_flags;
      s           = head_ptr_o[SLOT_W-1:0] + SLOT_W'(k);
      done        = slot_dead_o[s] ||
          (slot_committed_o[s] && slot_completed_o[s] && slot_responded_o[s]);
      needs_flags = slot_fp_o[s] && !slot_dead_o[s];
      prefix      = prefix && slot_valid_o[s] && done &&
          !(needs_flags && (fp_taken || flags_full_i)) &&
          !(slot_late_o[s] && (late_taken || late_hold_i));
      if (prefix) begin
        release_now_o[s] = 1'b1;
        release_count    = release_count + 1'b1;
        if (slot_late_o[s]) late_taken = 1'b1;
        if (needs_flags) begin
          fp_taken           = 1'b1;
          flags_push_o       = 1'b1;
          flags_push_tag_o   = slot_tag_o[s];
          flags_push_value_o = slot_fflags[s];
        end
        if (!slot_dead_o[s] && slot_vxsat[s]) vxsat_set_o = 1'b1;
      end
    end
  end

  // SLOT STATE UPDATE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      slot_valid_o      <= '0;
      slot_committed_o  <= '0;
      slot_completed_o  <= '0;
      slot_responded_o  <= '0;
      slot_dead_o       <= '0;
      slot_prog_done_o  <= '0;
      slot_ld_done_o    <= '0;
      slot_prog_count_o <= '0;
      slot_trap_o       <= '0;
      slot_stopped_o    <= '0;
      slot_trim_o       <= '0;
      slot_late_o       <= '0;
      head_ptr_o        <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        head_age_o[s] <= SLOT_W'(s);
        for (int t = 0; t < SLOTS; t++) older_o[s][t] <= t < s;
      end
    end else begin
      head_ptr_o <= head_ptr_o + release_count;
      for (int s = 0; s < SLOTS; s++) begin
        head_age_o[s] <= head_age_o[s] - SLOT_W'(release_count);
        for (int t = 0; t < SLOTS; t++) begin
          older_o[s][t] <= SLOT_W'(head_age_o[t] - SLOT_W'(release_count)) <
              SLOT_W'(head_age_o[s] - SLOT_W'(release_count));
        end
      end

      // completions of live slots
      for (int u = 0; u < NUM_CPL; u++) begin
        logic [SLOT_W-1:0] s;
        s = cpl_data_i[u].slot;
        if (cpl_valid_i[u] && slot_valid_o[s] && !slot_completed_o[s] &&
            !(squash_now_i && squash_mask_i[s])) begin
          slot_completed_o[s] <= 1'b1;
          slot_trap_o[s]      <= cpl_data_i[u].trap;
          slot_stopped_o[s]   <= cpl_data_i[u].stopped;
          slot_trim_o[s]      <= cpl_data_i[u].trim;
        end
      end

      if (st_prog_valid_i && st_prog_done_i) slot_prog_done_o[st_prog_slot_i] <= 1'b1;
      if (ld_done_valid_i && slot_valid_o[ld_done_slot_i]) slot_ld_done_o[ld_done_slot_i] <= 1'b1;
      if (st_prog_valid_i) slot_prog_count_o[st_prog_slot_i] <= st_prog_count_i;

      slot_committed_o <= slot_committed_o | commit_slot;

      if (retire_i && rq_windowed_i[head_index_i]) slot_responded_o[head_slot_i] <= 1'b1;
      if (trap_sent_i && trap_slotted_i && !trap_queued_i) begin
        if (trap_cut_i) begin
          slot_committed_o[trap_slot_i] <= 1'b1;
          slot_responded_o[trap_slot_i] <= 1'b1;
          slot_late_o[trap_slot_i]      <= 1'b1;
        end else begin
          slot_dead_o[trap_slot_i] <= 1'b1;
        end
      end

      if (squash_now_i) slot_valid_o <= slot_valid_o & ~(squash_mask_i & ~(SLOTS'(1) << trap_slot_i));
      for (int s = 0; s < SLOTS; s++) begin
        if (release_now_o[s]) slot_valid_o[s] <= 1'b0;
      end

      // new slot
      if (enter.valid) begin
        slot_valid_o[enter.uop.slot] <= 1'b1;
        slot_committed_o[enter.uop.slot] <= mid_q_committed_o[enter.mid] ||
            mid_commit_now[enter.mid] || mid_q_trimmed_o[enter.mid];
        slot_completed_o[enter.uop.slot] <= 1'b0;
        slot_responded_o[enter.uop.slot] <= mid_q_responded_o[enter.mid] ||
            mid_retire_now[enter.mid] || mid_q_trimmed_o[enter.mid];
        slot_late_o[enter.uop.slot] <= mid_q_trimmed_o[enter.mid];
        slot_dead_o[enter.uop.slot] <= 1'b0;
        slot_prog_done_o[enter.uop.slot] <= 1'b0;
        slot_ld_done_o[enter.uop.slot] <= 1'b0;
        slot_prog_count_o[enter.uop.slot] <= '0;
        slot_trap_o[enter.uop.slot] <= 1'b0;
        slot_stopped_o[enter.uop.slot] <= 1'b0;
        slot_trim_o[enter.uop.slot] <= 1'b0;
      end
    end
  end

  // SLOT ATTRIBUTES AND COMPLETION DATA
  always_ff @(posedge clk_i) begin
    for (int u = 0; u < NUM_CPL; u++) begin
      if (cpl_valid_i[u]) begin
        slot_cause_o[cpl_data_i[u].slot]  <= cpl_data_i[u].cause;
        slot_tval_o[cpl_data_i[u].slot]   <= cpl_data_i[u].tval;
        slot_vstart_o[cpl_data_i[u].slot] <= cpl_data_i[u].vstart;
        slot_scalar_o[cpl_data_i[u].slot] <= cpl_data_i[u].scalar;
        slot_fflags[cpl_data_i[u].slot]   <= cpl_data_i[u].fflags;
        slot_vxsat[cpl_data_i[u].slot]    <= cpl_data_i[u].vxsat;
      end
    end
    if (disp_fire_i) mid_rq_index[disp_mid_i] <= rq_tail_i;
    if (enter.valid) begin
      slot_tag_o[enter.uop.slot] <= enter.uop.tag;
      // An instruction can take its slot in the cycle it is dispatched
      if (disp_fire_i && disp_mid_i == enter.mid) begin
        slot_rq_index_o[enter.uop.slot] <= rq_tail_i;
      end else begin
        slot_rq_index_o[enter.uop.slot] <= mid_rq_index[enter.mid];
      end
      slot_insn_o[enter.uop.slot]       <= enter.uop.insn;
      slot_load_o[enter.uop.slot]       <= enter.uop.is_load && !enter.uop.illegal;
      slot_store_o[enter.uop.slot]      <= enter.uop.is_store && !enter.uop.illegal;
      slot_scalar_ret_o[enter.uop.slot] <= enter.uop.scalar_ret && !enter.uop.illegal;
      slot_fp_o[enter.uop.slot]         <= enter.uop.is_fp && !enter.uop.illegal;
      slot_illegal_o[enter.uop.slot]    <= enter.uop.illegal;
      slot_vxsat[enter.uop.slot]        <= 1'b0;
    end
  end

  // COMMITS BY SLOT AND BY MEMORY ID
  // Both values of the queued status are decoded, so that q_done_i, which
  // arrives from the load-store unit late in the cycle, only selects.
  always_comb begin
    commit_slot_case = '0;
    mid_commit_case  = '0;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < RQ_DEPTH; k++) begin
        logic [RQ_W-1:0] e;
        logic            now;
        e   = order_index_i[k];
        now = (c == 1) ? commit_done_i[k] : commit_open_i[k];
        if (now && rq_windowed_i[e]) commit_slot_case[c][rq_mid_i[e][SLOT_W-1:0]] = 1'b1;
        if (now && rq_slotted_i[e] && !rq_windowed_i[e]) mid_commit_case[c][rq_mid_i[e]] = 1'b1;
      end
    end
  end

  assign commit_slot    = commit_slot_case[q_done_i];
  assign mid_commit_now = mid_commit_case[q_done_i];

  // OLDEST UNCOMMITTED SLOT
  // The commit point is sent out from registers, loaded with the oldest slot
  // left uncommitted by this cycle's commits, squash and trap response.
  // Uncommitted slots keep their order from the current head, because a
  // released slot has committed or is dead. A slot entering now is younger
  // than every other, so it is taken only when no older one is left.
  // The next commit point is found for both values of q_done_i.
  logic [SLOTS-1:0]             uc_kept;  // left uncommitted by the squash and trap response
  logic [      1:0]             uc_valid_case;
  logic [      1:0][SLOT_W-1:0] uc_slot_case;

  always_comb begin
    uc_kept = slot_valid_o & ~slot_committed_o & ~slot_dead_o;
    if (squash_now_i) uc_kept = uc_kept & ~(squash_mask_i & ~(SLOTS'(1) << trap_slot_i));
    if (trap_sent_i && trap_slotted_i && !trap_queued_i) uc_kept[trap_slot_i] = 1'b0;
    for (int c = 0; c < 2; c++) begin
      logic [SLOTS-1:0] left;
      logic             enter_uc;
      left = uc_kept & ~commit_slot_case[c];
      enter_uc = enter.valid && !(mid_q_committed_o[enter.mid] || mid_commit_case[c][enter.mid] ||
          mid_q_trimmed_o[enter.mid]);
      uc_valid_case[c] = enter_uc;
      uc_slot_case[c]  = enter_uc ? enter.uop.slot : '0;
      for (int k = SLOTS - 1; k >= 0; k--) begin
        logic [SLOT_W-1:0] s;
        s = head_ptr_o[SLOT_W-1:0] + SLOT_W'(k);
        if (left[s]) begin
          uc_valid_case[c] = 1'b1;
          uc_slot_case[c]  = s;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      uc_valid_o <= 1'b0;
      uc_slot_o  <= '0;
    end else begin
      uc_valid_o <= uc_valid_case[q_done_i];
      uc_slot_o  <= uc_slot_case[q_done_i];
    end
  end

  // QUEUED STATE PER MEMORY ID
  // An instruction can commit and respond while it waits in the dispatch
  // queue. Its memory id carries that state to the slot it takes later.
  always_comb begin
    mid_retire_now = '0;
    if (retire_i && rq_slotted_i[head_index_i] && !rq_windowed_i[head_index_i])
      mid_retire_now[rq_mid_i[head_index_i]] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mid_q_committed_o <= '0;
      mid_q_responded_o <= '0;
      mid_q_trimmed_o   <= '0;
    end else begin
      mid_q_committed_o <= (mid_q_committed_o | mid_commit_now) & ~mid_entered_i;
      mid_q_responded_o <= (mid_q_responded_o | mid_retire_now) & ~mid_entered_i;
      mid_q_trimmed_o   <= mid_q_trimmed_o & ~mid_entered_i;
      if (trap_sent_i && trap_queued_i && trap_keep_i) mid_q_trimmed_o[trap_mid_i] <= 1'b1;
      // An older queued access can commit or retire in the squash cycle, so
      // its marks are kept along with the squash.
      if (squash_now_i) begin
        mid_q_committed_o <= (mid_q_committed_o | mid_commit_now) & ~mid_entered_i & ~squash_mids_i;
        mid_q_responded_o <= (mid_q_responded_o | mid_retire_now) & ~mid_entered_i & ~squash_mids_i;
      end
      if (disp_fire_i) begin
        mid_q_committed_o[disp_mid_i] <= 1'b0;
        mid_q_responded_o[disp_mid_i] <= 1'b0;
        mid_q_trimmed_o[disp_mid_i]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_fire_i) mid_fp_o[disp_mid_i] <= disp_fp_i;
  end

endmodule
