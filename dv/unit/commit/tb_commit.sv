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
      .wr_idle      (mctl.wr_idle),
      .rd_idle      (mctl.rd_idle),
      .disp         (disp),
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

  assign ctl.tail_ptr = tail_out;
  int last_tag;  // youngest dispatched tag, -1 after a trap killed it
  int last_rsp_cycle;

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
  int st_count;
  int st_timer;
  logic st_prog_done;
  int st_done_cycle;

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
  int                                     cpl_cycle_of_tag [32];
  int                                     fence_ack_cycle;
  int                                     max_release;
  int                                     irq_vstart_seen;
  int                                     csr_checks;

  // DISPATCH PRESENTATION
  logic                                   slots_free;

  always_comb begin
    uop_t u;
    logic as_irq;
    logic blocked;
    slots_free   = (tail_out - ctl.head_ptr) < (SLOT_W + 1)'(SLOTS);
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
    if (!u.no_slot) u.slot = tail_out[SLOT_W-1:0];
    blocked = ictl.hold || fof_block || (fence_req && !allow_younger) ||
              (cand.kind == K_CSR && !as_irq && csr_phase != 2);
    disp.uop = u;
    disp.valid = cand_valid && !blocked;
    disp.ready = u.no_slot || slots_free;
    disp.alloc_slot = tail_out[SLOT_W-1:0];
    disp.alloc_mid = tail_out;
    // No dispatch queue here: a slotted instruction takes its slot as it is dispatched
    enter.valid = disp.valid && disp.ready && !u.no_slot;
    enter.uop = u;
    enter.mid = tail_out;
    // A candidate held back by the fence is younger than it, so the core has not committed it
    ictl.queued_committed = cand_valid && !(fence_req && !allow_younger);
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
        it.latency = rnd(2, long_latency);
        if (rnd(0, 9) == 0) begin
          it.fate  = F_TRAP;
          it.k     = rnd(0, it.vl - 1);
          it.cause = (rnd(0, 1) == 1) ? CAUSE_LD_PAGE : CAUSE_LD_ACCESS;
        end
      end
      K_FOF: begin
        it.latency = rnd(2, 20);
        it.vl      = rnd(2, 64);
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
    if (tb_order.size() >= IQ_DEPTH + SLOTS - 1) return;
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
        if (stop_seen[s]) begin
          c.stopped = 1'b1;
          c.vstart  = ELEM_W'(rnd(0, plan[s].vl - 1));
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
      st_count       = 0;
      st_timer       = 0;
      st_prog_done   = 1'b0;
      wr_busy_until  = 0;
      rd_busy_until  = 0;
      last_rsp_cycle = 0;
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
      mctl.rd_idle       <= 1'b1;
      mctl.q_started     <= 1'b0;
      mctl.q_end         <= 1'b0;
      mctl.q_clean       <= 1'b0;
      mctl.q_fault       <= 1'b0;
      mctl.q_trim        <= 1'b0;
      mctl.q_stop        <= 1'b0;
      mctl.q_cause       <= '0;
      mctl.q_tval        <= '0;
      mctl.q_vstart      <= '0;
      mctl.rd_open       <= '0;
      mctl.rd_fail       <= '0;
      mctl.wr_unsent     <= '0;
      mctl.wr_burst_out  <= 1'b0;
      mctl.wr_beat_held  <= 1'b0;
      end_expect.delete();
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
      if (ctl.squash_valid) squash_slots(ctl.squash_mask);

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
          int s;
          s              = int'(disp.uop.slot);
          plan[s]        = cand;
          live[s]        = 1'b1;
          done[s]        = (cand.kind == K_ILLEGAL);
          stop_seen[s]   = 1'b0;
          writes_done[s] = 0;
          slot_seq[s]    = tag_seq[t];
          start_cycle[s] = cycle;
          if (cand.kind != K_ILLEGAL) unit_q[kind_fu(cand.kind)].push_back(s);
          if (live[s] && plan[s].kind == K_STORE && plan[s].nwrites != 0)
            tb_fail("store with writes");
          tail = tail + 1'b1;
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
            trap_rsp_cycle = cycle;
            if (rsp_status == RET_INTERRUPTED) begin
              irq_vstart_seen = int'(rsp_vstart);
              irq_req <= 1'b0;
            end
            check_vrf(tag_seq[rsp_tag]);
            if (tag_mem[rsp_tag]) end_expect.push_back(int'(rsp_tag));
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
          void'(end_expect.pop_front());
        end
      end
      rsp_ready <= (rnd(0, 99) < p_ready);

      // STORE RELEASE SEEN BY THE STORE BUFFER
      if (mctl.rel_valid) begin
        if (int'(mctl.rel_count) > max_release) max_release = int'(mctl.rel_count);
        wr_busy_until = cycle + rnd(2, 25);
      end

      // UNIT COMPLETIONS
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
          if (g >= 0 && g % 2 == b && cycle - start_cycle[s] >= 1 && rnd(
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
        loads_busy = 1'b0;
        for (int s = 0; s < SLOTS; s++)
        if (live[s] && !done[s] && (plan[s].kind == K_LOAD || plan[s].kind == K_FOF))
          loads_busy = 1'b1;
        mctl.rd_idle <= !loads_busy && cycle >= rd_busy_until;
        mctl.wr_idle <= cycle >= wr_busy_until;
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
        $display("  req %b slot %0d %0d grp %0d %0d free %0d head %0d tail %0d state %0d rq %0d",
                 req_valid, req_slot[0], req_slot[1], req_grp[0], req_grp[1], undo.free_count,
                 ctl.head_ptr, tail, dut.state, dut.rq_count);
        last_rsp_cycle = cycle;
      end
    end
    // The dispatch side sees the tail of the last edge, as the sequencer's register would
    tail_out <= tail;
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

    // stop requests
    if (ctl.stop_valid && live[ctl.stop_slot] && !done[ctl.stop_slot]) begin
      if (!(plan[ctl.stop_slot].kind inside {K_LOAD, K_FOF, K_STORE}))
        tb_fail($sformatf("stop request for slot %0d, which is not a load or store", ctl.stop_slot
                ));
      stop_seen[ctl.stop_slot] = 1'b1;
    end

    for (int u = 0; u < NUM_FU; u++) begin
      if (u != int'(FU_ST) && unit_q[u].size() != 0) begin
        int s;
        s = unit_q[u][0];
        if (live[s] && !writes_pending(
                s
            ) && ((cycle - start_cycle[s] >= plan[s].latency) || stop_seen[s])) begin
          fire[u] = 1'b1;
          data[u] = make_cpl(s);
          done[s] = 1'b1;
          cpl_cycle_of_tag[int'(tag_of_slot(s))] = cycle;
          void'(unit_q[u].pop_front());
        end
        if (live[s] && stop_seen[s]) writes_done[s] = plan[s].nwrites;
      end
    end

    // store translation
    if (st_cur < 0 && unit_q[FU_ST].size() != 0) begin
      st_cur       = unit_q[FU_ST][0];
      st_count     = 0;
      st_timer     = 0;
      st_prog_done = 1'b0;
    end
    if (st_cur >= 0) begin
      int s;
      int limit;
      s     = st_cur;
      limit = (plan[s].fate == F_TRAP) ? plan[s].k : plan[s].vl;
      if (stop_seen[s] && !st_prog_done) begin
        c           = '0;
        c.slot      = SLOT_W'(s);
        c.stopped   = 1'b1;
        c.vstart    = ELEM_W'(st_count);
        fire[FU_ST] = 1'b1;
        data[FU_ST] = c;
      end else if (st_count < limit) begin
        st_timer++;
        if (st_timer >= plan[s].rate) begin
          st_timer = 0;
          st_count++;
        end
      end else if (plan[s].fate == F_TRAP) begin
        c           = '0;
        c.slot      = SLOT_W'(s);
        c.trap      = 1'b1;
        c.cause     = plan[s].cause;
        c.tval      = 64'h2000 + 64'(plan[s].k);
        c.vstart    = ELEM_W'(plan[s].k);
        fire[FU_ST] = 1'b1;
        data[FU_ST] = c;
      end else if (!st_prog_done) begin
        st_prog_done  = 1'b1;
        st_done_cycle = cycle;
      end else if (cycle - st_done_cycle >= plan[s].latency) begin
        c           = '0;
        c.slot      = SLOT_W'(s);
        fire[FU_ST] = 1'b1;
        data[FU_ST] = c;
      end
      mctl.st_prog_valid <= 1'b1;
      mctl.st_prog_slot  <= SLOT_W'(s);
      mctl.st_prog_count <= VL_W'(st_count);
      mctl.st_prog_done  <= st_prog_done;
      if (fire[FU_ST]) begin
        done[s] = 1'b1;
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

  logic [TAG_W-1:0] slot_tags[SLOTS];

  always @(posedge clk) begin
    if (disp.valid && disp.ready && !disp.uop.no_slot) slot_tags[disp.uop.slot] <= disp.uop.tag;
  end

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
    while (seq_count == count_before) @(posedge clk);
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
    if (p_irq > 0 && u_ref.irq_count == 0) tb_fail("no interrupt exercised");
    if (p_fence > 0 && u_ref.fence_count == 0) tb_fail("no fence exercised");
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
    p_dispatch      = 60;
    p_ready         = 100;
    p_irq           = 0;
    p_fence         = 0;
    p_csr           = 3;
    long_latency    = 60;
    test_errors     = 0;
    max_new_commits = 0;
    max_release     = 0;
    irq_vstart_seen = -1;
    csr_checks      = 0;
    trap_cpl_cycle  = 0;
    trap_rsp_cycle  = 0;
    fence_ack_cycle = 0;
    foreach (early_cycle[i]) begin
      early_cycle[i]      = 0;
      retire_cycle[i]     = 0;
      cpl_cycle_of_tag[i] = 0;
    end
    if (test_name == "random") begin
      p_dispatch   = rnd(30, 90);
      p_ready      = rnd(40, 100);
      p_irq        = rnd(1, 4);
      p_fence      = rnd(1, 4);
      long_latency = rnd(20, 200);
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
      "trap_restore":            test_trap_restore();
      "irq_load":                test_irq_load();
      "irq_store":               test_irq_store();
      "early_vset":              test_early_vset();
      "fence_young":             test_fence_young();
      "multi_commit":            test_multi_commit();
      "irq_idle":                test_irq_idle();
      "fof_sret_illegal":        test_fof_sret_illegal();
      "reset_mid":               test_reset_mid();
      "csr_vxsat":               test_csr_vxsat();
      "fence_settle":            test_fence_settle();
      "random", "random_stress": test_random();
      default:                   tb_fail({"unknown test ", test_name});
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
