// Unit testbench of pv_seq with stub units, register file and commit.
module tb_seq;
  import pv_pkg::*;
  import tb_seq_pkg::*;

  localparam int NUM_WB = 5;
  localparam int WATCHDOG = 4000;
  localparam int CNT_W = $clog2(UNDO_DEPTH + 1);

  logic clk_i = 1'b0;
  logic rst_i = 1'b1;

  always #1 clk_i = !clk_i;

  // INTERFACES
  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_mdisp_if mdisp ();
  pv_ctl_if ctl ();
  pv_fu_if fu_if[NUM_FU] ();
  pv_opreq_if op_if[NUM_FU] ();
  pv_wb_if wb_if[NUM_FU] ();
  pv_cpl_if cpl_if[NUM_FU] ();
  pv_vrf_rd_if vrf_rd ();
  pv_vrf_wr_if vrf_wr ();
  pv_mask_if mask ();
  pv_undo_if undo ();

  pv_seq dut (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .disp    (disp),
      .enter   (enter),
      .mdisp   (mdisp),
      .ctl     (ctl),
      .fu_alu  (fu_if[FU_ALU]),
      .fu_mul  (fu_if[FU_MUL]),
      .fu_fpu  (fu_if[FU_FPU]),
      .fu_perm (fu_if[FU_PERM]),
      .op_alu  (op_if[FU_ALU]),
      .op_mul  (op_if[FU_MUL]),
      .op_fpu  (op_if[FU_FPU]),
      .op_perm (op_if[FU_PERM]),
      .op_ld   (op_if[FU_LD]),
      .op_st   (op_if[FU_ST]),
      .wb_alu  (wb_if[FU_ALU]),
      .wb_mul  (wb_if[FU_MUL]),
      .wb_fpu  (wb_if[FU_FPU]),
      .wb_perm (wb_if[FU_PERM]),
      .wb_ld   (wb_if[FU_LD]),
      .cpl_alu (cpl_if[FU_ALU]),
      .cpl_mul (cpl_if[FU_MUL]),
      .cpl_fpu (cpl_if[FU_FPU]),
      .cpl_perm(cpl_if[FU_PERM]),
      .cpl_ld  (cpl_if[FU_LD]),
      .cpl_st  (cpl_if[FU_ST]),
      .vrf_rd  (vrf_rd),
      .vrf_wr  (vrf_wr),
      .mask    (mask),
      .undo    (undo)
  );

  // FLAT VIEW OF THE UNIT PORTS
  logic [NUM_FU-1:0]            u_fu_valid;
  uop_t                         u_fu_uop      [NUM_FU];
  logic [NUM_FU-1:0]            u_fu_ready;
  logic [NUM_FU-1:0]            u_rd_valid;
  logic [SLOT_W-1:0]            u_rd_slot     [NUM_FU];
  logic [  NOPS-1:0]            u_rd_en       [NUM_FU];
  logic [  NOPS-1:0][GRP_W-1:0] u_rd_grp      [NUM_FU];
  logic [  NOPS-1:0]            u_rd_last     [NUM_FU];
  logic [NUM_FU-1:0]            u_rd_mask_en;
  logic [ELEM_W-1:0]            u_rd_mask_elem[NUM_FU];
  logic [NUM_FU-1:0]            u_rd_grant;
  logic [NUM_FU-1:0]            u_rsp_valid;
  logic [  NOPS-1:0][ DLEN-1:0] u_rsp_data    [NUM_FU];
  logic [  NOPS-1:0][LANES-1:0] u_rsp_poison  [NUM_FU];
  logic [MASK_W-1:0]            u_rsp_mask    [NUM_FU];
  logic [NUM_FU-1:0]            u_wb_valid;
  logic [SLOT_W-1:0]            u_wb_slot     [NUM_FU];
  logic [ GRP_W-1:0]            u_wb_grp      [NUM_FU];
  logic [  DLEN-1:0]            u_wb_data     [NUM_FU];
  logic [DLEN_B-1:0]            u_wb_be       [NUM_FU];
  logic [NUM_FU-1:0]            u_wb_last;
  logic [NUM_FU-1:0]            u_wb_grant;
  logic [NUM_FU-1:0]            u_cpl_valid;
  cpl_t                         u_cpl         [NUM_FU];

  // Loads and stores reach their unit at dispatch, through mdisp
  assign fu_if[FU_LD].valid = 1'b0;
  assign fu_if[FU_LD].uop   = '0;
  assign fu_if[FU_ST].valid = 1'b0;
  assign fu_if[FU_ST].uop   = '0;
  assign mdisp.ready        = mdisp_ready_q;

  for (genvar u = 0; u < NUM_FU; u++) begin : g_unit_if
    assign u_fu_valid[u]          = fu_if[u].valid;
    assign u_fu_uop[u]            = fu_if[u].uop;
    assign fu_if[u].ready         = u_fu_ready[u];
    assign op_if[u].req_valid     = u_rd_valid[u];
    assign op_if[u].req_slot      = u_rd_slot[u];
    assign op_if[u].req_en        = u_rd_en[u];
    assign op_if[u].req_grp       = u_rd_grp[u];
    assign op_if[u].req_last      = u_rd_last[u];
    assign op_if[u].req_mask_en   = u_rd_mask_en[u];
    assign op_if[u].req_mask_elem = u_rd_mask_elem[u];
    assign u_rd_grant[u]          = op_if[u].req_grant;
    assign u_rsp_valid[u]         = op_if[u].rsp_valid;
    assign u_rsp_data[u]          = op_if[u].rsp_data;
    assign u_rsp_poison[u]        = op_if[u].rsp_poison;
    assign u_rsp_mask[u]          = op_if[u].rsp_mask;
    assign wb_if[u].valid         = u_wb_valid[u];
    assign wb_if[u].slot          = u_wb_slot[u];
    assign wb_if[u].grp           = u_wb_grp[u];
    assign wb_if[u].data          = u_wb_data[u];
    assign wb_if[u].be            = u_wb_be[u];
    assign wb_if[u].poison        = '0;
    assign wb_if[u].last          = u_wb_last[u];
    assign u_wb_grant[u]          = (u < NUM_WB) ? wb_if[u].grant : 1'b0;
    assign cpl_if[u].valid        = u_cpl_valid[u];
    assign cpl_if[u].cpl          = u_cpl[u];
  end

  // TEST SELECTION
  string       test_name;
  int unsigned seed;
  int          num_insns;
  int          errors;
  int          cycle;
  bit          verbose;
  int          reset_at;  // cycle of a reset in mid traffic, 0 for none
  int          resets_done;
  int          last_progress;
  tb_insn      prog                                                        [$];

  // Knobs, set per test
  int          rd_gap_pct;  // chance a unit waits a cycle before a request
  int          wr_lat_max;  // extra write latency after the operands
  int          wr_gap_pct;  // chance a unit waits a cycle before a write
  int          fu_ready_pct;
  int          disp_pct;
  int          commit_pct;
  int          cpl_delay_max;
  int          ld_cpl_delay;  // extra completion delay of loads

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // REFERENCE STATE
  // Register file contents in program order before and after each slot.
  logic [DLEN-1:0] ref_before[     SLOTS] [NUM_GROUPS];
  logic [DLEN-1:0] ref_after [     SLOTS] [NUM_GROUPS];
  logic [DLEN-1:0] ref_last  [NUM_GROUPS];
  logic [DLEN-1:0] vrf_mem   [NUM_GROUPS];

  function automatic logic [DLEN-1:0] merge(input logic [DLEN-1:0] old_value,
                                            input logic [DLEN-1:0] new_value,
                                            input logic [DLEN_B-1:0] be);
    logic [DLEN-1:0] result;
    for (int b = 0; b < DLEN_B; b++) begin
      result[8*b+:8] = be[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [MASK_W-1:0] ref_mask(input int slot, input int elem);
    logic [  VLEN-1:0] v0;
    logic [MASK_W-1:0] bits;
    for (int g = 0; g < GROUPS_PER_REG; g++) v0[DLEN*g+:DLEN] = ref_before[slot][g];
    for (int b = 0; b < MASK_W; b++) bits[b] = (elem + b < VLEN) ? v0[elem+b] : 1'b0;
    return bits;
  endfunction

  // WINDOW MODEL
  tb_inst            inst_tab     [int];
  int                next_inst_id;
  int                slot_inst    [SLOTS];
  bit                slot_done    [SLOTS];
  bit                slot_commit  [SLOTS];
  bit                slot_trap    [SLOTS];
  logic   [SLOT_W:0] head_q;
  logic   [SLOT_W:0] head_out;
  logic   [SLOT_W:0] tb_tail;
  int                pc;

  function automatic int slot_age_of(input int slot);
    logic [SLOT_W-1:0] age;
    age = SLOT_W'(slot) - head_q[SLOT_W-1:0];
    return int'(age);
  endfunction

  function automatic int occupancy();
    logic [SLOT_W:0] count;
    count = tb_tail - head_q;
    return int'(count);
  endfunction

  function automatic bit slot_live(input int slot);
    return slot_age_of(slot) < occupancy();
  endfunction

  function automatic bit older_live(input int t, input int s);
    return slot_live(t) && slot_age_of(t) < slot_age_of(s);
  endfunction

  // Undo log
  typedef struct {
    int              slot;
    int              grp;
    logic [DLEN-1:0] data;
  } undo_entry_t;

  undo_entry_t              undo_log      [$];
  int                       undo_reserved;
  int                       undo_restores;
  int                       undo_logged;

  // Commit outputs
  logic                     squash_q;
  logic        [SLOT_W-1:0] squash_slot_q;
  logic        [ SLOTS-1:0] squash_mask_q;
  logic                     uc_valid_q;
  logic        [SLOT_W-1:0] uc_slot_q;
  logic        [ SLOTS-1:0] committed_q;
  logic        [ CNT_W-1:0] free_q;
  logic                     rst_valid_q;
  logic        [ GRP_W-1:0] rst_grp_q;
  logic        [  DLEN-1:0] rst_data_q;

  typedef enum int {
    TRAP_IDLE,
    TRAP_WAIT,
    TRAP_RESTORE
  } trap_state_e;

  trap_state_e trap_state;
  int          trap_wait;
  int          trap_slot;
  int          traps_taken;

  assign ctl.head_ptr        = head_out;
  assign ctl.oldest_uc_valid = uc_valid_q;
  assign ctl.oldest_uc_slot  = uc_slot_q;
  assign ctl.committed       = committed_q;
  assign ctl.squash_valid    = squash_q;
  assign ctl.squash_slot     = squash_slot_q;
  assign ctl.squash_mask     = squash_mask_q;
  assign ctl.stop_valid      = 1'b0;
  assign ctl.stop_slot       = '0;
  assign ctl.squash_queued   = 1'b0;
  assign ctl.squash_dq_keep  = '0;
  assign ctl.enter_hold      = 1'b0;
  assign ctl.squash_mids     = '0;
  assign undo.free_count     = free_q;
  assign undo.rst_valid      = rst_valid_q;
  assign undo.rst_grp        = rst_grp_q;

  // Slot ages as the commit unit registers them
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ctl.head_age[s] = slot_age(SLOT_W'(s), head_out[SLOT_W-1:0]);
      for (int t = 0; t < SLOTS; t++) begin
        ctl.older[s][t] = slot_age(SLOT_W'(t), head_out[SLOT_W-1:0]) <
            slot_age(SLOT_W'(s), head_out[SLOT_W-1:0]);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      undo.rst_cw[l] = CW_W'(rst_data_q[LANE_W*l+:LANE_W]);
    end
  end

  // DISPATCH DRIVER
  logic mdisp_ready_q;
  logic disp_valid_q;
  uop_t disp_uop_q;
  bit   disp_filler_q;

  assign disp.valid = disp_valid_q;
  always_comb begin
    disp.uop = disp_uop_q;
    if (!disp_uop_q.no_slot) disp.uop.slot = disp.alloc_slot;
  end

  function automatic uop_t make_uop(input tb_insn in, input int inst_id);
    uop_t uop;
    uop         = '0;
    uop.tag     = TAG_W'(inst_id);
    uop.fu      = in.fu;
    uop.illegal = (in.fu == FU_NONE);
    uop.insn    = 32'(in.index);
    uop.rd_vd   = in.rd_vd;
    uop.rs_vd   = in.rs_vd;
    uop.rs_vs1  = in.rs_vs1;
    uop.rs_vs2  = in.rs_vs2;
    uop.rs_v0   = in.rs_v0;
    uop.rs1_val = 64'(inst_id);
    return uop;
  endfunction

  // Apply a dispatched instruction to the reference in program order.
  task automatic ref_dispatch(input tb_inst inst);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ref_before[inst.slot][g] = ref_last[g];
    end
    foreach (inst.insn.writes[w]) begin
      ref_last[inst.insn.writes[w].grp] =
          merge(ref_last[inst.insn.writes[w].grp], write_data(inst.id, w), inst.insn.writes[w].be);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ref_after[inst.slot][g] = ref_last[g];
    end
  endtask

  // STUB UNIT STATE
  int unit_queue[NUM_FU][$];  // accepted instances in program order
  int last_accept[NUM_FU];
  int rd_busy[NUM_FU];  // instance whose read is being requested, or -1
  int wr_busy[NUM_FU];
  int cpl_hold[NUM_FU];

  typedef struct {
    int                         due;
    int                         inst_id;
    logic [NOPS-1:0]            en;
    logic [NOPS-1:0][DLEN-1:0]  data;
    logic [NOPS-1:0][LANES-1:0] poison;
    logic                       mask_en;
    logic [MASK_W-1:0]          mask;
  } rsp_exp_t;

  rsp_exp_t             rsp_queue     [NUM_FU] [         $];

  // Outstanding work per live slot for the order check
  int                   rem_wr        [ SLOTS] [NUM_GROUPS];
  int                   rem_rd        [ SLOTS] [NUM_GROUPS];
  int                   rem_mask      [ SLOTS];

  // Statistics
  int                   chained_reads;
  int                   read_grants;
  int                   write_grants;
  int                   completions;

  // VRF STUB
  // Reads see writes presented in earlier cycles, data returns one cycle
  // after presentation, and a logged write returns the old group next cycle.
  logic     [BANKS-1:0] cap_valid_q;
  int                   cap_slot_q    [ BANKS];
  int                   cap_grp_q     [ BANKS];
  logic     [ DLEN-1:0] cap_data_q    [ BANKS];

  always @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        int grp;
        grp = int'(vrf_rd.req_row[b][p]) * 2 + b;
        vrf_rd.rsp_data[b][p]   <= vrf_rd.req_valid[b][p] ? vrf_mem[grp] : 'x;
        vrf_rd.rsp_poison[b][p] <= grp_poison(grp);
      end
    end
    for (int u = 0; u < NUM_FU; u++) begin
      logic [VLEN-1:0] v0;
      for (int g = 0; g < GROUPS_PER_REG; g++) v0[DLEN*g+:DLEN] = vrf_mem[g];
      for (int b = 0; b < MASK_W; b++) begin
        mask.rsp_mask[u][b] <= (int'(mask.req_elem[u]) + b < VLEN) ? v0[int'(mask.req_elem[u])+b] : 1'b0;
      end
      mask.rsp_poison[u] <= 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      int grp;
      grp = int'(vrf_wr.row[b]) * 2 + b;
      cap_valid_q[b] <= 1'b0;
      if (!rst_i && vrf_wr.valid[b]) begin
        if (vrf_wr.raw[b]) begin
          for (int l = 0; l < LANES; l++)
          vrf_mem[grp][LANE_W*l+:LANE_W] = vrf_wr.raw_cw[b][l][LANE_W-1:0];
        end else begin
          if (vrf_wr.log[b]) begin
            cap_valid_q[b] <= 1'b1;
            cap_slot_q[b]  <= int'(vrf_wr.slot[b]);
            cap_grp_q[b]   <= grp;
            cap_data_q[b]  <= vrf_mem[grp];
          end
          vrf_mem[grp] = merge(vrf_mem[grp], vrf_wr.data[b], vrf_wr.be[b]);
        end
      end
    end
  end

  // ORDER AND DATA CHECKS AT THE GRANTS
  // A read chains when its producer has written the group but not yet
  // finished all of its writes.
  function automatic bit produced_early(input tb_inst producer, input int grp);
    if (producer.wr_next >= producer.insn.writes.size()) return 1'b0;
    for (int w = 0; w < producer.wr_next; w++) begin
      if (int'(producer.insn.writes[w].grp) == grp) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_read_grant(input int u, input tb_inst inst, input tb_rd rd);
    rsp_exp_t expect_rsp;
    int       slot;
    slot               = inst.slot;
    expect_rsp.due     = cycle + RD_LAT;
    expect_rsp.inst_id = inst.id;
    expect_rsp.en      = rd.en;
    expect_rsp.mask_en = rd.mask_en;
    expect_rsp.data    = '0;
    expect_rsp.poison  = '0;
    for (int i = 0; i < NOPS; i++) begin
      if (rd.en[i]) begin
        int grp;
        grp = int'(rd.grp[i]);
        expect_rsp.data[i] = ref_before[slot][grp];
        expect_rsp.poison[i] = grp_poison(grp);
        for (int t = 0; t < SLOTS; t++) begin
          if (older_live(t, slot) && rem_wr[t][grp] > 0) begin
            fail($sformatf(
                 "RAW: inst %0d read grp %0d before older slot %0d wrote it", inst.id, grp, t));
          end
          if (older_live(t, slot) && produced_early(inst_tab[slot_inst[t]], grp)) chained_reads++;
        end
        if (rd.last[i]) rem_rd[slot][grp]--;
      end
    end
    if (rd.mask_en) begin
      expect_rsp.mask = ref_mask(slot, int'(rd.mask_elem));
      for (int t = 0; t < SLOTS; t++) begin
        for (int g = 0; g < GROUPS_PER_REG; g++) begin
          if (older_live(t, slot) && rem_wr[t][g] > 0) begin
            fail($sformatf("RAW: inst %0d read the mask before older slot %0d wrote v0", inst.id, t
                 ));
          end
        end
      end
      rem_mask[slot]--;
    end
    rsp_queue[u].push_back(expect_rsp);
    inst.rsp_owed++;
  endtask

  task automatic check_write_grant(input tb_inst inst, input tb_wr wr);
    int slot;
    int grp;
    bit need_log;
    slot = inst.slot;
    grp  = int'(wr.grp);
    for (int t = 0; t < SLOTS; t++) begin
      if (older_live(t, slot) && rem_wr[t][grp] > 0) begin
        fail($sformatf("WAW: inst %0d wrote grp %0d over older slot %0d", inst.id, grp, t));
      end
      if (older_live(t, slot) && rem_rd[t][grp] > 0) begin
        fail($sformatf("WAR: inst %0d wrote grp %0d before older slot %0d read it", inst.id, grp, t
             ));
      end
      if (older_live(t, slot) && grp < GROUPS_PER_REG && rem_mask[t] > 0) begin
        fail($sformatf("WAR: inst %0d wrote v0 before older slot %0d read the mask", inst.id, t));
      end
    end
    need_log = uc_valid_q && int'(uc_slot_q) != slot && !committed_q[slot];
    if (need_log != undo.alloc[grp%2]) begin
      fail($sformatf(
           "undo reservation %0b for slot %0d, expected %0b", undo.alloc[grp%2], slot, need_log));
    end
    if (wr.last) rem_wr[slot][grp]--;
  endtask

  // STUB UNITS
  task automatic unit_cycle(input int u);
    // Handshake
    if (u_fu_valid[u] && u_fu_ready[u]) begin
      int     id;
      tb_inst inst;
      id = int'(u_fu_uop[u].rs1_val);
      if (!inst_tab.exists(id)) begin
        fail($sformatf("unit %0d got an unknown instruction", u));
      end else begin
        inst = inst_tab[id];
        if (inst.squashed) fail($sformatf("unit %0d got squashed inst %0d", u, id));
        if (int'(u_fu_uop[u].slot) != inst.slot) fail("uop.slot differs from the dispatch slot");
        if (int'(inst.insn.fu) != u) fail($sformatf("inst %0d sent to unit %0d", id, u));
        if (id <= last_accept[u])
          fail($sformatf("unit %0d got inst %0d after %0d", u, id, last_accept[u]));
        last_accept[u] = id;
        inst.accepted  = 1'b1;
        unit_queue[u].push_back(id);
        last_progress = cycle;
      end
    end
    u_fu_ready[u] <= chance(fu_ready_pct);

    // Read grant
    if (u_rd_valid[u] && u_rd_grant[u]) begin
      tb_inst inst;
      inst = inst_tab[rd_busy[u]];
      check_read_grant(u, inst, inst.insn.reads[inst.rd_next]);
      if (verbose)
        $display("@%0d read grant unit %0d inst %0d op %0d", cycle, u, inst.id, inst.rd_next);
      inst.rd_time.push_back(cycle);
      if (inst.rd_next == 0) inst.first_rd_time = cycle;
      inst.rd_next++;
      read_grants++;
      last_progress = cycle;
      rd_busy[u] = -1;
    end

    // Write grant
    if (u_wb_valid[u] && u_wb_grant[u]) begin
      tb_inst inst;
      inst = inst_tab[wr_busy[u]];
      check_write_grant(inst, inst.insn.writes[inst.wr_next]);
      expect_write(1'b0, undo.alloc[inst.insn.writes[inst.wr_next].grp%2],
                   int'(inst.insn.writes[inst.wr_next].grp), write_data(inst.id, inst.wr_next),
                   inst.insn.writes[inst.wr_next].be);
      if (verbose)
        $display(
            "@%0d write grant unit %0d inst %0d op %0d grp %0d last %0b",
            cycle,
            u,
            inst.id,
            inst.wr_next,
            inst.insn.writes[inst.wr_next].grp,
            inst.insn.writes[inst.wr_next].last
        );
      if (inst.wr_next == 0) inst.first_wr_time = cycle;
      inst.last_wr_time = cycle;
      inst.wr_next++;
      write_grants++;
      last_progress = cycle;
      wr_busy[u] = -1;
    end

    // Operand data
    if (rsp_queue[u].size() > 0 && rsp_queue[u][0].due < cycle) begin
      fail($sformatf("unit %0d missed operand data due at %0d", u, rsp_queue[u][0].due));
      void'(rsp_queue[u].pop_front());
    end
    if (u_rsp_valid[u]) begin
      if (rsp_queue[u].size() == 0 || rsp_queue[u][0].due != cycle) begin
        fail($sformatf("unit %0d got operand data without a grant", u));
      end else begin
        rsp_exp_t expect_rsp;
        expect_rsp = rsp_queue[u].pop_front();
        for (int i = 0; i < NOPS; i++) begin
          if (expect_rsp.en[i] && u_rsp_data[u][i] !== expect_rsp.data[i]) begin
            fail($sformatf("unit %0d inst %0d operand %0d data mismatch", u, expect_rsp.inst_id, i
                 ));
          end
          if (expect_rsp.en[i] && u_rsp_poison[u][i] !== expect_rsp.poison[i]) begin
            fail($sformatf(
                 "unit %0d inst %0d operand %0d poison misrouted", u, expect_rsp.inst_id, i));
          end
        end
        if (expect_rsp.mask_en && u_rsp_mask[u] !== expect_rsp.mask) begin
          fail($sformatf("unit %0d inst %0d mask mismatch", u, expect_rsp.inst_id));
        end
        if (inst_tab.exists(expect_rsp.inst_id)) inst_tab[expect_rsp.inst_id].rsp_owed--;
      end
    end

    // Completion, in order, after the last write grant and operand data
    u_cpl_valid[u] <= 1'b0;
    if (unit_queue[u].size() > 0) begin
      tb_inst inst;
      inst = inst_tab[unit_queue[u][0]];
      if (inst.rd_next == inst.insn.reads.size() && inst.wr_next == inst.insn.writes.size() &&
          inst.rsp_owed == 0) begin
        if (inst.cpl_wait > 0) begin
          inst.cpl_wait--;
        end else begin
          cpl_t cpl;
          cpl = '0;
          cpl.slot = SLOT_W'(inst.slot);
          cpl.trap       = inst.insn.trap_once && inst.id == slot_inst[inst.slot] &&
                           inst.insn.fu == FU_LD;
          u_cpl_valid[u] <= 1'b1;
          u_cpl[u]       <= cpl;
          inst.done = 1'b1;
          completions++;
          last_progress = cycle;
          void'(unit_queue[u].pop_front());
        end
      end
    end
  endtask

  // Requests for the next cycle. A request stays up until granted.
  task automatic unit_drive(input int u);
    if (rd_busy[u] < 0) begin
      u_rd_valid[u] <= 1'b0;
      foreach (unit_queue[u][q]) begin
        tb_inst inst;
        inst = inst_tab[unit_queue[u][q]];
        if (inst.rd_next < inst.insn.reads.size()) begin
          if (!chance(rd_gap_pct)) begin
            tb_rd rd;
            rd         = inst.insn.reads[inst.rd_next];
            rd_busy[u] = inst.id;
            u_rd_valid[u]     <= 1'b1;
            u_rd_slot[u]      <= SLOT_W'(inst.slot);
            u_rd_en[u]        <= rd.en;
            u_rd_grp[u]       <= rd.grp;
            u_rd_last[u]      <= rd.last;
            u_rd_mask_en[u]   <= rd.mask_en;
            u_rd_mask_elem[u] <= rd.mask_elem;
          end
          break;
        end
      end
    end
    if (wr_busy[u] < 0) begin
      u_wb_valid[u] <= 1'b0;
      foreach (unit_queue[u][q]) begin
        tb_inst inst;
        inst = inst_tab[unit_queue[u][q]];
        if (inst.wr_next < inst.insn.writes.size()) begin
          tb_wr wr;
          int   dep;
          wr  = inst.insn.writes[inst.wr_next];
          dep = wr.dep;
          if (!chance(
                  wr_gap_pct
              ) && (dep < 0 || (dep < inst.rd_next && cycle >=
                                inst.rd_time[dep] + RD_LAT + inst.wr_lat[inst.wr_next]))) begin
            wr_busy[u] = inst.id;
            u_wb_valid[u] <= 1'b1;
            u_wb_slot[u]  <= SLOT_W'(inst.slot);
            u_wb_grp[u]   <= wr.grp;
            u_wb_data[u]  <= write_data(inst.id, inst.wr_next);
            u_wb_be[u]    <= wr.be;
            u_wb_last[u]  <= wr.last;
          end
          break;
        end
      end
    end
  endtask

  task automatic unit_squash(input int u);
    int keep[$];
    foreach (unit_queue[u][q]) begin
      if (!squash_mask_q[inst_tab[unit_queue[u][q]].slot]) keep.push_back(unit_queue[u][q]);
    end
    unit_queue[u] = keep;
    if (rd_busy[u] >= 0 && squash_mask_q[inst_tab[rd_busy[u]].slot]) begin
      rd_busy[u] = -1;
      u_rd_valid[u] <= 1'b0;
    end
    if (wr_busy[u] >= 0 && squash_mask_q[inst_tab[wr_busy[u]].slot]) begin
      wr_busy[u] = -1;
      u_wb_valid[u] <= 1'b0;
    end
  endtask

  // STUB COMMIT
  function automatic int oldest_uncommitted();
    for (int a = 0; a < occupancy(); a++) begin
      logic [SLOT_W-1:0] s;
      s = head_q[SLOT_W-1:0] + SLOT_W'(a);
      if (!slot_commit[s]) return int'(s);
    end
    return -1;
  endfunction

  task automatic commit_cycle();
    int uc;

    // Completions and undo traffic seen this cycle
    for (int u = 0; u < NUM_FU; u++) begin
      if (u_cpl_valid[u]) slot_done[u_cpl[u].slot] = 1'b1;
    end
    if ($countones(undo.alloc) > int'(free_q)) fail("undo entries reserved beyond free_count");
    undo_reserved += $countones(undo.alloc);
    undo_logged += $countones(undo.alloc);
    for (int b = 0; b < BANKS; b++) begin
      if (cap_valid_q[b]) begin
        undo_entry_t entry;
        entry.slot = cap_slot_q[b];
        entry.grp  = cap_grp_q[b];
        entry.data = cap_data_q[b];
        undo_log.push_back(entry);
        undo_reserved--;
      end
    end
    if (rst_valid_q && undo.rst_ready) begin
      expect_write(1'b1, 1'b0, int'(rst_grp_q), rst_data_q, '1);
      void'(undo_log.pop_back());
      undo_restores++;
    end
    squash_q    <= 1'b0;
    rst_valid_q <= 1'b0;

    // Retire the head
    for (int k = 0; k < 2; k++) begin
      int h;
      h = int'(head_q[SLOT_W-1:0]);
      if (occupancy() > 0 && slot_commit[h] && slot_done[h]) begin
        head_q = head_q + 1'b1;
      end
    end

    // Commit or trap at the oldest uncommitted slot
    uc = oldest_uncommitted();
    if (trap_state == TRAP_IDLE && uc >= 0) begin
      tb_inst inst;
      inst = inst_tab[slot_inst[uc]];
      if (slot_trap[uc] && slot_done[uc]) begin
        trap_state = TRAP_WAIT;
        trap_slot  = uc;
        trap_wait  = 4;
        traps_taken++;
        squash_q      <= 1'b1;
        squash_slot_q <= SLOT_W'(uc);
        for (int s = 0; s < SLOTS; s++) begin
          squash_mask_q[s] <= (s == uc) || (slot_live(s) && older_live(uc, s));
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_live(s) && older_live(uc, s)) begin
            inst_tab[slot_inst[s]].squashed = 1'b1;
            for (int g = 0; g < NUM_GROUPS; g++) begin
              rem_wr[s][g] = 0;
              rem_rd[s][g] = 0;
            end
            rem_mask[s] = 0;
          end
        end
      end else if (!slot_trap[uc] && (inst.insn.fu != FU_LD || slot_done[uc]) && chance(
              commit_pct
          )) begin
        slot_commit[uc] = 1'b1;
      end
    end
    if (trap_state == TRAP_WAIT) begin
      if (trap_wait > 0) begin
        trap_wait--;
      end else begin
        trap_state = TRAP_RESTORE;
      end
    end
    if (trap_state == TRAP_RESTORE) begin
      if (undo_log.size() > 0) begin
        undo_entry_t entry;
        entry = undo_log[$];
        if (!squash_mask_q[entry.slot]) fail("undo entry of a live slot left at restore");
        rst_valid_q <= 1'b1;
        rst_grp_q   <= GRP_W'(entry.grp);
        rst_data_q  <= entry.data;
      end else if (!rst_valid_q) begin
        slot_commit[trap_slot] = 1'b1;
        for (int g = 0; g < NUM_GROUPS; g++) ref_last[g] = ref_after[trap_slot][g];
        pc         = inst_tab[slot_inst[trap_slot]].insn.index + 1;
        trap_state = TRAP_IDLE;
      end
    end

    // Free undo entries whose writer is the oldest uncommitted or committed
    uc = oldest_uncommitted();
    begin
      undo_entry_t keep[$];
      foreach (undo_log[e]) begin
        if (!(slot_commit[undo_log[e].slot] || undo_log[e].slot == uc)) keep.push_back(undo_log[e]);
      end
      undo_log = keep;
    end

    head_out   <= head_q;
    uc_valid_q <= (uc >= 0);
    uc_slot_q  <= SLOT_W'((uc >= 0) ? uc : 0);
    for (int s = 0; s < SLOTS; s++) committed_q[s] <= slot_commit[s] && slot_live(s);
    free_q <= CNT_W'(UNDO_DEPTH - undo_log.size() - undo_reserved);
  endtask

  // DISPATCH
  // The sequencer queues up to DQ_DEPTH instructions before they take their
  // slots, so the model keeps them in order until the window entry.
  typedef struct {
    int id;
    int pc;
  } queued_t;

  queued_t dq_model[$];

  task automatic dispatch_accept();
    if (disp_valid_q && disp.ready) begin
      if (!disp_filler_q) begin
        logic [SLOT_W:0] dq_tail;
        dq_tail = tb_tail + (SLOT_W + 1)'(dq_model.size());
        if (disp.alloc_slot != dq_tail[SLOT_W-1:0]) fail("alloc_slot is not the queue tail");
        if (disp.alloc_mid != dq_tail) fail("alloc_mid is not the queue tail");
        if (dq_model.size() >= DQ_DEPTH) fail("dispatch into a full queue");
        if ((prog[pc].fu == FU_LD || prog[pc].fu == FU_ST) != (mdisp.valid && mdisp.ready)) begin
          fail("memory instruction not handed to the load-store unit at dispatch");
        end
        dq_model.push_back('{id: next_inst_id, pc: pc});
        next_inst_id++;
        pc++;
      end
    end else if (disp_valid_q && disp_filler_q && !squash_q) begin
      fail("slotless instruction not accepted");
    end
    mdisp_ready_q <= chance(90);

    if (enter.valid) begin
      tb_inst  inst;
      int      slot;
      queued_t entry;
      entry = dq_model.pop_front();
      slot  = int'(enter.uop.slot);
      if (enter.mid != tb_tail) fail("window entry out of program order");
      if (slot != int'(tb_tail[SLOT_W-1:0])) fail("entering uop.slot is not the ring tail");
      if (ctl.tail_ptr != tb_tail) fail("tail_ptr differs from the window model");
      if (int'(enter.uop.rs1_val) != entry.id) fail("window entry is not the dispatch-queue head");
      inst = new;
      inst.id = entry.id;
      inst.slot = slot;
      inst.insn = prog[entry.pc];
      inst.rd_next = 0;
      inst.wr_next = 0;
      inst.cpl_wait = int'(rnd(cpl_delay_max + 1)) + ((inst.insn.fu == FU_LD) ? ld_cpl_delay : 0);
      foreach (inst.insn.writes[w]) inst.wr_lat.push_back(int'(rnd(wr_lat_max + 1)));
      inst_tab[inst.id] = inst;
      slot_inst[slot]   = inst.id;
      slot_done[slot]   = (inst.insn.fu == FU_NONE);
      slot_commit[slot] = 1'b0;
      slot_trap[slot]   = (inst.insn.fu == FU_NONE) || inst.insn.trap_once;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        rem_wr[slot][g] = 0;
        rem_rd[slot][g] = 0;
      end
      rem_mask[slot] = 0;
      foreach (inst.insn.writes[w]) begin
        if (inst.insn.writes[w].last) rem_wr[slot][inst.insn.writes[w].grp]++;
      end
      foreach (inst.insn.reads[r]) begin
        for (int i = 0; i < NOPS; i++) begin
          if (inst.insn.reads[r].en[i] && inst.insn.reads[r].last[i]) begin
            rem_rd[slot][inst.insn.reads[r].grp[i]]++;
          end
        end
        if (inst.insn.reads[r].mask_en) rem_mask[slot]++;
      end
      ref_dispatch(inst);
      last_progress = cycle;
      if (verbose) begin
        $display(
            "@%0d dispatch inst %0d slot %0d fu %0d rd %0d/%0d rs_vd %0d/%0d vs1 %0d/%0d vs2 %0d/%0d v0 %0b reads %0d writes %0d",
            cycle, inst.id, slot, inst.insn.fu, inst.insn.rd_vd.base,
            inst.insn.rd_vd.en ? inst.insn.rd_vd.nregs : 0, inst.insn.rs_vd.base,
            inst.insn.rs_vd.en ? inst.insn.rs_vd.nregs : 0, inst.insn.rs_vs1.base,
            inst.insn.rs_vs1.en ? inst.insn.rs_vs1.nregs : 0, inst.insn.rs_vs2.base,
            inst.insn.rs_vs2.en ? inst.insn.rs_vs2.nregs : 0, inst.insn.rs_v0,
            inst.insn.reads.size(), inst.insn.writes.size());
      end
      if (inst.insn.fu == FU_LD || inst.insn.fu == FU_ST) begin
        last_accept[inst.insn.fu] = inst.id;
        inst.accepted = 1'b1;
        unit_queue[inst.insn.fu].push_back(inst.id);
      end
      tb_tail = tb_tail + 1'b1;
    end

    if (squash_q) begin
      tb_tail = head_q + (SLOT_W + 1)'(slot_age_of(int'(squash_slot_q))) + 1'b1;
      dq_model.delete();
    end
  endtask

  task automatic dispatch_drive();
    disp_valid_q <= 1'b0;
    if (trap_state == TRAP_IDLE && !squash_q && chance(disp_pct)) begin
      if (chance(8)) begin
        uop_t uop;
        uop         = '0;
        uop.no_slot = 1'b1;
        uop.fu      = FU_NONE;
        disp_valid_q  <= 1'b1;
        disp_uop_q    <= uop;
        disp_filler_q <= 1'b1;
      end else if (pc < prog.size()) begin
        disp_valid_q  <= 1'b1;
        disp_uop_q    <= make_uop(prog[pc], next_inst_id);
        disp_filler_q <= 1'b0;
      end
    end
  endtask

  task automatic dump_state();
    $display("head %0d tail %0d trap_state %0d undo %0d reserved %0d free %0d uc %0b/%0d", head_q,
             tb_tail, trap_state, undo_log.size(), undo_reserved, free_q, uc_valid_q, uc_slot_q);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_live(s)) begin
        tb_inst inst;
        inst = inst_tab[slot_inst[s]];
        $display(
            "  slot %0d inst %0d fu %0d acc %0b rd %0d/%0d wr %0d/%0d owed %0d done %0b commit %0b trap %0b",
            s, inst.id, inst.insn.fu, inst.accepted, inst.rd_next, inst.insn.reads.size(),
            inst.wr_next, inst.insn.writes.size(), inst.rsp_owed, slot_done[s], slot_commit[s],
            slot_trap[s]);
      end
    end
    for (int u = 0; u < NUM_FU; u++) begin
      $display(
          "  unit %0d queue %p rd_valid %0b slot %0d grp %p mask %0b wb_valid %0b slot %0d grp %0d",
          u, unit_queue[u], u_rd_valid[u], u_rd_slot[u], u_rd_grp[u], u_rd_mask_en[u],
          u_wb_valid[u], u_wb_slot[u], u_wb_grp[u]);
    end
    $display("  pend_wr %p", dut.pend_wr_q);
    $display("  pend_rd %p", dut.pend_rd_q);
  endtask

  // WRITE PORT PROTOCOL
  // A granted write or restore must be presented in the next cycle on its own
  // bank, exactly as granted.
  typedef struct {
    bit                valid;
    bit                raw;
    bit                log;
    int                grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
  } wr_expect_t;

  wr_expect_t wr_expect[BANKS];

  task automatic expect_write(input bit raw, input bit log, input int grp,
                              input logic [DLEN-1:0] data, input logic [DLEN_B-1:0] be);
    if (wr_expect[grp%2].valid) fail($sformatf("two writes granted on bank %0d", grp % 2));
    wr_expect[grp%2].valid = 1'b1;
    wr_expect[grp%2].raw   = raw;
    wr_expect[grp%2].log   = log;
    wr_expect[grp%2].grp   = grp;
    wr_expect[grp%2].data  = data;
    wr_expect[grp%2].be    = be;
  endtask

  task automatic check_write_port();
    for (int b = 0; b < BANKS; b++) begin
      if (vrf_wr.valid[b] != wr_expect[b].valid) begin
        fail($sformatf(
             "bank %0d write presented %0b, granted %0b", b, vrf_wr.valid[b], wr_expect[b].valid));
      end else if (wr_expect[b].valid) begin
        if (int'(vrf_wr.row[b]) != wr_expect[b].grp / 2 || vrf_wr.raw[b] != wr_expect[b].raw ||
            (!wr_expect[b].raw && (vrf_wr.log[b] != wr_expect[b].log ||
             vrf_wr.data[b] !== wr_expect[b].data || vrf_wr.be[b] !== wr_expect[b].be))) begin
          fail($sformatf("bank %0d write presented unlike its grant (grp %0d)", b, wr_expect[b].grp
               ));
        end
      end
      wr_expect[b].valid = 1'b0;
    end
  endtask

  // PER-CYCLE STEP
  bit running;

  always @(posedge clk_i) begin
    if (running && !rst_i) begin
      cycle++;
      check_write_port();
      for (int u = 0; u < NUM_FU; u++) unit_cycle(u);
      if (squash_q) begin
        for (int u = 0; u < NUM_FU; u++) unit_squash(u);
      end
      dispatch_accept();
      commit_cycle();
      dispatch_drive();
      for (int u = 0; u < NUM_FU; u++) unit_drive(u);
      if (cycle - last_progress > WATCHDOG) begin
        fail("no progress, deadlock");
        dump_state();
        running = 1'b0;
      end
    end
  end

  // PROGRAMS
  task automatic build_program();
    vreg_range_t none;
    none = '0;
    if (test_name == "random" || test_name == "reset") begin
      for (int i = 0; i < num_insns; i++) prog.push_back(gen_random(i));
    end else if (test_name == "chain_v0") begin
      // Load, compare into v0 chained on it, then a masked op
      prog.push_back(gen_fixed(0, FU_LD, mk_range(8, 8), none, none, none, 1'b0, 1'b0, 1'b0));
      prog.push_back(gen_fixed(
                     1, FU_ALU, mk_range(0, 1), none, none, mk_range(8, 8), 1'b0, 1'b1, 1'b0));
      prog.push_back(gen_fixed(
                     2, FU_FPU, mk_range(16, 8), none, none, mk_range(24, 8), 1'b1, 1'b0, 1'b0));
      prog.push_back(gen_fixed(3, FU_ST, none, mk_range(16, 8), none, none, 1'b1, 1'b0, 1'b0));
    end else if (test_name == "war_v0") begin
      // Masked op, then v0 rewritten by a faster unit, then a masked op on the new v0
      prog.push_back(
          gen_fixed(
          0, FU_MUL, mk_range(16, 8), none, mk_range(8, 8), mk_range(24, 8), 1'b1, 1'b0, 1'b0));
      prog.push_back(gen_fixed(
                     1, FU_ALU, mk_range(0, 1), none, none, mk_range(2, 1), 1'b0, 1'b0, 1'b0));
      prog.push_back(gen_fixed(
                     2, FU_FPU, mk_range(4, 4), none, none, mk_range(8, 4), 1'b1, 1'b0, 1'b0));
      prog.push_back(gen_fixed(
                     3, FU_ALU, mk_range(0, 1), none, none, mk_range(3, 1), 1'b0, 1'b1, 1'b0));
      prog.push_back(gen_fixed(
                     4, FU_PERM, mk_range(12, 4), none, none, mk_range(8, 4), 1'b1, 1'b0, 1'b0));
    end else if (test_name == "masked_rate") begin
      // Masked vd = vs1 op vs2 with the old vd read back, at m8
      prog.push_back(gen_fixed(
                     0,
                     FU_ALU,
                     mk_range(
                         8, 8
                     ),
                     mk_range(
                         8, 8
                     ),
                     mk_range(
                         16, 8
                     ),
                     mk_range(
                         24, 8
                     ),
                     1'b1,
                     1'b0,
                     1'b0
                     ));
    end else if (test_name == "restore") begin
      // A load traps after younger chained writers have logged their writes
      prog.push_back(gen_fixed(0, FU_LD, mk_range(8, 2), none, none, none, 1'b0, 1'b0, 1'b1));
      prog.push_back(gen_fixed(
                     1, FU_ALU, mk_range(16, 2), none, none, mk_range(8, 2), 1'b0, 1'b0, 1'b0));
      prog.push_back(
          gen_fixed(
          2, FU_MUL, mk_range(24, 2), mk_range(24, 2), none, mk_range(16, 2), 1'b0, 1'b0, 1'b0));
      prog.push_back(
          gen_fixed(
          3, FU_FPU, mk_range(4, 4), none, mk_range(24, 2), mk_range(16, 2), 1'b1, 1'b0, 1'b0));
      prog.push_back(gen_fixed(
                     4, FU_ALU, mk_range(0, 1), none, none, mk_range(24, 1), 1'b0, 1'b1, 1'b0));
      prog.push_back(gen_fixed(5, FU_ST, none, mk_range(4, 4), none, none, 1'b1, 1'b0, 1'b0));
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
  endtask

  task automatic set_knobs();
    rd_gap_pct    = 20;
    wr_lat_max    = 4;
    wr_gap_pct    = 10;
    fu_ready_pct  = 70;
    disp_pct      = 70;
    commit_pct    = 50;
    cpl_delay_max = 3;
    ld_cpl_delay  = 0;
    if (test_name == "masked_rate") begin
      rd_gap_pct   = 0;
      wr_lat_max   = 0;
      wr_gap_pct   = 0;
      fu_ready_pct = 100;
      disp_pct     = 100;
    end
    if (test_name == "chain_v0") begin
      wr_gap_pct = 60;
    end
    if (test_name == "restore") begin
      ld_cpl_delay = 30;
      commit_pct   = 100;
    end
  endtask

  // Checks particular to the directed tests
  task automatic directed_checks();
    if (test_name == "chain_v0") begin
      tb_inst ld;
      tb_inst cmp;
      tb_inst masked;
      ld     = inst_tab[0];
      cmp    = inst_tab[1];
      masked = inst_tab[2];
      if (!(cmp.first_rd_time < ld.last_wr_time)) fail("compare did not chain on the load");
      if (!(masked.first_rd_time > cmp.last_wr_time))
        fail("masked op read v0 before the compare finished");
      $display(
          "chain_v0: load last write %0d, compare reads %0d..%0d writes to %0d, masked op first read %0d",
          ld.last_wr_time, cmp.first_rd_time, cmp.rd_time[$], cmp.last_wr_time,
          masked.first_rd_time);
    end
    if (test_name == "war_v0") begin
      tb_inst masked;
      tb_inst swap;
      masked = inst_tab[0];
      swap   = inst_tab[1];
      if (!(swap.first_wr_time > masked.rd_time[$]))
        fail("v0 rewritten before the older masked op read it");
      $display("war_v0: masked op last read %0d, v0 write %0d", masked.rd_time[$],
               swap.first_wr_time);
    end
    if (test_name == "masked_rate") begin
      tb_inst op;
      op = inst_tab[0];
      if (op.rd_time[$] - op.rd_time[0] != op.insn.reads.size() - 1) begin
        fail($sformatf(
             "masked op took %0d cycles for %0d reads",
             op.rd_time[$] - op.rd_time[0] + 1,
             op.insn.reads.size()
             ));
      end
      if (op.last_wr_time - op.first_wr_time != op.insn.writes.size() - 1) begin
        fail($sformatf(
             "masked op took %0d cycles for %0d writes",
             op.last_wr_time - op.first_wr_time + 1,
             op.insn.writes.size()
             ));
      end
      $display("masked_rate: %0d reads in %0d cycles, %0d writes in %0d cycles",
               op.insn.reads.size(), op.rd_time[$] - op.rd_time[0] + 1, op.insn.writes.size(),
               op.last_wr_time - op.first_wr_time + 1);
    end
    if (test_name == "restore") begin
      if (traps_taken != 1) fail("load did not trap");
      if (undo_restores == 0) fail("no undo entry was restored");
    end
    if (reset_at != 0 || (test_name == "reset" && resets_done != 1))
      fail("mid-traffic reset not applied");
    if (test_name == "random" || test_name == "reset" || test_name == "chain_v0") begin
      if (chained_reads == 0) fail("no read chained on an unfinished producer");
    end
  endtask

  // Testbench state after a reset, with a fresh random register file
  task automatic init_state();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < DLEN / 32; c++) ref_last[g][32*c+:32] = 32'(rnd(32'hFFFF_FFFF));
      vrf_mem[g] = ref_last[g];
    end

    cycle         = 0;
    last_progress = 0;
    next_inst_id  = 0;
    pc            = 0;
    head_q        = '0;
    head_out      = '0;
    tb_tail       = '0;
    mdisp_ready_q = 1'b1;
    dq_model.delete();
    trap_state = TRAP_IDLE;
    for (int u = 0; u < NUM_FU; u++) begin
      rd_busy[u]        = -1;
      wr_busy[u]        = -1;
      last_accept[u]    = -1;
      u_fu_ready[u]     = 1'b0;
      u_rd_valid[u]     = 1'b0;
      u_wb_valid[u]     = 1'b0;
      u_cpl_valid[u]    = 1'b0;
      u_rd_slot[u]      = '0;
      u_rd_en[u]        = '0;
      u_rd_grp[u]       = '0;
      u_rd_last[u]      = '0;
      u_rd_mask_en[u]   = 1'b0;
      u_rd_mask_elem[u] = '0;
      u_wb_slot[u]      = '0;
      u_wb_grp[u]       = '0;
      u_wb_data[u]      = '0;
      u_wb_be[u]        = '0;
      u_wb_last[u]      = 1'b0;
      u_cpl[u]          = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_inst[s]   = -1;
      slot_done[s]   = 1'b0;
      slot_commit[s] = 1'b0;
      slot_trap[s]   = 1'b0;
    end
    disp_valid_q  = 1'b0;
    disp_uop_q    = '0;
    disp_filler_q = 1'b0;
    squash_q      = 1'b0;
    squash_slot_q = '0;
    squash_mask_q = '0;
    uc_valid_q    = 1'b0;
    uc_slot_q     = '0;
    committed_q   = '0;
    free_q        = CNT_W'(UNDO_DEPTH);
    rst_valid_q   = 1'b0;
    rst_grp_q     = '0;
    rst_data_q    = '0;
    inst_tab.delete();
    for (int b = 0; b < BANKS; b++) wr_expect[b].valid = 1'b0;
    undo_log.delete();
    undo_reserved = 0;
    for (int u = 0; u < NUM_FU; u++) begin
      unit_queue[u].delete();
      rsp_queue[u].delete();
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("insns=%d", num_insns)) num_insns = 2000;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = (test_name == "reset") ? 2000 : 0;
    rng_seed(seed);
    set_knobs();
    build_program();

    errors = 0;
    init_state();
    running = 1'b0;

    repeat (4) @(posedge clk_i);
    rst_i <= 1'b0;
    running = 1'b1;

    while (running && !(pc >= prog.size() && dq_model.size() == 0 && occupancy() == 0 && trap_state == TRAP_IDLE)) begin
      @(posedge clk_i);
      if (reset_at > 0 && cycle >= reset_at) begin
        // Reset in mid traffic, then dispatch in the first cycle after it
        running = 1'b0;
        rst_i <= 1'b1;
        repeat (3) @(posedge clk_i);
        init_state();
        disp_valid_q  = 1'b1;
        disp_uop_q    = make_uop(prog[0], 0);
        disp_filler_q = 1'b0;
        reset_at      = 0;
        resets_done++;
        rst_i <= 1'b0;
        running = 1'b1;
      end
      if (cycle > 400 * (prog.size() + 10)) begin
        fail("test ran out of cycles");
        running = 1'b0;
      end
    end
    repeat (4) @(posedge clk_i);
    running = 1'b0;

    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (vrf_mem[g] !== ref_last[g]) fail($sformatf("final register file group %0d differs", g));
    end
    if (undo_log.size() != 0 || undo_reserved != 0) fail("undo log not empty at the end");
    directed_checks();

    $display(
        "%s seed %0d: %0d insns, %0d cycles, %0d reads, %0d writes, %0d chained reads, %0d logged, %0d restored, %0d traps",
        test_name, seed, prog.size(), cycle, read_grants, write_grants, chained_reads, undo_logged,
        undo_restores, traps_taken);
    if (errors == 0) $display("PASS tb_seq %s seed %0d", test_name, seed);
    else $display("FAIL tb_seq %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
