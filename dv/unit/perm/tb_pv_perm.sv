// Unit testbench of pv_perm with a stub sequencer and register file.
module tb_pv_perm;
  import pv_pkg::*;
  import pv_perm_ref_pkg::*;

  localparam int MAX_BATCH = 3;
  localparam int BATCH_TIMEOUT = 6000;
  localparam int LANE_B = LANE_W / 8;
  localparam int VRF_WORDS = VRF_BYTES / LANE_B;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  pv_fu_if fu ();
  pv_opreq_if op ();
  pv_wb_if wb ();
  pv_cpl_if cpl ();
  pv_ctl_if ctl ();

  pv_perm u_dut (
      .clk_i(clk),
      .rst_i(rst),
      .fu   (fu),
      .op   (op),
      .wb   (wb),
      .cpl  (cpl),
      .ctl  (ctl)
  );

  // REGISTER FILE MODEL
  vrf_t vrf;
  bit   vpoison[VRF_WORDS];

  function automatic logic [DLEN-1:0] group_data(int g);
    logic [DLEN-1:0] data;
    for (int b = 0; b < DLEN_B; b++) data[8*b+:8] = vrf[g*DLEN_B+b];
    return data;
  endfunction

  function automatic logic [LANES-1:0] group_poison(int g);
    logic [LANES-1:0] p;
    for (int l = 0; l < LANES; l++) p[l] = vpoison[g*LANES+l];
    return p;
  endfunction

  // STUB SEQUENCER
  int   grant_pct = 70;
  int   write_pct = 70;
  logic grant_en = 1'b0;
  logic write_en = 1'b0;

  assign op.req_grant = op.req_valid && grant_en && !rst;
  assign wb.grant     = wb.valid && write_en && !rst;

  always @(negedge clk) begin
    grant_en <= ($urandom_range(99) < grant_pct);
    write_en <= ($urandom_range(99) < write_pct);
  end

  // SLOT BOOKKEEPING
  int                     errors = 0;
  int                     checked = 0;
  int                     squashed_count = 0;
  int                     resets = 0;
  bit                     after_reset = 0;
  bit                     slot_live          [SLOTS];
  bit                     slot_dead          [SLOTS];
  int                     cpl_seen           [SLOTS];
  cpl_t                   cpl_got            [SLOTS];
  insn_t                  slot_insn          [SLOTS];
  bit    [NUM_GROUPS-1:0] rd_closed          [SLOTS];
  bit    [NUM_GROUPS-1:0] wr_done            [SLOTS];
  bit    [NUM_GROUPS-1:0] rd_allowed         [SLOTS];
  bit    [NUM_GROUPS-1:0] wr_allowed         [SLOTS];

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // OPERAND RESPONSE
  typedef struct packed {
    logic                  valid;
    logic [2:0][DLEN-1:0]  data;
    logic [2:0][LANES-1:0] poison;
    logic [MASK_W-1:0]     mask;
    logic                  mask_poison;
  } rsp_t;

  rsp_t rsp_pipe[RD_LAT];
  int read_count;

  assign op.rsp_valid       = rsp_pipe[RD_LAT-1].valid;
  assign op.rsp_data        = rsp_pipe[RD_LAT-1].data;
  assign op.rsp_poison      = rsp_pipe[RD_LAT-1].poison;
  assign op.rsp_mask        = rsp_pipe[RD_LAT-1].mask;
  assign op.rsp_mask_poison = rsp_pipe[RD_LAT-1].mask_poison;

  always @(posedge clk) begin
    rsp_t r;
    r = '0;
    if (!rst && op.req_valid && op.req_grant) begin
      int s;
      s = op.req_slot;
      r.valid = 1'b1;
      read_count++;
      if (!slot_live[s] || slot_dead[s]) fail($sformatf("read by idle slot %0d", s));
      for (int i = 0; i < 3; i++) begin
        int g;
        g = op.req_grp[i];
        if (op.req_en[i]) begin
          r.data[i]   = group_data(g);
          r.poison[i] = group_poison(g);
          if (!rd_allowed[s][g])
            fail($sformatf("slot %0d reads group %0d outside its operands", s, g));
          if (rd_closed[s][g])
            fail($sformatf("reads group %0d after its last read: %s", g, describe(slot_insn[s])));
        end else begin
          r.data[i]   = {(DLEN / 32) {$urandom}};
          r.poison[i] = LANES'($urandom);
        end
      end
      for (int i = 0; i < 3; i++) begin
        if (op.req_en[i] && op.req_last[i]) rd_closed[s][op.req_grp[i]] = 1'b1;
      end
      if (op.req_mask_en) begin
        for (int i = 0; i < MASK_W; i++) begin
          int e;
          e = int'(op.req_mask_elem) + i;
          r.mask[i] = (e < VLEN) ? vrf[e/8][e%8] : 1'($urandom);
        end
        for (
            int w = int'(op.req_mask_elem) / LANE_W;
            w <= (int'(op.req_mask_elem) + MASK_W - 1) / LANE_W;
            w++
        ) begin
          if (w < VLEN / LANE_W) r.mask_poison |= vpoison[w];
        end
      end else begin
        r.mask = MASK_W'({(MASK_W / 8 + 1) {$urandom}});
      end
    end
    if (rst) begin
      for (int i = 0; i < RD_LAT; i++) rsp_pipe[i] <= '0;
    end else begin
      rsp_pipe[0] <= r;
      for (int i = 1; i < RD_LAT; i++) rsp_pipe[i] <= rsp_pipe[i-1];
    end
  end

  // WRITE-BACK
  always @(posedge clk) begin
    if (!rst && wb.valid && wb.grant) begin
      int s;
      int g;
      s = wb.slot;
      g = wb.grp;
      if (!slot_live[s] || slot_dead[s]) fail($sformatf("write by idle slot %0d", s));
      if (!wr_allowed[s][g]) fail($sformatf("slot %0d writes group %0d outside vd", s, g));
      if (wr_done[s][g]) fail($sformatf("slot %0d writes group %0d twice", s, g));
      if (!wb.last) fail($sformatf("slot %0d write without last", s));
      wr_done[s][g] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        bit any;
        bit all;
        any = 1'b0;
        all = 1'b1;
        for (int b = 0; b < LANE_B; b++) begin
          int at;
          at = g * DLEN_B + l * LANE_B + b;
          if (wb.be[l*LANE_B+b]) vrf[at] = wb.data[8*(l*LANE_B+b)+:8];
          any |= wb.be[l*LANE_B+b];
          all &= wb.be[l*LANE_B+b];
        end
        if (any) vpoison[g*LANES+l] = wb.poison[l] | (vpoison[g*LANES+l] & !all);
      end
    end
  end

  // COMPLETION
  always @(posedge clk) begin
    if (!rst && cpl.valid) begin
      int s;
      s = cpl.cpl.slot;
      if (!slot_live[s] || slot_dead[s]) fail($sformatf("completion of idle slot %0d", s));
      cpl_seen[s]++;
      cpl_got[s] = cpl.cpl;
    end
  end

  // RANDOM INSTRUCTIONS
  insn_t batch         [MAX_BATCH];
  int    batch_size;
  int    next_slot = 0;
  bit    poison_mode;
  bit    reg_busy      [       32];  // written or read by an earlier instruction of the batch
  bit    reg_dest      [       32];  // written by an earlier instruction of the batch

  function automatic int group_regs(int emul);
    return (emul > 0) ? (1 << emul) : 1;
  endfunction

  function automatic int vd_regs(insn_t t);
    if (t.op inside {R_RED, R_WRED, R_MSBF, R_MSIF, R_MSOF, R_MV_SX, R_FMV_SF}) return 1;
    return group_regs(t.lmul);
  endfunction

  function automatic int vs2_regs(insn_t t);
    if (t.op inside {R_CPOP, R_FIRST, R_MSBF, R_MSIF, R_MSOF, R_IOTA, R_MV_XS, R_FMV_FS}) return 1;
    if (t.op inside {R_ID, R_MV_SX, R_FMV_SF}) return 0;
    return group_regs(t.lmul);
  endfunction

  function automatic int index_emul(insn_t t);
    return 4 - $clog2(t.sew) + t.lmul;
  endfunction

  function automatic int vs1_regs(insn_t t);
    if (t.op == R_GATHER_VV) return group_regs(t.lmul);
    if (t.op == R_GATHER_EI16) return group_regs(index_emul(t));
    if (t.op inside {R_COMPRESS, R_RED, R_WRED}) return 1;
    return 0;
  endfunction

  function automatic bit writes_vd(insn_t t);
    return !(t.op inside {R_CPOP, R_FIRST, R_MV_XS, R_FMV_FS});
  endfunction

  function automatic bit allows_vstart(insn_t t);
    return t.op inside {R_SLIDEUP, R_SLIDEDN, R_SLIDE1UP, R_SLIDE1DN, R_FSLIDE1UP, R_FSLIDE1DN,
        R_GATHER_VV, R_GATHER_VX, R_GATHER_EI16, R_ID, R_MV_SX, R_FMV_SF, R_MV_XS, R_FMV_FS};
  endfunction

  function automatic bit maskable(insn_t t);
    return !(t.op inside {R_COMPRESS, R_MV_XS, R_MV_SX, R_FMV_FS, R_FMV_SF});
  endfunction

  function automatic bit is_fp(insn_t t);
    return t.op inside {R_FSLIDE1UP, R_FSLIDE1DN, R_FMV_FS, R_FMV_SF};
  endfunction

  function automatic logic [63:0] edge_scalar(int width, int vlmax);
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0: return '0;
      1: return '1;
      2: return 64'(1) << (width - 1);
      3: return 64'($urandom_range(vlmax + 2));
      4: return 64'(vlmax);
      5: return 64'($urandom_range(vlmax));
      6: return {32'hffff_ffff, $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // A register group that is free in the batch, aligned, and not in the given set
  function automatic int pick_reg(int count, bit [31:0] avoid, bit writer);
    for (int tries = 0; tries < 60; tries++) begin
      int base;
      bit ok;
      base = $urandom_range(32 / count - 1) * count;
      ok   = 1;
      for (int r = base; r < base + count; r++) begin
        if (avoid[r] || reg_dest[r] || (writer && reg_busy[r])) ok = 0;
      end
      if (ok) return base;
    end
    return -1;
  endfunction

  function automatic bit random_insn(output insn_t t, input int forced_op, input int forced_lmul);
    int vlmax;
    int pick;
    bit [31:0] used;
    t.op = ref_op_e'((forced_op >= 0) ? forced_op : $urandom_range(R_COUNT - 1));
    if (is_fp(t)) begin
      t.sew = (ELEN == 64 && $urandom_range(1)) ? 64 : 32;
    end else if (t.op == R_WRED) begin
      t.sew = 8 << $urandom_range($clog2(ELEN / 16));
    end else begin
      t.sew = 8 << $urandom_range($clog2(ELEN / 8));
    end
    do
    t.lmul = (forced_lmul > -4) ? forced_lmul : int'($urandom_range(6)) - 3;
    while (t.sew > (ELEN >> -t.lmul) && t.lmul < 0);
    if (t.op == R_GATHER_EI16 && (index_emul(t) < -3 || index_emul(t) > 3)) return 0;
    vlmax = vlmax_of(t);
    pick  = $urandom_range(9);
    case (pick)
      0: t.vl = 0;
      1: t.vl = 1;
      2, 3, 4: t.vl = vlmax;
      default: t.vl = $urandom_range(vlmax, 1);
    endcase
    t.vstart = 0;
    if (allows_vstart(t) && $urandom_range(3) == 0) t.vstart = $urandom_range(vlmax - 1);
    t.vm     = !maskable(t) || $urandom_range(1);
    t.fn     = $urandom_range(7);
    t.imm    = $urandom_range(1);
    t.scalar = edge_scalar(t.sew, vlmax);
    if (t.imm && t.op inside {R_SLIDEUP, R_SLIDEDN, R_GATHER_VX})
      t.scalar = 64'($urandom_range(31));
    if (!(t.op inside {R_SLIDEUP, R_SLIDEDN, R_GATHER_VX})) t.imm = 0;

    // Registers: v0 is read as the mask and never written
    used = 32'h1;
    t.vd = pick_reg(vd_regs(t), used, writes_vd(t));
    if (t.vd < 0) return 0;
    for (int r = t.vd; r < t.vd + vd_regs(t); r++) used[r] = 1;
    t.vs2 = 0;
    t.vs1 = 0;
    if (vs2_regs(t) > 0) begin
      t.vs2 = pick_reg(vs2_regs(t), writes_vd(t) ? used : 32'h0, 0);
      if (t.vs2 < 0) return 0;
    end
    if (vs1_regs(t) > 0) begin
      t.vs1 = pick_reg(vs1_regs(t), writes_vd(t) ? used : 32'h0, 0);
      if (t.vs1 < 0) return 0;
    end

    // Mask operands are often v0 itself
    if (t.op inside {R_CPOP, R_FIRST, R_IOTA} && $urandom_range(3) == 0) t.vs2 = 0;
    if (t.op == R_COMPRESS && $urandom_range(3) == 0) t.vs1 = 0;
    return 1;
  endfunction

  function automatic void claim(insn_t t);
    for (int r = t.vd; r < t.vd + vd_regs(t); r++) begin
      reg_busy[r] = 1;
      if (writes_vd(t)) reg_dest[r] = 1;
    end
    for (int r = t.vs2; r < t.vs2 + vs2_regs(t); r++) reg_busy[r] = 1;
    for (int r = t.vs1; r < t.vs1 + vs1_regs(t); r++) reg_busy[r] = 1;
    reg_busy[0] = 1;
  endfunction

  // ENCODING
  function automatic uop_t encode(insn_t t, int slot);
    uop_t u;
    u             = '0;
    u.slot        = SLOT_W'(slot);
    u.fu          = FU_PERM;
    u.vm          = t.vm;
    u.vd          = 5'(t.vd);
    u.vs1         = 5'(t.vs1);
    u.vs2         = 5'(t.vs2);
    u.rs1_val     = t.scalar;
    u.vtype.vsew  = 3'($clog2(t.sew / 8));
    u.vtype.vlmul = 3'(t.lmul);
    u.vl          = VL_W'(t.vl);
    u.vstart      = ELEM_W'(t.vstart);
    u.funct3      = OPMVV;
    case (t.op)
      R_SLIDEUP, R_SLIDEDN: begin
        u.funct6 = (t.op == R_SLIDEUP) ? F6_VSLIDEUP : F6_VSLIDEDOWN;
        u.funct3 = t.imm ? OPIVI : OPIVX;
        if (t.imm) u.vs1 = t.scalar[4:0];
      end
      R_SLIDE1UP, R_SLIDE1DN: begin
        u.funct6 = (t.op == R_SLIDE1UP) ? F6_VSLIDE1UP : F6_VSLIDE1DN;
        u.funct3 = OPMVX;
      end
      R_FSLIDE1UP, R_FSLIDE1DN: begin
        u.funct6 = (t.op == R_FSLIDE1UP) ? F6_VFSLIDE1UP : F6_VFSLIDE1DN;
        u.funct3 = OPFVF;
      end
      R_GATHER_VV: begin
        u.funct6 = F6_VRGATHER;
        u.funct3 = OPIVV;
      end
      R_GATHER_VX: begin
        u.funct6 = F6_VRGATHER;
        u.funct3 = t.imm ? OPIVI : OPIVX;
        if (t.imm) u.vs1 = t.scalar[4:0];
      end
      R_GATHER_EI16: begin
        u.funct6 = F6_VSLIDEUP;
        u.funct3 = OPIVV;
      end
      R_COMPRESS: u.funct6 = F6_VCOMPRESS;
      R_RED: u.funct6 = 6'(t.fn);
      R_WRED: begin
        u.funct6 = t.fn[0] ? F6_VWREDSUM : F6_VWREDSUMU;
        u.funct3 = OPIVV;
      end
      R_CPOP, R_FIRST, R_MV_XS: begin
        u.funct6 = F6_VWXUNARY0;
        u.vs1    = (t.op == R_CPOP) ? 5'b10000 : (t.op == R_FIRST) ? 5'b10001 : 5'b00000;
      end
      R_MV_SX: begin
        u.funct6 = F6_VWXUNARY0;
        u.funct3 = OPMVX;
      end
      R_MSBF, R_MSOF, R_MSIF, R_IOTA, R_ID: begin
        u.funct6 = F6_VMUNARY0;
        case (t.op)
          R_MSBF:  u.vs1 = 5'b00001;
          R_MSOF:  u.vs1 = 5'b00010;
          R_MSIF:  u.vs1 = 5'b00011;
          R_IOTA:  u.vs1 = 5'b10000;
          default: u.vs1 = 5'b10001;
        endcase
      end
      R_FMV_FS: begin
        u.funct6 = F6_VWFUNARY0;
        u.funct3 = OPFVV;
      end
      R_FMV_SF: begin
        u.funct6 = F6_VWFUNARY0;
        u.funct3 = OPFVF;
      end
      default: ;
    endcase
    return u;
  endfunction

  // REGISTER CONTENTS
  function automatic void fill_registers();
    int pick;
    for (int b = 0; b < VRF_BYTES; b++) begin
      pick = $urandom_range(9);
      case (pick)
        0: vrf[b] = 8'h00;
        1: vrf[b] = 8'hff;
        2: vrf[b] = 8'h80;
        3: vrf[b] = 8'h7f;
        4: vrf[b] = 8'h01;
        5: vrf[b] = 8'($urandom_range(7));  // small indices
        default: vrf[b] = 8'($urandom);
      endcase
    end
    pick = $urandom_range(7);
    case (pick)
      0: for (int b = 0; b < VLENB; b++) vrf[b] = 8'hff;
      1: for (int b = 0; b < VLENB; b++) vrf[b] = 8'h00;
      default: ;
    endcase
    for (int w = 0; w < VRF_WORDS; w++) vpoison[w] = poison_mode && ($urandom_range(23) == 0);
  endfunction

  // The words an instruction reads: scalar results must trap exactly when one is poisoned
  function automatic bit scalar_poisoned(insn_t t);
    bit hit = 0;
    if (t.op inside {R_MV_XS, R_FMV_FS}) return vpoison[t.vs2*VLENB/LANE_B];
    for (int i = 0; i < t.vl; i++) begin
      if (vpoison[(t.vs2*VLENB+i/8)/LANE_B]) hit = 1;
      if (!t.vm && vpoison[(i/8)/LANE_B]) hit = 1;
    end
    return hit;
  endfunction

  function automatic bit any_source_poison(insn_t t);
    for (int w = 0; w < VRF_WORDS; w++) begin
      int r = w * LANE_B / VLENB;
      if (!vpoison[w]) continue;
      if (r >= t.vs2 && r < t.vs2 + vs2_regs(t)) return 1;
      if (r >= t.vs1 && r < t.vs1 + vs1_regs(t)) return 1;
      if (r == 0 && !t.vm) return 1;
      if (r >= t.vd && r < t.vd + vd_regs(t)) return 1;
    end
    return 0;
  endfunction

  function automatic string describe(insn_t t);
    return $sformatf(
        "%s sew %0d lmul %0d vl %0d vstart %0d vm %0d vd %0d vs2 %0d vs1 %0d fn %0d scalar %0h",
        t.op.name(),
        t.sew,
        t.lmul,
        t.vl,
        t.vstart,
        t.vm,
        t.vd,
        t.vs2,
        t.vs1,
        t.fn,
        t.scalar
    );
  endfunction

  // BATCH DRIVER
  vrf_t        old_mem;
  vrf_t        expect_mem;
  logic [63:0] expect_scalar[MAX_BATCH];
  bit          expect_trap  [MAX_BATCH];
  bit          clean_sources[MAX_BATCH];
  int          batch_slot   [MAX_BATCH];
  int          batch_cycles;

  task automatic run_batch(input int forced_op, input int forced_lmul, input int size,
                           input bit allow_squash, input bit allow_reset, input bit full = 0);
    int sent = 0;
    int cycles = 0;
    int reset_at = -1;
    int squash_at = -1;
    int squash_from = MAX_BATCH;
    bit ready_q = 0;
    bit done = 0;
    int drain = 0;

    for (int r = 0; r < 32; r++) begin
      reg_busy[r] = 0;
      reg_dest[r] = 0;
    end
    batch_size = 0;
    for (int tries = 0; tries < 40 && batch_size < size; tries++) begin
      insn_t t;
      if (random_insn(t, forced_op, forced_lmul)) begin
        // Full-length unmasked instructions with a one-element offset
        if (full) begin
          t.vl     = vlmax_of(t);
          t.vstart = 0;
          t.vm     = 1;
          t.imm    = 0;
          t.scalar = 64'd1;
        end
        batch[batch_size++] = t;
        claim(t);
      end
    end
    if (batch_size == 0) return;

    fill_registers();
    old_mem = vrf;
    expect_mem = vrf;
    for (int i = 0; i < batch_size; i++) begin
      clean_sources[i] = !any_source_poison(batch[i]);
      expect_trap[i]   = scalar_poisoned(batch[i]);
      expect_scalar[i] = execute(expect_mem, batch[i]);
    end

    for (int i = 0; i < batch_size; i++) begin
      int s = next_slot;
      insn_t t = batch[i];
      next_slot = (next_slot + 1) % SLOTS;
      batch_slot[i] = s;
      slot_insn[s] = t;
      slot_live[s] = 1;
      slot_dead[s] = 0;
      cpl_seen[s] = 0;
      rd_closed[s] = '0;
      wr_done[s] = '0;
      rd_allowed[s] = '0;
      wr_allowed[s] = '0;
      if (writes_vd(t)) begin
        for (int g = t.vd * GROUPS_PER_REG; g < (t.vd + vd_regs(t)) * GROUPS_PER_REG; g++)
        wr_allowed[s][g] = 1;
      end
      if (t.op inside {R_MSBF, R_MSIF, R_MSOF}) begin
        for (int g = t.vd * GROUPS_PER_REG; g < (t.vd + 1) * GROUPS_PER_REG; g++)
        rd_allowed[s][g] = 1;
      end
      for (int g = t.vs2 * GROUPS_PER_REG; g < (t.vs2 + vs2_regs(t)) * GROUPS_PER_REG; g++)
      rd_allowed[s][g] = 1;
      for (int g = t.vs1 * GROUPS_PER_REG; g < (t.vs1 + vs1_regs(t)) * GROUPS_PER_REG; g++)
      rd_allowed[s][g] = 1;
      if (!t.vm) for (int g = 0; g < GROUPS_PER_REG; g++) rd_allowed[s][g] = 1;
    end

    if (allow_squash && $urandom_range(4) == 0) begin
      squash_at   = $urandom_range(60);
      squash_from = $urandom_range(batch_size - 1);
    end

    if (allow_reset && $urandom_range(30) == 0) reset_at = $urandom_range(60);

    read_count = 0;
    while (!done) begin
      if (after_reset) begin
        after_reset = 0;
        #1;
      end else @(negedge clk);
      ctl.squash_valid = 1'b0;
      ctl.squash_mask  = '0;
      if (fu.valid && ready_q) sent++;

      // A reset in mid-traffic ends the batch unchecked, and the next batch
      // starts in the first cycle out of reset.
      if (cycles == reset_at) begin
        fu.valid = 1'b0;
        rst = 1'b1;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst = 1'b0;
        resets++;
        after_reset = 1;
        for (int s = 0; s < SLOTS; s++) slot_live[s] = 0;
        return;
      end

      if (cycles == squash_at) begin
        ctl.squash_valid = 1'b1;
        ctl.squash_slot  = SLOT_W'(batch_slot[squash_from]);
        for (int i = squash_from; i < batch_size; i++) ctl.squash_mask[batch_slot[i]] = 1'b1;
        squashed_count += batch_size - squash_from;
      end
      if (cycles == squash_at + 1) begin
        for (int i = squash_from; i < batch_size; i++) slot_dead[batch_slot[i]] = 1;
      end

      if (sent < batch_size && !(squash_at >= 0 && cycles >= squash_at && sent >= squash_from))
      begin
        fu.valid = 1'b1;
        fu.uop   = encode(batch[sent], batch_slot[sent]);
      end else begin
        fu.valid = 1'b0;
      end
      ready_q = fu.ready;

      cycles++;
      done = 1;
      for (int i = 0; i < batch_size; i++) begin
        if (i < squash_from && cpl_seen[batch_slot[i]] == 0) done = 0;
      end
      if (squash_at >= 0 && cycles <= squash_at + 1) done = 0;
      if (done && drain < 12) begin
        done = 0;
        drain++;
      end
      if (cycles > BATCH_TIMEOUT) begin
        fail($sformatf("batch timed out, %0d of %0d sent: %s", sent, batch_size, describe(batch[0])
             ));
        done = 1;
      end
    end
    fu.valid = 1'b0;
    batch_cycles = cycles - drain;

    // CHECKS
    for (int i = 0; i < batch_size; i++) begin
      insn_t t = batch[i];
      int s = batch_slot[i];
      bit dead = (i >= squash_from);
      int first = t.vd * VLENB;
      int last = (t.vd + vd_regs(t)) * VLENB;
      bit scalar_op = t.op inside {R_CPOP, R_FIRST, R_MV_XS, R_FMV_FS};
      checked++;
      if (!dead) begin
        if (cpl_seen[s] != 1)
          fail($sformatf("slot %0d completed %0d times: %s", s, cpl_seen[s], describe(t)));
        if (scalar_op) begin
          if (!cpl_got[s].has_scalar) fail($sformatf("no scalar: %s", describe(t)));
          if (cpl_got[s].trap != expect_trap[i])
            fail($sformatf("trap %0d expected %0d: %s", cpl_got[s].trap, expect_trap[i], describe(t)
                 ));
          if (!expect_trap[i] && cpl_got[s].scalar !== expect_scalar[i])
            fail($sformatf(
                 "scalar %0h expected %0h: %s", cpl_got[s].scalar, expect_scalar[i], describe(t)));
          if (cpl_got[s].trap && cpl_got[s].vstart != '0)
            fail($sformatf("poison trap with vstart %0d: %s", cpl_got[s].vstart, describe(t)));
        end else if (cpl_got[s].has_scalar || cpl_got[s].trap) begin
          fail($sformatf("scalar or trap from %s", describe(t)));
        end
      end
      if (!writes_vd(t)) continue;
      for (int b = first; b < last; b++) begin
        if (dead) begin
          if (vrf[b] !== old_mem[b] && vrf[b] !== expect_mem[b])
            fail($sformatf("squashed %s byte %0d is neither old nor new", t.op.name(), b));
        end else if (vrf[b] !== expect_mem[b]) begin
          fail($sformatf(
               "%s: byte %0d got %02h expected %02h", describe(t), b - first, vrf[b], expect_mem[b]
               ));
          break;
        end
      end
      if (!dead && clean_sources[i]) begin
        for (int w = first / LANE_B; w < last / LANE_B; w++) begin
          if (vpoison[w]) fail($sformatf("%s poisons word %0d from clean sources", describe(t), w));
        end
      end
    end
    for (int i = 0; i < batch_size; i++) slot_live[batch_slot[i]] = 0;
  endtask

  // THROUGHPUT
  // Each figure is the cycle count from handoff to completion at full grant rates.
  task automatic measure(input ref_op_e op_code, input int lmul, input int limit);
    grant_pct   = 100;
    write_pct   = 100;
    poison_mode = 0;
    run_batch(op_code, lmul, 1, 0, 0, 1);
    $display("throughput %s sew %0d lmul %0d vl %0d: %0d cycles (limit %0d)", op_code.name(),
             batch[0].sew, lmul, batch[0].vl, batch_cycles, limit);
    if (batch_cycles > limit)
      fail($sformatf("%s lmul %0d took %0d cycles", op_code.name(), lmul, batch_cycles));
    grant_pct = 70;
    write_pct = 70;
  endtask

  // FP REDUCTIONS
  // Cases and their results come from SoftFloat through fred_vectors.py.
  int cycle = 0;
  int fred_slot = -1;
  int fred_first_read;
  int fred_write;

  always @(posedge clk) begin
    cycle++;
    if (!rst && fred_slot >= 0) begin
      if (op.req_valid && op.req_grant && op.req_slot == fred_slot && fred_first_read < 0)
        fred_first_read = cycle;
      if (wb.valid && wb.grant && wb.slot == fred_slot) fred_write = cycle;
    end
  end

  // A squash or a reset hits some reductions in flight, and the next case
  // then starts as soon as the unit takes it.
  typedef enum {
    HIT_NONE,
    HIT_SQUASH,
    HIT_RESET
  } hit_e;

  int fred_squashed = 0;
  int fred_resets = 0;

  localparam logic [5:0] FRED_FUNCT6[6] = '{
      F6_VFREDUSUM,
      F6_VFREDOSUM,
      F6_VFREDMIN,
      F6_VFREDMAX,
      F6_VFWREDUSUM,
      F6_VFWREDOSUM
  };
  localparam string FRED_NAME[6] = '{
      "vfredusum",
      "vfredosum",
      "vfredmin",
      "vfredmax",
      "vfwredusum",
      "vfwredosum"
  };

  int fred_checked = 0;

  // Targets at LMUL 8 and VLMAX, from the first source read to the result write
  localparam int FRED_TREE_LIMIT = 64;
  localparam int FRED_WIDE_LIMIT = 80;
  localparam int FRED_STEP = 4;  // ordered sums, per element
  localparam int FRED_STEP_SLACK = 12;

  // With squash_first set, the first case is squashed just after the first
  // half of its second source group has entered the adders.
  task automatic run_fred(input string path, input bit squash_first = 0);
    int fd;
    int cases;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open FP reduction cases %s", path));
      return;
    end
    if ($fscanf(fd, "%d", cases) != 1) fail("no case count in the FP reduction cases");
    for (int n = 0; n < cases && errors <= 20; n++) begin
      int op_code, sew, lmul, vl, vm, rm, vlmax, width, s, cycles, hit_at, halves;
      bit   half_q;
      bit   mid_group;
      hit_e hit;
      logic [63:0] init, expect_value, flags, value, got;
      bit [31:0] fields_ok;
      uop_t u;
      vrf_t old_regs;
      fields_ok = 0;
      fields_ok += $fscanf(fd, "%h %h %h %h %h %h", op_code, sew, lmul, vl, vm, rm);
      fields_ok += $fscanf(fd, "%h %h %h %h", init, expect_value, flags, vlmax);
      if (fields_ok != 10) begin
        fail($sformatf("FP reduction case %0d does not parse", n));
        break;
      end
      lmul = (lmul > 3) ? lmul - 8 : lmul;
      width = (op_code >= 4) ? 2 * sew : sew;
      grant_pct = (lmul == 3 && vl == vlmax && vm) ? 100 : 70;
      write_pct = grant_pct;

      // Registers: vs2 at v8, vs1 at v16, vd at v24 and the mask in v0
      fill_registers();
      for (int w = 0; w < VRF_WORDS; w++) vpoison[w] = 0;
      for (int i = 0; i < vlmax; i++) begin
        if ($fscanf(fd, "%h", value) != 1) fail("short FP reduction case");
        put(vrf, 8, i, sew, value);
      end
      for (int i = 0; i < vlmax; i++) begin
        if ($fscanf(fd, "%h", value) != 1) fail("short FP reduction case");
        put_bit(vrf, 0, i, value[0]);
      end
      put(vrf, 16, 0, width, init);
      old_regs = vrf;

      s = next_slot;
      next_slot = (next_slot + 1) % SLOTS;
      slot_live[s] = 1;
      slot_dead[s] = 0;
      cpl_seen[s] = 0;
      rd_closed[s] = '0;
      wr_done[s] = '0;
      rd_allowed[s] = '0;
      wr_allowed[s] = '0;
      slot_insn[s].op = R_RED;
      for (int g = 8 * GROUPS_PER_REG; g < (8 + (1 << (lmul > 0 ? lmul : 0))) * GROUPS_PER_REG; g++)
      rd_allowed[s][g] = 1;
      for (int g = 16 * GROUPS_PER_REG; g < 17 * GROUPS_PER_REG; g++) rd_allowed[s][g] = 1;
      for (int g = 0; g < GROUPS_PER_REG; g++) rd_allowed[s][g] = !vm;
      for (int g = 24 * GROUPS_PER_REG; g < 25 * GROUPS_PER_REG; g++) wr_allowed[s][g] = 1;

      u             = '0;
      u.slot        = SLOT_W'(s);
      u.fu          = FU_PERM;
      u.funct6      = FRED_FUNCT6[op_code];
      u.funct3      = OPFVV;
      u.vm          = vm[0];
      u.vd          = 5'd24;
      u.vs1         = 5'd16;
      u.vs2         = 5'd8;
      u.frm         = 3'(rm);
      u.vtype.vsew  = 3'($clog2(sew / 8));
      u.vtype.vlmul = 3'(lmul);
      u.vl          = VL_W'(vl);

      hit           = HIT_NONE;
      if (!(lmul == 3 && vl == vlmax && vm)) begin
        int pick;
        pick = $urandom_range(7);
        if (pick == 0) hit = HIT_SQUASH;
        if (pick == 1) hit = HIT_RESET;
      end
      hit_at = $urandom_range(90, 1);
      mid_group = squash_first && n == 0;
      if (mid_group) hit = HIT_SQUASH;
      halves = 0;
      half_q = 0;

      // Just out of reset, ready is read after the reset has propagated.
      if (after_reset) #1;
      else @(negedge clk);
      after_reset = 0;
      fred_slot = s;
      fred_first_read = -1;
      fred_write = -1;
      fu.valid = 1'b1;
      fu.uop = u;
      while (!fu.ready) @(negedge clk);
      @(negedge clk);
      fu.valid = 1'b0;
      cycles   = 1;
      while (cycles < 20 * BATCH_TIMEOUT) begin
        if (cpl_seen[s] != 0) begin
          hit = HIT_NONE;
          break;
        end
        @(negedge clk);
        cycles++;
        if (mid_group) begin
          if (u_dut.u_fred.second_q && u_dut.u_fred.state_q == 0 && !half_q) halves++;
          half_q = u_dut.u_fred.second_q;
          hit_at = (halves == 2 && u_dut.u_fred.second_q) ? cycles : cycles + 1;
        end
        if (cycles == hit_at && cpl_seen[s] == 0 && hit == HIT_SQUASH) begin
          ctl.squash_valid = 1'b1;
          ctl.squash_slot = SLOT_W'(s);
          ctl.squash_mask[s] = 1'b1;
          @(negedge clk);
          ctl.squash_valid = 1'b0;
          ctl.squash_mask = '0;
          slot_dead[s] = 1;
          fred_squashed++;
          break;
        end
        if (cycles == hit_at && cpl_seen[s] == 0 && hit == HIT_RESET) begin
          rst = 1'b1;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          rst = 1'b0;
          fred_resets++;
          resets++;
          after_reset = 1;
          break;
        end
      end
      fred_slot = -1;
      if (mid_group && hit != HIT_SQUASH) fail("the widening sum ended before its squash");

      // The squashed or reset reduction may have written vd or not, and
      // the next case follows at once.
      if (hit != HIT_NONE && cpl_seen[s] == 0) begin
        for (int b = 0; b < VLENB; b++) begin
          if (hit == HIT_SQUASH && vrf[24*VLENB+b] !== old_regs[24*VLENB+b] &&
              !(b < width / 8 && vrf[24*VLENB+b] === expect_value[8*b+:8]))
            fail($sformatf("squashed %s changed vd byte %0d", FRED_NAME[op_code], b));
        end
        slot_live[s] = 0;
        fred_checked++;
        continue;
      end
      if (hit == HIT_NONE) repeat (4) @(negedge clk);
      slot_live[s] = 0;
      fred_checked++;

      got = get(vrf, 24, 0, width);
      if (cpl_seen[s] != 1) begin
        fail($sformatf(
             "%s sew %0d lmul %0d vl %0d: %0d completions",
             FRED_NAME[op_code],
             sew,
             lmul,
             vl,
             cpl_seen[s]
             ));
        continue;
      end
      if (got !== expect_value || cpl_got[s].fflags !== flags[4:0])
        fail($sformatf(
             "%s sew %0d lmul %0d vl %0d vm %0d rm %0d: got %h flags %h expected %h flags %h",
             FRED_NAME[op_code],
             sew,
             lmul,
             vl,
             vm,
             rm,
             got,
             cpl_got[s].fflags,
             expect_value,
             flags[4:0]
             ));
      for (int b = width / 8; b < VLENB; b++) begin
        if (vrf[24*VLENB+b] !== old_regs[24*VLENB+b]) begin
          fail($sformatf("%s changed vd byte %0d", FRED_NAME[op_code], b));
          break;
        end
      end
      if (lmul == 3 && vl == vlmax && vm) begin
        int limit;
        int latency;
        latency = fred_write - fred_first_read;
        // The tree targets are set for PV-A, and PV-E reports its figure only.
        unique case (op_code)
          0, 2, 3: limit = HAS_FP64 ? FRED_TREE_LIMIT : 0;
          4:       limit = FRED_WIDE_LIMIT;
          default: limit = FRED_STEP * vl + FRED_STEP_SLACK;
        endcase
        $display(
            "throughput %s sew %0d lmul 3 vl %0d: %0d cycles, %0d from first read to write (limit %0d)",
            FRED_NAME[op_code], sew, vl, cycles, latency, limit);
        if (fred_first_read < 0 || fred_write < 0 || (limit > 0 && latency > limit))
          fail($sformatf(
               "%s sew %0d lmul 3 took %0d cycles from first read to write",
               FRED_NAME[op_code],
               sew,
               latency
               ));
      end
    end
    $fclose(fd);
  endtask

  // TRACE
  bit trace;

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (u_dut.issue)
        $display(
            "%0t issue slot %0d op %s j %0d k %0d final %0d credit %0d en %b",
            $time,
            u_dut.new_step.slot,
            u_dut.new_step.ctl.op.name(),
            u_dut.new_step.j,
            u_dut.new_step.k,
            u_dut.new_step.final_step,
            u_dut.new_step.credit,
            u_dut.new_step.rd_en
        );
      if (u_dut.push)
        $display(
            "%0t push slot %0d live %0d ends %0d",
            $time,
            u_dut.push_entry.slot,
            u_dut.push_live,
            u_dut.push_ends
        );
      if (cpl.valid) $display("%0t cpl slot %0d", $time, cpl.cpl.slot);
      if (u_dut.fred_step || u_dut.u_fred.state_q != 0 || u_dut.u_fred.count_q != 0)
        $display(
            "%0t fred state %s buffer %0d credits %0d index %0d issue %b push %b",
            $time,
            u_dut.u_fred.state_q.name(),
            u_dut.u_fred.count_q,
            u_dut.fred_credits,
            u_dut.u_fred.index_q,
            u_dut.u_fred.lane_valid,
            u_dut.u_fred.push_o
        );
      if (fu.valid && fu.ready) $display("%0t accept slot %0d", $time, fu.uop.slot);
    end
  end

  // MAIN
  initial begin
    int count;
    int seed;
    string fred_path;
    if (!$value$plusargs("count=%d", count)) count = 1000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    fu.valid = 1'b0;
    fu.uop = '0;
    ctl.squash_valid = 1'b0;
    ctl.squash_mask = '0;
    ctl.squash_slot = '0;
    ctl.stop_valid = 1'b0;
    ctl.stop_slot = '0;
    ctl.head_ptr = '0;
    ctl.oldest_uc_valid = 1'b0;
    ctl.oldest_uc_slot = '0;
    ctl.committed = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    for (int n = 0; n < count; n++) begin
      grant_pct   = $urandom_range(1) ? 100 : $urandom_range(90, 20);
      write_pct   = $urandom_range(1) ? 100 : $urandom_range(90, 20);
      poison_mode = ($urandom_range(7) == 0);
      run_batch(-1, -4, $urandom_range(MAX_BATCH, 1), 1, 1);
      if (errors > 20) break;
    end

    // A destination group is one step per source group for slides and tree
    // reductions, and the square of the group count for a vector gather.
    measure(R_SLIDEUP, 3, 8 * GROUPS_PER_REG + 12);
    measure(R_SLIDEDN, 3, 8 * GROUPS_PER_REG + 12);
    measure(R_RED, 3, 8 * GROUPS_PER_REG + 12 + $clog2(DLEN_B));
    measure(R_COMPRESS, 3, 8 * GROUPS_PER_REG + 14);
    measure(R_GATHER_VV, 0, GROUPS_PER_REG * GROUPS_PER_REG + 12);
    measure(R_GATHER_VV, 3, 64 * GROUPS_PER_REG * GROUPS_PER_REG + 12);

    if ($value$plusargs("fred=%s", fred_path)) begin
      run_fred(fred_path);
    end else begin
      fail("no FP reduction cases given");
    end

    // Widening sums exist only at ELEN 64
    if ($value$plusargs("fred_squash=%s", fred_path)) begin
      run_fred(fred_path, 1);
    end else if (ELEN == 64) begin
      fail("no squashed widening sum given");
    end

    $display("total %0d instructions, %0d FP reductions, %0d squashed, %0d resets, %0d errors",
             checked, fred_checked, squashed_count, resets, errors);
    $display("FP reductions hit in flight: %0d squashed, %0d reset", fred_squashed, fred_resets);
    if (fred_squashed == 0 || fred_resets == 0)
      fail("no FP reduction was squashed or reset in flight");
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
