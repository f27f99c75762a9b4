// Transaction-level reference of the commit unit, checked against its ports.
module commit_ref
  import pv_pkg::*;
  import commit_tb_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic             rsp_valid,
    input logic             rsp_ready,
    input logic [      1:0] rsp_kind,
    input logic [TAG_W-1:0] rsp_tag,
    input logic [      1:0] rsp_status,
    input logic [ XLEN-1:0] rsp_scalar,
    input logic [     15:0] rsp_vl,
    input logic [      5:0] rsp_cause,
    input logic [ XLEN-1:0] rsp_tval,
    input logic [     15:0] rsp_vstart,
    input logic [      4:0] rsp_fflags,
    input logic             flags_pending,

    input logic             fence_req,
    input logic             fence_has_tag,
    input logic [TAG_W-1:0] fence_tag,
    input logic             fence_ack,
    input logic             wr_owed,  // released writes await their responses
    input logic             rd_idle,

    input ra_t ra[MIDS],  // run-ahead status per memory id, from the memory model

    pv_dispatch_if  disp,
    pv_enter_if     enter,
    pv_ctl_if       ctl,
    pv_issue_ctl_if ictl,
    pv_cpl_if       cpl_alu,
    pv_cpl_if       cpl_mul,
    pv_cpl_if       cpl_fpu,
    pv_cpl_if       cpl_perm,
    pv_cpl_if       cpl_ld,
    pv_cpl_if       cpl_st,
    pv_undo_if      undo,
    pv_memctl_if    mctl,
    pv_csr_if       csr
);

  // INSTRUCTION RECORDS
  typedef struct {
    int               seq;
    logic [TAG_W-1:0] tag;
    logic             slotted;
    int               slot;
    int               mid;
    logic             entered;       // has taken its window slot
    logic             q_kept;        // trapped in the dispatch queue with elements to write
    logic             w_kept;        // trapped in its slot ahead of its completion
    logic [31:0]      insn;
    logic             vset;
    logic             csr;
    logic             irq;
    logic             illegal;
    logic             load;
    logic             store;
    logic             sret;
    logic             fp;
    logic [VL_W-1:0]  vl_new;
    vtype_t           vtype_new;
    int               uop_vstart;
    logic [63:0]      result;
    logic             cpl_seen;
    cpl_t             cpl;
    logic             prog_done;
    logic             dead;
    logic             retired;
    logic             retired_done;
    logic             early_seen;
    int               rel_max;
    logic             flags_done;
  } inst_t;

  typedef struct {
    int                         order;
    int                         writer;
    logic [GRP_W-1:0]           grp;
    logic [LANES-1:0][CW_W-1:0] cw;
    logic                       restored;
  } capture_t;

  typedef struct {
    vtype_t            vtype;
    logic [VL_W-1:0]   vl;
    logic [ELEM_W-1:0] vstart;
  } restore_t;

  inst_t db[int];
  int order_q[$];  // unretired, live, program order
  int q_list[$];  // slotted and still in the dispatch queue, program order
  int slot_owner[SLOTS];
  int slot_prev_owner[SLOTS];
  int slot_owner_cycle[SLOTS];  // cycle the current owner was dispatched
  int ref_cycle;
  int flags_q[$];
  capture_t caps[$];
  restore_t restores[$];
  int squashed[$];
  int next_seq;
  int cap_order;
  int fp_open;
  int early_in_flight[$];  // tags whose early result left before their squash

  // ARCHITECTURAL STATE IN PROGRAM ORDER
  vtype_t ref_vtype;
  logic [VL_W-1:0] ref_vl;
  logic [ELEM_W-1:0] ref_vstart;
  logic ref_vxsat;

  // FENCE
  logic fence_open;
  logic fence_second;  // second cycle of the request
  logic fence_first_ack;  // acknowledged in the first cycle of the request
  logic [TAG_W-1:0] fence_first_tag;
  int fence_limit;
  logic fence_tagged;
  logic fence_killed;  // named instruction accepted and killed in the first cycle
  logic killed_seen[32];  // accepted and killed since the tag last dispatched
  int killed_limit[32];  // youngest instruction held when it was killed

  // RESULTS
  int errors;
  int retired_count;
  int trap_count;
  int kept_count;  // traps in the slot ahead of the completion
  int irq_count;
  int early_count;
  int flags_count;
  int restore_count;
  int fence_count;
  int queued_counts[5];  // retired from the dispatch queue: done, fault, stop, unstarted, illegal
  int last_retire_seq;
  int last_trap_seq;

  logic verbose;

  // Counts survive a reset so a reset in mid-traffic cannot hide an error
  initial begin
    verbose       = $test$plusargs("verbose");
    errors        = 0;
    retired_count = 0;
    trap_count    = 0;
    kept_count    = 0;
    irq_count     = 0;
    early_count   = 0;
    flags_count   = 0;
    restore_count = 0;
    fence_count   = 0;
    queued_counts = '{default: 0};
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0t] REF ERROR: %s", $time, msg);
  endfunction

  function automatic int find_live_tag(logic [TAG_W-1:0] tag);
    int found;
    found = -1;
    foreach (order_q[i]) if (db[order_q[i]].tag == tag) found = order_q[i];
    return found;
  endfunction

  // Every request issued without fault and, for a load, every read back clean
  function automatic logic ahead_clean(int seq);
    ra_t m;
    m = ra[db[seq].mid];
    if (db[seq].store) return m.ended && m.clean;
    return m.ended && m.clean && m.data_back && !m.bus_error;
  endfunction

  // An R-channel error known with its element, every earlier read back clean
  function automatic logic ahead_error(int seq);
    ra_t m;
    m = ra[db[seq].mid];
    return db[seq].load && m.bus_error && m.data_back && !m.stop && !m.killed;
  endfunction

  // The fault that ended the requests, or a read error, with every earlier
  // read back clean
  function automatic logic ahead_fault(int seq);
    ra_t m;
    m = ra[db[seq].mid];
    if (ahead_error(seq)) return 1'b1;
    if (!m.ended || !m.fault || m.stop) return 1'b0;
    return db[seq].store || (m.data_back && !m.bus_error);
  endfunction

  // An instruction that may commit once everything older has
  function automatic logic clean(int seq);
    inst_t r;
    r = db[seq];
    if (r.irq || r.illegal) return 1'b0;
    if (r.slotted && !r.entered) begin
      if (r.load || r.store) return ahead_clean(seq);
      return !r.sret;
    end
    if (r.store)
      return r.prog_done || (r.cpl_seen && !r.cpl.trap && !r.cpl.stopped) || ahead_clean(seq);
    if (r.load) return (r.cpl_seen && !r.cpl.trap && !r.cpl.stopped) || ahead_clean(seq);
    if (r.sret) return r.cpl_seen && !r.cpl.trap && !r.cpl.stopped;
    return 1'b1;
  endfunction

  function automatic void kill_younger(int seq);
    int keep[$];
    foreach (order_q[i]) begin
      if (order_q[i] > seq) begin
        db[order_q[i]].dead = 1'b1;
        if (db[order_q[i]].vset && rsp_valid && rsp_kind == RSP_EARLY && rsp_tag == db[order_q[i]].tag)
          early_in_flight.push_back(int'(rsp_tag));
        if (db[order_q[i]].fp && !db[order_q[i]].flags_done) fp_open--;
      end else begin
        keep.push_back(order_q[i]);
      end
    end
    order_q = keep;
  endfunction

  function automatic void note_vxsat(int seq);
    if (db[seq].retired_done && db[seq].cpl_seen && db[seq].cpl.vxsat) ref_vxsat = 1'b1;
  endfunction

  // COMPLETIONS
  function automatic void take_cpl(logic valid, cpl_t c, string unit);
    int seq;
    if (!valid) return;
    seq = slot_owner[c.slot];
    if (seq < 0) begin
      fail($sformatf("%s completion for empty slot %0d", unit, c.slot));
      return;
    end
    if (db[seq].dead) return;  // squashed in this cycle
    if (db[seq].cpl_seen) fail($sformatf("second completion for slot %0d", c.slot));
    if (db[seq].w_kept && !(c.trap && int'(c.vstart) == int'(ra[db[seq].mid].vstart)))
      fail($sformatf("slot %0d kept after its trap completes without that trap", c.slot));
    db[seq].cpl_seen = 1'b1;
    db[seq].cpl      = c;
    note_vxsat(seq);
  endfunction

  // RETIREMENT CHECK
  function automatic void check_retire();
    int                 seq;
    inst_t              r;
    ret_status_e        want_status;
    logic        [ 5:0] want_cause;
    logic        [63:0] want_tval;
    int                 want_vstart;
    logic        [63:0] want_scalar;
    int                 want_vl;
    logic               event_stop;
    logic               queued;
    if (order_q.size() == 0) begin
      fail($sformatf("retirement of tag %0d with nothing outstanding", rsp_tag));
      return;
    end
    seq = order_q[0];
    r   = db[seq];
    if (r.tag != rsp_tag) begin
      fail($sformatf("retirement of tag %0d, expected tag %0d (seq %0d)", rsp_tag, r.tag, seq));
      return;
    end
    want_status = RET_DONE;
    want_cause  = '0;
    want_tval   = '0;
    want_scalar = '0;
    want_vl     = int'(ref_vl);
    want_vstart = 0;
    event_stop  = 1'b0;
    queued      = r.slotted && !r.entered;
    if (r.irq) begin
      want_status = RET_INTERRUPTED;
      want_vstart = r.uop_vstart;
    end else if (r.illegal) begin
      want_status = RET_TRAP;
      want_cause  = CAUSE_ILLEGAL;
      want_tval   = 64'(r.insn);
      want_vstart = int'(ref_vstart);
    end else if (queued && r.sret) begin
      // cannot commit before it reads its sources, so only an interrupt ends it there
      want_status = RET_INTERRUPTED;
      want_vstart = r.uop_vstart;
    end else if (queued && (r.load || r.store)) begin
      ra_t m;
      m = ra[r.mid];
      if (!m.started) begin
        want_status = RET_INTERRUPTED;
        want_vstart = r.uop_vstart;
      end else if (m.ended && (m.stop || m.fault || ahead_error(seq))) begin
        want_status = m.stop ? RET_INTERRUPTED : RET_TRAP;
        want_cause  = m.stop ? '0 : m.cause;
        want_tval   = m.stop ? '0 : m.tval;
        want_vstart = int'(m.vstart);
        if (r.load && (!m.data_back || (m.bus_error && !ahead_error(seq))))
          fail($sformatf(
               "tag %0d ended in the queue before its earlier reads were back clean", r.tag));
      end else if (!ahead_clean(seq)) begin
        fail($sformatf("tag %0d retired from the queue before it could commit", r.tag));
      end
    end else if (r.w_kept) begin
      want_status = RET_TRAP;
      want_cause  = ra[r.mid].cause;
      want_tval   = ra[r.mid].tval;
      want_vstart = int'(ra[r.mid].vstart);
    end else if ((r.load || r.sret || r.store) && !r.cpl_seen && !(r.store && r.prog_done) &&
                 !((r.load || r.store) && ahead_clean(
            seq
        ))) begin
      fail($sformatf("tag %0d retired before it could commit", r.tag));
    end else if (r.sret && r.cpl.trap) begin
      want_status = RET_TRAP;
      want_cause  = CAUSE_HW_ERROR;
      want_tval   = '0;
    end else if ((r.load || (r.store && !r.prog_done)) && (r.cpl.trap || r.cpl.stopped)) begin
      want_status = r.cpl.trap ? RET_TRAP : RET_INTERRUPTED;
      want_cause  = r.cpl.trap ? r.cpl.cause : '0;
      want_tval   = r.cpl.trap ? r.cpl.tval : '0;
      want_vstart = int'(r.cpl.vstart);
    end
    if (want_status == RET_DONE) begin
      if (r.vset) begin
        want_vl = int'(r.vl_new);
        if (!r.early_seen) fail($sformatf("vsetvl tag %0d retired before its early result", r.tag));
      end
      if (r.load && r.cpl.trim) want_vl = int'(r.cpl.vstart);
      if (r.csr) want_vstart = int'(ref_vstart);
      if (r.sret) want_scalar = r.cpl.scalar;
      if (!r.slotted) want_scalar = r.result;
    end
    if (rsp_status != want_status)
      fail($sformatf("tag %0d status %0d, expected %0d", r.tag, rsp_status, want_status));
    if (queued) begin
      if (r.illegal) queued_counts[4]++;
      else if (want_status == RET_DONE) queued_counts[0]++;
      else if (want_status == RET_TRAP) queued_counts[1]++;
      else if (want_vstart == r.uop_vstart && (r.sret || !ra[r.mid].started)) queued_counts[3]++;
      else queued_counts[2]++;
    end
    if (want_status != RET_DONE || rsp_status != RET_DONE) begin
      if (rsp_cause != want_cause)
        fail($sformatf("tag %0d cause %0d, expected %0d", r.tag, rsp_cause, want_cause));
      if (rsp_tval != want_tval)
        fail($sformatf("tag %0d tval %h, expected %h", r.tag, rsp_tval, want_tval));
    end
    if (int'(rsp_vstart) != want_vstart)
      fail($sformatf("tag %0d vstart %0d, expected %0d", r.tag, rsp_vstart, want_vstart));
    if (int'(rsp_vl) != want_vl)
      fail($sformatf("tag %0d vl %0d, expected %0d", r.tag, rsp_vl, want_vl));
    if (want_status == RET_DONE && rsp_scalar != want_scalar)
      fail($sformatf("tag %0d scalar %h, expected %h", r.tag, rsp_scalar, want_scalar));

    // architectural update
    void'(order_q.pop_front());
    db[seq].retired = 1'b1;
    retired_count++;
    last_retire_seq = seq;
    if (want_status == RET_DONE) begin
      db[seq].retired_done = 1'b1;
      note_vxsat(seq);
      if (r.vset) begin
        ref_vtype = r.vtype_new;
        ref_vl    = r.vl_new;
      end
      if (r.load && r.cpl.trim) ref_vl = VL_W'(r.cpl.vstart);
      if (!r.csr) ref_vstart = '0;
      if (r.fp) flags_q.push_back(seq);
      if (r.load && r.cpl.trim) check_restore(seq);
    end else begin
      ref_vstart = ELEM_W'(want_vstart);
      if (r.store && r.entered &&
          (r.w_kept ? db[seq].rel_max > want_vstart : db[seq].rel_max != want_vstart))
        fail($sformatf(
             "store tag %0d stopped at %0d released %0d elements",
             r.tag,
             want_vstart,
             db[seq].rel_max
             ));
      last_trap_seq = seq;
      if (want_status == RET_TRAP) trap_count++;
      else irq_count++;
      kill_younger(seq);
      foreach (caps[i]) begin
        if (!caps[i].restored && db[caps[i].writer].dead && caps[i].writer > seq)
          fail($sformatf("undo entry of seq %0d grp %0d never restored", caps[i].writer, caps[i].grp
               ));
      end
      caps = caps.find(c) with (!c.restored && !db[c.writer].dead);
      squashed.delete();
      check_restore(seq);
    end
  endfunction

  function automatic void check_restore(int seq);
    restore_t got;
    if (restores.size() == 0) begin
      fail($sformatf("no dispatch-state restore for seq %0d", seq));
      return;
    end
    got = restores.pop_front();
    if (got.vtype != ref_vtype || got.vl != ref_vl || got.vstart != ref_vstart)
      fail($sformatf(
           "restore vl %0d vstart %0d, expected vl %0d vstart %0d",
           got.vl,
           got.vstart,
           ref_vl,
           ref_vstart
           ));
  endfunction

  // FENCE CHECK
  function automatic void check_fence();
    if (fence_limit >= next_seq)
      fail($sformatf("fence acknowledged before seq %0d left the issue queue", fence_limit));
    // Retired means its retirement response has been transferred, at the
    // latest in the cycle of the ack
    foreach (db[s]) begin
      if (s <= fence_limit && !db[s].dead) begin
        if (!db[s].retired) fail($sformatf("fence acknowledged before seq %0d retired", s));
        else if (db[s].slotted && !db[s].illegal && !db[s].cpl_seen &&
                 (db[s].retired_done || !db[s].retired || db[s].q_kept || db[s].w_kept))
          fail($sformatf("fence acknowledged before seq %0d completed", s));
      end
    end
    if (wr_owed) fail("fence acknowledged with released writes outstanding");
  endfunction

  // MAIN
  logic [SLOTS-1:0] want_mask;

  always @(posedge clk) begin
    if (rst) begin
      db.delete();
      order_q.delete();
      q_list.delete();
      flags_q.delete();
      caps.delete();
      restores.delete();
      squashed.delete();
      early_in_flight.delete();
      foreach (slot_owner[i]) begin
        slot_owner[i]       = -1;
        slot_prev_owner[i]  = -1;
        slot_owner_cycle[i] = 0;
      end
      ref_cycle       = 0;
      next_seq        = 0;
      cap_order       = 0;
      fp_open         = 0;
      ref_vtype       = '{vill: 1'b1, default: '0};
      ref_vl          = '0;
      ref_vstart      = '0;
      ref_vxsat       = 1'b0;
      fence_open      = 1'b0;
      fence_second    = 1'b0;
      fence_first_ack = 1'b0;
      killed_seen     = '{default: 1'b0};
      last_retire_seq = -1;
      last_trap_seq   = -1;
    end else begin
      ref_cycle++;

      // flags pending, from the state before this cycle
      if (flags_q.size() != 0 && !flags_pending) fail("flags pending low with flags owed");
      if (flags_pending && fp_open == 0) fail("flags pending high with no FP instruction open");

      // squash
      if (ctl.squash_valid) begin
        int x;
        logic [MIDS-1:0] want_mids;
        x = -1;
        if (ctl.squash_queued) begin
          foreach (q_list[i])
          if (db[q_list[i]].mid % SLOTS == int'(ctl.squash_slot) && !db[q_list[i]].retired)
            x = q_list[i];
        end else begin
          x = slot_owner[ctl.squash_slot];
        end
        if (verbose)
          $display(
              "[%0t] squash slot %0d queued %0d mask %b mids %b",
              $time,
              ctl.squash_slot,
              ctl.squash_queued,
              ctl.squash_mask,
              ctl.squash_mids
          );
        if (x < 0 || db[x].dead || db[x].retired) begin
          fail($sformatf("squash of slot %0d without a live instruction", ctl.squash_slot));
        end else begin
          logic dropped;
          logic kept;
          want_mask = '0;
          want_mids = '0;
          // An access in its slot may trap from its queued status before it
          // completes, and then keeps its slot to write its earlier elements.
          kept = db[x].entered && (db[x].load || db[x].store) && ahead_fault(x) &&
              !ctl.squash_mask[db[x].slot];
          db[x].w_kept = kept;
          if (kept) kept_count++;
          if (!ctl.squash_queued && !kept) want_mask[db[x].slot] = 1'b1;
          if (clean(x)) fail($sformatf("squash at seq %0d which has no trap or stop", x));
          if (ctl.squash_queued == db[x].entered)
            fail($sformatf(
                 "squash at seq %0d names the wrong place (queued %0d)", x, ctl.squash_queued));
          foreach (order_q[i]) begin
            if (order_q[i] < x && !clean(order_q[i]))
              fail($sformatf("squash at seq %0d while older seq %0d is pending", x, order_q[i]));
            if (order_q[i] > x && db[order_q[i]].slotted) begin
              if (db[order_q[i]].entered) want_mask[db[order_q[i]].slot] = 1'b1;
              want_mids[db[order_q[i]].mid] = 1'b1;
              squashed.push_back(order_q[i]);
            end
          end

          // Only a started access keeps its queue entry to write its elements later
          dropped = !db[x].entered && !((db[x].load || db[x].store) && ra[db[x].mid].started);
          if (dropped) want_mids[db[x].mid] = 1'b1;
          if (db[x].entered && !kept) want_mids[db[x].mid] = ctl.squash_mids[db[x].mid];
          db[x].q_kept = !db[x].entered && !dropped;
          if (ctl.squash_mask != want_mask)
            fail($sformatf("squash mask %b, expected %b", ctl.squash_mask, want_mask));
          if (ctl.squash_mids != want_mids)
            fail($sformatf("squash of memory ids %b, expected %b", ctl.squash_mids, want_mids));
          kill_younger(x);
          q_list = q_list.find(q) with (q < x || (q == x && !dropped));
        end
      end

      // completions
      take_cpl(cpl_alu.valid, cpl_alu.cpl, "alu");
      take_cpl(cpl_mul.valid, cpl_mul.cpl, "mul");
      take_cpl(cpl_fpu.valid, cpl_fpu.cpl, "fpu");
      take_cpl(cpl_perm.valid, cpl_perm.cpl, "perm");
      take_cpl(cpl_ld.valid, cpl_ld.cpl, "ld");
      take_cpl(cpl_st.valid, cpl_st.cpl, "st");

      if (mctl.st_prog_valid && mctl.st_prog_done && slot_owner[mctl.st_prog_slot] >= 0)
        db[slot_owner[mctl.st_prog_slot]].prog_done = 1'b1;

      // undo captures and restores
      for (int b = 0; b < BANKS; b++) begin
        if (undo.cap_valid[b]) begin
          capture_t c;
          c.order = cap_order++;
          // A capture comes at least two cycles after its writer was dispatched
          c.writer   = (slot_owner_cycle[undo.cap_slot[b]] <= ref_cycle - 2) ?
                       slot_owner[undo.cap_slot[b]] : slot_prev_owner[undo.cap_slot[b]];
          c.grp = undo.cap_grp[b];
          c.cw = undo.cap_cw[b];
          c.restored = 1'b0;
          if (c.writer >= 0) caps.push_back(c);
        end
      end
      if (undo.rst_valid && undo.rst_ready) begin
        int best;
        best = -1;
        foreach (caps[i]) begin
          if (!caps[i].restored && db[caps[i].writer].dead &&
              (best < 0 || caps[i].order > caps[best].order))
            best = i;
        end
        restore_count++;
        if (best < 0) begin
          fail($sformatf("restore of grp %0d with no squashed entry left", undo.rst_grp));
        end else begin
          if (undo.rst_grp != caps[best].grp || undo.rst_cw != caps[best].cw)
            fail($sformatf(
                 "restore grp %0d, expected youngest squashed entry grp %0d",
                 undo.rst_grp,
                 caps[best].grp
                 ));
          caps[best].restored = 1'b1;
        end
      end
      // entries of retired writers can never be restored
      caps = caps.find(c) with (c.restored == 1'b0 && !db[c.writer].retired);

      if (ictl.restore) begin
        restore_t r;
        r.vtype  = ictl.arch_vtype;
        r.vl     = ictl.arch_vl;
        r.vstart = ictl.arch_vstart;
        restores.push_back(r);
      end

      // responses
      if (rsp_valid && rsp_ready) begin
        case (rsp_kind)
          RSP_EARLY: begin
            int seq;
            seq = find_live_tag(rsp_tag);
            early_count++;
            if (seq < 0) begin
              int hit[$];
              hit = early_in_flight.find_index(t) with (t == int'(rsp_tag));
              if (hit.size() == 0)
                fail($sformatf("early result for dead or unknown tag %0d", rsp_tag));
              else early_in_flight.delete(hit[0]);
            end else if (!db[seq].vset || db[seq].early_seen)
              fail($sformatf("early result for tag %0d not owed", rsp_tag));
            else begin
              db[seq].early_seen = 1'b1;
              if (rsp_vl != 16'(db[seq].vl_new))
                fail($sformatf("early vl %0d, expected %0d", rsp_vl, db[seq].vl_new));
            end
          end
          RSP_RETIRE: begin
            if (verbose)
              $display(
                  "[%0t] retire tag %0d status %0d vl %0d vstart %0d",
                  $time,
                  rsp_tag,
                  rsp_status,
                  rsp_vl,
                  rsp_vstart
              );
            check_retire();
          end
          RSP_FLAGS: begin
            flags_count++;
            if (flags_q.size() == 0) begin
              fail($sformatf("flags update for tag %0d not owed", rsp_tag));
            end else begin
              int seq;
              seq = flags_q.pop_front();
              if (db[seq].tag != rsp_tag)
                fail($sformatf("flags for tag %0d, expected tag %0d", rsp_tag, db[seq].tag));
              else if (!db[seq].cpl_seen)
                fail($sformatf("flags for tag %0d before completion", rsp_tag));
              else if (db[seq].cpl.fflags != rsp_fflags)
                fail($sformatf("fflags %h, expected %h", rsp_fflags, db[seq].cpl.fflags));
              db[seq].flags_done = 1'b1;
              fp_open--;
            end
          end
          default: fail("unknown response kind");
        endcase
      end

      // store release
      if (mctl.rel_valid && slot_owner[mctl.rel_slot] >= 0 &&
          int'(mctl.rel_count) > db[slot_owner[mctl.rel_slot]].rel_max)
        db[slot_owner[mctl.rel_slot]].rel_max = int'(mctl.rel_count);
      if (mctl.rel_valid && !ctl.committed[mctl.rel_slot]) begin
        int seq;
        seq = slot_owner[mctl.rel_slot];
        if (seq < 0 || !db[seq].store)
          fail($sformatf("release for slot %0d that holds no store", mctl.rel_slot));
        else if (order_q.size() == 0 || order_q[0] > seq) begin
          // retired already
        end else begin
          foreach (order_q[i])
          if (order_q[i] < seq && !clean(order_q[i]))
            fail($sformatf("store seq %0d released while older seq %0d is pending", seq, order_q[i]
                 ));
        end
      end

      // fence
      // The named instruction may be accepted in the first cycle of the
      // request, and the issue queue shows it from the second.
      if (fence_first_ack) begin
        fence_first_ack = 1'b0;
        for (int i = 0; i < int'(ictl.queue_count); i++) begin
          if (ictl.queue_tag[IQ_PTR_W'(int'(ictl.queue_head)+i)] == fence_first_tag)
            fail("fence acknowledged in the cycle in which its named instruction was accepted");
        end
      end
      if (fence_open && fence_second) begin
        fence_second = 1'b0;
        // A named instruction killed as it was accepted was the youngest
        // held, so everything still held is older than it.
        if (fence_tagged && fence_killed) begin
          fence_limit = next_seq + int'(ictl.queue_count) - 1;
        end else if (fence_tagged) begin
          for (int i = 0; i < int'(ictl.queue_count); i++) begin
            if (ictl.queue_tag[IQ_PTR_W'(int'(ictl.queue_head)+i)] == fence_tag)
              fence_limit = next_seq + i;
          end
          if (fence_limit < 0) fail("fence names an unknown tag");
        end
        if (fence_tagged && verbose) $display("[%0t] fence limit seq %0d", $time, fence_limit);
      end
      if (fence_req && !fence_open) begin
        fence_open   = 1'b1;
        fence_second = 1'b1;
        fence_tagged = fence_has_tag;
        fence_killed = fence_has_tag && ictl.accept_killed && ictl.accept_killed_tag == fence_tag;
        fence_limit  = next_seq - 1;
        if (fence_has_tag) begin
          fence_limit = -1;
          foreach (db[s]) if (db[s].tag == fence_tag) fence_limit = s;
          // a kill after the last dispatch of the tag names a younger holder
          if (killed_seen[fence_tag]) fence_limit = killed_limit[fence_tag];
          // an issue queue entry is the youngest holder of its tag
          for (int i = 0; i < int'(ictl.queue_count); i++) begin
            if (ictl.queue_tag[IQ_PTR_W'(int'(ictl.queue_head)+i)] == fence_tag)
              fence_limit = next_seq + i;
          end
        end
        if (verbose)
          $display(
              "[%0t] fence tagged %0d tag %0d limit seq %0d",
              $time,
              fence_has_tag,
              fence_tag,
              fence_limit
          );
      end
      // An instruction accepted and killed at once was the youngest held
      if (ictl.accept_killed) begin
        killed_seen[ictl.accept_killed_tag]  = 1'b1;
        killed_limit[ictl.accept_killed_tag] = next_seq + int'(ictl.queue_count) - 1;
      end
      // a kill removes issue queue entries from the young end
      if (fence_open && fence_limit >= next_seq && fence_limit >= next_seq + int'(ictl.queue_count))
        fence_limit = next_seq + int'(ictl.queue_count) - 1;
      if (fence_ack) begin
        if (verbose) $display("[%0t] fence ack", $time);
        fence_count++;
        check_fence();
        fence_first_ack = fence_second && fence_tagged;
        fence_first_tag = fence_tag;
        fence_open      = 1'b0;
        fence_second    = 1'b0;
      end

      // CSR accesses
      if (csr.valid) begin
        if (csr.addr == CSR_VSTART || csr.addr == CSR_VXSAT || csr.addr == CSR_VCSR) begin
          if (!csr.hit) fail($sformatf("CSR %h not answered", csr.addr));
          if (csr.addr == CSR_VSTART && csr.rdata != 64'(ref_vstart))
            fail($sformatf("vstart read %0d, expected %0d", csr.rdata, ref_vstart));
          if (csr.addr != CSR_VSTART && csr.rdata != 64'(ref_vxsat))
            fail($sformatf("vxsat read %0d, expected %0d", csr.rdata, ref_vxsat));
          if (csr.wen && csr.addr == CSR_VSTART) ref_vstart = csr.wdata[ELEM_W-1:0];
          if (csr.wen && csr.addr != CSR_VSTART) ref_vxsat = csr.wdata[0];
        end else if (csr.hit) begin
          fail($sformatf("CSR %h answered by commit", csr.addr));
        end
      end

      // dispatch
      if (disp.valid && disp.ready) begin
        inst_t r;
        r.seq          = next_seq++;
        r.tag          = disp.uop.tag;
        r.slotted      = !disp.uop.no_slot;
        r.slot         = int'(disp.uop.slot);
        r.mid          = int'(disp.alloc_mid);
        r.entered      = 1'b0;
        r.q_kept       = 1'b0;
        r.w_kept       = 1'b0;
        r.insn         = disp.uop.insn;
        r.irq          = disp.uop.no_slot && disp.uop.irq_stop;
        r.vset         = disp.uop.no_slot && !r.irq && disp.uop.insn[6:0] == OPC_OP_V;
        r.csr          = disp.uop.no_slot && !r.irq && !r.vset;
        r.illegal      = r.slotted && disp.uop.illegal;
        r.load         = r.slotted && !r.illegal && disp.uop.is_load;
        r.store        = r.slotted && !r.illegal && disp.uop.is_store;
        r.sret         = r.slotted && !r.illegal && disp.uop.scalar_ret;
        r.fp           = r.slotted && !r.illegal && disp.uop.is_fp;
        r.vl_new       = disp.uop.vl;
        r.vtype_new    = disp.uop.vtype;
        r.uop_vstart   = int'(disp.uop.vstart);
        r.result       = disp.uop.result;
        r.cpl_seen     = 1'b0;
        r.cpl          = '0;
        r.prog_done    = 1'b0;
        r.dead         = 1'b0;
        r.retired      = 1'b0;
        r.retired_done = 1'b0;
        r.early_seen   = 1'b0;
        r.flags_done   = 1'b0;
        r.rel_max      = 0;
        if (verbose)
          $display(
              "[%0t] dispatch seq %0d tag %0d slot %0d%s irq %0d vset %0d csr %0d ld %0d st %0d sret %0d fp %0d ill %0d",
              $time,
              r.seq,
              r.tag,
              r.slot,
              r.slotted ? "" : " (none)",
              r.irq,
              r.vset,
              r.csr,
              r.load,
              r.store,
              r.sret,
              r.fp,
              r.illegal
          );
        if (find_live_tag(r.tag) >= 0) fail($sformatf("tag %0d dispatched twice", r.tag));
        killed_seen[r.tag] = 1'b0;
        db[r.seq] = r;
        order_q.push_back(r.seq);
        if (r.slotted) q_list.push_back(r.seq);
        if (r.fp) fp_open++;
      end

      // window entry, possibly of the instruction dispatched in this cycle
      if (enter.valid) begin
        int hit[$];
        hit = q_list.find_index(q) with (db[q].mid == int'(enter.mid));
        if (hit.size() != 1 || hit[0] != 0) begin
          fail($sformatf("memory id %0d takes a slot out of queue order", enter.mid));
        end else begin
          int seq;
          seq = q_list.pop_front();
          db[seq].entered = 1'b1;
          if (verbose) $display("[%0t] enter seq %0d slot %0d", $time, seq, db[seq].slot);
          if (int'(enter.uop.slot) != db[seq].slot || enter.uop.tag != db[seq].tag)
            fail($sformatf(
                 "seq %0d enters slot %0d with tag %0d", seq, enter.uop.slot, enter.uop.tag));
          slot_prev_owner[db[seq].slot]  = slot_owner[db[seq].slot];
          slot_owner[db[seq].slot]       = seq;
          slot_owner_cycle[db[seq].slot] = ref_cycle;
        end
      end
    end
  end

endmodule
