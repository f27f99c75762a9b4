// Stand-alone testbench of pv_commit with core, sequencer, unit and memory models.
module tb_commit;
  import pv_pkg::*;
  import commit_tb_pkg::*;

  localparam int NUM_GRPS = 16;  // groups the testbench writes, few enough to collide

  logic clk;
  logic rst;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // INTERFACES
  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_ctl_if ctl ();
  pv_issue_ctl_if ictl ();
  pv_csr_if csr ();
  pv_cpl_if cpl_alu ();
  pv_cpl_if cpl_mul ();
  pv_cpl_if cpl_fpu ();
  pv_cpl_if cpl_perm ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();
  pv_undo_if undo ();
  pv_memctl_if mctl ();

  logic             rsp_valid;
  logic             rsp_ready;
  logic [      1:0] rsp_kind;
  logic [TAG_W-1:0] rsp_tag;
  logic [      1:0] rsp_status;
  logic [ XLEN-1:0] rsp_scalar;
  logic [     15:0] rsp_vl;
  logic [      5:0] rsp_cause;
  logic [ XLEN-1:0] rsp_tval;
  logic [     15:0] rsp_vstart;
  logic [      4:0] rsp_fflags;
  logic             flags_pending;
  logic             irq_req;
  logic             fence_req;
  logic             fence_has_tag;
  logic [TAG_W-1:0] fence_tag;
  logic             fence_ack;
  logic             trim_end_valid;
  logic [TAG_W-1:0] trim_end_tag;
  ra_t              ra             [MIDS];  // run-ahead status as the memory path reports it

  // DESIGN UNDER TEST
  pv_commit dut (
      .clk_i           (clk),
      .rst_i           (rst),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_kind_o      (rsp_kind),
      .rsp_tag_o       (rsp_tag),
      .rsp_status_o    (rsp_status),
      .rsp_scalar_o    (rsp_scalar),
      .rsp_vl_o        (rsp_vl),
      .rsp_cause_o     (rsp_cause),
      .rsp_tval_o      (rsp_tval),
      .rsp_vstart_o    (rsp_vstart),
      .rsp_fflags_o    (rsp_fflags),
      .flags_pending_o (flags_pending),
      .irq_req_i       (irq_req),
      .fence_req_i     (fence_req),
      .fence_has_tag_i (fence_has_tag),
      .fence_tag_i     (fence_tag),
      .fence_ack_o     (fence_ack),
      .trim_end_valid_o(trim_end_valid),
      .trim_end_tag_o  (trim_end_tag),
      .disp            (disp),
      .enter           (enter),
      .ctl             (ctl),
      .ictl            (ictl),
      .cpl_alu         (cpl_alu),
      .cpl_mul         (cpl_mul),
      .cpl_fpu         (cpl_fpu),
      .cpl_perm        (cpl_perm),
      .cpl_ld          (cpl_ld),
      .cpl_st          (cpl_st),
      .undo            (undo),
      .mctl            (mctl),
      .csr             (csr)
  );

  // REFERENCE
  commit_ref u_ref (
      .clk          (clk),
      .rst          (rst),
      .rsp_valid    (rsp_valid),
      .rsp_ready    (rsp_ready),
      .rsp_kind     (rsp_kind),
      .rsp_tag      (rsp_tag),
      .rsp_status   (rsp_status),
      .rsp_scalar   (rsp_scalar),
      .rsp_vl       (rsp_vl),
      .rsp_cause    (rsp_cause),
      .rsp_tval     (rsp_tval),
      .rsp_vstart   (rsp_vstart),
      .rsp_fflags   (rsp_fflags),
      .flags_pending(flags_pending),
      .fence_req    (fence_req),
      .fence_has_tag(fence_has_tag),
      .fence_tag    (fence_tag),
      .fence_ack    (fence_ack),
      .wr_owed      (mctl.wr_owed),
      .rd_idle      (mctl.rd_idle),
      .ra           (ra),
      .disp         (disp),
      .enter        (enter),
      .ctl          (ctl),
      .ictl         (ictl),
      .cpl_alu      (cpl_alu),
      .cpl_mul      (cpl_mul),
      .cpl_fpu      (cpl_fpu),
      .cpl_perm     (cpl_perm),
      .cpl_ld       (cpl_ld),
      .cpl_st       (cpl_st),
      .undo         (undo),
      .mctl         (mctl),
      .csr          (csr)
  );

  // KNOBS
  string test_name;
  int    seed;
  int    max_cycles;
  logic  random_gen;  // generate instructions at random
  int    p_dispatch;  // percent per cycle
  int    p_ready;  // response port ready, percent
  int    p_irq;  // per mille per cycle
  int    p_fence;  // per mille per cycle
  int    p_csr;  // percent of instructions
  int    long_latency;  // upper latency bound of loads
  logic  allow_younger;  // dispatch continues while a fence waits
  int    disp_hold_until;  // no dispatch before this cycle
  logic  stop_generating;
  int    test_errors;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  function automatic void tb_fail(string msg);
    test_errors++;
    $display("[%0t] TB ERROR: %s", $time, msg);
  endfunction

  // CORE AND ISSUE MODEL
  item_t script[$];
  item_t cand;
  logic cand_valid;
  logic [TAG_W-1:0] cand_tag;
  logic [31:0] cand_insn;
  logic [31:0] tag_busy;
  logic [TAG_W-1:0] next_tag;
  int tb_order[$];  // outstanding tags, program order
  int tag_seq[32];  // dispatch sequence number per tag
  logic tag_mem[32];  // load or store that executes
  int end_expect[$];  // trapped or stopped accesses owing an end event
  logic end_late[$];  // not yet completed at its response, writes after it
  int end_seq[$];
  logic seq_completed[int];  // by dispatch sequence number
  int seq_count;
  vtype_t dv_vtype;
  logic [VL_W-1:0] dv_vl;
  logic [ELEM_W-1:0] dv_vstart;
  logic fof_block;
  logic [TAG_W-1:0] fof_tag;
  int csr_phase;  // 0 idle, 1 access presented, 2 dispatch
  logic [63:0] csr_result;
  logic [SLOT_W:0] tail;
  logic [SLOT_W:0] tail_out;
  logic accept_kill;  // an instruction accepted and killed in this cycle
  logic [TAG_W-1:0] accept_kill_tag;
  logic iq_extra_valid;  // an uncommitted entry behind the offered one
  logic [TAG_W-1:0] iq_extra_tag;

  assign ctl.tail_ptr = tail_out;
  int last_tag;  // youngest dispatched tag, -1 after a trap killed it
  int last_rsp_cycle;
  int rsp_hold_tag;  // the core holds responses back once this tag has retired
  int rsp_hold_until;
  int fence_hold_tag;  // the core holds responses from this tag's retirement to the fence ack
  logic fence_holding;

  // SLOTS AND UNITS
  item_t plan[SLOTS];
  logic live[SLOTS];
  logic done[SLOTS];
  logic stop_seen[SLOTS];
  int slot_seq[SLOTS];
  int start_cycle[SLOTS];
  int writes_done[SLOTS];
  int unit_q[NUM_FU][$];
  int st_cur;
  logic st_prog_done;
  int st_done_cycle;
  int slot_mid_of[SLOTS];
  logic ld_done_sent[SLOTS];
  logic [TAG_W-1:0] slot_tags[SLOTS];

  // DISPATCH QUEUE
  // Entries hold consecutive memory ids from the window tail on.
  int dq_count;
  item_t mid_item[MIDS];
  uop_t mid_uop[MIDS];
  int mid_seq[MIDS];
  int mid_wait[MIDS];  // cycles left before the entry may take its slot
  int mid_disp_cycle[MIDS];
  int tag_mid[32];
  logic use_queue;  // without it an instruction is dispatched only into a free slot
  int q_wait_max;  // longest random wait in the dispatch queue
  logic enter_head;
  logic enter_same;  // the instruction being dispatched takes its slot at once

  // MEMORY RUN-AHEAD
  ra_t ra_work[MIDS];  // updated at the clock edge
  int ra_count[MIDS];  // elements issued or translated
  int ra_timer[MIDS];
  int ra_begin[MIDS];
  int ra_start_cycle[MIDS];  // earliest cycle the address pipeline takes it
  int ra_data_cycle[MIDS];  // issued reads all back
  int ag_q[$];  // address pipeline, program order
  int ag_delay;

  // VRF MODEL
  logic [63:0] vrf[NUM_GRPS];
  int hist_seq[NUM_GRPS][$];
  logic [63:0] hist_value[NUM_GRPS][$];

  // WRITE REQUESTS AND GRANTS
  logic [BANKS-1:0] req_valid;
  logic [BANKS-1:0][SLOT_W-1:0] req_slot;
  logic [BANKS-1:0][GRP_W-1:0] req_grp;
  logic [BANKS-1:0] grant;
  logic [BANKS-1:0] needs_log;

  always_comb begin
    int reserved_now;
    reserved_now = 0;
    for (int b = 0; b < BANKS; b++) begin
      // committed writers are never logged, nor is the oldest uncommitted one
      needs_log[b] = !(ctl.oldest_uc_valid && ctl.oldest_uc_slot == req_slot[b]) &&
                     !ctl.committed[req_slot[b]];
      grant[b] = req_valid[b] && (!needs_log[b] || int'(undo.free_count) - reserved_now > 0);
      undo.alloc[b] = grant[b] && needs_log[b];
      if (undo.alloc[b]) reserved_now++;
    end
  end

  // CAPTURE PIPE
  logic [BANKS-1:0]                       cap_stage0_valid;
  logic [BANKS-1:0][SLOT_W-1:0]           cap_stage0_slot;
  logic [BANKS-1:0][ GRP_W-1:0]           cap_stage0_grp;
  logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] cap_stage0_cw;
  logic [BANKS-1:0]                       cap_stage1_valid;
  logic [BANKS-1:0][SLOT_W-1:0]           cap_stage1_slot;
  logic [BANKS-1:0][ GRP_W-1:0]           cap_stage1_grp;
  logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] cap_stage1_cw;
  logic [BANKS-1:0]                       cap_stage2_valid;
  logic [BANKS-1:0][SLOT_W-1:0]           cap_stage2_slot;
  logic [BANKS-1:0][ GRP_W-1:0]           cap_stage2_grp;
  logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] cap_stage2_cw;

  // MEMORY STATUS
  int                                     wr_busy_until;
  int                                     rd_busy_until;

  // DIRECTED MEASUREMENTS
  int                                     trap_cpl_cycle;
  int                                     trap_rsp_cycle;
  int                                     max_new_commits;
  logic [SLOTS-1:0]                       committed_prev;
  int                                     early_cycle      [32];
  int                                     retire_cycle     [32];
  int                                     enter_cycle      [32];
  int                                     last_trap_tag;
  int                                     last_trap_status;
  int                                     last_trap_cause;
  int                                     last_trap_vstart;
  int                                     cpl_cycle_of_tag [32];
  int                                     fence_ack_cycle;
  int                                     max_release;
  int                                     irq_vstart_seen;
  int                                     csr_checks;

  // DISPATCH PRESENTATION
  logic                                   slots_free;
  logic [MID_W-1:0]                       alloc_mid;

  always_comb begin
    uop_t u;
    logic as_irq;
    logic blocked;
    slots_free   = (tail_out - ctl.head_ptr) < (SLOT_W + 1)'(SLOTS);
    alloc_mid    = tail_out + MID_W'(dq_count);
    as_irq       = ictl.irq_stop_next && cand_valid && !(cand.kind == K_CSR && csr_phase != 0);
    u            = '0;
    u.tag        = cand_tag;
    u.insn       = cand_insn;
    u.vtype      = dv_vtype;
    u.vl         = dv_vl;
    u.vstart     = dv_vstart;
    u.fu         = kind_fu(cand.kind);
    u.no_slot    = kind_slotless(cand.kind);
    u.illegal    = cand.kind == K_ILLEGAL;
    u.is_load    = cand.kind == K_LOAD || cand.kind == K_FOF;
    u.is_store   = cand.kind == K_STORE;
    u.umop       = (cand.kind == K_FOF) ? LUMOP_FF : LUMOP_UNIT;
    u.scalar_ret = cand.kind == K_SRET;
    u.is_fp      = cand.kind == K_FP;
    if (cand.kind == K_VSET) begin
      u.vl     = VL_W'(cand.vl);
      u.vtype  = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: 3'(cand.k % 4), vlmul: 3'(cand.k % 4)};
      u.result = 64'(cand.vl);
    end
    if (cand.kind == K_CSR) u.result = csr_result;
    if (as_irq) begin
      u.no_slot    = 1'b1;
      u.irq_stop   = 1'b1;
      u.fu         = FU_NONE;
      u.illegal    = 1'b0;
      u.is_load    = 1'b0;
      u.is_store   = 1'b0;
      u.scalar_ret = 1'b0;
      u.is_fp      = 1'b0;
      u.result     = '0;
    end
    if (!u.no_slot) u.slot = alloc_mid[SLOT_W-1:0];
    blocked = ictl.hold || fof_block || (fence_req && !allow_younger) || cycle < disp_hold_until ||
              (cand.kind == K_CSR && !as_irq && csr_phase != 2);
    disp.uop = u;
    disp.valid = cand_valid && !blocked;
    if (use_queue) disp.ready = !ctl.squash_valid && (u.no_slot || dq_count < DQ_DEPTH);
    else disp.ready = u.no_slot || slots_free;
    disp.alloc_slot = alloc_mid[SLOT_W-1:0];
    disp.alloc_mid = alloc_mid;

    // WINDOW ENTRY
    enter_head = dq_count != 0 && mid_wait[tail_out] == 0;
    enter_same = dq_count == 0 && disp.valid && disp.ready && !u.no_slot && cand.queue_wait == 0;
    enter.valid = (enter_head || enter_same) && slots_free && !ctl.squash_valid && !ctl.enter_hold;
    enter.uop = enter_head ? mid_uop[tail_out] : u;
    enter.mid = tail_out;
    // The offered instruction is the whole issue queue
    ictl.queue_tag = '0;
    ictl.queue_tag[0] = cand_tag;
    ictl.queue_head = '0;
    ictl.queue_count = IQ_CNT_W'(cand_valid);
    if (iq_extra_valid) begin
      ictl.queue_tag[1] = iq_extra_tag;
      ictl.queue_count  = ictl.queue_count + 1'b1;
    end
    ictl.accept_killed = accept_kill;
    ictl.accept_killed_tag = accept_kill_tag;
  end

  // CANDIDATES
  function automatic item_t random_item();
    item_t it;
    int    pick;
    pick = rnd(0, 99);
    if (pick < 22) it = default_item(K_ALU);
    else if (pick < 30) it = default_item(K_MUL);
    else if (pick < 42) it = default_item(K_FP);
    else if (pick < 47) it = default_item(K_PERM);
    else if (pick < 53) it = default_item(K_SRET);
    else if (pick < 69) it = default_item(K_LOAD);
    else if (pick < 72) it = default_item(K_FOF);
    else if (pick < 82) it = default_item(K_STORE);
    else if (pick < 84) it = default_item(K_ILLEGAL);
    else if (pick < 100 - p_csr) it = default_item(K_VSET);
    else it = default_item(K_CSR);
    it.latency = rnd(1, 12);
    it.vl      = rnd(1, 64);
    it.fflags  = 5'(rnd(0, 31));
    it.vxsat   = (rnd(0, 19) == 0);
    it.scalar  = {$urandom, $urandom};
    it.nwrites = rnd(0, 3);
    for (int i = 0; i < 3; i++) it.grps[i] = rnd(0, NUM_GRPS - 1);
    case (it.kind)
      K_LOAD: begin
        it.latency   = rnd(2, long_latency);
        it.issue_len = rnd(1, it.latency);
        if (rnd(0, 9) == 0) begin
          it.fate      = F_TRAP;
          it.k         = rnd(0, it.vl - 1);
          it.cause     = (rnd(0, 1) == 1) ? CAUSE_LD_PAGE : CAUSE_LD_ACCESS;
          it.bus_error = it.cause == CAUSE_LD_ACCESS && rnd(0, 1) == 1;
        end
      end
      K_FOF: begin
        it.latency   = rnd(2, 20);
        it.issue_len = rnd(1, it.latency);
        it.vl        = rnd(2, 64);
        case (rnd(
            0, 2
        ))
          0: it.fate = F_OK;
          1: begin
            it.fate = F_TRIM;
            it.k    = rnd(1, it.vl - 1);
          end
          default: begin
            it.fate  = F_TRAP;
            it.k     = 0;
            it.cause = CAUSE_LD_PAGE;
          end
        endcase
      end
      K_STORE: begin
        it.nwrites = 0;
        it.rate    = rnd(1, 3);
        if (rnd(0, 9) == 0) begin
          it.fate  = F_TRAP;
          it.k     = rnd(0, it.vl - 1);
          it.cause = (rnd(0, 1) == 1) ? CAUSE_ST_PAGE : CAUSE_ST_ACCESS;
        end
      end
      K_SRET: begin
        it.nwrites = 0;
        if (rnd(0, 7) == 0) it.fate = F_TRAP;
      end
      K_ILLEGAL, K_VSET: it.nwrites = 0;
      K_CSR: begin
        it.nwrites = 0;
        case (rnd(
            0, 2
        ))
          0: it.csr_addr = CSR_VSTART;
          1: it.csr_addr = CSR_VXSAT;
          default: it.csr_addr = CSR_VCSR;
        endcase
        it.csr_wen   = (rnd(0, 1) == 1);
        it.csr_wdata = 64'(rnd(0, 7));
      end
      default: ;
    endcase
    if (it.kind == K_VSET) it.k = rnd(0, 3);
    if (q_wait_max > 0 && rnd(0, 1) == 1) it.queue_wait = rnd(1, q_wait_max);
    return it;
  endfunction

  function automatic logic [TAG_W-1:0] take_tag();
    logic [TAG_W-1:0] t;
    t = next_tag;
    for (int i = 0; i < 32; i++) begin
      if (!tag_busy[t]) break;
      t = t + 1'b1;
    end
    next_tag = t + 1'b1;
    return t;
  endfunction

  // Pick the next instruction the core offers, if any
  function automatic void next_candidate();
    cand_valid = 1'b0;
    if (stop_generating) return;
    if (tb_order.size() >= IQ_DEPTH + DQ_DEPTH + SLOTS - 2) return;
    if (script.size() != 0) begin
      cand = script.pop_front();
    end else if (random_gen && rnd(0, 99) < p_dispatch) begin
      cand = random_item();
      if (cand.kind == K_CSR && irq_req) cand = default_item(K_ALU);
    end else begin
      return;
    end
    cand_valid = 1'b1;
    cand_tag = take_tag();
    cand_insn = kind_insn(cand.kind, $urandom);
    tag_busy[cand_tag] = 1'b1;
  endfunction

  // SQUASH OF SLOTS
  function automatic void squash_slots(logic [SLOTS-1:0] mask);
    int younger;
    younger = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (mask[s]) begin
        if (live[s] && (plan[s].kind == K_LOAD || plan[s].kind == K_FOF) && !done[s])
          rd_busy_until = cycle + rnd(0, 20);
        if (SLOT_W'(s) != ctl.squash_slot) younger++;
        if (live[s]) ra_work[slot_mid_of[s]].killed = 1'b1;
        live[s] = 1'b0;
        if (st_cur == s) begin
          st_cur = -1;
        end
      end
    end
    for (int u = 0; u < NUM_FU; u++) begin
      int keep[$];
      foreach (unit_q[u][i]) if (!mask[unit_q[u][i]]) keep.push_back(unit_q[u][i]);
      unit_q[u] = keep;
    end
    for (int b = 0; b < BANKS; b++) if (mask[req_slot[b]]) req_valid[b] <= 1'b0;
    tail = tail - (SLOT_W + 1)'(younger);
  endfunction

  // Dispatch queue entries from keep on are squashed
  function automatic void drop_queued(int keep);
    for (int i = keep; i < dq_count; i++) begin
      int m;
      m = int'(MID_W'(tail + (SLOT_W + 1)'(i)));
      ra_work[m].killed = 1'b1;
      if (ra_work[m].mem && ra_work[m].started && !ra_work[m].data_back)
        rd_busy_until = cycle + rnd(0, 20);
    end
    if (keep < dq_count) dq_count = keep;
  endfunction

  // Queue head or the instruction being dispatched takes its window slot
  function automatic void take_slot(int m);
    int    s;
    item_t it;
    s                                 = m % SLOTS;
    it                                = mid_item[m];
    plan[s]                           = it;
    live[s]                           = 1'b1;
    done[s]                           = (it.kind == K_ILLEGAL);
    stop_seen[s]                      = 1'b0;
    writes_done[s]                    = 0;
    slot_seq[s]                       = mid_seq[m];
    slot_mid_of[s]                    = m;
    ld_done_sent[s]                   = 1'b0;
    slot_tags[s]                      = mid_uop[m].tag;
    enter_cycle[int'(mid_uop[m].tag)] = cycle;
    start_cycle[s]                    = ra_work[m].mem ? mid_disp_cycle[m] : cycle;
    ra_work[m].entered                = 1'b1;
    if (it.kind != K_ILLEGAL) unit_q[kind_fu(it.kind)].push_back(s);
    tail = tail + 1'b1;
  endfunction

  // ADDRESS PIPELINE
  // One access at a time in program order, from dispatch on. An access that
  // still waits in the dispatch queue is not taken while the interrupt
  // request is high, so commit sees it as not started until its squash.
  function automatic void end_access(int m);
    item_t it;
    it = mid_item[m];
    ra_work[m].ended = 1'b1;
    if (ra_work[m].stop_req) begin
      ra_work[m].stop   = 1'b1;
      ra_work[m].vstart = ELEM_W'(ra_count[m]);
    end else if (it.kind == K_FOF) begin
      ra_work[m].clean = it.fate == F_OK;
    end else if (it.fate == F_TRAP && !it.bus_error) begin
      ra_work[m].fault  = 1'b1;
      ra_work[m].cause  = it.cause;
      ra_work[m].tval   = ((it.kind == K_STORE) ? 64'h2000 : 64'h1000) + 64'(it.k);
      ra_work[m].vstart = ELEM_W'(it.k);
    end else begin
      ra_work[m].clean = 1'b1;
      if (it.fate == F_TRAP && it.bus_error) begin
        ra_work[m].cause  = CAUSE_LD_ACCESS;
        ra_work[m].tval   = 64'h1000 + 64'(it.k);
        ra_work[m].vstart = ELEM_W'(it.k);
      end
    end
    // reads still out come back one read latency after the last was issued
    if (it.kind != K_STORE) begin
      int len;
      len = (it.issue_len > 0) ? it.issue_len : it.latency;
      ra_data_cycle[m] = cycle + ((it.latency > len) ? it.latency - len : 1);
    end
  endfunction

  function automatic void run_address_pipeline();
    int    m;
    int    limit;
    item_t it;
    while (ag_q.size() != 0 && (ra_work[ag_q[0]].ended || ra_work[ag_q[0]].killed))
    void'(ag_q.pop_front());
    if (ag_q.size() == 0) return;
    m  = ag_q[0];
    it = mid_item[m];
    if (!ra_work[m].started) begin
      if (cycle < ra_start_cycle[m] || (irq_req && !ra_work[m].entered)) return;
      ra_work[m].started = 1'b1;
      ra_begin[m] = cycle;
      return;
    end
    if (it.kind == K_FOF) limit = (it.fate == F_OK) ? it.vl : it.k;
    else if (it.fate == F_TRAP && !it.bus_error) limit = it.k;
    else limit = it.vl;
    if (ra_work[m].stop_req) begin
      end_access(m);
      return;
    end
    if (it.kind == K_STORE) begin
      ra_timer[m]++;
      if (ra_count[m] < limit && ra_timer[m] >= it.rate) begin
        ra_timer[m] = 0;
        ra_count[m]++;
      end
    end else begin
      ra_count[m] = ((cycle - ra_begin[m] + 1) * it.vl) /
          ((it.issue_len > 0) ? it.issue_len : it.latency);
      if (ra_count[m] > limit) ra_count[m] = limit;
    end
    if (ra_count[m] >= limit) end_access(m);
  endfunction

  // Write group of the next write of a slot, or -1
  function automatic int next_write_grp(int s);
    if (!live[s] || done[s] || writes_done[s] >= plan[s].nwrites) return -1;
    return plan[s].grps[writes_done[s]];
  endfunction

  // No older live slot still has to write the group
  function automatic logic waw_clear(int s, int grp);
    for (int o = 0; o < SLOTS; o++) begin
      if (o != s && live[o] && !done[o] && slot_seq[o] < slot_seq[s]) begin
        for (int w = writes_done[o]; w < plan[o].nwrites; w++)
        if (plan[o].grps[w] == grp) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic writes_pending(int s);
    for (int b = 0; b < BANKS; b++)
    if (req_valid[b] && !grant[b] && req_slot[b] == SLOT_W'(s)) return 1'b1;
    return (writes_done[s] < plan[s].nwrites);
  endfunction

  function automatic cpl_t make_cpl(int s);
    cpl_t c;
    c      = '0;
    c.slot = SLOT_W'(s);
    case (plan[s].kind)
      K_FP:    c.fflags = plan[s].fflags;
      K_ALU:   c.vxsat = plan[s].vxsat;
      K_SRET: begin
        c.has_scalar = 1'b1;
        c.scalar     = plan[s].scalar;
        if (plan[s].fate == F_TRAP) begin
          c.trap  = 1'b1;
          c.cause = CAUSE_HW_ERROR;
          c.tval  = plan[s].scalar;
        end
      end
      K_LOAD, K_FOF: begin
        if (ra_work[slot_mid_of[s]].stop) begin
          c.stopped = 1'b1;
          c.vstart  = ra_work[slot_mid_of[s]].vstart;
        end else if (plan[s].fate == F_TRAP) begin
          c.trap   = 1'b1;
          c.cause  = plan[s].cause;
          c.tval   = 64'h1000 + 64'(plan[s].k);
          c.vstart = ELEM_W'(plan[s].k);
        end else if (plan[s].fate == F_TRIM) begin
          c.trim   = 1'b1;
          c.vstart = ELEM_W'(plan[s].k);
        end
      end
      default: ;
    endcase
    return c;
  endfunction

  // RESET AND PER-CYCLE MODELS
  always @(posedge clk) begin
    if (rst) begin
      cycle    = 0;
      tag_busy = '0;
      next_tag = '0;
      tb_order.delete();
      seq_count      = 0;
      dv_vtype       = '{vill: 1'b1, default: '0};
      dv_vl          = '0;
      dv_vstart      = '0;
      fof_block      = 1'b0;
      csr_phase      = 0;
      csr_result     = '0;
      tail           = '0;
      last_tag       = -1;
      cand_valid     = 1'b0;
      cand           = default_item(K_ALU);
      cand_tag       = '0;
      cand_insn      = '0;
      st_cur         = -1;
      st_prog_done   = 1'b0;
      wr_busy_until  = 0;
      rd_busy_until  = 0;
      last_rsp_cycle = 0;
      rsp_hold_tag   = -1;
      rsp_hold_until = 0;
      fence_hold_tag = -1;
      fence_holding  = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        live[s] = 1'b0;
        done[s] = 1'b1;
        stop_seen[s] = 1'b0;
        writes_done[s] = 0;
        slot_seq[s] = 0;
        plan[s] = default_item(K_ALU);
      end
      for (int u = 0; u < NUM_FU; u++) unit_q[u].delete();
      for (int g = 0; g < NUM_GRPS; g++) begin
        vrf[g] = 64'(g);
        hist_seq[g].delete();
        hist_value[g].delete();
      end
      cap_stage0_valid = '0;
      cap_stage1_valid = '0;
      cap_stage2_valid = '0;
      committed_prev   = '0;
      req_valid          <= '0;
      req_slot           <= '0;
      req_grp            <= '0;
      undo.cap_valid     <= '0;
      undo.cap_slot      <= '0;
      undo.cap_grp       <= '0;
      undo.cap_cw        <= '0;
      undo.rst_ready     <= 1'b0;
      cpl_alu.valid      <= 1'b0;
      cpl_mul.valid      <= 1'b0;
      cpl_fpu.valid      <= 1'b0;
      cpl_perm.valid     <= 1'b0;
      cpl_ld.valid       <= 1'b0;
      cpl_st.valid       <= 1'b0;
      cpl_alu.cpl        <= '0;
      cpl_mul.cpl        <= '0;
      cpl_fpu.cpl        <= '0;
      cpl_perm.cpl       <= '0;
      cpl_ld.cpl         <= '0;
      cpl_st.cpl         <= '0;
      mctl.st_prog_valid <= 1'b0;
      mctl.st_prog_slot  <= '0;
      mctl.st_prog_count <= '0;
      mctl.st_prog_done  <= 1'b0;
      mctl.ld_done_valid <= 1'b0;
      mctl.ld_done_slot  <= '0;
      mctl.wr_idle       <= 1'b1;
      mctl.wr_owed       <= 1'b0;
      mctl.rd_idle       <= 1'b1;
      mctl.wr_unsent     <= '0;
      mctl.wr_burst_out  <= 1'b0;
      mctl.wr_beat_held  <= 1'b0;
      end_expect.delete();
      end_late.delete();
      end_seq.delete();
      seq_completed.delete();
      dq_count = 0;
      ag_q.delete();
      for (int m = 0; m < MIDS; m++) begin
        ra_work[m]  = '0;
        mid_wait[m] = 0;
      end
      csr.valid <= 1'b0;
      csr.addr  <= '0;
      csr.wen   <= 1'b0;
      csr.wdata <= '0;
      rsp_ready <= 1'b0;
      // offer an instruction in the first cycle after reset
      if (random_gen && !stop_generating) next_candidate();
    end else begin
      cycle++;

      // WRITE GRANTS OF THIS CYCLE
      for (int b = 0; b < BANKS; b++) begin
        if (grant[b]) begin
          int          s;
          int          g;
          logic [63:0] old_value;
          logic [63:0] new_value;
          s         = int'(req_slot[b]);
          g         = int'(req_grp[b]);
          old_value = vrf[g];
          new_value = {32'(cycle), 16'(slot_seq[s]), 16'(b)};
          vrf[g]    = new_value;
          hist_seq[g].push_back(slot_seq[s]);
          hist_value[g].push_back(new_value);
          writes_done[s]++;
          req_valid[b] <= 1'b0;
          if (undo.alloc[b]) begin
            cap_stage0_valid[b] = 1'b1;
            cap_stage0_slot[b]  = req_slot[b];
            cap_stage0_grp[b]   = req_grp[b];
            cap_stage0_cw[b]    = value_cw(old_value);
          end
        end
      end

      // UNDO RESTORE WRITES
      if (undo.rst_valid && undo.rst_ready) begin
        if (undo.rst_grp < GRP_W'(NUM_GRPS)) vrf[undo.rst_grp] = undo.rst_cw[0][63:0];
        else tb_fail("restore of a group never written");
      end
      undo.rst_ready <= (rnd(0, 3) != 0);

      // CAPTURES, TWO OR THREE CYCLES AFTER THE GRANT, IN ORDER PER BANK
      undo.cap_valid <= cap_stage2_valid;
      undo.cap_slot  <= cap_stage2_slot;
      undo.cap_grp   <= cap_stage2_grp;
      undo.cap_cw    <= cap_stage2_cw;
      cap_stage2_valid = cap_stage1_valid;
      cap_stage2_slot  = cap_stage1_slot;
      cap_stage2_grp   = cap_stage1_grp;
      cap_stage2_cw    = cap_stage1_cw;
      cap_stage1_valid = cap_stage0_valid;
      cap_stage1_slot  = cap_stage0_slot;
      cap_stage1_grp   = cap_stage0_grp;
      cap_stage1_cw    = cap_stage0_cw;
      cap_stage0_valid = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (cap_stage1_valid[b] && !cap_stage2_valid[b] && rnd(0, 1) == 1) begin
          cap_stage2_valid[b] = 1'b1;
          cap_stage2_slot[b]  = cap_stage1_slot[b];
          cap_stage2_grp[b]   = cap_stage1_grp[b];
          cap_stage2_cw[b]    = cap_stage1_cw[b];
          cap_stage1_valid[b] = 1'b0;
        end
      end

      // SQUASH
      if (ctl.squash_valid) begin
        if (ctl.squash_queued) begin
          drop_queued(int'(ctl.squash_dq_keep));
        end else begin
          drop_queued(0);
          squash_slots(ctl.squash_mask);
        end
      end

      // WINDOW ENTRY FROM THE QUEUE HEAD
      if (enter.valid && enter_head) begin
        take_slot(int'(tail));
        dq_count--;
      end
      for (int i = 0; i < dq_count; i++) begin
        int m;
        m = int'(MID_W'(tail + (SLOT_W + 1)'(i)));
        if (mid_wait[m] > 0) mid_wait[m]--;
      end

      // COMMIT COUNT PER CYCLE
      begin
        int newly;
        newly = $countones(ctl.committed & ~committed_prev);
        if (newly > max_new_commits) max_new_commits = newly;
        committed_prev = ctl.committed;
      end

      // DISPATCH
      if (disp.valid && disp.ready) begin
        int t;
        t = int'(disp.uop.tag);
        tb_order.push_back(t);
        tag_seq[t] = seq_count++;
        last_tag = t;
        tag_mem[t] = !disp.uop.irq_stop && !disp.uop.no_slot &&
                     (cand.kind == K_LOAD || cand.kind == K_FOF || cand.kind == K_STORE);
        if (disp.uop.irq_stop) begin
          // the offered instruction is dropped; the core re-issues after the handler
        end else begin
          if (cand.kind == K_VSET) begin
            dv_vl    = disp.uop.vl;
            dv_vtype = disp.uop.vtype;
          end
          if (cand.kind == K_CSR) begin
            csr_phase = 0;
          end else begin
            dv_vstart = '0;
          end
          if (cand.kind == K_FOF) begin
            fof_block = 1'b1;
            fof_tag   = disp.uop.tag;
          end
        end
        if (!disp.uop.no_slot) begin
          int m;
          m                    = int'(MID_W'(tail + (SLOT_W + 1)'(dq_count)));
          mid_item[m]          = cand;
          mid_uop[m]           = disp.uop;
          mid_seq[m]           = tag_seq[t];
          mid_wait[m]          = cand.queue_wait;
          mid_disp_cycle[m]    = cycle;
          tag_mid[t]           = m;
          enter_cycle[t]       = 0;
          ra_work[m]           = '0;
          ra_work[m].mem       = cand.kind inside {K_LOAD, K_FOF, K_STORE};
          ra_work[m].data_back = cand.kind == K_STORE;
          ra_work[m].bus_error = cand.bus_error;
          ra_count[m]          = 0;
          ra_timer[m]          = 0;
          ra_data_cycle[m]     = 0;
          ra_start_cycle[m]    = cycle + (random_gen ? rnd(0, ag_delay) : ag_delay);
          if (ra_work[m].mem) ag_q.push_back(m);
          if (cand.kind == K_STORE && cand.nwrites != 0) tb_fail("store with writes");
          if (enter.valid && enter_same) take_slot(m);
          else dq_count++;
        end
        next_candidate();
      end else if (!cand_valid) begin
        next_candidate();
      end

      // CSR ACCESS AHEAD OF ITS DISPATCH
      csr.valid <= 1'b0;
      if (csr_phase == 1) begin
        csr_result = csr.rdata;
        if (cand.csr_wen && cand.csr_addr == CSR_VSTART) dv_vstart = ELEM_W'(cand.csr_wdata);
        csr_phase = 2;
      end else if (cand_valid && cand.kind == K_CSR && csr_phase == 0 && ictl.window_empty &&
                   !irq_req && !ictl.irq_stop_next && !(rsp_valid && rsp_kind != RSP_FLAGS)) begin
        csr.valid <= 1'b1;
        csr.addr  <= 12'(cand.csr_addr);
        csr.wen   <= cand.csr_wen;
        csr.wdata <= cand.csr_wdata;
        csr_phase = 1;
      end

      // DISPATCH STATE RESTORE
      if (ictl.restore) begin
        dv_vtype  = ictl.arch_vtype;
        dv_vl     = ictl.arch_vl;
        dv_vstart = ictl.arch_vstart;
      end

      // RESPONSES SEEN BY THE CORE
      if (rsp_valid && rsp_ready) begin
        last_rsp_cycle = cycle;
        if (rsp_kind == RSP_EARLY) early_cycle[rsp_tag] = cycle;
        if (rsp_kind == RSP_RETIRE) begin
          int pos;
          retire_cycle[rsp_tag] = cycle;
          if (int'(rsp_tag) == rsp_hold_tag) rsp_hold_until = cycle + 40;
          if (int'(rsp_tag) == fence_hold_tag) fence_holding = 1'b1;
          pos = -1;
          foreach (tb_order[i]) if (tb_order[i] == int'(rsp_tag)) pos = i;
          if (pos != 0) tb_fail($sformatf("core sees tag %0d retire out of order", rsp_tag));
          if (pos >= 0) begin
            int cut;
            cut = (rsp_status == RET_DONE) ? pos + 1 : tb_order.size();
            for (int i = 0; i < cut; i++) begin
              tag_busy[tb_order[0]] = 1'b0;
              if (fof_block && tb_order[0] == int'(fof_tag)) fof_block = 1'b0;
              if (i > 0 && tb_order[0] == last_tag) last_tag = -1;
              void'(tb_order.pop_front());
            end
          end
          if (rsp_status != RET_DONE) begin
            trap_rsp_cycle   = cycle;
            last_trap_tag    = int'(rsp_tag);
            last_trap_status = int'(rsp_status);
            last_trap_cause  = int'(rsp_cause);
            last_trap_vstart = int'(rsp_vstart);
            if (rsp_status == RET_INTERRUPTED) begin
              irq_vstart_seen = int'(rsp_vstart);
              irq_req <= 1'b0;
            end
            check_vrf(tag_seq[rsp_tag]);
            // An access stopped in the queue before it started writes nothing and owes no event
            if (tag_mem[rsp_tag]) begin
              int m;
              m = tag_mid[rsp_tag];
              if (ra_work[m].entered || ra_work[m].started) begin
                int s;
                s = m % SLOTS;
                end_expect.push_back(int'(rsp_tag));
                end_late.push_back(
                    !ra_work[m].entered || (live[s] && !done[s] && slot_mid_of[s] == m));
                end_seq.push_back(mid_seq[m]);
              end
            end
          end
        end
      end

      // END EVENTS
      if (trim_end_valid) begin
        if (end_expect.size() == 0) begin
          tb_fail($sformatf("end event for tag %0d with no trapped access", trim_end_tag));
        end else begin
          if (end_expect[0] != int'(trim_end_tag))
            tb_fail($sformatf("end event for tag %0d, expected %0d", trim_end_tag, end_expect[0]));
          if (end_late[0] && !seq_completed.exists(end_seq[0]))
            tb_fail($sformatf("end event for tag %0d before its writes", trim_end_tag));
          void'(end_expect.pop_front());
          void'(end_late.pop_front());
          seq_completed.delete(end_seq[0]);
          void'(end_seq.pop_front());
        end
      end
      if (fence_ack) fence_holding = 1'b0;
      rsp_ready <= (rnd(0, 99) < p_ready) && cycle >= rsp_hold_until && !fence_holding;

      // STORE RELEASE SEEN BY THE STORE BUFFER
      if (mctl.rel_valid) begin
        if (int'(mctl.rel_count) > max_release) max_release = int'(mctl.rel_count);
        wr_busy_until = cycle + rnd(2, 25);
      end

      // RUN-AHEAD AND UNIT COMPLETIONS
      run_address_pipeline();
      for (int m = 0; m < MIDS; m++) begin
        if (ra_work[m].mem && ra_work[m].ended && cycle >= ra_data_cycle[m])
          ra_work[m].data_back = 1'b1;
      end
      drive_units();

      // WRITE REQUESTS FOR THE NEXT CYCLE
      // Each bank serves the oldest slot that asks, as the sequencer does, so
      // a writer stalled on the undo log never blocks an older one.
      for (int b = 0; b < BANKS; b++) begin
        int best;
        int best_grp;
        best     = -1;
        best_grp = 0;
        for (int s = 0; s < SLOTS; s++) begin
          int g;
          g = next_write_grp(s);
          if (g >= 0 && g % 2 == b && cycle - start_cycle[s] >= 1 &&
              cycle - start_cycle[s] >= plan[s].write_delay && rnd(
                  0, 2
              ) != 0 && waw_clear(
                  s, g
              ) && (best < 0 || slot_seq[s] < slot_seq[best])) begin
            best     = s;
            best_grp = g;
          end
        end
        req_valid[b] <= (best >= 0);
        req_slot[b]  <= SLOT_W'(best < 0 ? 0 : best);
        req_grp[b]   <= GRP_W'(best_grp);
      end

      // MEMORY STATUS
      begin
        logic loads_busy;
        logic stores_queued;
        loads_busy = 1'b0;
        for (int s = 0; s < SLOTS; s++)
        if (live[s] && !done[s] && (plan[s].kind == K_LOAD || plan[s].kind == K_FOF))
          loads_busy = 1'b1;
        for (int m = 0; m < MIDS; m++)
        if (ra_work[m].mem && ra_work[m].started && !ra_work[m].data_back && !ra_work[m].killed)
          loads_busy = 1'b1;
        // A store that has started its run-ahead holds store address entries
        // until it has its slot and has read its data, and only released
        // writes are owed.
        stores_queued = 1'b0;
        for (int m = 0; m < MIDS; m++)
        if (mid_item[m].kind == K_STORE && ra_work[m].started && !ra_work[m].entered &&
            !ra_work[m].killed)
          stores_queued = 1'b1;
        mctl.rd_idle <= !loads_busy && cycle >= rd_busy_until;
        mctl.wr_owed <= cycle < wr_busy_until;
        mctl.wr_idle <= cycle >= wr_busy_until && !stores_queued;
      end

      // WATCHDOG
      if (tb_order.size() != 0 && cycle - last_rsp_cycle > 4000) begin
        tb_fail("no response for 4000 cycles");
        for (int u = 0; u < NUM_FU; u++)
        if (unit_q[u].size() != 0)
          $display("  unit %0d head slot %0d (%0d queued)", u, unit_q[u][0], unit_q[u].size());
        for (int s = 0; s < SLOTS; s++)
        $display(
            "  slot %0d live %0d done %0d kind %0d writes %0d/%0d lat %0d start %0d",
            s,
            live[s],
            done[s],
            plan[s].kind,
            writes_done[s],
            plan[s].nwrites,
            plan[s].latency,
            start_cycle[s]
        );
        $display(
            "  req %b slot %0d %0d grp %0d %0d free %0d head %0d tail %0d state %0d rq %0d dq %0d",
            req_valid, req_slot[0], req_slot[1], req_grp[0], req_grp[1], undo.free_count,
            ctl.head_ptr, tail, dut.state, dut.rq_count, dq_count);
        last_rsp_cycle = cycle;
      end
    end
    // The dispatch side sees the tail of the last edge, as the sequencer's register would
    tail_out <= tail;
    ra       <= ra_work;
  end

  // QUEUED ACCESS STATUS
  // An R-channel error is known with its element once the load's reads are
  // back, unless a stop ended the load first.
  always_comb begin
    ra_t  q;
    logic err;
    q              = ra[mctl.q_mid];
    err            = q.bus_error && q.data_back && !q.stop && !q.killed;
    mctl.q_started = q.started && !q.killed;
    mctl.q_end     = q.ended && !q.killed;
    mctl.q_clean   = q.clean && !err;
    mctl.q_fault   = q.fault || err;
    mctl.q_stop    = q.stop;
    mctl.q_trim    = 1'b0;
    mctl.q_err     = err;
    mctl.q_cause   = q.cause;
    mctl.q_tval    = VA_W'(q.tval);
    mctl.q_vstart  = q.vstart;
    for (int m = 0; m < MIDS; m++) begin
      mctl.rd_open[m] = ra[m].mem && ra[m].started && !ra[m].data_back && !ra[m].killed;
      mctl.rd_fail[m] = ra[m].bus_error && ra[m].data_back && !ra[m].killed;
    end
  end

  // UNIT MODELS
  // Completion is in order within a unit. Loads and stores react to the stop
  // request, stores report translation progress.
  task automatic drive_units();
    cpl_t              c;
    logic [NUM_FU-1:0] fire;
    cpl_t              data [NUM_FU];
    fire = '0;
    for (int u = 0; u < NUM_FU; u++) data[u] = '0;

    // stop requests, named by memory id
    // An access whose requests have all been issued runs to completion.
    if (ctl.stop_valid) begin
      int m;
      m = int'(ctl.stop_mid);
      if (ra_work[m].entered) begin
        int s;
        s = m % SLOTS;
        if (live[s] && !done[s] && slot_mid_of[s] == m) begin
          if (!(plan[s].kind inside {K_LOAD, K_FOF, K_STORE}))
            tb_fail($sformatf("stop request for slot %0d, which is not a load or store", s));
          else if (!ra_work[m].ended) ra_work[m].stop_req = 1'b1;
        end
      end else if (ra_work[m].mem && ra_work[m].started && !ra_work[m].ended &&
                   !ra_work[m].killed && mid_item[m].kind != K_FOF) begin
        ra_work[m].stop_req = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++)
      if (live[s] && ra_work[slot_mid_of[s]].stop) stop_seen[s] = 1'b1;

    // load returned, sent ahead of its last writes in the queue tests
    mctl.ld_done_valid <= 1'b0;
    if (use_queue) begin
      for (int s = 0; s < SLOTS; s++) begin
        ra_t r;
        r = ra_work[slot_mid_of[s]];
        if (live[s] && !done[s] && plan[s].kind inside {K_LOAD, K_FOF} && !ld_done_sent[s] &&
            r.ended && r.clean && r.data_back && !r.bus_error && rnd(
                0, 2
            ) == 0) begin
          ld_done_sent[s] = 1'b1;
          mctl.ld_done_valid <= 1'b1;
          mctl.ld_done_slot  <= SLOT_W'(s);
          break;
        end
      end
    end

    for (int u = 0; u < NUM_FU; u++) begin
      if (u != int'(FU_ST) && unit_q[u].size() != 0) begin
        int   s;
        logic ready;
        s = unit_q[u][0];
        if (u == int'(FU_LD))
          ready = ra_work[slot_mid_of[s]].ended && ra_work[slot_mid_of[s]].data_back;
        else ready = cycle - start_cycle[s] >= plan[s].latency;
        if (live[s] && stop_seen[s]) writes_done[s] = plan[s].nwrites;
        if (live[s] && !writes_pending(s) && ready) begin
          fire[u] = 1'b1;
          data[u] = make_cpl(s);
          done[s] = 1'b1;
          if (ra_work[slot_mid_of[s]].mem) seq_completed[slot_seq[s]] = 1'b1;
          cpl_cycle_of_tag[int'(tag_of_slot(s))] = cycle;
          void'(unit_q[u].pop_front());
        end
      end
    end

    // store translation, reported for the oldest store in the window
    if (st_cur < 0 && unit_q[FU_ST].size() != 0) begin
      st_cur       = unit_q[FU_ST][0];
      st_prog_done = 1'b0;
    end
    if (st_cur >= 0) begin
      int  s;
      int  m;
      ra_t r;
      s = st_cur;
      m = slot_mid_of[s];
      r = ra_work[m];
      if (r.ended && (r.stop || r.fault)) begin
        c           = '0;
        c.slot      = SLOT_W'(s);
        c.trap      = r.fault;
        c.stopped   = r.stop;
        c.cause     = r.fault ? r.cause : '0;
        c.tval      = r.fault ? r.tval : '0;
        c.vstart    = r.vstart;
        fire[FU_ST] = 1'b1;
        data[FU_ST] = c;
      end else if (r.ended && !st_prog_done) begin
        st_prog_done  = 1'b1;
        st_done_cycle = cycle;
      end else if (st_prog_done && cycle - st_done_cycle >= plan[s].latency) begin
        c           = '0;
        c.slot      = SLOT_W'(s);
        fire[FU_ST] = 1'b1;
        data[FU_ST] = c;
      end
      mctl.st_prog_valid <= 1'b1;
      mctl.st_prog_slot  <= SLOT_W'(s);
      mctl.st_prog_count <= VL_W'(ra_count[m]);
      mctl.st_prog_done  <= st_prog_done;
      if (fire[FU_ST]) begin
        done[s] = 1'b1;
        seq_completed[slot_seq[s]] = 1'b1;
        cpl_cycle_of_tag[int'(tag_of_slot(s))] = cycle;
        void'(unit_q[FU_ST].pop_front());
        st_cur = -1;
        wr_busy_until = cycle + rnd(2, 25);
      end
    end else begin
      mctl.st_prog_valid <= 1'b0;
      mctl.st_prog_done  <= 1'b0;
    end

    cpl_alu.valid  <= fire[FU_ALU];
    cpl_alu.cpl    <= data[FU_ALU];
    cpl_mul.valid  <= fire[FU_MUL];
    cpl_mul.cpl    <= data[FU_MUL];
    cpl_fpu.valid  <= fire[FU_FPU];
    cpl_fpu.cpl    <= data[FU_FPU];
    cpl_perm.valid <= fire[FU_PERM];
    cpl_perm.cpl   <= data[FU_PERM];
    cpl_ld.valid   <= fire[FU_LD];
    cpl_ld.cpl     <= data[FU_LD];
    cpl_st.valid   <= fire[FU_ST];
    cpl_st.cpl     <= data[FU_ST];
  endtask

  function automatic logic [TAG_W-1:0] tag_of_slot(int s);
    return slot_tags[s];
  endfunction

  // After a trap every group holds the last value written by the trapping
  // instruction or an older one.
  function automatic void check_vrf(int trap_seq);
    for (int g = 0; g < NUM_GRPS; g++) begin
      logic [63:0] want;
      int          keep_seq  [$];
      logic [63:0] keep_value[$];
      want = 64'(g);
      foreach (hist_seq[g][i]) begin
        if (hist_seq[g][i] <= trap_seq) begin
          want = hist_value[g][i];
          keep_seq.push_back(hist_seq[g][i]);
          keep_value.push_back(hist_value[g][i]);
        end
      end
      if (vrf[g] != want)
        tb_fail($sformatf("group %0d holds %h after the trap, expected %h", g, vrf[g], want));
      hist_seq[g]   = keep_seq;
      hist_value[g] = keep_value;
    end
  endfunction

  // INTERRUPT AND FENCE GENERATORS
  int irq_cycle;
  int fence_cycle;

  always @(posedge clk) begin
    if (rst) begin
      irq_req       <= 1'b0;
      fence_req     <= 1'b0;
      fence_has_tag <= 1'b0;
      fence_tag     <= '0;
      irq_cycle   = 0;
      fence_cycle = 0;
    end else begin
      // the time limit runs from the request of every fence, directed ones too
      if (!fence_req) fence_cycle = cycle;
      if (random_gen && !stop_generating) begin
        if (!irq_req && csr_phase == 0 && rnd(0, 999) < p_irq) begin
          irq_req <= 1'b1;
          irq_cycle = cycle;
        end
        if (!fence_req && rnd(0, 999) < p_fence) begin
          fence_req     <= 1'b1;
          fence_has_tag <= (last_tag >= 0);
          fence_tag     <= TAG_W'(last_tag < 0 ? 0 : last_tag);
          fence_cycle = cycle;
        end
      end
      if (fence_req && fence_ack) begin
        fence_req <= 1'b0;
        fence_ack_cycle = cycle;
      end
      if (fence_req && !fence_ack && cycle - fence_cycle > 4000) begin
        tb_fail("fence not acknowledged in 4000 cycles");
        fence_cycle = cycle;
      end
    end
  end

  // DIRECTED HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int start;
    start = cycle;
    while ((tb_order.size() != 0 || cand_valid || script.size() != 0 || flags_pending ||
            fence_req || csr_phase != 0) && cycle - start < limit)
      @(posedge clk);
    if (cycle - start >= limit) tb_fail("window did not drain");
  endtask

  // An access kept after its trap sends its end event once its writes are done
  task automatic wait_ends(int limit);
    int start;
    start = cycle;
    while (end_expect.size() != 0 && cycle - start < limit) @(posedge clk);
  endtask

  function automatic void push(item_t it);
    script.push_back(it);
  endfunction

  function automatic item_t writer(kind_e kind, int latency, int g0, int g1);
    item_t it;
    it         = default_item(kind);
    it.latency = latency;
    it.nwrites = (g1 < 0) ? 1 : 2;
    it.grps[0] = g0;
    it.grps[1] = (g1 < 0) ? 0 : g1;
    return it;
  endfunction

  // TESTS
  task automatic test_trap_restore();
    item_t load;
    load      = writer(K_LOAD, 40, 1, -1);
    load.fate = F_TRAP;
    load.k    = 3;
    push(load);
    push(writer(K_ALU, 2, 2, 3));
    push(writer(K_ALU, 3, 3, 4));
    push(writer(K_LOAD, 5, 5, -1));
    push(writer(K_MUL, 4, 2, 7));
    wait_idle(2000);
    if (u_ref.trap_count != 1) tb_fail($sformatf("expected one trap, saw %0d", u_ref.trap_count));
    if (u_ref.restore_count < 6)
      tb_fail($sformatf("expected at least 6 restores, saw %0d", u_ref.restore_count));
    $display("trap latency from completion to response: %0d cycles",
             trap_rsp_cycle - trap_cpl_cycle);
    if (trap_rsp_cycle - trap_cpl_cycle > 38)
      tb_fail("trap response later than 38 cycles after the fault");
    push(writer(K_ALU, 2, 2, -1));
    push(default_item(K_FP));
    wait_idle(2000);
  endtask

  task automatic test_irq_load();
    item_t load;
    load         = default_item(K_LOAD);
    load.latency = 400;
    load.vl      = 64;
    push(load);
    push(writer(K_ALU, 2, 2, 3));
    push(writer(K_FP, 3, 4, -1));
    push(writer(K_LOAD, 5, 6, -1));
    wait_cycles(30);
    irq_req <= 1'b1;
    wait_idle(1000);
    if (u_ref.irq_count != 1)
      tb_fail($sformatf("expected one interrupt, saw %0d", u_ref.irq_count));
    if (trap_rsp_cycle - start_cycle[0] > 100) tb_fail("interrupt waited for the long load");
    push(writer(K_ALU, 2, 2, -1));
    push(default_item(K_STORE));
    wait_idle(1000);
  endtask

  task automatic test_irq_store();
    item_t store;
    store      = default_item(K_STORE);
    store.vl   = 64;
    store.rate = 4;
    push(default_item(K_ALU));
    push(store);
    push(writer(K_ALU, 2, 3, -1));
    wait_cycles(60);
    irq_req <= 1'b1;
    wait_idle(1000);
    if (u_ref.irq_count != 1)
      tb_fail($sformatf("expected one interrupt, saw %0d", u_ref.irq_count));
    if (max_release > irq_vstart_seen)
      tb_fail($sformatf("released %0d elements past the stop at %0d", max_release, irq_vstart_seen
              ));
    if (max_release == 0) tb_fail("store released nothing before the stop");
    if (irq_vstart_seen == 0 || irq_vstart_seen >= 64)
      tb_fail($sformatf("store stopped at %0d", irq_vstart_seen));
  endtask

  task automatic test_early_vset();
    item_t load;
    item_t vset;
    load         = default_item(K_LOAD);
    load.latency = 80;
    vset         = default_item(K_VSET);
    vset.vl      = 37;
    push(load);
    push(vset);
    push(default_item(K_ALU));
    wait_idle(1000);
    if (early_cycle[1] >= retire_cycle[0])
      tb_fail("early result did not overtake the load's retirement");
    if (early_cycle[1] >= cpl_cycle_of_tag[0])
      tb_fail("early result waited for the load to complete");
  endtask

  task automatic test_fence_young();
    item_t store;
    item_t load;
    store         = default_item(K_STORE);
    store.vl      = 8;
    load          = default_item(K_LOAD);
    load.latency  = 500;
    allow_younger = 1'b1;
    push(store);
    push(load);
    wait_cycles(6);
    fence_has_tag <= 1'b1;
    fence_tag     <= '0;
    fence_req     <= 1'b1;
    wait_idle(2000);
    if (u_ref.fence_count != 1) tb_fail("fence not acknowledged");
    if (fence_ack_cycle >= cpl_cycle_of_tag[1]) tb_fail("fence waited for the younger load");
  endtask

  task automatic test_multi_commit();
    item_t load;
    load         = default_item(K_LOAD);
    load.latency = 30;
    push(load);
    for (int i = 0; i < 6; i++) push(default_item(K_ALU));
    wait_idle(1000);
    $display("most slots committed in one cycle: %0d", max_new_commits);
    if (max_new_commits < 5) tb_fail("expected at least five commits in one cycle");
  endtask

  task automatic test_irq_idle();
    item_t csr_item;
    csr_item           = default_item(K_CSR);
    csr_item.csr_addr  = CSR_VSTART;
    csr_item.csr_wen   = 1'b1;
    csr_item.csr_wdata = 64'd5;
    push(csr_item);
    wait_idle(200);
    irq_req <= 1'b1;
    wait_cycles(3);
    push(default_item(K_ALU));
    wait_idle(200);
    if (u_ref.irq_count != 1) tb_fail("expected one interrupted response");
    if (irq_vstart_seen != 5)
      tb_fail($sformatf("interrupt vstart %0d, expected 5", irq_vstart_seen));
    push(default_item(K_ALU));
    wait_idle(200);
  endtask

  task automatic test_fof_sret_illegal();
    item_t fof;
    item_t sret;
    fof      = default_item(K_FOF);
    fof.vl   = 32;
    fof.fate = F_TRIM;
    fof.k    = 7;
    push(fof);
    push(default_item(K_ALU));
    wait_idle(500);
    if (dv_vl != 7) tb_fail($sformatf("dispatch vl %0d after the trim, expected 7", dv_vl));
    sret      = default_item(K_SRET);
    sret.fate = F_TRAP;
    push(default_item(K_FP));
    push(sret);
    push(writer(K_ALU, 1, 2, -1));
    wait_idle(500);
    push(default_item(K_ILLEGAL));
    push(writer(K_ALU, 1, 3, -1));
    wait_idle(500);
    if (u_ref.trap_count != 2) tb_fail($sformatf("expected two traps, saw %0d", u_ref.trap_count));
  endtask

  // Dispatch one instruction and return its tag
  task automatic issue_one(item_t it, output int tag);
    int count_before;
    count_before = seq_count;
    push(it);
    while (seq_count == count_before || script.size() != 0 || cand_valid) @(posedge clk);
    tag = last_tag;
  endtask

  // One CSR access on the commit port, checking the old value it returns
  task automatic csr_access(logic [11:0] addr, logic wen, logic [63:0] wdata, logic [63:0] want);
    item_t it;
    it           = default_item(K_CSR);
    it.csr_addr  = int'(addr);
    it.csr_wen   = wen;
    it.csr_wdata = wdata;
    push(it);
    wait_idle(500);
    csr_checks++;
    if (csr_result != want)
      tb_fail($sformatf("CSR %h read %0d, expected %0d", addr, csr_result, want));
  endtask

  function automatic item_t saturating(logic vxsat);
    item_t it;
    it       = writer(K_ALU, rnd(1, 6), rnd(0, NUM_GRPS - 1), -1);
    it.vxsat = vxsat;
    return it;
  endfunction

  task automatic test_csr_vxsat();
    item_t it;

    // every class without saturation
    for (int i = 0; i < 2 * SLOTS; i++) begin
      case (i % 7)
        0: it = writer(K_ALU, rnd(1, 8), i % NUM_GRPS, -1);
        1: it = writer(K_MUL, rnd(1, 8), i % NUM_GRPS, -1);
        2: it = writer(K_FP, rnd(1, 8), i % NUM_GRPS, -1);
        3: it = writer(K_PERM, rnd(1, 8), i % NUM_GRPS, -1);
        4: it = writer(K_LOAD, rnd(2, 20), i % NUM_GRPS, -1);
        5: it = default_item(K_STORE);
        default: it = default_item(K_SRET);
      endcase
      push(it);
    end
    wait_idle(2000);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h0);
    csr_access(CSR_VCSR, 1'b0, 64'h0, 64'h0);

    // saturation, then clear through vxsat
    push(saturating(1'b0));
    push(saturating(1'b1));
    push(saturating(1'b0));
    wait_idle(500);
    csr_access(CSR_VXSAT, 1'b1, 64'h0, 64'h1);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h0);

    // every slot reused after the saturating one
    for (int i = 0; i < 3 * SLOTS; i++) push(saturating(1'b0));
    wait_idle(2000);
    csr_access(CSR_VCSR, 1'b0, 64'h0, 64'h0);

    // vcsr writes, with the vxrm field belonging to issue
    csr_access(CSR_VCSR, 1'b1, 64'h1, 64'h0);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h1);
    csr_access(CSR_VCSR, 1'b1, 64'h6, 64'h1);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h0);
    csr_access(CSR_VCSR, 1'b1, 64'h7, 64'h0);
    csr_access(CSR_VCSR, 1'b0, 64'h0, 64'h1);

    // saturation, then clear through vcsr
    csr_access(CSR_VXSAT, 1'b1, 64'h2, 64'h1);
    push(saturating(1'b1));
    wait_idle(500);
    csr_access(CSR_VCSR, 1'b1, 64'h4, 64'h1);
    for (int i = 0; i < SLOTS + 3; i++) push(saturating(1'b0));
    wait_idle(2000);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h0);

    // set by a write, kept by clean instructions
    csr_access(CSR_VXSAT, 1'b1, 64'h1, 64'h0);
    for (int i = 0; i < SLOTS; i++) push(saturating(1'b0));
    wait_idle(2000);
    csr_access(CSR_VCSR, 1'b1, 64'h0, 64'h1);
    csr_access(CSR_VXSAT, 1'b0, 64'h0, 64'h0);
    if (csr_checks != 17) tb_fail($sformatf("%0d CSR checks ran, expected 17", csr_checks));
  endtask

  // The named instruction has sent its retirement response but not completed
  task automatic fence_on(item_t older, item_t named, item_t younger);
    int older_tag;
    int named_tag;
    int younger_tag;
    int start;
    issue_one(older, older_tag);
    issue_one(named, named_tag);
    issue_one(younger, younger_tag);
    start = cycle;
    while (retire_cycle[named_tag] == 0 && cycle - start < 500) @(posedge clk);
    if (retire_cycle[named_tag] == 0 || cpl_cycle_of_tag[named_tag] != 0) begin
      tb_fail($sformatf("tag %0d did not retire ahead of its completion", named_tag));
    end
    fence_has_tag <= 1'b1;
    fence_tag     <= TAG_W'(named_tag);
    fence_req     <= 1'b1;
    @(posedge clk);
    while (fence_req && cycle - start < 3000) @(posedge clk);
    if (fence_req) tb_fail("fence not acknowledged");
    if (fence_ack_cycle <= cpl_cycle_of_tag[named_tag] || cpl_cycle_of_tag[named_tag] == 0)
      tb_fail($sformatf(
              "fence ack in cycle %0d before tag %0d completed", fence_ack_cycle, named_tag));
    if (fence_ack_cycle <= cpl_cycle_of_tag[older_tag] || cpl_cycle_of_tag[older_tag] == 0)
      tb_fail($sformatf(
              "fence ack in cycle %0d before tag %0d completed", fence_ack_cycle, older_tag));
    if (cpl_cycle_of_tag[younger_tag] != 0 && fence_ack_cycle > cpl_cycle_of_tag[younger_tag])
      tb_fail($sformatf("fence waited for younger tag %0d", younger_tag));
    wait_idle(3000);
  endtask

  task automatic test_fence_settle();
    item_t older;
    item_t named;
    item_t younger;
    allow_younger = 1'b1;

    // multiply still running
    older = writer(K_PERM, 120, 1, -1);
    named = writer(K_MUL, 60, 2, -1);
    younger = writer(K_LOAD, 500, 3, -1);
    fence_on(older, named, younger);

    // FP instruction with its flags pending
    older        = writer(K_ALU, 90, 4, -1);
    named        = writer(K_FP, 150, 5, -1);
    named.fflags = 5'h3;
    younger      = writer(K_LOAD, 600, 6, -1);
    fence_on(older, named, younger);

    // store translated and answered, data still draining
    older         = writer(K_MUL, 40, 7, -1);
    named         = default_item(K_STORE);
    named.vl      = 12;
    named.latency = 200;
    younger       = writer(K_LOAD, 700, 8, -1);
    fence_on(older, named, younger);
    if (u_ref.fence_count != 3)
      tb_fail($sformatf("expected three fences, saw %0d", u_ref.fence_count));
  endtask

  // Eight long arithmetic instructions commit at once and hold the window
  task automatic fill_window(int latency);
    for (int i = 0; i < SLOTS; i++) push(writer(K_ALU, latency, i % NUM_GRPS, -1));
  endtask

  // Retirement of a tag while it still waits in the dispatch queue
  function automatic logic retired_queued(int tag);
    return retire_cycle[tag] != 0 && (enter_cycle[tag] == 0 || retire_cycle[tag] < enter_cycle[tag]);
  endfunction

  function automatic void expect_trap(int tag, ret_status_e status, int cause, int vstart);
    if (last_trap_tag != tag || last_trap_status != int'(status) || last_trap_cause != cause ||
        last_trap_vstart != vstart)
      tb_fail($sformatf(
              "last trap tag %0d status %0d cause %0d vstart %0d, expected %0d %0d %0d %0d",
              last_trap_tag,
              last_trap_status,
              last_trap_cause,
              last_trap_vstart,
              tag,
              status,
              cause,
              vstart
              ));
  endfunction

  task automatic test_queue_commit();
    item_t it;
    int    tags [$];
    int    tag;
    use_queue = 1'b1;
    fill_window(300);
    wait_cycles(12);
    it = writer(K_FP, 2, 9, -1);
    it.fflags = 5'h5;
    issue_one(it, tag);
    tags.push_back(tag);
    it = writer(K_LOAD, 40, 10, -1);
    it.issue_len = 10;
    issue_one(it, tag);
    tags.push_back(tag);
    it = default_item(K_STORE);
    it.vl = 12;
    issue_one(it, tag);
    tags.push_back(tag);
    issue_one(writer(K_MUL, 3, 11, -1), tag);
    tags.push_back(tag);
    issue_one(default_item(K_SRET), tag);
    wait_idle(3000);
    foreach (tags[i])
      if (!retired_queued(tags[i]))
        tb_fail($sformatf("tag %0d did not commit in the dispatch queue", tags[i]));
    if (retire_cycle[tag] <= enter_cycle[tag] || enter_cycle[tag] == 0)
      tb_fail("scalar-returning instruction retired without its slot");
    if (u_ref.trap_count != 0) tb_fail("unexpected trap");
  endtask

  task automatic test_queue_trap();
    item_t it;
    int    tag;
    int    young;
    use_queue = 1'b1;

    // load fault found ahead of the window
    fill_window(250);
    wait_cycles(12);
    it       = writer(K_LOAD, 30, 10, 11);
    it.fate  = F_TRAP;
    it.k     = 5;
    it.cause = CAUSE_LD_PAGE;
    issue_one(it, tag);
    issue_one(writer(K_ALU, 2, 10, -1), young);
    push(default_item(K_STORE));
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("load fault not taken in the dispatch queue");
    expect_trap(tag, RET_TRAP, CAUSE_LD_PAGE, 5);
    if (retire_cycle[young] != 0) tb_fail("instruction behind the trap retired");

    // store fault found ahead of the window
    fill_window(250);
    wait_cycles(12);
    it       = default_item(K_STORE);
    it.vl    = 20;
    it.fate  = F_TRAP;
    it.k     = 3;
    it.cause = CAUSE_ST_PAGE;
    issue_one(it, tag);
    push(writer(K_LOAD, 20, 12, -1));
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("store fault not taken in the dispatch queue");
    expect_trap(tag, RET_TRAP, CAUSE_ST_PAGE, 3);

    // illegal instruction
    fill_window(250);
    wait_cycles(12);
    issue_one(default_item(K_ILLEGAL), tag);
    push(writer(K_ALU, 2, 13, -1));
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("illegal instruction not trapped in the dispatch queue");
    expect_trap(tag, RET_TRAP, CAUSE_ILLEGAL, 0);

    // an R-channel error found ahead of the window
    fill_window(150);
    wait_cycles(12);
    it           = writer(K_LOAD, 30, 14, -1);
    it.fate      = F_TRAP;
    it.k         = 7;
    it.cause     = CAUSE_LD_ACCESS;
    it.bus_error = 1'b1;
    issue_one(it, tag);
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("bus error not taken in the dispatch queue");
    expect_trap(tag, RET_TRAP, CAUSE_LD_ACCESS, 7);
    wait_ends(3000);
    if (u_ref.trap_count != 4) tb_fail($sformatf("expected four traps, saw %0d", u_ref.trap_count));
  endtask

  // A load at the commit point holds its slot behind a committed FP
  // instruction that writes the load's destination only at its end. The
  // load's R-channel error is answered from the queued status, ahead of the
  // writes it owes, and the load keeps its slot to finish them.
  task automatic test_slot_read_error();
    item_t fp;
    item_t load;
    int    fp_tag;
    int    tag;
    int    young;
    int    m;
    int    start;
    int    err_cycle;
    fp             = writer(K_FP, 300, 6, -1);
    fp.write_delay = 290;
    issue_one(fp, fp_tag);
    load           = writer(K_LOAD, 30, 6, 7);
    load.issue_len = 5;
    load.fate      = F_TRAP;
    load.k         = 5;
    load.cause     = CAUSE_LD_ACCESS;
    load.bus_error = 1'b1;
    issue_one(load, tag);
    issue_one(writer(K_ALU, 2, 8, -1), young);
    m     = tag_mid[tag];
    start = cycle;
    while (!ra[m].data_back && cycle - start < 1000) @(posedge clk);
    err_cycle = cycle;
    while (retire_cycle[tag] == 0 && cycle - start < 1000) @(posedge clk);
    $display("trap response %0d cycles after the read error is known",
             retire_cycle[tag] - err_cycle);
    if (retire_cycle[tag] == 0 || retire_cycle[tag] - err_cycle > 20)
      tb_fail("read error in the slot not answered within 20 cycles");
    if (cpl_cycle_of_tag[tag] != 0) tb_fail("the load completed before its trap response");

    // the fence waits for the writes the load still owes
    fence_has_tag <= 1'b1;
    fence_tag     <= TAG_W'(tag);
    fence_req     <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (fence_req && cycle - start < 3000) @(posedge clk);
    if (fence_req) tb_fail("fence not acknowledged");
    if (cpl_cycle_of_tag[tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[tag])
      tb_fail($sformatf("fence ack in cycle %0d before the load completed", fence_ack_cycle));
    wait_idle(3000);
    expect_trap(tag, RET_TRAP, CAUSE_LD_ACCESS, 5);
    if (u_ref.trap_count != 1) tb_fail($sformatf("expected one trap, saw %0d", u_ref.trap_count));
    if (u_ref.kept_count != 1) tb_fail("the load did not keep its slot");
  endtask

  task automatic test_queue_irq();
    item_t it;
    int    tag;
    int    young;
    use_queue = 1'b1;

    // a queued load stopped in its run-ahead
    fill_window(300);
    wait_cycles(12);
    it           = writer(K_LOAD, 200, 10, -1);
    it.vl        = 64;
    it.issue_len = 160;
    issue_one(it, tag);
    issue_one(writer(K_ALU, 2, 11, -1), young);
    wait_cycles(40);
    irq_req <= 1'b1;
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("load not stopped in the dispatch queue");
    if (last_trap_tag != tag || last_trap_status != int'(RET_INTERRUPTED) ||
        last_trap_vstart == 0 || last_trap_vstart >= 64)
      tb_fail($sformatf("load stopped at %0d", last_trap_vstart));
    if (retire_cycle[young] != 0) tb_fail("instruction behind the stop retired");

    // a queued store stopped in its translation, behind committed queued work
    fill_window(300);
    wait_cycles(12);
    push(writer(K_ALU, 2, 12, -1));
    it      = default_item(K_STORE);
    it.vl   = 64;
    it.rate = 3;
    issue_one(it, tag);
    wait_cycles(30);
    irq_req <= 1'b1;
    wait_idle(3000);
    if (!retired_queued(tag)) tb_fail("store not stopped in the dispatch queue");
    if (last_trap_tag != tag || last_trap_vstart == 0 || last_trap_vstart >= 64)
      tb_fail($sformatf("store stopped at %0d", last_trap_vstart));

    // a queued load not yet taken by the address pipeline
    ag_delay = 30;
    fill_window(300);
    wait_cycles(12);
    issue_one(writer(K_LOAD, 40, 13, -1), tag);
    irq_req <= 1'b1;
    wait_idle(3000);
    expect_trap(tag, RET_INTERRUPTED, 0, 0);
    ag_delay = 0;

    // a queued scalar-returning instruction
    fill_window(300);
    wait_cycles(12);
    issue_one(default_item(K_SRET), tag);
    wait_cycles(5);
    irq_req <= 1'b1;
    wait_idle(3000);
    expect_trap(tag, RET_INTERRUPTED, 0, 0);
    if (u_ref.irq_count != 4)
      tb_fail($sformatf("expected four interrupts, saw %0d", u_ref.irq_count));
  endtask

  // Two accesses trimmed in the dispatch queue leave the window in one cycle
  task automatic test_queue_two_trims();
    item_t it;
    int    tag;
    use_queue = 1'b1;
    fill_window(200);
    wait_cycles(12);
    it       = default_item(K_STORE);
    it.vl    = 16;
    it.fate  = F_TRAP;
    it.k     = 3;
    it.cause = CAUSE_ST_PAGE;
    issue_one(it, tag);
    wait_idle(1000);
    expect_trap(tag, RET_TRAP, CAUSE_ST_PAGE, 3);
    it           = writer(K_LOAD, 20, 3, -1);
    it.issue_len = 5;
    it.fate      = F_TRAP;
    it.k         = 2;
    issue_one(it, tag);
    wait_idle(1000);
    expect_trap(tag, RET_TRAP, CAUSE_LD_PAGE, 2);
    wait_cycles(300);
  endtask

  // A fence naming a store that committed in the dispatch queue and whose
  // response the core still holds back
  task automatic test_queue_fence();
    item_t it;
    int    tag;
    int    start;
    use_queue     = 1'b1;
    allow_younger = 1'b1;
    fill_window(300);
    wait_idle(200);
    p_ready    = 0;
    it         = default_item(K_STORE);
    it.vl      = 8;
    it.latency = 100;
    issue_one(it, tag);
    wait_cycles(30);
    fence_has_tag <= 1'b1;
    fence_tag     <= TAG_W'(tag);
    fence_req     <= 1'b1;
    wait_cycles(5);
    p_ready = 100;
    start   = cycle;
    while (fence_req && cycle - start < 3000) @(posedge clk);
    if (fence_req) tb_fail("fence not acknowledged");
    if (!retired_queued(tag)) tb_fail("store did not commit in the dispatch queue");
    if (cpl_cycle_of_tag[tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[tag])
      tb_fail($sformatf("fence ack in cycle %0d before the store completed", fence_ack_cycle));
    wait_idle(3000);
  endtask

  // A fence naming a store that is still in the issue queue when the fence
  // arrives, or that left it a few cycles earlier. Shift is the dispatch
  // cycle of the store relative to the fence request.
  task automatic test_fence_issue_queue();
    allow_younger = 1'b1;
    for (int shift = -4; shift <= 8; shift++) begin
      item_t vset;
      item_t store;
      int    vset_tag;
      int    tag;
      int    start;
      vset       = default_item(K_VSET);
      vset.vl    = 8;
      store      = default_item(K_STORE);
      store.vl   = 8;
      store.rate = 2;
      issue_one(vset, vset_tag);
      disp_hold_until = cycle + 10000;
      push(store);
      while (!cand_valid || script.size() != 0) @(posedge clk);
      tag = int'(cand_tag);
      if (shift < 0) begin
        disp_hold_until = 0;
        wait_cycles(-shift);
      end
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(tag);
      fence_req     <= 1'b1;
      @(posedge clk);
      if (shift >= 0) begin
        wait_cycles(shift);
        disp_hold_until = 0;
      end
      start = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("shift %0d: fence not acknowledged", shift));
      if (cpl_cycle_of_tag[tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[tag])
        tb_fail(
            $sformatf(
            "shift %0d: fence ack in cycle %0d before the store completed", shift, fence_ack_cycle
            ));
      if (retire_cycle[tag] == 0 || fence_ack_cycle < retire_cycle[tag])
        tb_fail($sformatf(
                "shift %0d: fence ack in cycle %0d before the store retired", shift, fence_ack_cycle
                ));
      wait_idle(3000);
      cpl_cycle_of_tag[tag] = 0;
      retire_cycle[tag]     = 0;
    end
    if (u_ref.fence_count != 13)
      tb_fail($sformatf("expected 13 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence naming a store in the issue queue that the core kills before it
  // dispatches. The ack waits only for the older store.
  task automatic test_fence_kill();
    allow_younger = 1'b1;
    for (int delay = 0; delay <= 3; delay++) begin
      item_t older;
      item_t store;
      int    older_tag;
      int    tag;
      int    start;
      older      = default_item(K_STORE);
      older.vl   = 32;
      older.rate = 3;
      store      = default_item(K_STORE);
      store.vl   = 8;
      issue_one(older, older_tag);
      disp_hold_until = cycle + 10000;
      push(store);
      while (!cand_valid || script.size() != 0) @(posedge clk);
      tag = int'(cand_tag);
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(tag);
      fence_req     <= 1'b1;
      @(posedge clk);
      wait_cycles(delay);
      // away from the clock edge, so that commit and the reference see the same queue
      @(negedge clk);
      cand_valid      = 1'b0;
      tag_busy[tag]   = 1'b0;
      disp_hold_until = 0;
      start           = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("delay %0d: fence not acknowledged after the kill", delay));
      if (cpl_cycle_of_tag[older_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[older_tag])
        tb_fail($sformatf(
                "delay %0d: fence ack in cycle %0d before the older store completed",
                delay,
                fence_ack_cycle
                ));
      wait_idle(3000);
      cpl_cycle_of_tag[older_tag] = 0;
    end
    if (u_ref.fence_count != 4) tb_fail($sformatf("expected 4 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence raised in the cycle in which its named store is accepted, which
  // the issue queue shows from the next cycle. The store dispatches 1 to 4
  // cycles after the request, alone and then behind a short load that is
  // still running.
  task automatic test_fence_accept();
    allow_younger = 1'b1;
    for (int round = 0; round < 8; round++) begin
      item_t older;
      item_t store;
      int    older_tag;
      int    tag;
      int    start;
      older_tag = -1;
      if (round >= 4) begin
        older = writer(K_LOAD, 12, 1, -1);
        issue_one(older, older_tag);
      end
      store         = default_item(K_STORE);
      store.vl      = 8;
      store.rate    = 2;
      store.latency = 20;

      // away from the clock edge, so that commit and the reference see the same queue
      @(negedge clk);
      tag = int'(take_tag());
      tag_busy[tag] = 1'b1;
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(tag);
      fence_req     <= 1'b1;
      @(negedge clk);
      cand            = store;
      cand_tag        = TAG_W'(tag);
      cand_insn       = kind_insn(K_STORE, $urandom);
      cand_valid      = 1'b1;
      disp_hold_until = cycle + round % 4;

      start = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("round %0d: fence not acknowledged", round));
      if (cpl_cycle_of_tag[tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[tag])
        tb_fail($sformatf(
                "round %0d: fence ack in cycle %0d before the store completed", round,
                fence_ack_cycle
                ));
      if (retire_cycle[tag] == 0 || fence_ack_cycle < retire_cycle[tag])
        tb_fail($sformatf(
                "round %0d: fence ack in cycle %0d before the store retired", round, fence_ack_cycle
                ));
      if (older_tag >= 0 &&
          (cpl_cycle_of_tag[older_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[older_tag]))
        tb_fail($sformatf(
                "round %0d: fence ack in cycle %0d before the older load completed", round,
                fence_ack_cycle
                ));
      wait_idle(3000);
      cpl_cycle_of_tag[tag] = 0;
      retire_cycle[tag]     = 0;
      if (older_tag >= 0) cpl_cycle_of_tag[older_tag] = 0;
    end
    if (u_ref.fence_count != 8) tb_fail($sformatf("expected 8 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence raised in the cycle in which its named instruction is accepted
  // and removed by a kill, so that it never shows in the issue queue. An older
  // add has retired but the core holds its response back, and a committed
  // store waits in the issue queue. In rounds 0 to 3 the kill names the
  // accepted instruction, in rounds 4 to 7 an uncommitted entry behind the
  // store. The store dispatches 0 to 3 cycles after the first cycle of the
  // request.
  task automatic test_fence_kill_accept();
    allow_younger = 1'b1;
    for (int round = 0; round < 8; round++) begin
      item_t store;
      int    held_tag;
      int    store_tag;
      int    extra_tag;
      int    tag;
      int    start;
      p_ready = 0;
      issue_one(writer(K_ALU, 2, 1, -1), held_tag);
      store         = default_item(K_STORE);
      store.vl      = 8;
      store.rate    = 2;
      store.latency = 20;
      disp_hold_until = cycle + 10000;
      push(store);
      while (!cand_valid || script.size() != 0) @(posedge clk);
      store_tag = int'(cand_tag);
      wait_cycles(4);

      // away from the clock edge, so that commit and the reference see the same queue
      @(negedge clk);
      if (round >= 4) begin
        extra_tag           = int'(take_tag());
        tag_busy[extra_tag] = 1'b1;
        iq_extra_tag        = TAG_W'(extra_tag);
        iq_extra_valid      = 1'b1;
        @(negedge clk);
      end
      tag = int'(take_tag());
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(tag);
      fence_req     <= 1'b1;
      accept_kill     = 1'b1;
      accept_kill_tag = TAG_W'(tag);
      disp_hold_until = cycle + round % 4;
      @(negedge clk);
      accept_kill    = 1'b0;
      iq_extra_valid = 1'b0;
      if (round >= 4) tag_busy[extra_tag] = 1'b0;

      wait_cycles(40);
      if (!fence_req)
        tb_fail($sformatf("round %0d: fence ack in cycle %0d while an older response is held",
                          round, fence_ack_cycle));
      p_ready = 100;
      start   = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("round %0d: fence not acknowledged", round));
      if (retire_cycle[held_tag] == 0 || fence_ack_cycle < retire_cycle[held_tag])
        tb_fail($sformatf("round %0d: fence ack in cycle %0d before the held add retired", round,
                          fence_ack_cycle));
      if (retire_cycle[store_tag] == 0 || fence_ack_cycle < retire_cycle[store_tag])
        tb_fail($sformatf("round %0d: fence ack in cycle %0d before the older store retired",
                          round, fence_ack_cycle));
      if (cpl_cycle_of_tag[store_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[store_tag])
        tb_fail($sformatf("round %0d: fence ack in cycle %0d before the older store completed",
                          round, fence_ack_cycle));
      wait_idle(3000);
      retire_cycle[held_tag]      = 0;
      retire_cycle[store_tag]     = 0;
      cpl_cycle_of_tag[held_tag]  = 0;
      cpl_cycle_of_tag[store_tag] = 0;
    end
    if (u_ref.fence_count != 8) tb_fail($sformatf("expected 8 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence naming an arithmetic instruction that completes long before the
  // slow load ahead of it, raised 1 to 6 cycles after its dispatch. Its
  // retirement response follows the load's. In hold mode 1 the core takes no
  // response for 60 cycles once the load has completed, and in mode 2 for 40
  // cycles once it has taken the load's, which leaves the named response
  // offered.
  task automatic fence_on_response(int hold);
    allow_younger = 1'b1;
    for (int gap = 1; gap <= 6; gap++) begin
      item_t load;
      item_t named;
      int    load_tag;
      int    named_tag;
      int    start;
      load  = writer(K_LOAD, 40, 1, -1);
      named = writer(K_ALU, 2, 2, -1);
      issue_one(load, load_tag);
      issue_one(named, named_tag);
      wait_cycles(gap - 1);
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(named_tag);
      fence_req     <= 1'b1;
      @(posedge clk);
      if (hold == 1) begin
        p_ready = 0;
        start   = cycle;
        while (cpl_cycle_of_tag[load_tag] == 0 && cycle - start < 500) @(posedge clk);
        wait_cycles(60);
        if (!fence_req || retire_cycle[named_tag] != 0)
          tb_fail($sformatf("gap %0d: fence ack or retirement while responses are held", gap));
        p_ready = 100;
      end else if (hold == 2) begin
        rsp_hold_tag = load_tag;
        start        = cycle;
        while (retire_cycle[load_tag] == 0 && cycle - start < 500) @(posedge clk);
        wait_cycles(30);
        if (!fence_req || retire_cycle[named_tag] != 0 || !rsp_valid)
          tb_fail($sformatf(
                  "gap %0d: fence ack or retirement while the named response is held", gap));
        rsp_hold_tag = -1;
      end
      start = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("gap %0d: fence not acknowledged", gap));
      if (retire_cycle[named_tag] == 0 || fence_ack_cycle < retire_cycle[named_tag])
        tb_fail($sformatf(
                "gap %0d: fence ack in cycle %0d before the named retirement in cycle %0d", gap,
                fence_ack_cycle, retire_cycle[named_tag]
                ));
      if (retire_cycle[load_tag] == 0 || fence_ack_cycle < retire_cycle[load_tag])
        tb_fail($sformatf("gap %0d: fence ack in cycle %0d before the load retired", gap,
                          fence_ack_cycle));
      wait_idle(3000);
      cpl_cycle_of_tag[load_tag] = 0;
      retire_cycle[load_tag]     = 0;
      retire_cycle[named_tag]    = 0;
    end
  endtask

  task automatic test_fence_rsp_ready();
    fence_on_response(0);
    if (u_ref.fence_count != 6) tb_fail($sformatf("expected 6 fences, saw %0d", u_ref.fence_count));
  endtask

  task automatic test_fence_rsp_held();
    fence_on_response(1);
    fence_on_response(2);
    if (u_ref.fence_count != 12)
      tb_fail($sformatf("expected 12 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence naming an instruction that has retired while the core holds back
  // the retirement responses of younger ones. In rounds 0 and 1 the named
  // instruction has left its slot, with one and then two younger responses
  // held. In round 2 it still runs in its slot, and the ack follows its
  // completion.
  task automatic test_fence_young_rsp();
    allow_younger = 1'b1;
    for (int round = 0; round < 3; round++) begin
      int named_tag;
      int young_tags[$];
      int start;
      young_tags.delete();
      if (round < 2) begin
        issue_one(writer(K_ALU, 2, 1, -1), named_tag);
        wait_idle(3000);
      end else begin
        issue_one(writer(K_MUL, 80, 1, -1), named_tag);
        start = cycle;
        while (retire_cycle[named_tag] == 0 && cycle - start < 500) @(posedge clk);
      end
      p_ready = 0;
      for (int i = 0; i < ((round == 0) ? 1 : 2); i++) begin
        int tag;
        issue_one(writer(K_ALU, 2, 2 + i, -1), tag);
        young_tags.push_back(tag);
      end
      wait_cycles(10);
      if (!rsp_valid) tb_fail($sformatf("round %0d: no younger response held", round));
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(named_tag);
      fence_req     <= 1'b1;
      @(posedge clk);
      start = cycle;
      while (fence_req && cycle - start < 300) @(posedge clk);
      if (fence_req)
        tb_fail($sformatf("round %0d: fence waits for younger retirement responses", round));
      else if (cpl_cycle_of_tag[named_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[named_tag])
        tb_fail($sformatf(
                "round %0d: fence ack in cycle %0d before the named instruction completed",
                round,
                fence_ack_cycle
                ));
      foreach (young_tags[i])
      if (retire_cycle[young_tags[i]] != 0)
        tb_fail($sformatf("round %0d: younger tag %0d retired while responses were held", round,
                          young_tags[i]));
      p_ready = 100;
      wait_idle(3000);
      retire_cycle[named_tag]     = 0;
      cpl_cycle_of_tag[named_tag] = 0;
      foreach (young_tags[i]) retire_cycle[young_tags[i]] = 0;
    end
    if (u_ref.fence_count != 3) tb_fail($sformatf("expected 3 fences, saw %0d", u_ref.fence_count));
  endtask

  // A fence naming a tag that the core has given again while the earlier
  // holder, a slow multiply that has retired, still runs. A slow add X is
  // dispatched between the two holders, and the ack must follow it. In round 0
  // the new holder is a vsetvl, in round 1 an add in a lower slot than the
  // multiply, and in round 2 a vsetvl dispatched while the multiply still
  // waits in the dispatch queue, with the fence raised once it has its slot.
  task automatic test_fence_tag_reuse();
    allow_younger = 1'b1;
    for (int round = 0; round < 3; round++) begin
      item_t named;
      int    old_tag;
      int    x_tag;
      int    named_tag;
      int    start;
      if (round == 1) begin
        // the multiply takes the last slot and the add wraps to a lower one
        while (tail[SLOT_W-1:0] != SLOT_W'(SLOTS - 1)) begin
          int tag;
          issue_one(writer(K_ALU, 1, 9, -1), tag);
        end
        wait_idle(3000);
      end
      if (round == 2) begin
        use_queue = 1'b1;
        fill_window(300);
        wait_cycles(12);
      end
      issue_one(writer(K_MUL, 200, 1, -1), old_tag);
      if (round == 2) enter_cycle[old_tag] = 0;
      start = cycle;
      while (retire_cycle[old_tag] == 0 && cycle - start < 500) @(posedge clk);
      issue_one(writer(K_ALU, 400, 2, -1), x_tag);
      retire_cycle[old_tag] = 0;
      next_tag              = TAG_W'(old_tag);
      named                 = (round == 1) ? writer(K_ALU, 2, 3, -1) : default_item(K_VSET);
      issue_one(named, named_tag);
      if (named_tag != old_tag) tb_fail($sformatf("round %0d: tag %0d not reused", round, old_tag));
      start = cycle;
      while (retire_cycle[named_tag] == 0 && cycle - start < 500) @(posedge clk);
      if (round == 2) begin
        if (enter_cycle[old_tag] != 0)
          tb_fail("round 2: the multiply took its slot before the tag was given again");
        while (enter_cycle[old_tag] == 0 && cycle - start < 1000) @(posedge clk);
      end
      wait_cycles(5);
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(named_tag);
      fence_req     <= 1'b1;
      @(posedge clk);
      start = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("round %0d: fence not acknowledged", round));
      if (cpl_cycle_of_tag[x_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[x_tag])
        tb_fail($sformatf(
                "round %0d: fence ack in cycle %0d before the add between the holders completed",
                round,
                fence_ack_cycle
                ));
      wait_idle(3000);
      use_queue = 1'b0;
      cpl_cycle_of_tag[x_tag]     = 0;
      cpl_cycle_of_tag[named_tag] = 0;
      retire_cycle[x_tag]         = 0;
      retire_cycle[named_tag]     = 0;
    end
    if (u_ref.fence_count != 3) tb_fail($sformatf("expected 3 fences, saw %0d", u_ref.fence_count));
  endtask

  // Wait until the unit is inside a trap or stop sequence, which flushes the
  // issue queue from the event until the response has been transferred
  task automatic wait_trap_sequence(string what, int limit);
    int start;
    start = cycle;
    while (!ictl.flush && cycle - start < limit) @(posedge clk);
    if (!ictl.flush) tb_fail($sformatf("%s: no trap sequence", what));
  endtask

  task automatic raise_fence(int tag);
    fence_has_tag <= 1'b1;
    fence_tag     <= TAG_W'(tag);
    fence_req     <= 1'b1;
    @(posedge clk);
  endtask

  // A fence names a store while the core takes no response from the store's
  // retirement to the ack, so the responses of a younger add and of a younger
  // event are held. The event is a load fault at element 3 (mode 0), a store
  // fault at element 3 (mode 1), an add stopped before it starts (mode 2) or
  // a long load stopped in its run (mode 3). With early 0 the fence comes
  // right after the store's dispatch and the event later. Otherwise the event
  // is taken first and the fence arrives inside its sequence, with the store
  // still running in its slot (early 1) or gone (early 2).
  task automatic fence_over_young_event(int mode, int early);
    item_t store;
    item_t event_item;
    int    store_tag;
    int    add_tag;
    int    event_tag;
    int    request;
    int    start;
    string what;
    what            = $sformatf("mode %0d early %0d", mode, early);
    allow_younger   = 1'b1;
    store           = default_item(K_STORE);
    store.vl        = 8;
    store.rate      = 2;
    store.latency   = (early == 1) ? 300 : 20;
    event_item      = writer(K_LOAD, 30, 3, -1);
    event_item.fate = F_TRAP;
    event_item.k    = 3;
    if (mode == 1) begin
      event_item       = default_item(K_STORE);
      event_item.vl    = 16;
      event_item.rate  = 2;
      event_item.fate  = F_TRAP;
      event_item.k     = 3;
      event_item.cause = CAUSE_ST_PAGE;
    end else if (mode == 2) begin
      event_item = writer(K_ALU, 2, 4, -1);
    end else if (mode == 3) begin
      event_item         = writer(K_LOAD, 400, 5, -1);
      event_item.vl      = 64;
      event_item.latency = 400;
    end

    issue_one(store, store_tag);
    fence_hold_tag = store_tag;
    request        = cycle + 1;
    if (early == 0) begin
      fence_has_tag <= 1'b1;
      fence_tag     <= TAG_W'(store_tag);
      fence_req     <= 1'b1;
    end
    issue_one(writer(K_ALU, 2, 2, -1), add_tag);
    if (early == 2) begin
      start = cycle;
      while (cpl_cycle_of_tag[store_tag] == 0 && cycle - start < 500) @(posedge clk);
      wait_cycles(5);
    end
    if (mode == 2) begin
      start = cycle;
      while (retire_cycle[store_tag] == 0 && cycle - start < 500) @(posedge clk);
      irq_req <= 1'b1;
      issue_one(event_item, event_tag);
    end else begin
      issue_one(event_item, event_tag);
      if (mode == 3) begin
        wait_cycles(30);
        irq_req <= 1'b1;
      end
    end
    if (early != 0) begin
      wait_trap_sequence(what, 1000);
      wait_cycles(5);
      request = cycle + 1;
      raise_fence(store_tag);
    end

    start = cycle;
    while (fence_req && cycle - start < 1500) @(posedge clk);
    if (!fence_req)
      $display("%s: ack in cycle %0d of the request", what, fence_ack_cycle - request + 1);
    if (fence_req) begin
      tb_fail($sformatf("%s: fence not acknowledged while the core holds younger responses", what));
      fence_hold_tag = -1;
      fence_holding  = 1'b0;
      while (fence_req && cycle - start < 5000) @(posedge clk);
    end else begin
      if (cpl_cycle_of_tag[store_tag] == 0 || fence_ack_cycle <= cpl_cycle_of_tag[store_tag])
        tb_fail($sformatf("%s: fence ack in cycle %0d before the store completed", what,
                          fence_ack_cycle));
      if (retire_cycle[add_tag] != 0 || retire_cycle[event_tag] != 0)
        tb_fail($sformatf("%s: a younger response was taken before the ack", what));
    end
    fence_hold_tag = -1;
    wait_idle(5000);
    if (mode < 2) begin
      expect_trap(event_tag, RET_TRAP, (mode == 1) ? CAUSE_ST_PAGE : CAUSE_LD_PAGE, 3);
    end else if (last_trap_tag != event_tag || last_trap_status != int'(RET_INTERRUPTED)) begin
      tb_fail($sformatf("%s: last event at tag %0d status %0d, expected an interrupt at tag %0d",
                        what, last_trap_tag, last_trap_status, event_tag));
    end
    cpl_cycle_of_tag[store_tag] = 0;
    retire_cycle[store_tag]     = 0;
    retire_cycle[add_tag]       = 0;
    retire_cycle[event_tag]     = 0;
  endtask

  task automatic test_fence_young_trap();
    for (int mode = 0; mode < 2; mode++)
    for (int early = 0; early < 3; early++) fence_over_young_event(mode, early);
    if (u_ref.fence_count != 6) tb_fail($sformatf("expected 6 fences, saw %0d", u_ref.fence_count));
    if (u_ref.trap_count != 6) tb_fail($sformatf("expected 6 traps, saw %0d", u_ref.trap_count));
  endtask

  task automatic test_fence_young_irq();
    for (int mode = 2; mode < 4; mode++)
    for (int early = 0; early < 3; early++) fence_over_young_event(mode, early);
    if (u_ref.fence_count != 6) tb_fail($sformatf("expected 6 fences, saw %0d", u_ref.fence_count));
    if (u_ref.irq_count != 6)
      tb_fail($sformatf("expected 6 interrupts, saw %0d", u_ref.irq_count));
  endtask

  // The same hold with a window full of committed 300-cycle instructions, so
  // that the named store commits and retires in the dispatch queue and the
  // younger load faults there. The store can take its slot only after the
  // window has drained. The fence comes right after the store's dispatch
  // (round 0) or inside the load's trap sequence (round 1).
  task automatic test_fence_young_queue();
    use_queue     = 1'b1;
    allow_younger = 1'b1;
    for (int round = 0; round < 2; round++) begin
      item_t store;
      item_t load;
      int    store_tag;
      int    add_tag;
      int    load_tag;
      int    start;
      fill_window(300);
      wait_cycles(12);
      store         = default_item(K_STORE);
      store.vl      = 8;
      store.rate    = 2;
      store.latency = 20;
      load          = writer(K_LOAD, 30, 10, -1);
      load.fate     = F_TRAP;
      load.k        = 3;
      issue_one(store, store_tag);
      fence_hold_tag = store_tag;
      if (round == 0) begin
        fence_has_tag <= 1'b1;
        fence_tag     <= TAG_W'(store_tag);
        fence_req     <= 1'b1;
      end
      issue_one(writer(K_ALU, 2, 11, -1), add_tag);
      issue_one(load, load_tag);
      if (round == 1) begin
        wait_trap_sequence($sformatf("round %0d", round), 1000);
        wait_cycles(5);
        raise_fence(store_tag);
      end
      start = cycle;
      while (fence_req && cycle - start < 1500) @(posedge clk);
      if (fence_req) begin
        tb_fail($sformatf("round %0d: fence not acknowledged while the core holds younger responses",
                          round));
        fence_hold_tag = -1;
        fence_holding  = 1'b0;
        while (fence_req && cycle - start < 5000) @(posedge clk);
      end else if (cpl_cycle_of_tag[store_tag] == 0 ||
                   fence_ack_cycle <= cpl_cycle_of_tag[store_tag]) begin
        tb_fail($sformatf("round %0d: fence ack in cycle %0d before the store completed", round,
                          fence_ack_cycle));
      end
      fence_hold_tag = -1;
      wait_idle(5000);
      if (!retired_queued(store_tag)) tb_fail($sformatf("round %0d: store not retired in the queue", round));
      expect_trap(load_tag, RET_TRAP, CAUSE_LD_PAGE, 3);
      cpl_cycle_of_tag[store_tag] = 0;
      retire_cycle[store_tag]     = 0;
      retire_cycle[add_tag]       = 0;
      retire_cycle[load_tag]      = 0;
      enter_cycle[store_tag]      = 0;
    end
  endtask

  // Writes of a younger store that cannot leave. In round 0 the younger store
  // faults at element 3 in the dispatch queue behind a full window and keeps
  // its entry until its trap response, which waits behind the held add. In
  // round 1 it commits in the dispatch queue behind a window of younger adds
  // whose held responses keep their slots. Either way its store address
  // entries keep wr_idle low until the ack, and only the writes the fence
  // waits for are owed. Round 2 is round 1 with a 300-cycle named store and
  // the fence raised once the store has retired, while it still runs in its
  // slot and younger committed adds wait in the dispatch queue.
  task automatic test_fence_young_writes();
    use_queue     = 1'b1;
    allow_younger = 1'b1;
    for (int round = 0; round < 3; round++) begin
      item_t store;
      item_t young;
      int    store_tag;
      int    add_tag;
      int    young_tag;
      int    start;
      if (round == 0) begin
        fill_window(300);
        wait_cycles(12);
      end
      store         = default_item(K_STORE);
      store.vl      = 8;
      store.rate    = 2;
      store.latency = (round == 2) ? 300 : 20;
      young         = default_item(K_STORE);
      young.vl      = 16;
      young.rate    = 2;
      if (round == 0) begin
        young.fate  = F_TRAP;
        young.k     = 3;
        young.cause = CAUSE_ST_PAGE;
      end
      issue_one(store, store_tag);
      fence_hold_tag = store_tag;
      if (round < 2) begin
        fence_has_tag <= 1'b1;
        fence_tag     <= TAG_W'(store_tag);
        fence_req     <= 1'b1;
      end
      issue_one(writer(K_ALU, 2, 11, -1), add_tag);
      if (round > 0) begin
        int tag;
        // Two adds more than the window holds, because the response
        // register takes one held response and frees its slot, and one
        // add must still wait in the dispatch queue.
        for (int i = 0; i < SLOTS + 2; i++) issue_one(writer(K_ALU, 2, 12 + i % 4, -1), tag);
      end
      issue_one(young, young_tag);
      if (round == 2) begin
        start = cycle;
        while (retire_cycle[store_tag] == 0 && cycle - start < 500) @(posedge clk);
        wait_cycles(20);
        if (cpl_cycle_of_tag[store_tag] != 0) tb_fail("round 2: store completed before the fence");
        raise_fence(store_tag);
      end

      start = cycle;
      while (fence_req && cycle - start < 1500) @(posedge clk);
      if (fence_req) begin
        tb_fail($sformatf("round %0d: fence not acknowledged while a younger store holds writes",
                          round));
        fence_hold_tag = -1;
        fence_holding  = 1'b0;
        while (fence_req && cycle - start < 5000) @(posedge clk);
      end else if (cpl_cycle_of_tag[store_tag] == 0 ||
                   fence_ack_cycle <= cpl_cycle_of_tag[store_tag]) begin
        tb_fail($sformatf("round %0d: fence ack in cycle %0d before the store completed", round,
                          fence_ack_cycle));
      end else if (enter_cycle[young_tag] != 0 || retire_cycle[add_tag] != 0) begin
        tb_fail($sformatf("round %0d: younger store entered or response taken before the ack",
                          round));
      end
      fence_hold_tag = -1;
      wait_idle(5000);
      if (round == 0) expect_trap(young_tag, RET_TRAP, CAUSE_ST_PAGE, 3);
      cpl_cycle_of_tag[store_tag] = 0;
      retire_cycle[store_tag]     = 0;
      retire_cycle[add_tag]       = 0;
      retire_cycle[young_tag]     = 0;
      enter_cycle[young_tag]      = 0;
    end
    if (u_ref.fence_count != 3) tb_fail($sformatf("expected 3 fences, saw %0d", u_ref.fence_count));
  endtask

  // The ack still waits for a trap at the named instruction or an older one.
  // The core takes no response for 60 cycles of the trap sequence, and the
  // ack must follow the trap response. The fence names the faulting load
  // before its trap (round 0) or inside the sequence (round 1), or names a
  // younger add that the trap makes dead, before the trap (round 2) or after
  // its squash (round 3). In rounds 4 and 5 it names an instruction that the
  // unit accepts and drops while it flushes its issue queue, in the first
  // cycle of the request and three cycles before it. In round 6 it names a
  // store that faults at element 5 and keeps its slot to write the elements
  // before it.
  task automatic test_fence_older_trap();
    allow_younger = 1'b1;
    for (int round = 0; round < 7; round++) begin
      item_t trap_item;
      int    trap_tag;
      int    named_tag;
      int    start;
      string what;
      what           = $sformatf("round %0d", round);
      trap_item      = writer(K_LOAD, 40, 1, -1);
      trap_item.fate = F_TRAP;
      trap_item.k    = 3;
      if (round == 6) begin
        trap_item       = default_item(K_STORE);
        trap_item.vl    = 16;
        trap_item.rate  = 2;
        trap_item.fate  = F_TRAP;
        trap_item.k     = 5;
        trap_item.cause = CAUSE_ST_PAGE;
      end
      p_ready = 0;
      issue_one(trap_item, trap_tag);
      named_tag = trap_tag;
      if (round == 2 || round == 3) issue_one(writer(K_ALU, 2, 2, -1), named_tag);
      if (round == 0 || round == 2 || round == 6) raise_fence(named_tag);
      wait_trap_sequence(what, 1000);
      if (round == 1 || round == 3) begin
        wait_cycles(5);
        raise_fence(named_tag);
      end else if (round == 4 || round == 5) begin
        wait_cycles(2);
        // away from the clock edge, so that commit and the reference see the same cycle
        @(negedge clk);
        named_tag = int'(take_tag());
        tag_busy[named_tag] = 1'b1;
        accept_kill     = 1'b1;
        accept_kill_tag = TAG_W'(named_tag);
        if (round == 4) begin
          fence_has_tag <= 1'b1;
          fence_tag     <= TAG_W'(named_tag);
          fence_req     <= 1'b1;
        end
        @(negedge clk);
        accept_kill = 1'b0;
        if (round == 5) begin
          wait_cycles(3);
          raise_fence(named_tag);
        end
      end
      wait_cycles(60);
      if (!fence_req)
        tb_fail($sformatf("%s: fence ack in cycle %0d before the trap response", what,
                          fence_ack_cycle));
      p_ready = 100;
      start   = cycle;
      while (fence_req && cycle - start < 3000) @(posedge clk);
      if (fence_req) tb_fail($sformatf("%s: fence not acknowledged", what));
      else if (retire_cycle[trap_tag] == 0 || fence_ack_cycle < retire_cycle[trap_tag])
        tb_fail($sformatf("%s: fence ack in cycle %0d before the trap response", what,
                          fence_ack_cycle));
      wait_idle(3000);
      wait_ends(3000);
      expect_trap(trap_tag, RET_TRAP, (round == 6) ? CAUSE_ST_PAGE : CAUSE_LD_PAGE,
                  (round == 6) ? 5 : 3);
      retire_cycle[trap_tag] = 0;
      if (round >= 4) tag_busy[named_tag] = 1'b0;
    end
    if (u_ref.fence_count != 7) tb_fail($sformatf("expected 7 fences, saw %0d", u_ref.fence_count));
  endtask

  // Reset raised in a cycle in which the fence would be acknowledged (round
  // 0) and in one in which a retirement response is offered (round 1). A
  // fence and instructions follow from the first cycle after each reset.
  task automatic test_reset_ack();
    allow_younger = 1'b1;
    for (int round = 0; round < 2; round++) begin
      int tag;
      issue_one(writer(K_ALU, 2, 1, -1), tag);
      wait_idle(3000);
      if (round == 0) begin
        wr_busy_until = cycle + 100000;
        wait_cycles(2);
        fence_has_tag <= 1'b0;
        fence_req     <= 1'b1;
        wait_cycles(10);
        if (!fence_req) tb_fail("fence acknowledged with writes outstanding");
        // memory turns idle at the edge that raises the reset
        @(negedge clk);
        wr_busy_until = 0;
      end else begin
        p_ready = 0;
        issue_one(writer(K_ALU, 2, 2, -1), tag);
        wait_cycles(10);
        if (!rsp_valid) tb_fail("no retirement response offered");
      end
      @(posedge clk);
      rst <= 1'b1;
      @(negedge clk);
      if (fence_ack) tb_fail($sformatf("round %0d: fence ack in the first cycle of reset", round));
      if (rsp_valid)
        tb_fail($sformatf("round %0d: response valid in the first cycle of reset", round));
      wait_cycles(2);
      p_ready = 100;
      push(writer(K_ALU, 3, 4, -1));
      push(default_item(K_STORE));
      push(writer(K_MUL, 5, 5, -1));
      rst <= 1'b0;
      @(negedge clk);
      fence_has_tag <= 1'b0;
      fence_req     <= 1'b1;
      wait_idle(3000);
    end
    if (u_ref.fence_count != 2) tb_fail($sformatf("expected 2 fences, saw %0d", u_ref.fence_count));
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset_mid();
    random_gen = 1'b1;
    p_irq      = 2;
    p_fence    = 2;
    for (int round = 0; round < 3; round++) begin
      wait_cycles(rnd(500, 3000));
      rst <= 1'b1;
      wait_cycles(rnd(1, 4));
      rst <= 1'b0;
    end
    wait_cycles(3000);
    stop_generating = 1'b1;
    irq_req <= 1'b0;
    wait_idle(20000);
    if (u_ref.retired_count < 200) tb_fail("too few instructions retired");
  endtask

  task automatic test_random();
    random_gen = 1'b1;
    wait_cycles(max_cycles);
    stop_generating = 1'b1;
    irq_req <= 1'b0;
    wait_idle(20000);
    $display(
        "retired %0d, traps %0d, interrupts %0d, early %0d, flags %0d, restores %0d, fences %0d",
        u_ref.retired_count, u_ref.trap_count, u_ref.irq_count, u_ref.early_count,
        u_ref.flags_count, u_ref.restore_count, u_ref.fence_count);
    if (u_ref.retired_count < max_cycles / 20) tb_fail("too few instructions retired");
    if (u_ref.trap_count == 0 || u_ref.restore_count == 0)
      tb_fail("no trap with restore exercised");
    $display("traps in the slot ahead of the completion %0d", u_ref.kept_count);
    if (u_ref.kept_count == 0) tb_fail("no trap in the slot ahead of the completion");
    if (p_irq > 0 && u_ref.irq_count == 0) tb_fail("no interrupt exercised");
    if (p_fence > 0 && u_ref.fence_count == 0) tb_fail("no fence exercised");
    if (use_queue) begin
      $display(
          "from the dispatch queue: %0d done, %0d faults, %0d stops, %0d unstarted, %0d illegal",
          u_ref.queued_counts[0], u_ref.queued_counts[1], u_ref.queued_counts[2],
          u_ref.queued_counts[3], u_ref.queued_counts[4]);
      foreach (u_ref.queued_counts[i])
      if (u_ref.queued_counts[i] == 0) tb_fail("a queued commit or trap path was not exercised");
    end
  endtask

  // TRAP LATENCY PROBE
  always @(posedge clk) begin
    if (cpl_ld.valid && cpl_ld.cpl.trap) trap_cpl_cycle = cycle;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000;
    void'($urandom(seed));
    random_gen      = 1'b0;
    stop_generating = 1'b0;
    allow_younger   = 1'b0;
    disp_hold_until = 0;
    accept_kill     = 1'b0;
    accept_kill_tag = '0;
    iq_extra_valid  = 1'b0;
    iq_extra_tag    = '0;
    p_dispatch      = 60;
    p_ready         = 100;
    p_irq           = 0;
    p_fence         = 0;
    p_csr           = 3;
    long_latency    = 60;
    use_queue       = 1'b0;
    q_wait_max      = 0;
    ag_delay        = 0;
    test_errors     = 0;
    max_new_commits = 0;
    max_release     = 0;
    irq_vstart_seen = -1;
    csr_checks      = 0;
    trap_cpl_cycle  = 0;
    trap_rsp_cycle  = 0;
    last_trap_tag   = -1;
    fence_ack_cycle = 0;
    foreach (early_cycle[i]) begin
      early_cycle[i]      = 0;
      retire_cycle[i]     = 0;
      enter_cycle[i]      = 0;
      cpl_cycle_of_tag[i] = 0;
    end
    if (test_name == "random") begin
      p_dispatch   = rnd(30, 90);
      p_ready      = rnd(40, 100);
      p_irq        = rnd(1, 4);
      p_fence      = rnd(1, 4);
      long_latency = rnd(20, 200);
    end else if (test_name == "random_queue") begin
      p_dispatch   = rnd(50, 95);
      p_ready      = rnd(40, 100);
      p_irq        = rnd(4, 8);
      p_fence      = rnd(1, 4);
      long_latency = rnd(20, 200);
      use_queue    = 1'b1;
      q_wait_max   = rnd(4, 60);
      ag_delay     = rnd(0, 4);
    end else if (test_name == "random_stress") begin
      p_dispatch   = 95;
      p_ready      = 30;
      p_irq        = 6;
      p_fence      = 5;
      long_latency = 40;
    end
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    case (test_name)
      "trap_restore":                            test_trap_restore();
      "irq_load":                                test_irq_load();
      "irq_store":                               test_irq_store();
      "early_vset":                              test_early_vset();
      "fence_young":                             test_fence_young();
      "multi_commit":                            test_multi_commit();
      "irq_idle":                                test_irq_idle();
      "fof_sret_illegal":                        test_fof_sret_illegal();
      "reset_mid":                               test_reset_mid();
      "csr_vxsat":                               test_csr_vxsat();
      "fence_settle":                            test_fence_settle();
      "queue_commit":                            test_queue_commit();
      "queue_trap":                              test_queue_trap();
      "queue_irq":                               test_queue_irq();
      "slot_read_error":                         test_slot_read_error();
      "queue_two_trims":                         test_queue_two_trims();
      "queue_fence":                             test_queue_fence();
      "fence_issue_queue":                       test_fence_issue_queue();
      "fence_kill":                              test_fence_kill();
      "fence_accept":                            test_fence_accept();
      "fence_kill_accept":                       test_fence_kill_accept();
      "fence_rsp_ready":                         test_fence_rsp_ready();
      "fence_rsp_held":                          test_fence_rsp_held();
      "fence_young_rsp":                         test_fence_young_rsp();
      "fence_tag_reuse":                         test_fence_tag_reuse();
      "fence_young_trap":                        test_fence_young_trap();
      "fence_young_irq":                         test_fence_young_irq();
      "fence_young_queue":                       test_fence_young_queue();
      "fence_older_trap":                        test_fence_older_trap();
      "fence_young_writes":                      test_fence_young_writes();
      "reset_ack":                               test_reset_ack();
      "random", "random_stress", "random_queue": test_random();
      default:                                   tb_fail({"unknown test ", test_name});
    endcase
    wait_cycles(20);
    if (flags_pending) tb_fail("flags pending after drain");
    if (end_expect.size() != 0) tb_fail($sformatf("%0d end events missing", end_expect.size()));
    if (undo.free_count != 4'(UNDO_DEPTH))
      tb_fail($sformatf("undo free count %0d after drain", undo.free_count));
    if (u_ref.errors == 0 && test_errors == 0) begin
      $display("PASS %s seed %0d (%0d cycles)", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed %0d: %0d reference errors, %0d testbench errors", test_name, seed,
               u_ref.errors, test_errors);
    end
    $finish;
  end

endmodule
