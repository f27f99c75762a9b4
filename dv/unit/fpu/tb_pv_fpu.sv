// Unit testbench of pv_fpu with a stub sequencer, against batches computed by SoftFloat.
module tb_pv_fpu;
  import pv_pkg::*;

  localparam int MAX_BATCH = 4;
  localparam int BATCH_TIMEOUT = 6000;
  localparam int VLENB = VLEN / 8;
  localparam int VRF_BYTES = 32 * VLENB;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  pv_fu_if fu ();
  pv_opreq_if op ();
  pv_wb_if wb ();
  pv_cpl_if cpl ();
  pv_ctl_if ctl ();

  pv_fpu u_dut (
      .clk_i(clk),
      .rst_i(rst),
      .fu   (fu),
      .op   (op),
      .wb   (wb),
      .cpl  (cpl),
      .ctl  (ctl)
  );

  // REGISTER FILE MODEL
  logic [7:0] vrf[VRF_BYTES];

  function automatic logic [DLEN-1:0] group_data(int g);
    logic [DLEN-1:0] data;
    for (int b = 0; b < DLEN_B; b++) data[8*b+:8] = vrf[g*DLEN_B+b];
    return data;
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
  int                    errors = 0;
  int                    checked = 0;
  int                    squashed_count = 0;
  bit                    slot_live          [SLOTS];
  bit                    slot_dead          [SLOTS];
  int                    cpl_seen           [SLOTS];
  logic [           4:0] cpl_flags          [SLOTS];
  bit   [NUM_GROUPS-1:0] rd_closed          [SLOTS];
  bit   [NUM_GROUPS-1:0] wr_closed          [SLOTS];
  bit   [NUM_GROUPS-1:0] rd_allowed         [SLOTS];
  bit   [NUM_GROUPS-1:0] wr_allowed         [SLOTS];

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // THROUGHPUT PROBE
  int cycle = 0;
  int grant_count;
  int first_grant;
  int last_grant;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && op.req_valid && op.req_grant) begin
      if (grant_count == 0) first_grant = cycle;
      last_grant = cycle;
      grant_count++;
    end
  end

  // OPERAND RESPONSE
  typedef struct packed {
    logic                 valid;
    logic [2:0][DLEN-1:0] data;
    logic [MASK_W-1:0]    mask;
  } rsp_t;

  rsp_t rsp_pipe[RD_LAT];

  assign op.rsp_valid       = rsp_pipe[RD_LAT-1].valid;
  assign op.rsp_data        = rsp_pipe[RD_LAT-1].data;
  assign op.rsp_poison      = '0;
  assign op.rsp_mask        = rsp_pipe[RD_LAT-1].mask;
  assign op.rsp_mask_poison = 1'b0;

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
          r.data[i] = group_data(g);
          if (!rd_allowed[s][g])
            fail($sformatf("slot %0d reads group %0d outside its operands", s, g));
          if (rd_closed[s][g])
            fail($sformatf("slot %0d reads group %0d after its last read", s, g));
        end else begin
          r.data[i] = {(DLEN / 32) {$urandom}};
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
      if (wr_closed[s][g]) fail($sformatf("slot %0d writes group %0d after its last write", s, g));
      if (wb.last) wr_closed[s][g] = 1'b1;
      for (int b = 0; b < DLEN_B; b++) begin
        if (wb.be[b]) vrf[g*DLEN_B+b] = wb.data[8*b+:8];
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
      cpl_flags[s] = cpl.cpl.fflags;
    end
  end

  // BATCHES FROM THE VECTOR FILE
  typedef struct {
    logic [5:0]  funct6;
    logic [2:0]  funct3;
    logic        vm;
    int          vd;
    int          vs2;
    int          vs1;
    logic [63:0] rs1;
    logic [2:0]  vsew;
    logic [2:0]  vlmul;
    int          vl;
    int          vstart;
    logic [2:0]  frm;
    logic [4:0]  fflags;
    int          dregs;
    int          s2regs;
    int          s1regs;
    string       name;
  } insn_t;

  int fd;
  insn_t batch[MAX_BATCH];
  int batch_size;
  logic [7:0] old_mem[VRF_BYTES];
  logic [7:0] expect_mem[VRF_BYTES];
  int batch_slot[MAX_BATCH];
  int next_slot = 0;

  function automatic void read_image(output logic [7:0] image[VRF_BYTES]);
    for (int r = 0; r < 32; r++) begin
      logic [VLEN-1:0] value;
      if ($fscanf(fd, "%h\n", value) != 1) $fatal(1, "bad register image line");
      for (int b = 0; b < VLENB; b++) image[r*VLENB+b] = value[8*b+:8];
    end
  endfunction

  function automatic bit read_batch();
    string word;
    if ($fscanf(fd, "%s %d\n", word, batch_size) != 2) return 0;
    if (word != "batch") $fatal(1, "expected a batch line, got %s", word);
    read_image(old_mem);
    for (int i = 0; i < batch_size; i++) begin
      insn_t t;
      int f6, f3, vm, vsew, vlmul, frm, flags;
      if ($fscanf(
              fd,
              "insn %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %s\n",
              f6,
              f3,
              vm,
              t.vd,
              t.vs2,
              t.vs1,
              t.rs1,
              vsew,
              vlmul,
              t.vl,
              t.vstart,
              frm,
              flags,
              t.dregs,
              t.s2regs,
              t.s1regs,
              t.name
          ) != 17)
        $fatal(1, "bad instruction line");
      t.funct6 = 6'(f6);
      t.funct3 = 3'(f3);
      t.vm = vm[0];
      t.vsew = 3'(vsew);
      t.vlmul = 3'(vlmul);
      t.frm = 3'(frm);
      t.fflags = 5'(flags);
      batch[i] = t;
    end
    read_image(expect_mem);
    return 1;
  endfunction

  function automatic uop_t encode(insn_t t, int slot);
    uop_t u = '0;
    u.slot        = SLOT_W'(slot);
    u.fu          = FU_FPU;
    u.funct6      = t.funct6;
    u.funct3      = opcat_e'(t.funct3);
    u.vm          = t.vm;
    u.vd          = 5'(t.vd);
    u.vs2         = 5'(t.vs2);
    u.vs1         = 5'(t.vs1);
    u.rs1_val     = t.rs1;
    u.frm         = t.frm;
    u.vtype.vsew  = t.vsew;
    u.vtype.vlmul = t.vlmul;
    u.vl          = VL_W'(t.vl);
    u.vstart      = ELEM_W'(t.vstart);
    u.is_fp       = 1'b1;
    return u;
  endfunction

  task automatic run_batch(input bit allow_squash);
    int sent = 0;
    int cycles = 0;
    int squash_at = -1;
    int squash_from = MAX_BATCH;
    bit ready_q = 0;
    bit done = 0;
    int drain = 0;

    vrf = old_mem;
    grant_count = 0;
    for (int i = 0; i < batch_size; i++) begin
      int s = next_slot;
      insn_t t = batch[i];
      next_slot = (next_slot + 1) % SLOTS;
      batch_slot[i] = s;
      slot_live[s] = 1;
      slot_dead[s] = 0;
      cpl_seen[s] = 0;
      rd_closed[s] = '0;
      wr_closed[s] = '0;
      rd_allowed[s] = '0;
      wr_allowed[s] = '0;
      for (int g = t.vd * GROUPS_PER_REG; g < (t.vd + t.dregs) * GROUPS_PER_REG; g++) begin
        wr_allowed[s][g] = 1;
        rd_allowed[s][g] = 1;
      end
      for (int g = t.vs2 * GROUPS_PER_REG; g < (t.vs2 + t.s2regs) * GROUPS_PER_REG; g++)
      rd_allowed[s][g] = 1;
      for (int g = t.vs1 * GROUPS_PER_REG; g < (t.vs1 + t.s1regs) * GROUPS_PER_REG; g++)
      rd_allowed[s][g] = 1;
    end

    if (allow_squash && batch_size > 0 && $urandom_range(5) == 0) begin
      squash_at   = $urandom_range(40);
      squash_from = $urandom_range(batch_size - 1);
    end

    while (!done) begin
      @(negedge clk);
      ctl.squash_valid = 1'b0;
      ctl.squash_mask  = '0;
      if (fu.valid && ready_q) sent++;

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
        fail($sformatf("batch timed out, %0d of %0d sent", sent, batch_size));
        done = 1;
      end
    end
    fu.valid = 1'b0;

    // CHECKS
    for (int i = 0; i < batch_size; i++) begin
      insn_t t = batch[i];
      int s = batch_slot[i];
      bit dead = (i >= squash_from);
      int first = t.vd * VLENB;
      int last = (t.vd + t.dregs) * VLENB;
      string what;
      what = $sformatf(
          "%s f3 %0d sew %0d lmul %0d vl %0d vstart %0d vm %0d frm %0d vd %0d vs2 %0d vs1 %0d rs1 %016h",
          t.name,
          t.funct3,
          8 << t.vsew,
          t.vlmul,
          t.vl,
          t.vstart,
          t.vm,
          t.frm,
          t.vd,
          t.vs2,
          t.vs1,
          t.rs1
      );
      if (!dead) begin
        if (cpl_seen[s] != 1) fail($sformatf("%s: completed %0d times", what, cpl_seen[s]));
        else if (cpl_flags[s] != t.fflags)
          fail($sformatf("%s: fflags %02h expected %02h", what, cpl_flags[s], t.fflags));
      end
      for (int b = first; b < last; b++) begin
        if (dead) begin
          if (vrf[b] !== old_mem[b] && vrf[b] !== expect_mem[b])
            fail($sformatf("squashed %s byte %0d is neither old nor new", t.name, b));
        end else if (vrf[b] !== expect_mem[b]) begin
          fail($sformatf(
               "%s: byte %0d got %02h expected %02h (old %02h)",
               what,
               b - first,
               vrf[b],
               expect_mem[b],
               old_mem[b]
               ));
          break;
        end
      end
      checked++;
    end
    for (int b = 0; b < VRF_BYTES; b++) begin
      bit mine = 0;
      for (int i = 0; i < batch_size; i++) begin
        if (b >= batch[i].vd * VLENB && b < (batch[i].vd + batch[i].dregs) * VLENB) mine = 1;
      end
      if (!mine && vrf[b] !== old_mem[b]) begin
        fail($sformatf("byte %0d of v%0d changed outside any destination", b % VLENB, b / VLENB));
        break;
      end
    end
    for (int s = 0; s < SLOTS; s++) slot_live[s] = 0;
  endtask

  // MAIN
  initial begin
    string path;
    int seed;
    int batches = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("batches=%s", path)) $fatal(1, "no +batches file");
    void'($urandom(seed));
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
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

    while (read_batch() && errors < 20) begin
      // The first batches run at full rates, so a gap in the pipeline shows
      grant_pct = (batches % 3 == 0) ? 100 : $urandom_range(100, 20);
      write_pct = (batches % 5 == 0) ? 100 : $urandom_range(100, 20);
      run_batch(batches >= 20);
      batches++;
    end
    if (batches == 0) fail("no batches read");

    $display("total: %0d instructions in %0d batches checked, %0d squashed", checked, batches,
             squashed_count);
    if (errors == 0) $display("PASS pv_fpu unit test (seed %0d)", seed);
    else $display("FAIL pv_fpu unit test (seed %0d): %0d errors", seed, errors);
    $finish;
  end

endmodule
