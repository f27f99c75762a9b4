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

  typedef enum logic [2:0] {
    ST_RUN,
    ST_SQUASH,
    ST_WAIT,
    ST_RESTORE,
    ST_RESPOND,
    ST_DRAIN
  } trap_state_e;

  function automatic logic [RQ_W-1:0] rq_wrap(input logic [RQ_W:0] sum);
    return (sum >= (RQ_W + 1)'(RQ_DEPTH)) ? RQ_W'(sum - (RQ_W + 1)'(RQ_DEPTH)) : RQ_W'(sum);
  endfunction

  // Distance from a to b going forward around the queue
  function automatic logic [RQ_W-1:0] rq_dist(input logic [RQ_W-1:0] a, input logic [RQ_W-1:0] b);
    return (b >= a) ? RQ_W'(b - a) : RQ_W'((RQ_W + 1)'(b) + (RQ_W + 1)'(RQ_DEPTH) - (RQ_W + 1)'(a));
  endfunction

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
  logic [SLOTS-1:0] slot_vxsat;
  logic [SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic [SLOTS-1:0][VL_W-1:0] slot_prog_count;  // elements translated, stores only
  logic [SLOTS-1:0][RQ_W-1:0] slot_rq_index;
  logic [SLOTS-1:0][31:0] slot_insn;
  logic [SLOTS-1:0][5:0] slot_cause;
  logic [SLOTS-1:0][XLEN-1:0] slot_tval;
  logic [SLOTS-1:0][ELEM_W-1:0] slot_vstart;
  logic [SLOTS-1:0][XLEN-1:0] slot_scalar;
  logic [SLOTS-1:0][4:0] slot_fflags;
  logic [SLOT_W:0] head_ptr;

  // RESPONSE QUEUE
  // Every dispatched instruction, slotted or not, in program order until its
  // retirement response leaves.
  logic [RQ_W-1:0] rq_head;
  logic [RQ_CNT_W-1:0] rq_count;
  logic [RQ_DEPTH-1:0] rq_committed;
  logic [RQ_DEPTH-1:0] rq_early;  // early result still to send
  logic [RQ_DEPTH-1:0] rq_slotted;
  logic [RQ_DEPTH-1:0] rq_vset;
  logic [RQ_DEPTH-1:0] rq_csr;
  logic [RQ_DEPTH-1:0] rq_irq;
  logic [RQ_DEPTH-1:0][MID_W-1:0] rq_mid;
  logic [RQ_DEPTH-1:0][SLOT_W-1:0] rq_slot;
  logic [MIDS-1:0][RQ_W-1:0] mid_rq_index;
  logic [MIDS-1:0] mid_entered;  // holds a window slot
  logic [RQ_DEPTH-1:0][TAG_W-1:0] rq_tag;
  logic [RQ_DEPTH-1:0][XLEN-1:0] rq_result;
  logic [RQ_DEPTH-1:0][VL_W-1:0] rq_vl;
  vtype_t [RQ_DEPTH-1:0] rq_vtype;
  logic [RQ_DEPTH-1:0][ELEM_W-1:0] rq_vstart;

  // ARCHITECTURAL STATE
  vtype_t arch_vtype;
  logic [VL_W-1:0] arch_vl;
  logic [ELEM_W-1:0] arch_vstart;
  logic arch_vxsat;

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
  logic [ELEM_W-1:0] trap_vstart;
  logic trap_keep_vstart;  // illegal instruction leaves vstart alone
  logic [SLOTS-1:0] restore_mask;

  // RESPONSE REGISTER
  logic rsp_valid;
  rsp_kind_e rsp_kind;
  logic [TAG_W-1:0] rsp_tag;
  ret_status_e rsp_status;
  logic [XLEN-1:0] rsp_scalar;
  logic [VL_W-1:0] rsp_vl;
  logic [5:0] rsp_cause;
  logic [XLEN-1:0] rsp_tval;
  logic [ELEM_W-1:0] rsp_vstart;
  logic [4:0] rsp_fflags;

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

  // QUEUE IN PROGRAM ORDER
  logic [RQ_DEPTH-1:0][RQ_W-1:0] order_index;  // queue entry at each age
  logic [RQ_DEPTH-1:0]           order_live;
  logic [RQ_DEPTH-1:0]           entry_live;
  logic [RQ_DEPTH-1:0][RQ_W-1:0] entry_age;

  always_comb begin
    entry_live = '0;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      order_index[k] = rq_wrap((RQ_W + 1)'(rq_head) + (RQ_W + 1)'(k));
      order_live[k]  = RQ_CNT_W'(k) < rq_count;
    end
    for (int k = 0; k < RQ_DEPTH; k++) begin
      if (order_live[k]) entry_live[order_index[k]] = 1'b1;
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      entry_age[e] = rq_dist(rq_head, RQ_W'(e));
    end
  end

  // COMMIT CONDITIONS
  // Worked out per queue entry, so only single bits pass through the rotation
  // into program order.
  logic [RQ_DEPTH-1:0] entry_can;
  logic [RQ_DEPTH-1:0] entry_trap;     // trap or stop once oldest uncommitted
  logic [RQ_DEPTH-1:0] can_commit;     // by age
  logic [RQ_DEPTH-1:0] age_committed;  // by age
  logic [   SLOTS-1:0] store_translated;
  logic [   SLOTS-1:0] load_returned;

  assign mid_entered = mid_window(head_ptr, ctl.tail_ptr);

  always_comb begin
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_slot[e] = rq_mid[e][SLOT_W-1:0];
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      store_translated[s] = slot_prog_done[s] ||
          (mctl.st_prog_valid && mctl.st_prog_done && mctl.st_prog_slot == SLOT_W'(s));
      load_returned[s] = slot_ld_done[s] || (mctl.ld_done_valid && mctl.ld_done_slot == SLOT_W'(s));
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      logic [SLOT_W-1:0] s;
      logic              clean;
      s     = rq_slot[e];
      clean = slot_completed[s] && !slot_trap[s] && !slot_stopped[s];
      if (!rq_slotted[e]) begin
        entry_can[e]  = !rq_irq[e];
        entry_trap[e] = rq_irq[e];
      end else if (!mid_entered[rq_mid[e]]) begin
        // nothing commits or traps from the dispatch queue
        entry_can[e]  = 1'b0;
        entry_trap[e] = 1'b0;
      end else if (slot_illegal[s]) begin
        entry_can[e]  = 1'b0;
        entry_trap[e] = 1'b1;
      end else if (slot_scalar_ret[s]) begin
        entry_can[e]  = slot_completed[s] && !slot_trap[s];
        entry_trap[e] = slot_completed[s] && slot_trap[s];
      end else if (slot_load[s]) begin
        entry_can[e]  = clean || load_returned[s];
        entry_trap[e] = slot_completed[s] && (slot_trap[s] || slot_stopped[s]);
      end else if (slot_store[s]) begin
        entry_can[e] = clean || (store_translated[s] && !slot_trap[s] && !slot_stopped[s]);
        entry_trap[e] = slot_completed[s] && (slot_trap[s] || slot_stopped[s]) &&
                        !store_translated[s];
      end else begin
        entry_can[e]  = 1'b1;
        entry_trap[e] = 1'b0;
      end
    end
    for (int k = 0; k < RQ_DEPTH; k++) begin
      can_commit[k]    = entry_can[order_index[k]];
      age_committed[k] = rq_committed[order_index[k]];
    end
  end

  // COMMIT SCAN
  // Commit is a prefix of the queue in program order, so several instructions
  // can commit in one cycle. The first entry left uncommitted is registered
  // as the commit point, which is where traps and stops are taken.
  logic [RQ_DEPTH-1:0] commit_now;  // by age
  logic [    RQ_W-1:0] uc_index;  // commit point, or the tail when all have committed
  logic [    RQ_W-1:0] uc_index_next;
  logic                uc_live;
  logic                event_now;

  always_comb begin
    logic run;
    logic prefix;
    logic settled;
    logic [RQ_W:0] first_open;
    run        = (state == ST_RUN);
    prefix     = 1'b1;
    settled    = 1'b1;
    first_open = (RQ_W + 1)'(RQ_DEPTH);
    for (int k = 0; k < RQ_DEPTH; k++) begin
      logic done;
      done          = order_live[k] && age_committed[k];
      prefix        = prefix && order_live[k] && (done || can_commit[k]);
      commit_now[k] = run && prefix && !done;
      settled       = settled && (done || commit_now[k]);
      if (!settled && first_open == (RQ_W + 1)'(RQ_DEPTH)) first_open = (RQ_W + 1)'(k);
    end
    uc_index_next = rq_wrap((RQ_W + 1)'(rq_head) + first_open);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) uc_index <= '0;
    else uc_index <= uc_index_next;
  end

  assign uc_live   = entry_live[uc_index];
  assign event_now = (state == ST_RUN) && uc_live && entry_trap[uc_index];

  // OLDEST UNCOMMITTED SLOT
  logic              uc_valid;
  logic [SLOT_W-1:0] uc_slot;

  always_comb begin
    uc_valid = 1'b0;
    uc_slot  = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = head_ptr[SLOT_W-1:0] + SLOT_W'(k);
      if (slot_valid[s] && !slot_committed[s] && !slot_dead[s]) begin
        uc_valid = 1'b1;
        uc_slot  = s;
      end
    end
  end

  // EVENT DETAILS
  ret_status_e              event_status;
  logic        [       5:0] event_cause;
  logic        [  XLEN-1:0] event_tval;
  logic        [ELEM_W-1:0] event_vstart;
  logic                     event_keep_vstart;
  logic                     event_slotted;
  logic        [SLOT_W-1:0] event_slot;
  logic        [  RQ_W-1:0] event_index;

  always_comb begin
    logic [SLOT_W-1:0] s;
    event_index       = uc_index;
    s                 = rq_slot[event_index];
    event_slotted     = rq_slotted[event_index];
    event_slot        = s;
    event_status      = RET_TRAP;
    event_cause       = slot_cause[s];
    event_tval        = slot_tval[s];
    event_vstart      = slot_vstart[s];
    event_keep_vstart = 1'b0;
    if (!event_slotted) begin
      event_status = RET_INTERRUPTED;
      event_cause  = '0;
      event_tval   = '0;
      event_vstart = rq_vstart[event_index];
    end else if (slot_illegal[s]) begin
      event_cause       = CAUSE_ILLEGAL;
      event_tval        = XLEN'(slot_insn[s]);
      event_keep_vstart = 1'b1;
    end else if (slot_scalar_ret[s]) begin
      event_cause  = CAUSE_HW_ERROR;
      event_tval   = '0;
      event_vstart = '0;
    end else if (!slot_trap[s]) begin
      event_status = RET_INTERRUPTED;
      event_cause  = '0;
      event_tval   = '0;
    end
  end

  // SQUASH
  logic             squash_now;
  logic [SLOTS-1:0] squash_mask;

  assign squash_now  = (state == ST_SQUASH) && trap_slotted;
  assign squash_mask = slot_valid & ~slot_committed & ~slot_dead;

  // RESPONSE SELECTION
  // Early results go first and never wait behind retirement responses. They
  // are held in the squash cycle, after which no younger entry is left. One
  // loaded in the cycle the trap reaches the commit point still leaves, and
  // the core voids it with the trap.
  logic              load_en;
  logic              early_enable;
  logic              early_sel;
  logic [  RQ_W-1:0] early_index;
  logic              retire_sel;
  logic              trap_sel;
  logic              flags_sel;
  logic              flags_empty;
  logic              flags_full;
  logic [ TAG_W-1:0] flags_tag;
  logic [       4:0] flags_value;
  logic [  RQ_W-1:0] head_index;
  logic [SLOT_W-1:0] head_slot;

  assign load_en = !rsp_valid || rsp_ready_i;
  assign early_enable = (state != ST_SQUASH);
  assign head_index = rq_head;
  assign head_slot = rq_slot[head_index];

  always_comb begin
    early_sel   = 1'b0;
    early_index = '0;
    for (int k = RQ_DEPTH - 1; k >= 0; k--) begin
      if (order_live[k] && rq_early[order_index[k]]) begin
        early_sel   = early_enable;
        early_index = order_index[k];
      end
    end
  end

  assign trap_sel   = !early_sel && (state == ST_RESPOND) && order_live[0] && (head_index == trap_index);
  assign retire_sel = !early_sel && !trap_sel && order_live[0] && rq_committed[head_index] &&
                      !rq_early[head_index];
  assign flags_sel = !early_sel && !trap_sel && !retire_sel && !flags_empty;

  logic            retire_load;
  logic            trap_load;
  logic            early_load;
  logic            flags_load;
  logic [VL_W-1:0] retire_vl;
  logic            retire_trim;

  assign retire_load = load_en && retire_sel;
  assign trap_load   = load_en && trap_sel;
  assign early_load  = load_en && early_sel;
  assign flags_load  = load_en && flags_sel;
  assign retire_trim = rq_slotted[head_index] && slot_trim[head_slot];

  always_comb begin
    retire_vl = arch_vl;
    if (rq_vset[head_index]) retire_vl = rq_vl[head_index];
    else if (retire_trim) retire_vl = VL_W'(slot_vstart[head_slot]);
  end

  logic [ELEM_W-1:0] trap_vstart_final;

  assign trap_vstart_final = trap_keep_vstart ? arch_vstart : trap_vstart;

  // Retirement resets vstart, except for a CSR access, which may have written it
  logic [ELEM_W-1:0] retire_vstart;

  assign retire_vstart = rq_csr[head_index] ? arch_vstart : '0;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rsp_valid <= 1'b0;
    end else if (load_en) begin
      rsp_valid <= early_sel || trap_sel || retire_sel || flags_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_en) begin
      rsp_status <= RET_DONE;
      rsp_scalar <= '0;
      rsp_vl     <= arch_vl;
      rsp_cause  <= '0;
      rsp_tval   <= '0;
      rsp_vstart <= '0;
      rsp_fflags <= '0;
      if (early_sel) begin
        rsp_kind   <= RSP_EARLY;
        rsp_tag    <= rq_tag[early_index];
        rsp_scalar <= rq_result[early_index];
        rsp_vl     <= rq_vl[early_index];
      end else if (trap_sel) begin
        rsp_kind   <= RSP_RETIRE;
        rsp_tag    <= rq_tag[head_index];
        rsp_status <= trap_status;
        rsp_cause  <= trap_cause;
        rsp_tval   <= trap_tval;
        rsp_vstart <= trap_vstart_final;
      end else if (retire_sel) begin
        rsp_kind   <= RSP_RETIRE;
        rsp_tag    <= rq_tag[head_index];
        rsp_vl     <= retire_vl;
        rsp_vstart <= retire_vstart;
        if (!rq_slotted[head_index]) rsp_scalar <= rq_result[head_index];
        else if (slot_scalar_ret[head_slot]) rsp_scalar <= slot_scalar[head_slot];
      end else begin
        rsp_kind   <= RSP_FLAGS;
        rsp_tag    <= flags_tag;
        rsp_fflags <= flags_value;
      end
    end
  end

  assign rsp_valid_o  = rsp_valid;
  assign rsp_kind_o   = rsp_kind;
  assign rsp_tag_o    = rsp_tag;
  assign rsp_status_o = rsp_status;
  assign rsp_scalar_o = rsp_scalar;
  assign rsp_vl_o     = 16'(rsp_vl);
  assign rsp_cause_o  = rsp_cause;
  assign rsp_tval_o   = rsp_tval;
  assign rsp_vstart_o = 16'(rsp_vstart);
  assign rsp_fflags_o = rsp_fflags;

  // SLOT RELEASE
  // The head slot leaves once it has committed, completed and answered, or
  // once it has trapped and answered. At most one FP slot leaves per cycle
  // because each pushes one flags update.
  logic [SLOTS-1:0] release_now;  // by slot
  logic [ SLOT_W:0] release_count;
  logic             flags_push;
  logic [TAG_W-1:0] flags_push_tag;
  logic [      4:0] flags_push_value;
  logic             vxsat_set;

  always_comb begin
    logic prefix;
    logic fp_taken;
    prefix           = 1'b1;
    fp_taken         = 1'b0;
    release_now      = '0;
    release_count    = '0;
    flags_push       = 1'b0;
    flags_push_tag   = '0;
    flags_push_value = '0;
    vxsat_set        = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [SLOT_W-1:0] s;
      logic              done;
      logic              needs_flags;
      s           = head_ptr[SLOT_W-1:0] + SLOT_W'(k);
      done        = slot_dead[s] || (slot_committed[s] && slot_completed[s] && slot_responded[s]);
      needs_flags = slot_fp[s] && !slot_dead[s];
      prefix      = prefix && slot_valid[s] && done && !(needs_flags && (fp_taken || flags_full));
      if (prefix) begin
        release_now[s] = 1'b1;
        release_count  = release_count + 1'b1;
        if (needs_flags) begin
          fp_taken         = 1'b1;
          flags_push       = 1'b1;
          flags_push_tag   = slot_tag[s];
          flags_push_value = slot_fflags[s];
        end
        if (!slot_dead[s] && slot_vxsat[s]) vxsat_set = 1'b1;
      end
    end
  end

  pv_common_fifo #(
      .WIDTH(TAG_W + 5),
      .DEPTH(SLOTS)
  ) u_flags_fifo (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .flush_i    (1'b0),
      .push_i     (flags_push),
      .push_data_i({flags_push_tag, flags_push_value}),
      .full_o     (flags_full),
      .pop_i      (flags_load),
      .pop_data_o ({flags_tag, flags_value}),
      .empty_o    (flags_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // only full and empty are used
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign flags_pending_o = (|(slot_valid & slot_committed & slot_fp)) || !flags_empty ||
                           (rsp_valid && rsp_kind == RSP_FLAGS);

  // SLOT STATE UPDATE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      slot_valid      <= '0;
      slot_committed  <= '0;
      slot_completed  <= '0;
      slot_responded  <= '0;
      slot_dead       <= '0;
      slot_prog_done  <= '0;
      slot_ld_done    <= '0;
      slot_prog_count <= '0;
      slot_trap       <= '0;
      slot_stopped    <= '0;
      slot_trim       <= '0;
      head_ptr        <= '0;
    end else begin
      head_ptr <= head_ptr + release_count;

      // completions of live slots
      for (int u = 0; u < NUM_CPL; u++) begin
        logic [SLOT_W-1:0] s;
        s = cpl_data[u].slot;
        if (cpl_valid[u] && slot_valid[s] && !slot_completed[s] && !(squash_now && squash_mask[s])) begin
          slot_completed[s] <= 1'b1;
          slot_trap[s]      <= cpl_data[u].trap;
          slot_stopped[s]   <= cpl_data[u].stopped;
          slot_trim[s]      <= cpl_data[u].trim;
        end
      end

      if (mctl.st_prog_valid && mctl.st_prog_done) slot_prog_done[mctl.st_prog_slot] <= 1'b1;
      if (mctl.ld_done_valid && slot_valid[mctl.ld_done_slot])
        slot_ld_done[mctl.ld_done_slot] <= 1'b1;
      if (mctl.st_prog_valid) slot_prog_count[mctl.st_prog_slot] <= mctl.st_prog_count;

      for (int k = 0; k < RQ_DEPTH; k++) begin
        if (commit_now[k] && rq_slotted[order_index[k]])
          slot_committed[rq_slot[order_index[k]]] <= 1'b1;
      end

      if (retire_load && rq_slotted[head_index]) slot_responded[head_slot] <= 1'b1;
      if (trap_load && trap_slotted) slot_dead[trap_slot] <= 1'b1;

      if (squash_now) slot_valid <= slot_valid & ~(squash_mask & ~(SLOTS'(1) << trap_slot));
      for (int s = 0; s < SLOTS; s++) begin
        if (release_now[s]) slot_valid[s] <= 1'b0;
      end

      // new slot
      if (enter.valid) begin
        slot_valid[enter.uop.slot]      <= 1'b1;
        slot_committed[enter.uop.slot]  <= 1'b0;
        slot_completed[enter.uop.slot]  <= 1'b0;
        slot_responded[enter.uop.slot]  <= 1'b0;
        slot_dead[enter.uop.slot]       <= 1'b0;
        slot_prog_done[enter.uop.slot]  <= 1'b0;
        slot_ld_done[enter.uop.slot]    <= 1'b0;
        slot_prog_count[enter.uop.slot] <= '0;
        slot_trap[enter.uop.slot]       <= 1'b0;
        slot_stopped[enter.uop.slot]    <= 1'b0;
        slot_trim[enter.uop.slot]       <= 1'b0;
      end
    end
  end

  // SLOT ATTRIBUTES AND COMPLETION DATA
  always_ff @(posedge clk_i) begin
    for (int u = 0; u < NUM_CPL; u++) begin
      if (cpl_valid[u]) begin
        slot_cause[cpl_data[u].slot]  <= cpl_data[u].cause;
        slot_tval[cpl_data[u].slot]   <= cpl_data[u].tval;
        slot_vstart[cpl_data[u].slot] <= cpl_data[u].vstart;
        slot_scalar[cpl_data[u].slot] <= cpl_data[u].scalar;
        slot_fflags[cpl_data[u].slot] <= cpl_data[u].fflags;
        slot_vxsat[cpl_data[u].slot]  <= cpl_data[u].vxsat;
      end
    end
    if (disp_fire && !disp.uop.no_slot) begin
      mid_rq_index[disp.alloc_mid] <= rq_wrap((RQ_W + 1)'(rq_head) + (RQ_W + 1)'(rq_count));
    end
    if (enter.valid) begin
      slot_tag[enter.uop.slot] <= enter.uop.tag;
      // An instruction can take its slot in the cycle it is dispatched
      if (disp_fire && !disp.uop.no_slot && disp.alloc_mid == enter.mid) begin
        slot_rq_index[enter.uop.slot] <= rq_wrap((RQ_W + 1)'(rq_head) + (RQ_W + 1)'(rq_count));
      end else begin
        slot_rq_index[enter.uop.slot] <= mid_rq_index[enter.mid];
      end
      slot_insn[enter.uop.slot]       <= enter.uop.insn;
      slot_load[enter.uop.slot]       <= enter.uop.is_load && !enter.uop.illegal;
      slot_store[enter.uop.slot]      <= enter.uop.is_store && !enter.uop.illegal;
      slot_scalar_ret[enter.uop.slot] <= enter.uop.scalar_ret && !enter.uop.illegal;
      slot_fp[enter.uop.slot]         <= enter.uop.is_fp && !enter.uop.illegal;
      slot_illegal[enter.uop.slot]    <= enter.uop.illegal;
      slot_vxsat[enter.uop.slot]      <= 1'b0;
    end
  end

  // RESPONSE QUEUE UPDATE
  logic            rq_pop;
  logic [RQ_W-1:0] rq_tail;
  logic [RQ_W-1:0] head_after_pop;

  assign rq_pop         = retire_load || trap_load;
  assign rq_tail        = rq_wrap((RQ_W + 1)'(rq_head) + (RQ_W + 1)'(rq_count));
  assign head_after_pop = rq_pop ? rq_wrap((RQ_W + 1)'(rq_head) + 1'b1) : rq_head;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rq_head      <= '0;
      rq_count     <= '0;
      rq_committed <= '0;
      rq_early     <= '0;
    end else begin
      rq_head <= head_after_pop;
      if (state == ST_SQUASH) begin
        // drop every entry younger than the trapping one
        rq_count <= RQ_CNT_W'(rq_dist(head_after_pop, trap_index)) + 1'b1;
      end else begin
        rq_count <= rq_count + RQ_CNT_W'(disp_fire) - RQ_CNT_W'(rq_pop);
      end
      for (int k = 0; k < RQ_DEPTH; k++) begin
        if (commit_now[k]) rq_committed[order_index[k]] <= 1'b1;
      end
      if (early_load) rq_early[early_index] <= 1'b0;
      if (disp_fire) begin
        rq_committed[rq_tail] <= 1'b0;
        rq_early[rq_tail]     <= disp_vset;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_fire) begin
      rq_slotted[rq_tail] <= !disp.uop.no_slot;
      rq_vset[rq_tail]    <= disp_vset;
      rq_csr[rq_tail]     <= disp_csr;
      rq_irq[rq_tail]     <= disp_irq;
      rq_mid[rq_tail]     <= disp.alloc_mid;
      rq_tag[rq_tail]     <= disp.uop.tag;
      rq_result[rq_tail]  <= disp.uop.result;
      rq_vl[rq_tail]      <= disp.uop.vl;
      rq_vtype[rq_tail]   <= disp.uop.vtype;
      rq_vstart[rq_tail]  <= disp.uop.vstart;
    end
  end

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
          if (rsp_ready_i) state <= ST_RUN;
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
  logic csr_write;

  assign csr_write = csr.valid && csr.wen;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      arch_vtype     <= '{vill: 1'b1, default: '0};
      arch_vl        <= '0;
      arch_vstart    <= '0;
      arch_vxsat     <= 1'b0;
      restore_pulse  <= 1'b0;
      restore_vtype  <= '{vill: 1'b1, default: '0};
      restore_vl     <= '0;
      restore_vstart <= '0;
    end else begin
      restore_pulse <= 1'b0;
      if (vxsat_set) arch_vxsat <= 1'b1;
      if (csr_write && (csr.addr == CSR_VXSAT || csr.addr == CSR_VCSR)) arch_vxsat <= csr.wdata[0];
      if (csr_write && csr.addr == CSR_VSTART) arch_vstart <= csr.wdata[ELEM_W-1:0];

      if (retire_load) begin
        arch_vstart <= retire_vstart;
        if (rq_vset[head_index]) begin
          arch_vtype <= rq_vtype[head_index];
          arch_vl    <= rq_vl[head_index];
        end
        if (retire_trim) begin
          // A fault-only-first trim moves only vl, because dispatch waited for it
          arch_vl        <= VL_W'(slot_vstart[head_slot]);
          restore_pulse  <= 1'b1;
          restore_vtype  <= arch_vtype;
          restore_vl     <= VL_W'(slot_vstart[head_slot]);
          restore_vstart <= '0;
        end
      end

      if (trap_load) begin
        arch_vstart    <= trap_vstart_final;
        restore_pulse  <= 1'b1;
        restore_vtype  <= arch_vtype;
        restore_vl     <= arch_vl;
        restore_vstart <= trap_vstart_final;
      end
    end
  end

  // CSR PORT
  // Of vcsr this unit answers bit 0 (vxsat) and the issue unit the vxrm field.
  // The issue unit merges the two hits.
  always_comb begin
    csr.hit   = 1'b0;
    csr.rdata = '0;
    if (csr.valid) begin
      unique case (csr.addr)
        CSR_VSTART: begin
          csr.hit   = 1'b1;
          csr.rdata = XLEN'(arch_vstart);
        end
        CSR_VXSAT, CSR_VCSR: begin
          csr.hit   = 1'b1;
          csr.rdata = XLEN'(arch_vxsat);
        end
        default: ;
      endcase
    end
  end

  // CONTROL BROADCAST
  assign ctl.head_ptr = head_ptr;
  assign ctl.oldest_uc_valid = uc_valid;
  assign ctl.oldest_uc_slot = uc_slot;
  assign ctl.committed = slot_valid & slot_committed;
  assign ctl.squash_valid = squash_now;
  assign ctl.squash_slot = trap_slot;
  assign ctl.squash_mask = squash_now ? squash_mask : '0;
  assign ctl.stop_valid      = irq_req_i && (state == ST_RUN) && uc_valid &&
                               (slot_load[uc_slot] || slot_store[uc_slot]);
  assign ctl.stop_slot = uc_slot;

  // The issue port only counts its own queue, so vsetvl and CSR instructions
  // behind a full window could otherwise push the response queue past its depth.
  assign ictl.hold = (state != ST_RUN) || irq_hold || (rq_count == RQ_CNT_W'(RQ_DEPTH));
  assign ictl.flush = (state != ST_RUN);
  assign ictl.irq_stop_next = irq_req_i && (state == ST_RUN) && !irq_hold && !uc_valid && !uc_live;
  assign ictl.window_empty = (state == ST_RUN) && (slot_valid == '0) && (rq_count == '0);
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
                          VL_W'(slot_vstart[uc_slot]) : prog_now;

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
      .slot_settled_i (slot_dead | (slot_committed & slot_completed)),
      .slot_in_rq_i   (~slot_responded & ~slot_dead),
      .slot_tag_i     (slot_tag),
      .slot_age_i     (slot_order),
      .slot_rq_index_i(slot_rq_index),
      .rq_live_i      (entry_live),
      .rq_committed_i (rq_committed),
      .rq_tag_i       (rq_tag),
      .rq_age_i       (entry_age),
      .trap_busy_i    (state != ST_RUN),
      .queued_i       (ictl.queued_committed),
      .wr_idle_i      (mctl.wr_idle)
  );

endmodule
