// Formal harness of the commit unit: the oldest uncommitted instruction makes progress within a bound.
module pv_commit_fv
  import pv_pkg::*;
#(
    localparam int NUM_CPL = 6,
    localparam int BOUND   = 8   // cycles from ready to commit or to the squash of a trap or stop
) (
    input logic clk_i,
    input logic rst_i,

    // ISSUE SIDE
    input logic irq_req_i,
    input logic disp_valid_i,
    input uop_t disp_uop_i,
    input logic enter_req_i,
    input uop_t enter_uop_i,

    // UNITS AND MEMORY PATH
    input logic [NUM_CPL-1:0] cpl_valid_i,
    input cpl_t [NUM_CPL-1:0] cpl_i,
    input logic               st_prog_valid_i,
    input logic [ SLOT_W-1:0] st_prog_slot_i,
    input logic [   VL_W-1:0] st_prog_count_i,
    input logic               st_prog_done_i,
    input logic               ld_done_valid_i,
    input logic [ SLOT_W-1:0] ld_done_slot_i,
    input logic               wr_idle_i,
    input logic               rd_idle_i
);

  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_ctl_if ctl ();
  pv_issue_ctl_if ictl ();
  pv_cpl_if cpl_alu ();
  pv_cpl_if cpl_mul ();
  pv_cpl_if cpl_fpu ();
  pv_cpl_if cpl_perm ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();
  pv_undo_if undo ();
  pv_memctl_if mctl ();
  pv_csr_if csr ();

  pv_commit dut (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .rsp_valid_o    (),
      .rsp_ready_i    (1'b1),
      .rsp_kind_o     (),
      .rsp_tag_o      (),
      .rsp_status_o   (),
      .rsp_scalar_o   (),
      .rsp_vl_o       (),
      .rsp_cause_o    (),
      .rsp_tval_o     (),
      .rsp_vstart_o   (),
      .rsp_fflags_o   (),
      .flags_pending_o(),
      .irq_req_i      (irq_req_i),
      .fence_req_i    (1'b0),
      .fence_has_tag_i(1'b0),
      .fence_tag_i    ('0),
      .fence_ack_o    (),
      .disp           (disp),
      .enter          (enter),
      .ctl            (ctl),
      .ictl           (ictl),
      .cpl_alu        (cpl_alu),
      .cpl_mul        (cpl_mul),
      .cpl_fpu        (cpl_fpu),
      .cpl_perm       (cpl_perm),
      .cpl_ld         (cpl_ld),
      .cpl_st         (cpl_st),
      .undo           (undo),
      .mctl           (mctl),
      .csr            (csr)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end else begin
      assume (!rst_i);
    end
  end

  // DISPATCH QUEUE AND WINDOW
  // The queue holds consecutive ids from the window tail on. Its head enters
  // the window one per cycle while a slot is free, never in a squash cycle.
  localparam int DQ_CNT_W = $clog2(DQ_DEPTH + 1);

  logic [   MID_W-1:0] tail_q;
  logic [DQ_CNT_W-1:0] dq_count;
  logic [   MID_W-1:0] alloc_mid;
  logic                disp_fire;
  logic                dq_push;
  logic                enter_fire;
  logic [   MID_W-1:0] squash_tail;

  assign alloc_mid = tail_q + MID_W'(dq_count);
  assign disp.valid = disp_valid_i;
  assign disp.uop = disp_uop_i;
  assign disp.ready = !rst_i && !ctl.squash_valid &&
      (disp_uop_i.no_slot || dq_count != DQ_CNT_W'(DQ_DEPTH));
  assign disp.alloc_slot = alloc_mid[SLOT_W-1:0];
  assign disp.alloc_mid = alloc_mid;
  assign disp_fire = disp.valid && disp.ready;
  assign dq_push = disp_fire && !disp_uop_i.no_slot;

  assign enter_fire = enter_req_i && !rst_i && !ctl.squash_valid && dq_count != '0 &&
      MID_W'(tail_q - ctl.head_ptr) < MID_W'(SLOTS);
  assign enter.valid = enter_fire;
  always_comb begin
    enter.uop = enter_uop_i;
    enter.uop.slot = tail_q[SLOT_W-1:0];
  end
  assign enter.mid = tail_q;
  assign squash_tail = ctl.head_ptr + MID_W'(SLOT_W'(ctl.squash_slot - ctl.head_ptr[SLOT_W-1:0])) +
      1'b1;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tail_q   <= '0;
      dq_count <= '0;
    end else if (ctl.squash_valid) begin
      tail_q   <= squash_tail;
      dq_count <= '0;
    end else begin
      tail_q   <= tail_q + MID_W'(enter_fire);
      dq_count <= dq_count + DQ_CNT_W'(dq_push) - DQ_CNT_W'(enter_fire);
    end
  end

  assign ctl.tail_ptr = tail_q;

  // The issue unit obeys hold and marks the instruction it stops at dispatch.
  // A load, a store and a scalar-returning instruction are distinct classes.
  always_comb begin
    if (!rst_i && enter_req_i) begin
      assume (!(enter_uop_i.is_load && enter_uop_i.is_store));
      assume (!((enter_uop_i.is_load || enter_uop_i.is_store) && enter_uop_i.scalar_ret));
    end
    if (!rst_i && disp_valid_i) begin
      assume (!ictl.hold);
      if (!disp_uop_i.no_slot) assume (disp_uop_i.slot == alloc_mid[SLOT_W-1:0]);
      assume ((disp_uop_i.no_slot && disp_uop_i.irq_stop) == ictl.irq_stop_next);
    end
  end

  // The fence is tied off, so the issue queue is shown empty
  assign ictl.queue_tag = '0;
  assign ictl.queue_head = '0;
  assign ictl.queue_count = '0;
  assign ictl.accept_killed = 1'b0;
  assign ictl.accept_killed_tag = '0;

  // UNDO LOG, CSR AND MEMORY STATUS
  // No register write is logged, so the undo log stays empty in this proof.
  assign undo.alloc = '0;
  assign undo.cap_valid = '0;
  assign undo.cap_slot = '0;
  assign undo.cap_grp = '0;
  assign undo.cap_cw = '0;
  assign undo.rst_ready = 1'b1;
  assign csr.hit = 1'b0;
  assign csr.rdata = '0;
  assign mctl.wr_idle = wr_idle_i;
  assign mctl.wr_owed = !wr_idle_i;
  assign mctl.rd_idle = rd_idle_i;

  // SHADOW SLOT STATE
  logic              uc_found;
  logic [SLOT_W-1:0] uc_slot;
  logic              uc_ready;
  logic [ SLOTS-1:0] entered;
  logic [ SLOTS-1:0] is_load;
  logic [ SLOTS-1:0] is_store;
  logic [ SLOTS-1:0] waits;  // commits only once completed or its memory is done
  logic [ SLOTS-1:0] illegal;
  logic [ SLOTS-1:0] completed;
  logic [ SLOTS-1:0] faulted;  // completed with a trap or a stop
  logic [ SLOTS-1:0] mem_done;  // every element translated, or every beat returned
  logic [ SLOTS-1:0] answered;  // squashed by its own trap or stop, or by an older one

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      entered  <= '0;
      answered <= '0;
    end else begin
      for (int u = 0; u < NUM_CPL; u++) begin
        if (cpl_valid_i[u]) begin
          completed[cpl_i[u].slot] <= 1'b1;
          faulted[cpl_i[u].slot]   <= cpl_i[u].trap || cpl_i[u].stopped;
        end
      end
      if (st_prog_valid_i && st_prog_done_i) mem_done[st_prog_slot_i] <= 1'b1;
      if (ld_done_valid_i) mem_done[ld_done_slot_i] <= 1'b1;
      if (ctl.squash_valid) answered <= answered | ctl.squash_mask;
      if (enter_fire) begin
        entered[tail_q[SLOT_W-1:0]] <= 1'b1;
        is_load[tail_q[SLOT_W-1:0]] <= enter_uop_i.is_load && !enter_uop_i.illegal;
        is_store[tail_q[SLOT_W-1:0]] <= enter_uop_i.is_store && !enter_uop_i.illegal;
        waits[tail_q[SLOT_W-1:0]]     <= (enter_uop_i.is_load || enter_uop_i.is_store ||
                                          enter_uop_i.scalar_ret) && !enter_uop_i.illegal;
        illegal[tail_q[SLOT_W-1:0]] <= enter_uop_i.illegal;
        completed[tail_q[SLOT_W-1:0]] <= 1'b0;
        faulted[tail_q[SLOT_W-1:0]] <= 1'b0;
        mem_done[tail_q[SLOT_W-1:0]] <= 1'b0;
        answered[tail_q[SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  // UNIT AND MEMORY RULES
  // Each live slot completes once. A store that is fully translated no longer
  // traps or stops, and only loads and stores report memory progress.
  function automatic logic live(input logic [SLOT_W-1:0] slot);
    return entered[slot] &&
        MID_W'(SLOT_W'(slot - ctl.head_ptr[SLOT_W-1:0])) < MID_W'(tail_q - ctl.head_ptr);
  endfunction

  always_comb begin
    if (!rst_i) begin
      for (int u = 0; u < NUM_CPL; u++) begin
        if (cpl_valid_i[u]) begin
          assume (live(cpl_i[u].slot) && !completed[cpl_i[u].slot]);
          if (is_store[cpl_i[u].slot] && (cpl_i[u].trap || cpl_i[u].stopped)) begin
            assume (!mem_done[cpl_i[u].slot]);
            assume (!(st_prog_valid_i && st_prog_done_i && st_prog_slot_i == cpl_i[u].slot));
          end
          for (int v = 0; v < u; v++) begin
            if (cpl_valid_i[v]) assume (cpl_i[v].slot != cpl_i[u].slot);
          end
        end
      end
      if (st_prog_valid_i) begin
        assume (live(st_prog_slot_i) && is_store[st_prog_slot_i]);
        if (st_prog_done_i) assume (!(completed[st_prog_slot_i] && faulted[st_prog_slot_i]));
      end
      if (ld_done_valid_i) begin
        assume (live(ld_done_slot_i) && is_load[ld_done_slot_i]);
        assume (!(completed[ld_done_slot_i] && faulted[ld_done_slot_i]));
      end
    end
  end

  // OLDEST UNCOMMITTED SLOT
  always_comb begin
    uc_found = 1'b0;
    uc_slot  = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = ctl.head_ptr[SLOT_W-1:0] + SLOT_W'(k);
      if (live(s) && !ctl.committed[s] && !answered[s]) begin
        uc_found = 1'b1;
        uc_slot  = s;
      end
    end
    uc_ready = uc_found && (illegal[uc_slot] || !waits[uc_slot] || completed[uc_slot] ||
                            mem_done[uc_slot]);
  end

  // PROGRESS
  // Cycles the same ready slot has waited at the commit point without
  // committing and without the squash that takes its trap or stop.
  logic [       5:0] wait_cycles;
  logic [SLOT_W-1:0] wait_slot;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_cycles <= '0;
    end else if (uc_ready && (wait_cycles == '0 || wait_slot == uc_slot)) begin
      wait_cycles <= wait_cycles + 1'b1;
      wait_slot   <= uc_slot;
    end else begin
      wait_cycles <= '0;
    end
  end

  always_comb begin
    if (!rst_i) a_progress : assert (wait_cycles < 6'(BOUND));
  end

  `define PV_FV_CPL(IDX, CPL) \
  assign CPL.valid = cpl_valid_i[IDX]; \
  assign CPL.cpl = cpl_i[IDX];

  `PV_FV_CPL(0, cpl_alu)
  `PV_FV_CPL(1, cpl_mul)
  `PV_FV_CPL(2, cpl_fpu)
  `PV_FV_CPL(3, cpl_perm)
  `PV_FV_CPL(4, cpl_ld)
  `PV_FV_CPL(5, cpl_st)

  `undef PV_FV_CPL

  assign mctl.st_prog_valid = st_prog_valid_i;
  assign mctl.st_prog_slot  = st_prog_slot_i;
  assign mctl.st_prog_count = st_prog_count_i;
  assign mctl.st_prog_done  = st_prog_done_i;
  assign mctl.ld_done_valid = ld_done_valid_i;
  assign mctl.ld_done_slot  = ld_done_slot_i;

endmodule
