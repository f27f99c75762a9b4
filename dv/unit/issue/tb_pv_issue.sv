// Self-checking testbench of the issue unit against the reference decoder and a queue model.
`timescale 1ns / 1ps

module tb_pv_issue
  import pv_pkg::*;
  import pv_issue_ref_pkg::*;
#(
    parameter bit ALL_UNITS = 1'b0,
    parameter int SEED = 1,
    parameter int RANDOM_COUNT = 6000
);

  localparam logic [NUM_FU-1:0] FU_EN = ALL_UNITS ? '1 : FU_PRESENT;
  localparam logic [3:0] MEM_FORMS_EN = ALL_UNITS ? '1 : MEM_FORMS_PRESENT;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic              rst;
  logic              issue_valid;
  logic              issue_ready;
  logic [      31:0] issue_insn;
  logic [  XLEN-1:0] issue_rs1;
  logic [  XLEN-1:0] issue_rs2;
  logic [       2:0] issue_frm;
  logic [ TAG_W-1:0] issue_tag;
  logic              commit_valid;
  logic [ TAG_W-1:0] commit_tag;
  logic              kill_valid;
  logic [ TAG_W-1:0] kill_tag;
  logic              vrf_ready;
  logic              seq_ready;
  logic [SLOT_W-1:0] slot_count;

  pv_dispatch_if disp ();
  pv_issue_ctl_if ictl ();
  pv_csr_if csr_commit ();
  pv_csr_if csr_vrf ();
  pv_csr_if csr_err ();

  assign disp.ready      = disp.uop.no_slot || seq_ready;
  assign disp.alloc_slot = slot_count;

  pv_issue #(
      .FU_EN       (FU_EN),
      .MEM_FORMS_EN(MEM_FORMS_EN)
  ) u_dut (
      .clk_i         (clk),
      .rst_i         (rst),
      .issue_valid_i (issue_valid),
      .issue_ready_o (issue_ready),
      .issue_insn_i  (issue_insn),
      .issue_rs1_i   (issue_rs1),
      .issue_rs2_i   (issue_rs2),
      .issue_frm_i   (issue_frm),
      .issue_tag_i   (issue_tag),
      .commit_valid_i(commit_valid),
      .commit_tag_i  (commit_tag),
      .kill_valid_i  (kill_valid),
      .kill_tag_i    (kill_tag),
      .vrf_ready_i   (vrf_ready),
      .disp          (disp),
      .ctl           (ictl),
      .csr_commit    (csr_commit),
      .csr_vrf       (csr_vrf),
      .csr_err       (csr_err)
  );

  // CSR RESPONDER MODELS
  logic [ELEM_W-1:0] arch_vstart_csr;
  logic              vxsat;
  logic [  XLEN-1:0] scrub_csr;
  logic [  XLEN-1:0] err_csr         [4];

  assign csr_commit.hit   = csr_commit.valid && (csr_commit.addr inside {CSR_VSTART, CSR_VXSAT, CSR_VCSR});
  assign csr_commit.rdata = (csr_commit.addr == CSR_VSTART) ? XLEN'(arch_vstart_csr) : XLEN'(vxsat);
  assign csr_vrf.hit = csr_vrf.valid && (csr_vrf.addr == CSR_SCRUB);
  assign csr_vrf.rdata = scrub_csr;
  assign csr_err.hit = csr_err.valid && (csr_err.addr[11:2] == CSR_ERRINFO[11:2]);
  assign csr_err.rdata = err_csr[csr_err.addr[1:0]];

  // TESTBENCH STATE
  typedef struct {
    logic [31:0]      insn;
    logic [63:0]      rs1;
    logic [63:0]      rs2;
    logic [2:0]       frm;
    logic [TAG_W-1:0] tag;
    bit               committed;
  } entry_t;

  typedef struct {
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [2:0]  frm;
  } stim_t;

  stim_t      pending           [     $];
  entry_t     model_queue       [     $];
  ref_state_t state;
  bit         tag_busy          [    32];
  int         dead_tags         [     $];
  int         outstanding;
  bit         ff_pending;
  int         ff_timer;
  bit         dispatched_last;
  int         idle_cycles;

  // knobs
  int         p_issue = 80;
  int         p_commit = 50;
  int         p_kill = 6;
  int         p_ready = 80;
  int         p_retire = 40;
  int         p_restore = 2;
  int         p_trap = 0;
  int         p_reset = 0;
  int         p_stop = 0;
  int         p_hold = 3;
  int         p_stale = 3;

  // event sequencing
  int         reset_cycles;
  int         vrf_wait;
  int         trap_step;
  bit         stop_req;
  bit         first_after_reset;
  bit         hold_now;

  bit         trace;
  int         seed;
  bit         legal_seen        [     8] [64];

  // counts
  int         errors;
  int         checked;
  int         n_legal           [NUM_FU];
  int n_illegal, n_cfg, n_csr, n_stop, n_ff, n_ff_trim, n_kill, n_kill_head_ready;
  int n_commit_kill, n_issue_killed, n_flush, n_reset, n_first_issue, n_stale, n_full;
  int n_vstart_nonzero, n_vstart_reserved, n_dropped;

  // HELPERS
  function automatic int rnd(input int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int vlmax_of(input vtype_t vt);
    if (vt.vill) return 0;
    return (VLEN / (8 << vt.vsew)) * lmul_eighths(vt) / 8;
  endfunction

  function automatic vtype_t random_vtype();
    vtype_t vt;
    int sew;
    int lmul8;
    if (chance(5)) begin
      vt = '0;
      vt.vill = 1'b1;
      return vt;
    end
    do begin
      vt = '0;
      vt.vsew = 3'(rnd(4));
      vt.vlmul = chance(40) ? 3'b000 : 3'(rnd(8));
      vt.vta = 1'(rnd(2));
      vt.vma = 1'(rnd(2));
      sew = 8 << vt.vsew;
      lmul8 = lmul_eighths(vt);
    end while (lmul8 == 0 || sew > ELEN || (lmul8 < 8 && sew * 8 > ELEN * lmul8));
    return vt;
  endfunction

  function automatic int alloc_tag();
    int tag;
    int tries;
    tries = 0;
    do begin
      tag = rnd(32);
      tries++;
    end while (tag_busy[tag] && tries < 200);
    if (tag_busy[tag]) return -1;
    return tag;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, msg);
  endtask

  // STIMULUS BUILDERS
  function automatic logic [31:0] opv(input int f6, input int vm, input int vs2, input int vs1,
                                      input int f3, input int vd);
    return {6'(f6), 1'(vm), 5'(vs2), 5'(vs1), 3'(f3), 5'(vd), 7'b1010111};
  endfunction

  task automatic add(input logic [31:0] insn, input logic [63:0] rs1 = rnd64(),
                     input logic [63:0] rs2 = rnd64());
    // One instruction in sixteen sees a reserved rounding mode
    pending.push_back('{insn: insn, rs1: rs1, rs2: rs2,
                        frm: (rnd(16) == 0) ? 3'(5 + rnd(3)) : 3'(rnd(5))});
  endtask

  task automatic add_restore_marker();
    // opcode 0 words are illegal and keep the stream moving between vtype changes
    add(32'h0000_0000);
  endtask

  task automatic build_directed();
    int regs[4][3] = '{'{8, 16, 24}, '{0, 0, 0}, '{2, 4, 6}, '{1, 3, 5}};
    int vtype_cycle[6][2] = '{'{2, 0}, '{3, 0}, '{1, 0}, '{0, 7}, '{2, 2}, '{1, 1}};
    // every funct6 of every OP-V category, with both vm values and several register sets
    for (int f3 = 0; f3 < 7; f3++) begin
      for (int f6 = 0; f6 < 64; f6++) begin
        for (int pass = 0; pass < 3; pass++) begin
          // vsetvli x1, x2 with SEW 32 and 16 at LMUL 1, then with a rotating SEW and LMUL
          int pick = (pass < 2) ? 2 * pass : (f3 * 64 + f6) % 6;
          add({
              1'b0,
              3'b000,
              2'b00,
              3'(vtype_cycle[pick][0]),
              3'(vtype_cycle[pick][1]),
              5'd2,
              3'b111,
              5'd1,
              7'b1010111
              }, 64'd100000);
          for (int vm = 0; vm < 2; vm++) begin
            for (int r = 0; r < 4; r++) add(opv(f6, vm, regs[r][1], regs[r][2], f3, regs[r][0]));
            add(opv(f6, vm, 0, 0, f3, 8));
            add(opv(f6, vm, 16, 0, f3, 16));
          end
        end
      end
    end
    // sub-opcodes held in vs1 or vs2
    foreach (regs[r]) begin
      for (int field = 0; field < 32; field++) begin
        add(opv('h10, 1, 16, field, 2, regs[r][0]));
        add(opv('h10, rnd(2), 16, field, 2, regs[r][0]));
        add(opv('h12, rnd(2), regs[r][1], field, 2, regs[r][0]));
        add(opv('h14, rnd(2), regs[r][1], field, 2, regs[r][0]));
        add(opv('h14, rnd(2), 0, field, 2, regs[r][0]));
        add(opv('h10, 1, regs[r][1], field, 1, regs[r][0]));
        add(opv('h12, rnd(2), regs[r][1], field, 1, regs[r][0]));
        add(opv('h13, rnd(2), regs[r][1], field, 1, regs[r][0]));
        add(opv('h27, 1, regs[r][1], field, 3, regs[r][0]));
        add(opv('h10, 1, field, 5, 6, regs[r][0]));
        add(opv('h10, 1, field, 5, 5, regs[r][0]));
        add(opv('h17, 1, field, 5, 4, regs[r][0]));
        add(opv('h17, 1, field, 5, 5, regs[r][0]));
      end
      if (r % 2 == 1) add_restore_marker();
    end
    // instructions that are reserved with a nonzero vstart, and two that are not
    begin
      logic [31:0] vstart_ops[14] = '{
          opv('h10, 1, 16, 16, 2, 8),
          opv('h10, 0, 16, 17, 2, 8),
          opv('h14, 1, 16, 16, 2, 8),
          opv('h17, 1, 16, 24, 2, 8),
          opv('h14, 1, 16, 1, 2, 8),
          opv('h14, 0, 16, 2, 2, 8),
          opv('h14, 1, 16, 3, 2, 8),
          opv('h00, 1, 16, 24, 2, 8),
          opv('h07, 0, 16, 24, 2, 8),
          opv('h30, 1, 16, 24, 0, 8),
          opv('h01, 1, 16, 24, 1, 8),
          opv('h33, 1, 16, 24, 1, 8),
          opv('h00, 0, 16, 24, 0, 8),
          opv('h14, 1, 0, 17, 2, 8)
      };
      for (int pick = 0; pick < 2; pick++) begin
        add({
            1'b0,
            3'b000,
            2'b00,
            3'(vtype_cycle[2*pick][0]),
            3'(vtype_cycle[2*pick][1]),
            5'd2,
            3'b111,
            5'd1,
            7'b1010111
            }, 64'd100000);
        foreach (vstart_ops[n]) begin
          add({CSR_VSTART, 5'(1 + rnd(31)), 3'b101, 5'd0, 7'b1110011});
          add(vstart_ops[n]);
          add(vstart_ops[n]);
        end
      end
    end
    // every memory form
    for (int store = 0; store < 2; store++) begin
      for (int mop = 0; mop < 4; mop++) begin
        for (int u = 0; u < ((mop == 0) ? 6 : 1); u++) begin
          int umop_list[6] = '{0, 8, 11, 16, 1, 31};
          int umop = (mop == 0) ? umop_list[u] : 8;
          for (int width = 0; width < 8; width++) begin
            foreach (umop_list[n]) begin
              int nf = (n < 4) ? n : (n == 4 ? 7 : 5);
              for (int bits = 0; bits < 4; bits++) begin
                logic [31:0] insn;
                insn = {
                  3'(nf),
                  1'(bits == 3 && rnd(4) == 0),
                  2'(mop),
                  1'(bits[0]),
                  5'(umop),
                  5'(rnd(32)),
                  3'(width),
                  5'((bits[1]) ? 0 : 8 * rnd(4)),
                  store ? 7'b0100111 : 7'b0000111
                };
                add(insn);
              end
            end
          end
        end
      end
      add_restore_marker();
    end
    // CSR accesses
    begin
      logic [11:0] addrs[16] = '{
          12'h008,
          12'h009,
          12'h00a,
          12'h00f,
          12'hc20,
          12'hc21,
          12'hc22,
          12'h8c0,
          12'h8c1,
          12'h8c2,
          12'h8c3,
          12'h8c4,
          12'h8d0,
          12'h001,
          12'h300,
          12'hc00
      };
      foreach (addrs[a]) begin
        for (int f3 = 0; f3 < 8; f3++) begin
          add({addrs[a], 5'd0, 3'(f3), 5'd10, 7'b1110011});
          add({addrs[a], 5'(1 + rnd(31)), 3'(f3), 5'(rnd(32)), 7'b1110011}, rnd64() & 64'h1f);
        end
      end
    end
    // vsetvl family
    for (int zimm = 0; zimm < 256; zimm++) begin
      int rs1_field = (zimm % 3 == 0) ? 0 : 1 + rnd(31);
      int rd = (zimm % 2 == 0) ? 0 : 1 + rnd(31);
      logic [63:0] avl;
      case (zimm % 5)
        0: avl = 64'(rnd(4));
        1: avl = 64'(rnd(600));
        2: avl = 64'h8000_0000_0000_0000;
        3: avl = rnd64();
        default: avl = 64'(rnd(70));
      endcase
      add({1'b0, 3'(rnd(2) == 0 ? rnd(8) : 0), 8'(zimm), 5'(rs1_field), 3'b111, 5'(rd), 7'b1010111},
          avl);
      add({2'b11, 2'(rnd(4) == 0 ? rnd(4) : 0), 8'(zimm), 5'(rnd(32)), 3'b111, 5'(rd), 7'b1010111});
      add({
          1'b1,
          6'(rnd(8) == 0 ? rnd(64) : 0),
          5'(rnd(32)),
          5'(rs1_field),
          3'b111,
          5'(rd),
          7'b1010111
          }, avl, (rnd(6) == 0) ? rnd64() : 64'(zimm));
      add(opv(0, 1, 16, 8, 0, 24));
    end
  endtask

  task automatic build_random(input int count);
    for (int n = 0; n < count; n++) begin
      logic [31:0] insn;
      int pick;
      insn = $urandom();
      pick = rnd(100);
      if (pick < 45) begin
        insn[6:0] = 7'b1010111;
        if (insn[14:12] == 3'b111) insn[14:12] = 3'(rnd(7));
      end else if (pick < 55) begin
        insn[6:0]   = 7'b1010111;
        insn[14:12] = 3'b111;
        if (rnd(2) == 0) insn[30:28] = 3'b000;
      end else if (pick < 80) begin
        insn[6:0] = rnd(2) ? 7'b0000111 : 7'b0100111;
        if (rnd(4) != 0) insn[28] = 1'b0;
      end else if (pick < 85) begin
        insn[6:0] = 7'b1110011;
        if (rnd(4) != 0) begin
          logic [11:0] known[12] = '{
              12'h008,
              12'h009,
              12'h00a,
              12'h00f,
              12'hc20,
              12'hc21,
              12'hc22,
              12'h8c0,
              12'h8c1,
              12'h8c2,
              12'h8c3,
              12'h8c4
          };
          insn[31:20] = known[rnd(12)];
        end
      end
      // aligned, disjoint register groups make the legal encodings common
      if (insn[6:0] != 7'b1110011 && chance(60)) begin
        int base;
        base = rnd(4);
        insn[11:7] = 5'(8 * base);
        if (insn[6:0] == 7'b1010111 || insn[27:26] != 2'b00) insn[24:20] = 5'(8 * ((base + 1) % 4));
        if (insn[6:0] == 7'b1010111 && chance(60)) insn[19:15] = 5'(8 * ((base + 2) % 4));
        if (chance(60)) insn[25] = 1'b1;
      end
      add(insn, (rnd(3) == 0) ? 64'(rnd(600)) : rnd64(), (rnd(3) == 0) ? 64'(rnd(256)) : rnd64());
    end
  endtask

  // CYCLE DRIVE
  int cur_tag;
  bit cur_valid;
  int commit_index;
  int kill_index;
  bit commit_incoming;
  bit kill_incoming;
  vtype_t restore_vtype;
  int restore_vl;
  int restore_vstart;

  task automatic drive();
    commit_valid       = 1'b0;
    kill_valid         = 1'b0;
    commit_tag         = '0;
    kill_tag           = '0;
    commit_index       = -1;
    kill_index         = -1;
    commit_incoming    = 1'b0;
    kill_incoming      = 1'b0;
    ictl.flush         = 1'b0;
    ictl.restore       = 1'b0;
    ictl.irq_stop_next = 1'b0;
    hold_now           = 1'b0;

    // reset
    if (reset_cycles == 0 && p_reset > 0 && chance(p_reset)) begin
      reset_cycles = 2 + rnd(4);
    end
    rst = (reset_cycles > 0);
    if (rst) begin
      vrf_ready = 1'b0;
      issue_valid = 1'b0;
      cur_valid = 1'b0;
      seq_ready = 1'b0;
      ictl.hold = 1'b0;
      ictl.window_empty = 1'b1;
      return;
    end
    vrf_ready = (vrf_wait == 0);

    // trap: flush with hold, then restore
    if (trap_step == 0 && p_trap > 0 && chance(p_trap)) trap_step = 1 + rnd(3) + 2;
    if (trap_step > 0) begin
      hold_now = 1'b1;
      ictl.flush = (trap_step > 2);
      ictl.restore = (trap_step == 2);
    end else if (!ff_pending && chance(p_restore)) begin
      ictl.restore = 1'b1;
    end
    if (ictl.restore) begin
      restore_vtype = random_vtype();
      restore_vl = (vlmax_of(restore_vtype) == 0) ? 0 : rnd(vlmax_of(restore_vtype) + 1);
      restore_vstart = chance(70) ? 0 : rnd(64);
    end
    ictl.arch_vtype  = restore_vtype;
    ictl.arch_vl     = VL_W'(restore_vl);
    ictl.arch_vstart = ELEM_W'(restore_vstart);

    // fault-only-first completion, with or without a trimmed vl
    if (ff_pending && !ictl.restore && ff_timer == 0) begin
      if (chance(50)) begin
        ictl.restore     = 1'b1;
        restore_vtype    = state.vtype;
        restore_vl       = (state.vl == 0) ? 0 : rnd(state.vl);
        restore_vstart   = 0;
        ictl.arch_vtype  = restore_vtype;
        ictl.arch_vl     = VL_W'(restore_vl);
        ictl.arch_vstart = ELEM_W'(restore_vstart);
        n_ff_trim++;
      end
    end

    if (!hold_now && chance(p_hold)) hold_now = 1'b1;
    ictl.hold = hold_now;
    if (!stop_req && p_stop > 0 && chance(p_stop)) stop_req = 1'b1;
    ictl.irq_stop_next = stop_req && trap_step == 0;
    ictl.window_empty = (outstanding == 0);
    seq_ready = chance(p_ready) && outstanding < SLOTS;

    // issue
    if (!cur_valid && pending.size() > 0 && (first_after_reset || chance(p_issue))) begin
      int tag;
      tag = alloc_tag();
      if (tag >= 0) begin
        cur_tag = tag;
        cur_valid = 1'b1;
        tag_busy[tag] = 1'b1;
      end
    end
    issue_valid = cur_valid;
    issue_tag   = TAG_W'(cur_tag);
    if (cur_valid) begin
      issue_insn = pending[0].insn;
      issue_rs1  = pending[0].rs1;
      issue_rs2  = pending[0].rs2;
      issue_frm  = pending[0].frm;
    end else begin
      issue_insn = $urandom();
      issue_tag  = TAG_W'(rnd(32));
    end

    // commit: the core may name any uncommitted entry, or the incoming one
    if (chance(p_commit)) begin
      int first_open;
      first_open = 0;
      while (first_open < model_queue.size() && model_queue[first_open].committed) first_open++;
      if (first_open < model_queue.size()) begin
        commit_index = first_open + rnd(model_queue.size() - first_open);
        commit_valid = 1'b1;
        commit_tag   = model_queue[commit_index].tag;
      end else if (cur_valid && chance(30)) begin
        commit_incoming = 1'b1;
        commit_valid    = 1'b1;
        commit_tag      = TAG_W'(cur_tag);
      end
    end

    // kill: only uncommitted entries younger than this cycle's commit
    if (chance(p_kill)) begin
      int lowest;
      lowest = 0;
      while (lowest < model_queue.size() && model_queue[lowest].committed) lowest++;
      if (commit_index >= lowest) lowest = commit_index + 1;
      if (!commit_incoming && lowest < model_queue.size()) begin
        kill_index = lowest + rnd(model_queue.size() - lowest);
        kill_valid = 1'b1;
        kill_tag   = model_queue[kill_index].tag;
      end else if (!commit_incoming && cur_valid && chance(40)) begin
        kill_incoming = 1'b1;
        kill_valid    = 1'b1;
        kill_tag      = TAG_W'(cur_tag);
      end
    end

    // stale commit or kill for a tag that has left
    if (!commit_valid && dead_tags.size() > 0 && chance(p_stale)) begin
      commit_valid = 1'b1;
      commit_tag   = TAG_W'(dead_tags[rnd(dead_tags.size())]);
      n_stale++;
    end
    if (!kill_valid && dead_tags.size() > 0 && chance(p_stale)) begin
      kill_valid = 1'b1;
      kill_tag   = TAG_W'(dead_tags[rnd(dead_tags.size())]);
      n_stale++;
    end
  endtask

  // CYCLE CHECK AND MODEL UPDATE
  task automatic check_dispatch();
    ref_out_t        expect_out;
    uop_t            got;
    uop_t            want;
    entry_t          head;
    bit              stop;
    logic     [63:0] old_value;
    logic     [63:0] new_value;

    got  = disp.uop;
    stop = ictl.irq_stop_next;
    if (model_queue.size() == 0) begin
      fail($sformatf("dispatch of tag %0d with an empty queue", got.tag));
      return;
    end
    head = model_queue[0];
    if (!head.committed) fail($sformatf("dispatch of uncommitted tag %0d", head.tag));
    if (ictl.hold || ictl.flush || ictl.restore) fail("dispatch during hold, flush or restore");
    if (ff_pending) fail("dispatch behind a fault-only-first load");

    expect_out = ref_decode(head.insn, head.rs1, head.rs2, head.frm, head.tag, slot_count, state,
                            FU_EN, MEM_FORMS_EN, stop);
    want = expect_out.uop;

    // CSR expectation
    if (expect_out.csr.active) begin
      if (!(outstanding == 0 && !dispatched_last)) fail("CSR access with a busy window");
      case (expect_out.csr.addr)
        CSR_VL: old_value = 64'(state.vl);
        CSR_VTYPE:
        old_value = {
          state.vtype.vill,
          55'd0,
          state.vtype.vma,
          state.vtype.vta,
          state.vtype.vsew,
          state.vtype.vlmul
        };
        CSR_VLENB: old_value = 64'(VLEN / 8);
        CSR_VXRM: old_value = 64'(state.vxrm);
        CSR_VSTART: old_value = 64'(arch_vstart_csr);
        CSR_VXSAT: old_value = 64'(vxsat);
        CSR_VCSR: old_value = 64'({state.vxrm[1:0], vxsat});
        CSR_SCRUB: old_value = scrub_csr;
        default: old_value = err_csr[expect_out.csr.addr[1:0]];
      endcase
      case (expect_out.csr.op)
        2: new_value = old_value | expect_out.csr.source;
        3: new_value = old_value & ~expect_out.csr.source;
        default: new_value = expect_out.csr.source;
      endcase
      want.result = old_value;
      begin
        logic [2:0] valids;
        logic [2:0] want_valids;
        valids = {csr_err.valid, csr_vrf.valid, csr_commit.valid};
        want_valids = '0;
        if (expect_out.csr.port > 0) want_valids[expect_out.csr.port-1] = 1'b1;
        if (valids != want_valids)
          fail($sformatf("CSR port valids %b, expected %b", valids, want_valids));
        if (expect_out.csr.port > 0) begin
          if (csr_commit.addr != expect_out.csr.addr || csr_commit.wen != expect_out.csr.wen)
            fail("CSR address or write enable");
          if (expect_out.csr.wen && csr_commit.wdata != new_value)
            fail($sformatf(
                 "CSR %h write data %h, expected %h",
                 expect_out.csr.addr,
                 csr_commit.wdata,
                 new_value
                 ));
        end
      end
      if (expect_out.csr.wen) begin
        case (expect_out.csr.addr)
          CSR_VXRM: state.vxrm = int'(new_value[1:0]);
          CSR_VCSR: begin
            state.vxrm = int'(new_value[2:1]);
            vxsat = new_value[0];
          end
          CSR_VSTART: begin
            arch_vstart_csr = ELEM_W'(new_value);
            state.vstart = int'(ELEM_W'(new_value));
          end
          CSR_VXSAT: vxsat = new_value[0];
          CSR_SCRUB: scrub_csr = new_value;
          CSR_ERRINFO, CSR_ERRADDR, CSR_ERRPOP, CSR_ERROVF:
          err_csr[expect_out.csr.addr[1:0]] = new_value;
          default: ;
        endcase
      end
      n_csr++;
    end else if (csr_commit.valid || csr_vrf.valid || csr_err.valid) begin
      fail("CSR port used by a non-CSR dispatch");
    end

    checked++;
    if (trace)
      $display(
          "dispatch %h vtype %h vl %0d vstart %0d illegal %0d fu %0d",
          head.insn,
          state.vtype,
          state.vl,
          state.vstart,
          want.illegal,
          want.fu
      );
    if (got !== want) begin
      fail($sformatf(
           "uop mismatch insn %h tag %0d vtype %h vl %0d vstart %0d",
           head.insn,
           head.tag,
           state.vtype,
           state.vl,
           state.vstart
           ));
      if (errors <= 20) begin
        $display(
            "  got  fu %0d ill %0d ns %0d rd %p rsvd %p vs1 %p vs2 %p v0 %0d w %0d%0d m %0d s %0d fp %0d ld %0d st %0d mem %0d/%0d/%0d/%0d vl %0d vt %h res %h",
            got.fu, got.illegal, got.no_slot, got.rd_vd, got.rs_vd, got.rs_vs1, got.rs_vs2,
            got.rs_v0, got.wide_vd, got.wide_vs2, got.mask_vd, got.scalar_ret, got.is_fp,
            got.is_load, got.is_store, got.mop, got.umop, got.nf, got.eew, got.vl, got.vtype,
            got.result);
        $display(
            "  want fu %0d ill %0d ns %0d rd %p rsvd %p vs1 %p vs2 %p v0 %0d w %0d%0d m %0d s %0d fp %0d ld %0d st %0d mem %0d/%0d/%0d/%0d vl %0d vt %h res %h",
            want.fu, want.illegal, want.no_slot, want.rd_vd, want.rs_vd, want.rs_vs1, want.rs_vs2,
            want.rs_v0, want.wide_vd, want.wide_vs2, want.mask_vd, want.scalar_ret, want.is_fp,
            want.is_load, want.is_store, want.mop, want.umop, want.nf, want.eew, want.vl,
            want.vtype, want.result);
      end
    end

    // model state after the dispatch
    if (stop) begin
      n_stop++;
      stop_req  = 1'b0;
      trap_step = 4;
    end else if (want.illegal) begin
      n_illegal++;
      if (state.vstart != 0) n_vstart_reserved++;
      state.vstart = 0;
    end else if (expect_out.changes_vtype) begin
      n_cfg++;
      state.vtype  = want.vtype;
      state.vl     = int'(want.vl);
      state.vstart = 0;
    end else if (!expect_out.csr.active) begin
      n_legal[want.fu]++;
      if (head.insn[6:0] == 7'b1010111) legal_seen[head.insn[14:12]][head.insn[31:26]] = 1'b1;
      if (state.vstart != 0) n_vstart_nonzero++;
      state.vstart = 0;
    end
    if (!stop && expect_out.is_ff) begin
      ff_pending = 1'b1;
      ff_timer   = 3 + rnd(10);
      n_ff++;
    end
    if (!want.no_slot) slot_count = slot_count + 1'b1;
    outstanding++;
    tag_busy[head.tag] = 1'b0;
    void'(model_queue.pop_front());
  endtask

  task automatic sample ();
    bit accepted;
    bit fire;
    bit dropped;

    // issue handshake and queue occupancy
    if (rst) begin
      if (issue_ready) fail("issue ready during reset");
      if (disp.valid) fail("dispatch valid during reset");
    end else begin
      bit want_ready;
      want_ready = vrf_ready && model_queue.size() < IQ_DEPTH;
      if (issue_ready !== want_ready)
        fail($sformatf(
             "issue_ready %b, expected %b (queue %0d)", issue_ready, want_ready, model_queue.size()
             ));
      if (model_queue.size() == IQ_DEPTH) n_full++;
    end
    accepted = issue_valid && issue_ready;
    fire = disp.valid && disp.ready;
    if (!disp.valid && (csr_commit.valid || csr_vrf.valid || csr_err.valid))
      fail("CSR access without a dispatch");

    if (rst) begin
      model_queue.delete();
      state.vtype = '0;
      state.vtype.vill = 1'b1;
      state.vl = 0;
      state.vstart = 0;
      state.vxrm = 0;
      arch_vstart_csr = '0;
      vxsat = 1'b0;
      outstanding = 0;
      ff_pending = 1'b0;
      stop_req = 1'b0;
      trap_step = 0;
      slot_count = '0;
      dispatched_last = 1'b0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
      dead_tags.delete();
      reset_cycles--;
      if (reset_cycles == 0) begin
        n_reset++;
        vrf_wait = chance(50) ? 0 : rnd(6);
        first_after_reset = (vrf_wait == 0);
      end
      return;
    end

    if (first_after_reset && vrf_wait == 0) begin
      if (accepted) n_first_issue++;
      else if (issue_valid) fail("issue in the first cycle after reset not accepted");
      first_after_reset = 1'b0;
    end
    if (vrf_wait > 0) begin
      vrf_wait--;
      if (vrf_wait == 0) first_after_reset = 1'b1;
    end

    if (fire) check_dispatch();
    else if (model_queue.size() > 0 && model_queue[0].committed) idle_cycles++;
    if (fire) idle_cycles = 0;
    if (idle_cycles > 200) begin
      fail($sformatf(
           "no dispatch for 200 cycles with a committed head (tag %0d insn %h, queue %0d, outstanding %0d, ff %0d, check %0d, busy %0d, hold %0d, stop %0d)",
           model_queue[0].tag,
           model_queue[0].insn,
           model_queue.size(),
           outstanding,
           ff_pending,
           u_dut.check_valid_q,
           u_dut.ff_busy_q,
           ictl.hold,
           ictl.irq_stop_next
           ));
      idle_cycles = 0;
    end
    dispatched_last = fire;

    if (ictl.flush) begin
      // everything queued is dead, as is anything issued in this cycle
      foreach (model_queue[i]) dead_tags.push_back(int'(model_queue[i].tag));
      if (model_queue.size() > 0 || accepted) n_flush++;
      model_queue.delete();
      outstanding = 0;
      ff_pending = 1'b0;
      dropped = accepted;
    end else begin
      // commit, then kill, by tag
      if (commit_valid) begin
        for (int i = 0; i < model_queue.size(); i++) begin
          if (model_queue[i].tag == commit_tag) begin
            for (int j = 0; j <= i; j++) model_queue[j].committed = 1'b1;
          end
        end
      end
      dropped = 1'b0;
      if (kill_valid) begin
        for (int i = 0; i < model_queue.size(); i++) begin
          if (model_queue[i].tag == kill_tag) begin
            if (model_queue[i].committed) fail("testbench killed a committed entry");
            if (i == 0 && seq_ready) n_kill_head_ready++;
            if (commit_valid && commit_index >= 0) n_commit_kill++;
            while (model_queue.size() > i) begin
              tag_busy[model_queue[model_queue.size()-1].tag] = 1'b0;
              void'(model_queue.pop_back());
            end
            n_kill++;
            dropped = accepted;
            break;
          end
        end
        if (accepted && kill_tag == issue_tag) begin
          dropped = 1'b1;
          n_issue_killed++;
        end
      end
    end

    // accepted and dropped at once, by a kill or a flush, for the fence
    if (ictl.accept_killed !== (accepted && dropped) ||
        (ictl.accept_killed && ictl.accept_killed_tag != issue_tag))
      fail($sformatf("accept_killed %b tag %0d, expected %b tag %0d", ictl.accept_killed,
                     ictl.accept_killed_tag, accepted && dropped, issue_tag));

    if (accepted) begin
      if (dropped) begin
        if (ictl.flush) dead_tags.push_back(cur_tag);
        else tag_busy[cur_tag] = 1'b0;
        n_dropped++;
      end else begin
        entry_t incoming;
        incoming.insn = issue_insn;
        incoming.rs1 = issue_rs1;
        incoming.rs2 = issue_rs2;
        incoming.frm = issue_frm;
        incoming.tag = issue_tag;
        incoming.committed = commit_valid && commit_tag == issue_tag;
        model_queue.push_back(incoming);
      end
      void'(pending.pop_front());
      cur_valid = 1'b0;
    end

    // restore of the dispatch-time state
    if (ictl.restore) begin
      state.vtype = ictl.arch_vtype;
      state.vl = int'(ictl.arch_vl);
      state.vstart = int'(ictl.arch_vstart);
      arch_vstart_csr = ictl.arch_vstart;
      if (ff_pending) begin
        ff_pending  = 1'b0;
        outstanding = 0;
      end
    end

    // window model
    if (ff_pending) begin
      if (ff_timer > 0) ff_timer--;
      else begin
        ff_pending  = 1'b0;
        outstanding = 0;
      end
    end
    if (chance(p_retire)) begin
      outstanding -= 1 + rnd(2);
      if (outstanding < (ff_pending ? 1 : 0)) outstanding = ff_pending ? 1 : 0;
    end
    if (trap_step > 0) trap_step--;
    if (dead_tags.size() > 8) begin
      tag_busy[dead_tags[0]] = 1'b0;
      void'(dead_tags.pop_front());
    end
  endtask

  // PHASES
  task automatic run_until_drained(input int limit);
    int cycles;
    cycles = 0;
    while ((pending.size() > 0 || model_queue.size() > 0 || cur_valid) && cycles < limit) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
      cycles++;
    end
    if (cycles >= limit) fail($sformatf("phase did not drain in %0d cycles", limit));
  endtask

  task automatic settle(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    foreach (err_csr[i]) err_csr[i] = rnd64();
    scrub_csr = '0;
    slot_count = '0;
    restore_vtype = '0;
    restore_vl = 0;
    restore_vstart = 0;
    rst = 1'b1;
    issue_valid = 1'b0;
    commit_valid = 1'b0;
    kill_valid = 1'b0;
    vrf_ready = 1'b0;
    seq_ready = 1'b0;
    ictl.hold = 1'b0;
    ictl.flush = 1'b0;
    ictl.restore = 1'b0;
    ictl.irq_stop_next = 1'b0;
    ictl.window_empty = 1'b1;
    ictl.arch_vtype = '0;
    ictl.arch_vl = '0;
    ictl.arch_vstart = '0;
    issue_insn = '0;
    issue_rs1 = '0;
    issue_rs2 = '0;
    issue_frm = '0;
    issue_tag = '0;
    commit_tag = '0;
    kill_tag = '0;
    reset_cycles = 3;
    vrf_wait = 0;
    trap_step = 0;
    stop_req = 1'b0;
    cur_valid = 1'b0;
    first_after_reset = 1'b0;
    errors = 0;

    // directed decode with quiet queue traffic
    build_directed();
    $display("directed stimulus: %0d instructions", pending.size());
    p_kill = 0;
    p_stale = 0;
    p_restore = 0;
    run_until_drained(400000);

    // random words with every queue event switched on
    build_random(RANDOM_COUNT);
    p_kill = 8;
    p_stale = 3;
    p_trap = 1;
    p_stop = 1;
    p_reset = 0;
    p_restore = 3;
    run_until_drained(400000);

    // resets in mid-traffic
    build_random(RANDOM_COUNT / 4);
    p_reset = 1;
    p_ready = 60;
    run_until_drained(200000);

    // back-to-back traffic with the queue kept full
    build_random(RANDOM_COUNT / 4);
    p_reset  = 0;
    p_trap   = 0;
    p_stop   = 0;
    p_kill   = 4;
    p_commit = 15;
    p_issue  = 100;
    p_ready  = 100;
    p_hold   = 0;
    run_until_drained(200000);
    p_commit = 100;
    settle(20);

    $display("checked %0d dispatches: ALU %0d MUL %0d FPU %0d PERM %0d LD %0d ST %0d illegal %0d",
             checked, n_legal[FU_ALU], n_legal[FU_MUL], n_legal[FU_FPU], n_legal[FU_PERM],
             n_legal[FU_LD], n_legal[FU_ST], n_illegal);
    $display("vsetvl %0d CSR %0d stop %0d ff %0d (trim %0d) vstart!=0 legal %0d illegal %0d",
             n_cfg, n_csr, n_stop, n_ff, n_ff_trim, n_vstart_nonzero, n_vstart_reserved);
    $display("kills %0d (head with ready %0d, with commit %0d, incoming %0d) stale %0d dropped %0d",
             n_kill, n_kill_head_ready, n_commit_kill, n_issue_killed, n_stale, n_dropped);
    $display("flushes %0d resets %0d first-cycle issues %0d full cycles %0d", n_flush, n_reset,
             n_first_issue, n_full);

    // every scenario must have happened for the run to count
    if (n_kill_head_ready == 0 || n_commit_kill == 0 || n_issue_killed == 0 || n_flush == 0 ||
        n_reset < 2 || n_first_issue == 0 || n_full == 0 || n_stop == 0 ||
        (MEM_FORMS_EN[MEM_FORM_FF] && (n_ff == 0 || n_ff_trim == 0)) || n_cfg == 0 || n_csr == 0 || n_stale == 0 || n_vstart_nonzero == 0 || n_vstart_reserved == 0 ||
        n_legal[FU_ALU] == 0 || n_legal[FU_LD] == 0 || n_legal[FU_ST] == 0 ||
        (ALL_UNITS && (n_legal[FU_MUL] == 0 || n_legal[FU_FPU] == 0 || n_legal[FU_PERM] == 0)))
      fail("a required scenario did not occur");
    // every defined funct6 and form must have dispatched legally at least once
    if (ALL_UNITS) begin
      for (int f3 = 0; f3 < 7; f3++) begin
        for (int f6 = 0; f6 < 64; f6++) begin
          string name;
          string forms;
          byte   form;
          case (f3)
            0, 3, 4: opi_table(f6, name, forms);
            2, 6: opm_table(f6, name, forms);
            default: opf_table(f6, name, forms);
          endcase
          form = (f3 inside {0, 1, 2}) ? "V" : (f3 == 3 ? "I" : (f3 == 5 ? "F" : "X"));
          // widening FP needs a float format of 2 x SEW
          if (!HAS_FP64 && name.len() > 3 && name.substr(0, 2) == "vfw") continue;
          if (name != "" && has_form(forms, form) && !legal_seen[f3][f6])
            fail($sformatf("%s (funct3 %0d funct6 %h) never dispatched as legal", name, f3, f6));
        end
      end
    end
    for (int unit = 0; unit < NUM_FU; unit++) begin
      if (!FU_EN[unit] && n_legal[unit] != 0) fail("an instruction of an absent unit was legal");
    end

    if (errors == 0) $display("PASS tb_pv_issue ALL_UNITS=%0d SEED=%0d", ALL_UNITS, seed);
    else $display("FAIL tb_pv_issue ALL_UNITS=%0d SEED=%0d: %0d errors", ALL_UNITS, seed, errors);
    $finish;
  end

endmodule
