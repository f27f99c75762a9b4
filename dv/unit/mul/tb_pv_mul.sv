// Unit testbench of pv_mul with a stub sequencer and register file.
module tb_pv_mul;
  import pv_pkg::*;
  import pv_mul_ref_pkg::*;

  localparam int MAX_BATCH = 4;
  localparam int BATCH_TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  pv_fu_if fu ();
  pv_opreq_if op ();
  pv_wb_if wb ();
  pv_cpl_if cpl ();
  pv_ctl_if ctl ();

  pv_mul u_dut (
      .clk_i(clk),
      .rst_i(rst),
      .fu   (fu),
      .op   (op),
      .wb   (wb),
      .cpl  (cpl),
      .ctl  (ctl)
  );

  // REGISTER FILE MODEL
  logic [7:0] vrf    [VRF_BYTES];
  bit         vpoison[VRF_WORDS];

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

  // STUB SEQUENCER KNOBS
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

  // BOOKKEEPING PER SLOT
  int                  errors = 0;
  int                  checked = 0;
  int                  squashed_count = 0;
  int                  resets = 0;
  bit                  slot_live          [SLOTS];
  bit                  slot_dead          [SLOTS];
  int                  cpl_seen           [SLOTS];
  int                  cpl_cycle          [SLOTS];
  int                  grant_cycle        [SLOTS];
  bit                  cpl_vxsat          [SLOTS];
  bit [NUM_GROUPS-1:0] rd_closed          [SLOTS];
  bit [NUM_GROUPS-1:0] wr_closed          [SLOTS];
  bit [NUM_GROUPS-1:0] rd_allowed         [SLOTS];
  bit [NUM_GROUPS-1:0] wr_allowed         [SLOTS];

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // THROUGHPUT PROBE
  int cycle = 0;
  int grant_count;
  int first_grant;
  int last_grant;
  int write_count;
  int first_write;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && op.req_valid && op.req_grant) begin
      if (grant_count == 0) first_grant = cycle;
      last_grant = cycle;
      grant_count++;
      if (grant_cycle[op.req_slot] < 0) grant_cycle[op.req_slot] = cycle;
    end
    if (!rst && wb.valid && wb.grant) begin
      if (write_count == 0) first_write = cycle;
      write_count++;
    end
  end

  // OPERAND RESPONSE
  typedef struct packed {
    logic                  valid;
    logic [2:0][DLEN-1:0]  data;
    logic [2:0][LANES-1:0] poison;
    logic [MASK_W-1:0]     mask;
    logic                  mask_poison;
  } rsp_t;

  rsp_t rsp_pipe[RD_LAT];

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
            fail($sformatf("slot %0d reads group %0d after its last read", s, g));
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
      if (wr_closed[s][g]) fail($sformatf("slot %0d writes group %0d twice", s, g));
      if (!wb.last) fail($sformatf("slot %0d writes group %0d without last", s, g));
      wr_closed[s][g] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        bit any;
        bit all;
        any = 1'b0;
        all = 1'b1;
        for (int b = 0; b < LANE_W / 8; b++) begin
          int at;
          at = g * DLEN_B + l * (LANE_W / 8) + b;
          if (wb.be[l*(LANE_W/8)+b]) vrf[at] = wb.data[8*at-8*g*DLEN_B+:8];
          any |= wb.be[l*(LANE_W/8)+b];
          all &= wb.be[l*(LANE_W/8)+b];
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
      cpl_cycle[s] = cycle;
      cpl_vxsat[s] = cpl.cpl.vxsat;
    end
  end

  // RANDOM INSTRUCTIONS
  mul_ref model;
  insn_t batch[MAX_BATCH];
  int batch_size;
  bit exp_vxsat[MAX_BATCH];
  int next_slot = 0;
  bit poison_mode;
  int test_mode;  // 0 random, 1 sweep, 2 throughput, 3 divide then multiply, 4 early out
  int sweep_op;
  int sweep_sew;
  int sweep_form;
  int sweep_cfg;
  bit verbose;
  bit after_reset;

  function automatic int log2i(int value);
    int r = 0;
    while ((1 << r) < value) r++;
    return r;
  endfunction

  function automatic int regs_of(int lmul8, int eew, int sew);
    int emul8 = lmul8 * eew / sew;
    return (emul8 <= 8) ? 1 : emul8 / 8;
  endfunction

  function automatic int dst_regs(insn_t t);
    return regs_of(t.lmul8, dst_eew(t), t.sew);
  endfunction

  function automatic int src_regs(insn_t t);
    return regs_of(t.lmul8, t.sew, t.sew);
  endfunction

  function automatic logic [63:0] edge_scalar(int sew);
    int pick;
    pick = $urandom_range(8);
    case (pick)
      0: return '0;
      1: return '1;
      2: return 64'(1) << (sew - 1);
      3: return (64'(1) << (sew - 1)) - 1;
      4: return 64'(1);
      5: return 64'($urandom_range(2 * sew));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic bit legal(insn_t t);
    if (!form_ok(t.kind, t.form)) return 0;
    if (dst_eew(t) > ELEN) return 0;
    if (t.lmul8 * ELEN < 8 * t.sew) return 0;
    if (t.lmul8 * dst_eew(t) / t.sew > 64) return 0;
    return 1;
  endfunction

  function automatic void random_config(ref insn_t t, input int op_code, input int form,
                                        input int sew);
    int vlmax;
    int pick;
    t.kind = ref_op_e'(op_code);
    t.form = form_e'(form);
    t.sew  = sew;
    t.vxrm = $urandom_range(3);
    t.rs1  = edge_scalar(sew);
    t.vm   = $urandom_range(1);
    vlmax  = VLEN * t.lmul8 / (8 * sew);
    pick   = $urandom_range(9);
    case (pick)
      0: t.vl = 0;
      1: t.vl = 1;
      2, 3, 4: t.vl = vlmax;
      default: t.vl = $urandom_range(vlmax, 1);
    endcase
    t.vstart = 0;
    if ($urandom_range(3) == 0) t.vstart = $urandom_range(vlmax - 1);
  endfunction

  // REGISTER ALLOCATION
  bit reg_written[32];
  bit reg_read[32];

  function automatic int pick_reg(int count, bit avoid_read, bit allow_v0);
    for (int tries = 0; tries < 40; tries++) begin
      int base = $urandom_range(32 / count - 1) * count;
      bit ok = 1;
      if (base == 0 && !allow_v0) continue;
      for (int r = base; r < base + count; r++) begin
        if (reg_written[r] || (avoid_read && reg_read[r])) ok = 0;
      end
      if (ok) return base;
    end
    return -1;
  endfunction

  // Overlaps kept: a same-width destination on vs2 or vs1, and vs1 on vs2
  function automatic bit place(ref insn_t t);
    int dn = dst_regs(t);
    int n = src_regs(t);
    int d;
    int s2;
    int s1;
    s2 = pick_reg(n, 0, 1);
    s1 = (t.form == FORM_V) ? (($urandom_range(5) == 0) ? s2 : pick_reg(n, 0, 1)) : 0;
    if (s2 < 0 || s1 < 0) return 0;
    d = -1;
    if (!is_widen(t.kind) && $urandom_range(3) == 0 && s2 != 0) begin
      d = ($urandom_range(1) && t.form == FORM_V && s1 != 0) ? s1 : s2;
      for (int r = d; r < d + dn; r++) if (reg_written[r]) d = -1;
    end
    for (int r = s2; r < s2 + n; r++) reg_read[r] = 1;
    if (t.form == FORM_V) for (int r = s1; r < s1 + n; r++) reg_read[r] = 1;
    if (d < 0) d = pick_reg(dn, 1, 0);
    if (d < 0) return 0;
    for (int r = d; r < d + dn; r++) reg_written[r] = 1;
    t.vd  = d;
    t.vs2 = s2;
    t.vs1 = s1;
    return 1;
  endfunction

  function automatic uop_t encode(insn_t t, int slot);
    uop_t u = '0;
    u.slot   = SLOT_W'(slot);
    u.fu     = FU_MUL;
    u.funct6 = funct6_of(t.kind);
    if (is_opi(t.kind)) u.funct3 = (t.form == FORM_V) ? OPIVV : OPIVX;
    else u.funct3 = (t.form == FORM_V) ? OPMVV : OPMVX;
    u.vm         = t.vm;
    u.vd         = 5'(t.vd);
    u.vs2        = 5'(t.vs2);
    u.vs1        = (t.form == FORM_V) ? 5'(t.vs1) : t.rs1[4:0];
    u.rs1_val    = t.rs1;
    u.vtype.vsew = 3'(log2i(t.sew / 8));
    case (t.lmul8)
      1: u.vtype.vlmul = 3'b101;
      2: u.vtype.vlmul = 3'b110;
      4: u.vtype.vlmul = 3'b111;
      8: u.vtype.vlmul = 3'b000;
      16: u.vtype.vlmul = 3'b001;
      32: u.vtype.vlmul = 3'b010;
      default: u.vtype.vlmul = 3'b011;
    endcase
    u.vl     = VL_W'(t.vl);
    u.vstart = ELEM_W'(t.vstart);
    u.vxrm   = 2'(t.vxrm);
    return u;
  endfunction

  function automatic void build_batch();
    int want;
    want = (test_mode == 1 || test_mode == 4) ? 1 : (test_mode == 2) ? 3 :
        (test_mode == 3) ? 2 : $urandom_range(MAX_BATCH, 1);
    for (int r = 0; r < 32; r++) begin
      reg_written[r] = 0;
      reg_read[r] = 0;
    end
    batch_size = 0;
    for (int i = 0; i < want; i++) begin
      insn_t t;
      int tries = 0;
      do begin
        if (test_mode == 1) begin
          t.lmul8 = 1 << (sweep_cfg % 7);
          random_config(t, sweep_op, sweep_form, sweep_sew);
          t.vstart = 0;
          t.vl = VLEN * t.lmul8 / (8 * t.sew);
          t.vm = (sweep_cfg >= 7) ? 0 : 1;
        end else if (test_mode == 2) begin
          t.lmul8 = 16;
          random_config(t, (i == 1) ? M_WMACC : M_MUL, FORM_V, 8 << $urandom_range(2));
          t.vstart = 0;
          t.vl = VLEN * t.lmul8 / (8 * t.sew);
        end else if (test_mode == 4) begin
          t.lmul8 = 64;
          random_config(t, $urandom_range(M_REM, M_DIVU), FORM_V, ELEN);
          t.vstart = 0;
          t.vm = 1;
          t.vl = VLEN * t.lmul8 / (8 * t.sew);
        end else if (test_mode == 3) begin
          t.lmul8 = 8;
          random_config(t, (i == 0) ? M_DIVU : M_MUL, FORM_V, ELEN);
          t.vstart = 0;
          t.vm = 1;
          t.vl = VLEN * t.lmul8 / (8 * t.sew);
        end else begin
          t.lmul8 = 1 << $urandom_range(6);
          random_config(t, $urandom_range(M_COUNT - 1), $urandom_range(1), 8 << $urandom_range(3));
        end
        tries++;
      end while (!legal(
          t
      ) && tries < 200);
      if (!legal(t)) continue;
      if (!place(t)) break;
      batch[batch_size++] = t;
    end
  endfunction

  function automatic void fill_registers();
    int pick;
    for (int b = 0; b < VRF_BYTES; b++) begin
      pick = $urandom_range(8);
      case (pick)
        0: vrf[b] = 8'h00;
        1: vrf[b] = 8'hff;
        2: vrf[b] = 8'h80;
        3: vrf[b] = 8'h7f;
        4: vrf[b] = 8'h01;
        default: vrf[b] = 8'($urandom);
      endcase
    end
    pick = $urandom_range(7);
    case (pick)
      0: for (int b = 0; b < VLEN / 8; b++) vrf[b] = 8'hff;
      1: for (int b = 0; b < VLEN / 8; b++) vrf[b] = 8'h00;
      default: ;
    endcase
    for (int w = 0; w < VRF_WORDS; w++) vpoison[w] = poison_mode && ($urandom_range(15) == 0);
  endfunction

  function automatic void put_elem(int base, int idx, int eew, logic [63:0] value);
    int at = base * VLENB + idx * eew / 8;
    for (int b = 0; b < eew / 8; b++) vrf[at+b] = value[8*b+:8];
  endfunction

  // Whole elements at the corners: the most negative value, minus one,
  // zero and one, small dividends for the early out, and vsmul pairs next
  // to a rounding tie
  function automatic void craft_inputs(insn_t t);
    int count = VLEN * ((t.lmul8 < 8) ? 8 : t.lmul8) / (8 * t.sew);
    logic [63:0] min_value = 64'(1) << (t.sew - 1);
    for (int e = 0; e < count; e++) begin
      int pick = $urandom_range(11);
      case (pick)
        0: begin
          put_elem(t.vs2, e, t.sew, min_value);
          if (t.form == FORM_V) put_elem(t.vs1, e, t.sew, '1);
        end
        1: if (t.form == FORM_V) put_elem(t.vs1, e, t.sew, '0);
        2: begin
          put_elem(t.vs2, e, t.sew, min_value);
          if (t.form == FORM_V) put_elem(t.vs1, e, t.sew, min_value);
        end
        3: put_elem(t.vs2, e, t.sew, 64'($urandom_range(40)));
        4: put_elem(t.vs2, e, t.sew, -64'($urandom_range(40)));
        5: if (t.form == FORM_V) put_elem(t.vs1, e, t.sew, 64'(1) << $urandom_range(t.sew - 2));
        6: put_elem(t.vs2, e, t.sew, (64'(1) << $urandom_range(t.sew - 1)) | 64'(1));
        default: ;
      endcase
    end
  endfunction

  // Dividends of at most two significant bits over nonzero divisors. The
  // dividends are written last because vs1 and vs2 may be one group.
  function automatic void small_dividends(insn_t t);
    for (int e = 0; e < t.vl; e++) put_elem(t.vs1, e, t.sew, {$urandom, $urandom} | 64'(1));
    for (int e = 0; e < t.vl; e++) put_elem(t.vs2, e, t.sew, 64'($urandom_range(3)));
  endfunction

  // BATCH DRIVER
  logic [7:0] old_mem      [VRF_BYTES];
  bit         old_poison   [VRF_WORDS];
  logic [7:0] expect_mem   [VRF_BYTES];
  bit         expect_poison[VRF_WORDS];
  int         batch_slot   [MAX_BATCH];

  task automatic run_batch(input bit allow_squash, input bit allow_reset);
    int sent = 0;
    int cycles = 0;
    int squash_at = -1;
    int squash_from = MAX_BATCH;
    int reset_at = -1;
    bit ready_q = 0;
    bit done = 0;
    int drain = 0;

    build_batch();
    fill_registers();
    grant_count = 0;
    write_count = 0;
    for (int i = 0; i < batch_size; i++) begin
      if (test_mode == 4) small_dividends(batch[i]);
      else if (test_mode == 1 || $urandom_range(1)) craft_inputs(batch[i]);
    end
    old_mem = vrf;
    old_poison = vpoison;
    model.mem = vrf;
    model.poison = vpoison;
    for (int i = 0; i < batch_size; i++) begin
      model.run(batch[i]);
      exp_vxsat[i] = model.vxsat;
      if (verbose) begin
        $display(
            "%s.%s sew %0d lmul8 %0d vl %0d vstart %0d vm %0d vxrm %0d vd %0d vs2 %0d vs1 %0d",
            batch[i].kind.name(), batch[i].form.name(), batch[i].sew, batch[i].lmul8, batch[i].vl,
            batch[i].vstart, batch[i].vm, batch[i].vxrm, batch[i].vd, batch[i].vs2, batch[i].vs1);
      end
    end
    expect_mem = model.mem;
    expect_poison = model.poison;

    for (int i = 0; i < batch_size; i++) begin
      int s = next_slot;
      insn_t t = batch[i];
      next_slot = (next_slot + 1) % SLOTS;
      batch_slot[i] = s;
      slot_live[s] = 1;
      slot_dead[s] = 0;
      cpl_seen[s] = 0;
      grant_cycle[s] = -1;
      rd_closed[s] = '0;
      wr_closed[s] = '0;
      rd_allowed[s] = '0;
      wr_allowed[s] = '0;
      for (int g = t.vd * GROUPS_PER_REG; g < (t.vd + dst_regs(t)) * GROUPS_PER_REG; g++) begin
        wr_allowed[s][g] = 1;
        if (reads_vd(t.kind)) rd_allowed[s][g] = 1;
      end
      for (int g = t.vs2 * GROUPS_PER_REG; g < (t.vs2 + src_regs(t)) * GROUPS_PER_REG; g++) begin
        rd_allowed[s][g] = 1;
      end
      if (t.form == FORM_V) begin
        for (int g = t.vs1 * GROUPS_PER_REG; g < (t.vs1 + src_regs(t)) * GROUPS_PER_REG; g++)
        rd_allowed[s][g] = 1;
      end
    end

    if (allow_squash && batch_size > 0 && $urandom_range(4) == 0) begin
      squash_at   = $urandom_range(test_mode == 3 ? 200 : 60);
      squash_from = $urandom_range(batch_size - 1);
    end
    if (allow_reset && $urandom_range(30) == 0) reset_at = $urandom_range(80);

    while (!done) begin
      if (after_reset) begin
        after_reset = 0;
        #1;
      end else @(negedge clk);
      ctl.squash_valid = 1'b0;
      ctl.squash_mask  = '0;

      if (fu.valid && ready_q) sent++;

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
        for (int i = squash_from; i < batch_size; i++) begin
          ctl.squash_mask[batch_slot[i]] = 1'b1;
        end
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
        fail($sformatf("batch timed out, %0d of %0d sent", sent, batch_size));
        done = 1;
      end
    end
    fu.valid = 1'b0;

    // CHECKS
    // At full grant rates one element group is read every cycle, across
    // instruction boundaries and across the widening multiply-add.
    if (test_mode == 2) begin
      int want = 0;
      for (int i = 0; i < batch_size; i++) want += dst_regs(batch[i]) * GROUPS_PER_REG;
      if (grant_count != want) fail($sformatf("throughput batch made %0d reads", grant_count));
      if (last_grant - first_grant + 1 != grant_count)
        fail($sformatf("%0d reads took %0d cycles", grant_count, last_grant - first_grant + 1));
      // Operands arrive RD_LAT cycles after the grant and fill the queue four
      // cycles later, and the entry is written in the next cycle.
      if (first_write - first_grant != RD_LAT + 4)
        fail($sformatf("first write %0d cycles after the first read", first_write - first_grant));
    end
    // A multiply behind a long divide reads its operands before the divide
    // completes.
    if (test_mode == 3 && batch_size == 2 && squash_at < 0) begin
      if (grant_cycle[batch_slot[1]] < 0 || grant_cycle[batch_slot[1]] > cpl_cycle[batch_slot[0]])
        fail($sformatf(
             "multiply read at %0d, divide completed at %0d",
             grant_cycle[batch_slot[1]],
             cpl_cycle[batch_slot[0]]
             ));
      if (cpl_cycle[batch_slot[1]] <= cpl_cycle[batch_slot[0]])
        fail("multiply completed before the divide ahead of it");
    end
    // With the early out such a group takes four cycles in the divider and
    // three between groups, against SEW/2 + 6 without it.
    if (test_mode == 4 && batch_size == 1) begin
      int groups = batch[0].vl * batch[0].sew / DLEN;
      int took = cpl_cycle[batch_slot[0]] - grant_cycle[batch_slot[0]];
      if (took > groups * 8 + 10)
        fail($sformatf("%0d divide groups of small dividends took %0d cycles", groups, took));
    end
    for (int i = 0; i < batch_size; i++) begin
      insn_t t = batch[i];
      int s = batch_slot[i];
      bit dead = (i >= squash_from);
      int first = t.vd * VLENB;
      int last = (t.vd + dst_regs(t)) * VLENB;
      if (!dead) begin
        if (cpl_seen[s] != 1) fail($sformatf("slot %0d completed %0d times", s, cpl_seen[s]));
        if (cpl_vxsat[s] != exp_vxsat[i]) begin
          fail($sformatf(
               "%s sew %0d vxsat %0d expected %0d", t.kind.name(), t.sew, cpl_vxsat[s], exp_vxsat[i]
               ));
        end
        if (i > 0 && cpl_cycle[s] <= cpl_cycle[batch_slot[i-1]])
          fail($sformatf("slot %0d completed out of order", s));
      end
      for (int b = first; b < last; b++) begin
        if (dead) begin
          if (vrf[b] !== old_mem[b] && vrf[b] !== expect_mem[b])
            fail($sformatf("squashed %s byte %0d is neither old nor new", t.kind.name(), b));
        end else if (vrf[b] !== expect_mem[b]) begin
          fail($sformatf(
               "%s.%s sew %0d lmul8 %0d vl %0d vstart %0d vm %0d vxrm %0d vd %0d vs2 %0d vs1 %0d rs1 %h: byte %0d got %02h expected %02h",
               t.kind.name(),
               t.form.name(),
               t.sew,
               t.lmul8,
               t.vl,
               t.vstart,
               t.vm,
               t.vxrm,
               t.vd,
               t.vs2,
               t.vs1,
               t.rs1,
               b - first,
               vrf[b],
               expect_mem[b]
               ));
          break;
        end
      end
      for (int w = first / (LANE_W / 8); w < last / (LANE_W / 8); w++) begin
        if (dead) begin
          if (vpoison[w] != old_poison[w] && vpoison[w] != expect_poison[w])
            fail($sformatf("squashed %s poison word %0d", t.kind.name(), w));
        end else if (vpoison[w] != expect_poison[w]) begin
          fail($sformatf(
               "%s.%s sew %0d lmul8 %0d vl %0d vstart %0d vm %0d: poison word %0d got %0d expected %0d",
               t.kind.name(),
               t.form.name(),
               t.sew,
               t.lmul8,
               t.vl,
               t.vstart,
               t.vm,
               w - first / (LANE_W / 8),
               vpoison[w],
               expect_poison[w]
               ));
          break;
        end
      end
      if (dead) begin
        for (int r = t.vd; r < t.vd + dst_regs(t); r++) reg_written[r] = 1;
      end
      checked++;
    end

    // Registers outside every destination stay as they were
    for (int b = 0; b < VRF_BYTES; b++) begin
      if (!reg_written[b/VLENB] && vrf[b] !== old_mem[b]) begin
        fail($sformatf("byte %0d of v%0d changed outside any destination", b % VLENB, b / VLENB));
        break;
      end
    end
    for (int s = 0; s < SLOTS; s++) slot_live[s] = 0;
  endtask

  // MAIN
  initial begin
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 1000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    model = new();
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
    for (int s = 0; s < SLOTS; s++) slot_live[s] = 0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Directed sweep: every operation, form and width at full length,
    // every LMUL, masked and unmasked
    test_mode = 1;
    for (sweep_op = 0; sweep_op < M_COUNT; sweep_op++) begin
      for (sweep_form = 0; sweep_form < 2; sweep_form++) begin
        for (int w = 0; w < 4; w++) begin
          insn_t probe;
          sweep_sew   = 8 << w;
          probe.kind  = ref_op_e'(sweep_op);
          probe.form  = form_e'(sweep_form);
          probe.sew   = sweep_sew;
          probe.lmul8 = 8;
          if (!form_ok(probe.kind, probe.form) || dst_eew(probe) > ELEN) continue;
          for (sweep_cfg = 0; sweep_cfg < 14; sweep_cfg++) begin
            poison_mode = 0;
            run_batch(0, 0);
          end
        end
      end
    end
    $display("directed sweep: %0d instructions, %0d errors", checked, errors);

    // Back-to-back LMUL 2 multiplies and a widening multiply-add at full rates
    test_mode   = 2;
    grant_pct   = 100;
    write_pct   = 100;
    poison_mode = 0;
    for (int n = 0; n < 20; n++) run_batch(0, 0);
    $display("throughput: %0d errors", errors);

    // A long divide followed by a multiply, with squashes of the divide
    test_mode = 3;
    for (int n = 0; n < 20; n++) run_batch(n >= 10, 0);
    $display("divide then multiply: %0d errors", errors);

    // Early out on small dividends
    test_mode = 4;
    for (int n = 0; n < 8; n++) run_batch(0, 0);
    $display("early out: %0d errors", errors);

    // Random phase with backpressure, poison, squash and reset
    test_mode = 0;
    for (int n = 0; n < count && errors < 20; n++) begin
      grant_pct   = (n % 3 == 0) ? 100 : $urandom_range(100, 20);
      write_pct   = (n % 5 == 0) ? 100 : $urandom_range(100, 20);
      poison_mode = ($urandom_range(6) == 0);
      run_batch(1, 1);
    end

    $display("total: %0d instructions checked, %0d squashed, %0d resets", checked, squashed_count,
             resets);
    if (errors == 0) $display("PASS pv_mul unit test (seed %0d)", seed);
    else $display("FAIL pv_mul unit test (seed %0d): %0d errors", seed, errors);
    $finish;
  end

endmodule
