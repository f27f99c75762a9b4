// Commit conditions, the in-order commit scan and the trap or stop at the commit point.
module pv_commit_scan
  import pv_pkg::*;
#(
    parameter  int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS,
    localparam int RQ_W     = $clog2(RQ_DEPTH),
    localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_i,
    input logic run_i,  // trap sequence idle

    // RESPONSE QUEUE
    input logic [    RQ_W-1:0]             rq_head_i,
    input logic [RQ_CNT_W-1:0]             rq_count_i,
    input logic                            rq_pop_i,
    input logic [RQ_DEPTH-1:0]             rq_committed_i,
    input logic [RQ_DEPTH-1:0]             rq_slotted_i,
    input logic [RQ_DEPTH-1:0]             rq_irq_i,
    input logic [RQ_DEPTH-1:0][ MID_W-1:0] rq_mid_i,
    input logic [RQ_DEPTH-1:0][SLOT_W-1:0] rq_slot_i,
    input logic [RQ_DEPTH-1:0][ELEM_W-1:0] rq_vstart_i,
    input logic [RQ_DEPTH-1:0]             rq_load_i,
    input logic [RQ_DEPTH-1:0]             rq_store_i,
    input logic [RQ_DEPTH-1:0]             rq_scalar_ret_i,
    input logic [RQ_DEPTH-1:0]             rq_illegal_i,
    input logic [RQ_DEPTH-1:0][      31:0] rq_insn_i,

    // ACCESS AT THE COMMIT POINT, STILL QUEUED
    input logic            irq_i,        // interrupt request while the trap sequence is idle
    input logic            q_started_i,  // the address pipeline has taken it
    input logic            q_done_i,     // every element translated, every beat back clean
    input logic            q_trap_i,     // a fault, with every earlier beat back clean
    input logic            q_stop_i,     // an interrupt stop, with every earlier beat back clean
    input logic [     5:0] q_cause_i,
    input logic [VA_W-1:0] q_tval_i,
    input logic [VL_W-1:0] q_vstart_i,
    input logic            end_full_i,   // no room for the end event of a kept access

    // WINDOW
    input logic [  SLOT_W:0]           head_ptr_i,
    input logic [ MID_W-1:0]           tail_ptr_i,
    input logic [ SLOTS-1:0]           slot_completed_i,
    input logic [ SLOTS-1:0]           slot_prog_done_i,
    input logic [ SLOTS-1:0]           slot_ld_done_i,
    input logic [ SLOTS-1:0]           slot_load_i,
    input logic [ SLOTS-1:0]           slot_store_i,
    input logic [ SLOTS-1:0]           slot_scalar_ret_i,
    input logic [ SLOTS-1:0]           slot_illegal_i,
    input logic [ SLOTS-1:0]           slot_trap_i,
    input logic [ SLOTS-1:0]           slot_stopped_i,
    input logic [ SLOTS-1:0][    31:0] slot_insn_i,
    input logic [ SLOTS-1:0][     5:0] slot_cause_i,
    input logic [ SLOTS-1:0][XLEN-1:0] slot_tval_i,
    input logic [ SLOTS-1:0][VL_W-1:0] slot_vstart_i,
    input logic                        st_prog_valid_i,
    input logic                        st_prog_done_i,
    input logic [SLOT_W-1:0]           st_prog_slot_i,
    input logic                        ld_done_valid_i,
    input logic [SLOT_W-1:0]           ld_done_slot_i,

    // PROGRAM ORDER
    output logic [RQ_DEPTH-1:0][RQ_W-1:0] order_index_o,  // queue entry at each age
    output logic [RQ_DEPTH-1:0]           order_live_o,
    output logic [RQ_DEPTH-1:0]           entry_live_o,
    output logic [RQ_DEPTH-1:0][RQ_W-1:0] entry_age_o,

    // COMMIT AND EVENT
    output logic        [RQ_DEPTH-1:0] commit_now_o,         // by age
    output logic        [RQ_DEPTH-1:0] commit_open_o,        // the same if q_done_i is low
    output logic        [RQ_DEPTH-1:0] commit_done_o,        // the same if q_done_i is high
    output logic                       uc_live_o,
    output logic                       event_now_o,
    output logic                       event_in_queue_o,     // event_now_o at a queued instruction
    output ret_status_e                event_status_o,
    output logic        [         5:0] event_cause_o,
    output logic        [    XLEN-1:0] event_tval_o,
    output logic        [    VL_W-1:0] event_vstart_o,
    output logic                       event_keep_vstart_o,
    output logic                       event_slotted_o,
    output logic                       event_queued_o,       // still in the dispatch queue
    output logic                       event_drop_o,         // queued and removed by its own squash
    output logic                       event_cut_o,          // in its slot, from the queue status
    output logic        [  SLOT_W-1:0] event_slot_o,
    output logic        [    RQ_W-1:0] event_index_o
);

  function automatic logic [RQ_W-1:0] rq_wrap(input logic [RQ_W:0] sum);
    return (sum >= (RQ_W + 1)'(RQ_DEPTH)) ? RQ_W'(sum - (RQ_W + 1)'(RQ_DEPTH)) : RQ_W'(sum);
  endfunction

  // Distance from a to b going forward around the queue
  function automatic logic [RQ_W-1:0] rq_dist(input logic [RQ_W-1:0] a, input logic [RQ_W-1:0] b);
    return (b >= a) ? RQ_W'(b - a) : RQ_W'((RQ_W + 1)'(b) + (RQ_W + 1)'(RQ_DEPTH) - (RQ_W + 1)'(a));
  endfunction

  // QUEUE IN PROGRAM ORDER
  always_comb begin
    entry_live_o = '0;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      order_index_o[k] = rq_wrap((RQ_W + 1)'(rq_head_i) + (RQ_W + 1)'(k));
      order_live_o[k]  = RQ_CNT_W'(k) < rq_count_i;
    end
    for (int k = 0; k < RQ_DEPTH; k++) begin
      if (order_live_o[k]) entry_live_o[order_index_o[k]] = 1'b1;
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      entry_age_o[e] = rq_dist(rq_head_i, RQ_W'(e));
    end
  end

  logic [    RQ_W-1:0] uc_index;  // commit point, or the tail when all have committed
  logic [    RQ_W-1:0] uc_index_next;
  logic [    RQ_W-1:0] uc_age;  // of the commit point, from the head
  logic [    RQ_W-1:0] uc_age_next;

  // COMMIT CONDITIONS
  // Worked out per queue entry, so only single bits pass through the rotation
  // into program order.
  logic [RQ_DEPTH-1:0] entry_can;
  logic [RQ_DEPTH-1:0] entry_trap;  // trap or stop once oldest uncommitted
  logic [RQ_DEPTH-1:0] can_commit;  // by age
  logic [RQ_DEPTH-1:0] age_committed;  // by age
  logic [   SLOTS-1:0] store_translated;
  logic [   SLOTS-1:0] load_returned;
  logic [    MIDS-1:0] mid_entered;  // holds a window slot

  assign mid_entered = mid_window(head_ptr_i, tail_ptr_i);

  // A queued access that traps or stops keeps its entry and owes an end
  // event once its slot is released. Its event waits while the end events
  // are full, so that its trap response never waits for room.
  logic queue_cut;
  logic status_trap;

  assign queue_cut   = (q_trap_i || q_stop_i) && !end_full_i;
  assign status_trap = q_trap_i && !end_full_i;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      store_translated[s] = slot_prog_done_i[s] ||
          (st_prog_valid_i && st_prog_done_i && st_prog_slot_i == SLOT_W'(s));
      load_returned[s] = slot_ld_done_i[s] || (ld_done_valid_i && ld_done_slot_i == SLOT_W'(s));
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      logic [SLOT_W-1:0] s;
      logic              clean;
      s     = rq_slot_i[e];
      clean = slot_completed_i[s] && !slot_trap_i[s] && !slot_stopped_i[s];
      if (!rq_slotted_i[e]) begin
        entry_can[e]  = !rq_irq_i[e];
        entry_trap[e] = rq_irq_i[e];
      end else if (!mid_entered[rq_mid_i[e]]) begin
        // A queued access at the commit point commits, traps or stops from
        // its run-ahead status. One that has not started, and a scalar
        // result, are stopped before they start.
        if (rq_illegal_i[e]) begin
          entry_can[e]  = 1'b0;
          entry_trap[e] = 1'b1;
        end else if (rq_load_i[e] || rq_store_i[e]) begin
          entry_can[e]  = 1'b0;
          entry_trap[e] = RQ_W'(e) == uc_index && (queue_cut || (irq_i && !q_started_i));
        end else if (rq_scalar_ret_i[e]) begin
          entry_can[e]  = 1'b0;
          entry_trap[e] = RQ_W'(e) == uc_index && irq_i;
        end else begin
          entry_can[e]  = 1'b1;
          entry_trap[e] = 1'b0;
        end
      end else if (slot_illegal_i[s]) begin
        entry_can[e]  = 1'b0;
        entry_trap[e] = 1'b1;
      end else if (slot_scalar_ret_i[s]) begin
        entry_can[e]  = slot_completed_i[s] && !slot_trap_i[s];
        entry_trap[e] = slot_completed_i[s] && slot_trap_i[s];
      end else if (slot_load_i[s]) begin
        // A fault or read error in the queue status is taken ahead of the
        // completion, as for a queued access, and the load then writes its
        // earlier elements behind the response.
        entry_can[e] = clean || load_returned[s];
        entry_trap[e] = slot_completed_i[s] ? (slot_trap_i[s] || slot_stopped_i[s]) :
            RQ_W'(e) == uc_index && status_trap;
      end else if (slot_store_i[s]) begin
        entry_can[e] = clean || (store_translated[s] && !slot_trap_i[s] && !slot_stopped_i[s]);
        entry_trap[e] = slot_completed_i[s] ?
            (slot_trap_i[s] || slot_stopped_i[s]) && !store_translated[s] :
            RQ_W'(e) == uc_index && status_trap;
      end else begin
        entry_can[e]  = 1'b1;
        entry_trap[e] = 1'b0;
      end
    end
    for (int k = 0; k < RQ_DEPTH; k++) begin
      can_commit[k]    = entry_can[order_index_o[k]];
      age_committed[k] = rq_committed_i[order_index_o[k]];
    end
  end

  // COMMIT SCAN
  // Commit is a prefix of the queue in program order, so several instructions
  // can commit in one cycle. The first entry left uncommitted is registered
  // as the commit point, which is where traps and stops are taken.
  // A queued load or store at the commit point commits on q_done_i, which
  // comes back from the load-store unit late in the cycle. The scan is run
  // for both of its values, and q_done_i only selects.
  logic                     uc_held;
  logic [1:0][RQ_DEPTH-1:0] commit_case;
  logic [1:0][    RQ_W-1:0] uc_index_case;
  logic [1:0][    RQ_W-1:0] uc_age_case;

  assign uc_held = rq_slotted_i[uc_index] && !mid_entered[rq_mid_i[uc_index]] &&
      !rq_illegal_i[uc_index] && (rq_load_i[uc_index] || rq_store_i[uc_index]);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic prefix;
      logic settled;
      logic [RQ_W:0] first_open;
      prefix     = 1'b1;
      settled    = 1'b1;
      first_open = (RQ_W + 1)'(RQ_DEPTH);
      for (int k = 0; k < RQ_DEPTH; k++) begin
        logic done;
        done = order_live_o[k] && age_committed[k];
        prefix = prefix && order_live_o[k] &&
            (done || can_commit[k] || (c == 1 && uc_held && RQ_W'(k) == uc_age));
        commit_case[c][k] = run_i && prefix && !done;
        settled = settled && (done || commit_case[c][k]);
        if (!settled && first_open == (RQ_W + 1)'(RQ_DEPTH)) first_open = (RQ_W + 1)'(k);
      end
      uc_index_case[c] = rq_wrap((RQ_W + 1)'(rq_head_i) + first_open);
      // A pop moves the head one entry on, which is an age of RQ_DEPTH - 1 back
      uc_age_case[c]   = rq_wrap(first_open + (RQ_W + 1)'(rq_pop_i ? RQ_DEPTH - 1 : 0));
    end
  end

  assign commit_open_o = commit_case[0];
  assign commit_done_o = commit_case[1];
  assign commit_now_o  = commit_case[q_done_i];
  assign uc_index_next = uc_index_case[q_done_i];
  assign uc_age_next   = uc_age_case[q_done_i];

  // The age is kept beside the index, so that no lookup by the index is
  // needed to find whether the commit point is live.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      uc_index <= '0;
      uc_age   <= '0;
    end else begin
      uc_index <= uc_index_next;
      uc_age   <= uc_age_next;
    end
  end

  assign uc_live_o   = RQ_CNT_W'(uc_age) < rq_count_i;
  assign event_now_o = run_i && uc_live_o && entry_trap[uc_index];

  // The same event at a queued instruction, worked out without the window
  // slot state and the memory progress, which the hold of window entry must
  // not wait for.
  always_comb begin
    logic trap;
    if (rq_illegal_i[uc_index]) begin
      trap = 1'b1;
    end else if (rq_load_i[uc_index] || rq_store_i[uc_index]) begin
      trap = queue_cut || (irq_i && !q_started_i);
    end else begin
      trap = rq_scalar_ret_i[uc_index] && irq_i;
    end
    event_in_queue_o = run_i && uc_live_o && rq_slotted_i[uc_index] &&
        !mid_entered[rq_mid_i[uc_index]] && trap;
  end

  // EVENT DETAILS
  assign event_index_o = uc_index;
  assign event_cut_o = rq_slotted_i[uc_index] && mid_entered[rq_mid_i[uc_index]] &&
      (slot_load_i[rq_slot_i[uc_index]] || slot_store_i[rq_slot_i[uc_index]]) &&
      !slot_completed_i[rq_slot_i[uc_index]];

  always_comb begin
    logic [SLOT_W-1:0] s;
    s                   = rq_slot_i[uc_index];
    event_slotted_o     = rq_slotted_i[uc_index];
    event_queued_o      = event_slotted_o && !mid_entered[rq_mid_i[uc_index]];
    event_slot_o        = s;
    event_status_o      = RET_TRAP;
    event_cause_o       = slot_cause_i[s];
    event_tval_o        = slot_tval_i[s];
    event_vstart_o      = slot_vstart_i[s];
    event_keep_vstart_o = 1'b0;
    event_drop_o        = 1'b0;
    if (event_queued_o && rq_illegal_i[uc_index]) begin
      event_cause_o       = CAUSE_ILLEGAL;
      event_tval_o        = XLEN'(rq_insn_i[uc_index]);
      event_keep_vstart_o = 1'b1;
      event_drop_o        = 1'b1;
    end else if (event_queued_o && (rq_scalar_ret_i[uc_index] || !q_started_i)) begin
      event_status_o = RET_INTERRUPTED;
      event_cause_o  = '0;
      event_tval_o   = '0;
      event_vstart_o = VL_W'(rq_vstart_i[uc_index]);
      event_drop_o   = 1'b1;
    end else if (event_queued_o && q_stop_i) begin
      event_status_o = RET_INTERRUPTED;
      event_cause_o  = '0;
      event_tval_o   = '0;
      event_vstart_o = q_vstart_i;
    end else if (event_queued_o || event_cut_o) begin
      event_cause_o  = q_cause_i;
      event_tval_o   = XLEN'(q_tval_i);
      event_vstart_o = q_vstart_i;
    end else if (!event_slotted_o) begin
      event_status_o = RET_INTERRUPTED;
      event_cause_o  = '0;
      event_tval_o   = '0;
      event_vstart_o = VL_W'(rq_vstart_i[uc_index]);
    end else if (slot_illegal_i[s]) begin
      event_cause_o       = CAUSE_ILLEGAL;
      event_tval_o        = XLEN'(slot_insn_i[s]);
      event_keep_vstart_o = 1'b1;
    end else if (slot_scalar_ret_i[s]) begin
      event_cause_o  = CAUSE_HW_ERROR;
      event_tval_o   = '0;
      event_vstart_o = '0;
    end else if (!slot_trap_i[s]) begin
      event_status_o = RET_INTERRUPTED;
      event_cause_o  = '0;
      event_tval_o   = '0;
    end
  end

endmodule
