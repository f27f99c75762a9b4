// Memory path testbench: address pipeline, micro-TLB and AXI master against reference models.
module pv_lsu_tb;
  import pv_pkg::*;

  // ================================================================
  // CLOCK, RESET AND RANDOM NUMBERS
  // ================================================================

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned rng_state = 32'h1234_5678;
  int errors = 0;
  int checks = 0;
  string test_name = "random";

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // ================================================================
  // DEVICE UNDER TEST
  // ================================================================

  pv_mdisp_if mdisp ();
  pv_opreq_if op_ld ();
  pv_opreq_if op_st ();
  pv_wb_if wb_ld ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();
  pv_ctl_if ctl ();
  pv_memctl_if mctl ();
  pv_xlate_if xl ();
  pv_mem_if mem ();
  pv_sdrain_if sdrain ();
  pv_err_if err_lsu ();
  pv_err_if err_mem ();

  logic                mmu_req_valid;
  logic                mmu_req_ready;
  logic [   VPN_W-1:0] mmu_req_vpn;
  logic                mmu_req_store;
  logic                mmu_rsp_valid;
  logic [   PPN_W-1:0] mmu_rsp_ppn;
  logic [         1:0] mmu_rsp_size;
  logic [         1:0] mmu_rsp_fault;
  logic                sfence_req;
  logic [         1:0] sfence_kind;
  logic [        15:0] sfence_asid;
  logic [   VPN_W-1:0] sfence_vpn;
  logic                sfence_ack;

  logic [AXI_ID_W-1:0] awid;
  logic [    PA_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awvalid;
  logic                awready;
  logic [  MEM_DW-1:0] wdata;
  logic [  MEM_DB-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [AXI_ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [AXI_ID_W-1:0] arid;
  logic [    PA_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arvalid;
  logic                arready;
  logic [AXI_ID_W-1:0] rid;
  logic [  MEM_DW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  // Traps in these tests are all taken in the window
  assign ctl.squash_queued = 1'b0;
  assign ctl.squash_dq_keep = '0;
  assign ctl.enter_hold = 1'b0;
  assign ctl.squash_mids = mid_squash(
      ctl.squash_valid, ctl.squash_mask, ctl.head_ptr, ctl.tail_ptr
  );
  // The queued status is read for the load that completes, which must hold
  // its read error by then.
  assign mctl.q_mid = slot_mid(cpl_ld.cpl.slot, ctl.head_ptr);
  assign ctl.stop_mid = slot_mid(ctl.stop_slot, ctl.head_ptr);

  pv_lsu u_lsu (
      .clk_i (clk),
      .rst_i (rst),
      .mdisp (mdisp),
      .op_ld (op_ld),
      .op_st (op_st),
      .wb_ld (wb_ld),
      .cpl_ld(cpl_ld),
      .cpl_st(cpl_st),
      .ctl   (ctl),
      .mctl  (mctl),
      .xl    (xl),
      .mem   (mem),
      .sdrain(sdrain),
      .err   (err_lsu)
  );

  pv_xlate u_xlate (
      .clk_i          (clk),
      .rst_i          (rst),
      .xl             (xl),
      .sdrain         (sdrain),
      .mmu_req_valid_o(mmu_req_valid),
      .mmu_req_ready_i(mmu_req_ready),
      .mmu_req_vpn_o  (mmu_req_vpn),
      .mmu_req_store_o(mmu_req_store),
      .mmu_rsp_valid_i(mmu_rsp_valid),
      .mmu_rsp_ppn_i  (mmu_rsp_ppn),
      .mmu_rsp_size_i (mmu_rsp_size),
      .mmu_rsp_fault_i(mmu_rsp_fault),
      .sfence_req_i   (sfence_req),
      .sfence_kind_i  (sfence_kind),
      .sfence_asid_i  (sfence_asid),
      .sfence_vpn_i   (sfence_vpn),
      .sfence_ack_o   (sfence_ack)
  );

  pv_axi u_axi (
      .clk_i          (clk),
      .rst_i          (rst),
      .mem            (mem),
      .mctl           (mctl),
      .ctl            (ctl),
      .sdrain         (sdrain),
      .err            (err_mem),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  // ================================================================
  // KNOBS
  // ================================================================

  int unsigned axi_lat_min = 1;
  int unsigned axi_lat_max = 60;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 60;
  int unsigned ready_pct = 75;  // AXI, MMU and operand backpressure
  int unsigned grant_pct = 70;
  int unsigned mmu_lat_max = 20;
  int unsigned r_busy_pct = 85;  // chance that a due read beat is driven
  int unsigned stop_pct = 0;  // chance per instruction of an interrupt stop
  int unsigned ff_pct = 0;  // chance that a unit-stride load is fault-only-first
  bit reissue = 1'b1;  // restart trapped or stopped instructions from vstart
  int unsigned ix_pct = 0;  // chance that a random access is indexed, with its index in v24 to v31
  int unsigned ixseg_pct = 0;  // chance that such an access is a segment access
  int first_b_cycle = -1;
  int w_beats_before_b = 0;

  // ================================================================
  // PHYSICAL MEMORY AND PAGE TABLE
  // ================================================================

  byte unsigned phys[longint];  // bytes written by the device
  byte unsigned gold_mem[longint];  // reference memory
  bit rd_err_beat[longint];  // read beats answered with SLVERR or DECERR
  bit wr_err_burst[longint];  // write bursts answered with SLVERR

  function automatic byte unsigned init_byte(longint pa);
    longint unsigned h;
    h = longint'(pa) * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  function automatic byte unsigned phys_rd(longint pa);
    return phys.exists(pa) ? phys[pa] : init_byte(pa);
  endfunction

  function automatic byte unsigned gold_rd(longint pa);
    return gold_mem.exists(pa) ? gold_mem[pa] : init_byte(pa);
  endfunction

  typedef struct {
    bit     valid;
    bit     readable;
    bit     writable;
    bit     access_fault;
    longint ppn;           // base frame of the page
    int     size;          // page_size_e
  } pte_t;

  pte_t pt4k[longint];
  pte_t pt2m[longint];

  function automatic bit pt_find(longint vpn, output pte_t pte, output longint ppn);
    if (pt4k.exists(vpn)) begin
      pte = pt4k[vpn];
      ppn = pte.ppn;
      return 1'b1;
    end
    if (pt2m.exists(vpn >>> 9)) begin
      pte = pt2m[vpn>>>9];
      ppn = pte.ppn + (vpn & 511);
      return 1'b1;
    end
    pte = '{default: 0};
    ppn = 0;
    return 1'b0;
  endfunction

  // Reference translation: returns the fault kind (MMU coding) and the physical address
  function automatic int ref_xlate(longint va, bit store, output longint pa);
    pte_t   pte;
    longint ppn;
    pa = 0;
    if (!pt_find(va >>> 12, pte, ppn) || !pte.valid) return MMU_PAGE_FAULT;
    if (pte.access_fault) return MMU_ACCESS_FAULT;
    if (store ? !pte.writable : !pte.readable) return MMU_PAGE_FAULT;
    pa = (ppn << 12) | (va & 4095);
    return MMU_OK;
  endfunction

  longint next_frame = 64'h1000;

  task automatic map_page(longint vpn, bit readable, bit writable);
    pt4k[vpn] = '{
        valid: 1,
        readable: readable,
        writable: writable,
        access_fault: 0,
        ppn: next_frame,
        size: PAGE_4K
    };
    next_frame += 64'd3 + (longint'(rnd()) & 7);
  endtask

  task automatic map_range(longint va, int pages);
    for (int p = 0; p < pages; p++) map_page((va >>> 12) + p, 1'b1, 1'b1);
  endtask

  // ================================================================
  // REGISTER FILE MODEL
  // ================================================================

  byte unsigned vrf        [32*64];
  byte unsigned gold_vrf   [32*64];
  bit           poison_word[ 32*8];  // poisoned 64-bit words of the register file

  // ================================================================
  // PROGRAM AND WINDOW
  // ================================================================

  typedef struct {
    uop_t u;
    int   id;
  } pentry_t;

  pentry_t prog              [$];
  int      next_id = 0;
  int      retired = 0;
  int      traps_seen = 0;
  int      stops_seen = 0;
  int      inner_stops = 0;  // stops past the first element and before the end
  int      trims_seen = 0;
  int      squashed_seen = 0;

  typedef struct {
    bit      valid;
    pentry_t p;
    bit      completed;
    cpl_t    c;
    bit      committed;
    bit      presented;
    bit      stop;
  } slot_t;

  slot_t            sl                [SLOTS];
  logic  [SLOT_W:0] head = '0;
  logic  [SLOT_W:0] tail = '0;
  int               st_expect_err = 0;

  function automatic int win_count();
    return int'(tail - head) & (2 * SLOTS - 1);
  endfunction

  function automatic int evl_of(uop_t u);
    if (u.mop == MOP_UNIT && u.umop == LUMOP_WHOLE) return ((u.nf + 1) * 64) >> u.eew;
    if (u.mop == MOP_UNIT && u.umop == LUMOP_MASK) return (u.vl + 7) / 8;
    return u.vl;
  endfunction

  function automatic bit is_ff(uop_t u);
    return u.is_load && u.mop == MOP_UNIT && u.umop == LUMOP_FF;
  endfunction

  function automatic bit is_indexed(uop_t u);
    return u.mop == MOP_INDEX_UO || u.mop == MOP_INDEX_O;
  endfunction

  // Data EEW: SEW for indexed accesses, whose eew field holds the index EEW
  function automatic int eew_of(uop_t u);
    if (is_indexed(u)) return int'(u.vtype.vsew);
    return (u.mop == MOP_UNIT && u.umop == LUMOP_MASK) ? 0 : int'(u.eew);
  endfunction

  // SEGMENTS
  // The model walks a segment access in memory order: element m is field
  // m % fields of segment m / fields. Other accesses have one field.
  function automatic bit is_seg(uop_t u);
    return u.nf != 0 && !(u.mop == MOP_UNIT && (u.umop == LUMOP_WHOLE || u.umop == LUMOP_MASK));
  endfunction

  function automatic int fields_of(uop_t u);
    return is_seg(u) ? int'(u.nf) + 1 : 1;
  endfunction

  function automatic int fregs_of(uop_t u);
    return int'(u.is_store ? u.rs_vd.nregs : u.rd_vd.nregs) / fields_of(u);
  endfunction

  function automatic int mem_evl(uop_t u);
    return evl_of(u) * fields_of(u);
  endfunction

  function automatic int mem_start(uop_t u);
    return int'(u.vstart) * fields_of(u);
  endfunction

  function automatic int seg_of(uop_t u, int e);
    return e / fields_of(u);
  endfunction

  // Register-file byte of the index of element e
  function automatic int index_byte(uop_t u, int e);
    return int'(u.vs2) * 64 + (e << int'(u.eew));
  endfunction

  function automatic longint index_of(uop_t u, int e);
    longint value;
    value = 0;
    for (int b = (1 << int'(u.eew)) - 1; b >= 0; b--) begin
      value = (value << 8) | gold_vrf[index_byte(u, e)+b];
    end
    return value;
  endfunction

  function automatic bit index_poisoned(uop_t u, int e);
    return poison_word[index_byte(u, e)/8];
  endfunction

  // Index registers read by an indexed access
  function automatic int index_regs(uop_t u);
    return ((u.vl << int'(u.eew)) + 63) / 64 == 0 ? 1 : ((u.vl << int'(u.eew)) + 63) / 64;
  endfunction

  function automatic longint va_of(uop_t u, int e);
    int s;
    int f;
    s = e / fields_of(u);
    f = e % fields_of(u);
    if (u.mop == MOP_STRIDE)
      return longint'(u.rs1_val) + longint'(s) * longint'(u.rs2_val) + longint'(f << eew_of(u));
    if (is_indexed(u)) return longint'(u.rs1_val) + index_of(u, s) + longint'(f << eew_of(u));
    return longint'(u.rs1_val) + (longint'(e) << eew_of(u));
  endfunction

  function automatic int rbyte_of(uop_t u, int e, int b);
    int s;
    int f;
    s = e / fields_of(u);
    f = e % fields_of(u);
    if (!is_seg(u)) return int'(u.vd) * 64 + (e << eew_of(u)) + b;
    return (int'(u.vd) + f * fregs_of(u)) * 64 + (s << eew_of(u)) + b;
  endfunction

  function automatic bit active_of(uop_t u, int e);
    int s;
    s = e / fields_of(u);
    if (u.vm || (u.mop == MOP_UNIT && (u.umop == LUMOP_WHOLE || u.umop == LUMOP_MASK))) return 1;
    // A store element whose mask word is poisoned is dropped.
    if (u.is_store && poison_word[s/64]) return 0;
    return gold_vrf[s/8][s%8];
  endfunction

  function automatic int nregs_of(uop_t u);
    int bytes;
    if (is_seg(u)) return fields_of(u) * fregs_of(u);
    bytes = evl_of(u) << eew_of(u);
    return (bytes + 63) / 64 == 0 ? 1 : (bytes + 63) / 64;
  endfunction

  function automatic uop_t mk(bit store, mop_e mop, logic [4:0] umop, int eew, int nf, bit vm,
                              int vd, longint base, longint stride, int vl, int vstart);
    uop_t u;
    u          = '0;
    u.fu       = store ? FU_ST : FU_LD;
    u.is_load  = !store;
    u.is_store = store;
    u.mop      = mop;
    u.umop     = umop;
    u.eew      = 3'(eew);
    u.nf       = 3'(nf);
    u.vm       = vm;
    u.vd       = 5'(vd);
    u.rs1_val  = base;
    u.rs2_val  = stride;
    u.vl       = VL_W'(vl);
    u.vstart   = ELEM_W'(vstart);
    return u;
  endfunction

  // A segment access with fregs registers per field
  function automatic uop_t mk_seg(bit store, mop_e mop, int eew, int nf, int fregs, bit vm, int vd,
                                  longint base, longint stride, int vl, int vstart);
    uop_t u;
    u = mk(store, mop, LUMOP_UNIT, eew, nf, vm, vd, base, stride, vl, vstart);
    u.rd_vd = '{en: !store, base: 5'(vd), nregs: 4'((nf + 1) * fregs)};
    u.rs_vd = '{en: store, base: 5'(vd), nregs: 4'((nf + 1) * fregs)};
    return u;
  endfunction

  function automatic uop_t mk_ix(bit store, bit ordered, int ieew, int sew, bit vm, int vd, int vs2,
                                 longint base, int vl, int vstart);
    uop_t u;
    u = mk(
        store,
        ordered ? MOP_INDEX_O : MOP_INDEX_UO,
        LUMOP_UNIT,
        ieew,
        0,
        vm,
        vd,
        base,
        0,
        vl,
        vstart
    );
    u.vtype.vsew = 3'(sew);
    u.vs2 = 5'(vs2);
    return u;
  endfunction

  // An indexed segment access with fregs registers per field
  function automatic uop_t mk_ixseg(bit store, bit ordered, int ieew, int sew, int nf, int fregs,
                                    bit vm, int vd, int vs2, longint base, int vl, int vstart);
    uop_t u;
    u = mk_ix(store, ordered, ieew, sew, vm, vd, vs2, base, vl, vstart);
    u.nf = 3'(nf);
    u.rd_vd = '{en: !store, base: 5'(vd), nregs: 4'((nf + 1) * fregs)};
    u.rs_vd = '{en: store, base: 5'(vd), nregs: 4'((nf + 1) * fregs)};
    return u;
  endfunction

  task automatic add(uop_t u);
    prog.push_back('{u: u, id: next_id});
    next_id++;
  endtask

  // ================================================================
  // REFERENCE MODEL
  // ================================================================

  // First element from vstart that faults: page or access fault on either half, a read bus
  // error (bus set), or a poisoned mask word of a masked load.
  function automatic int ref_fault(uop_t u, output int cause, output longint tval, output bit bus);
    longint pa;
    int kind;
    cause = 0;
    tval  = 0;
    bus   = 0;
    for (int e = mem_start(u); e < mem_evl(u); e++) begin
      if (!u.is_store && !u.vm && poison_word[seg_of(
              u, e
          )/64] && !(u.mop == MOP_UNIT && (u.umop == LUMOP_WHOLE || u.umop == LUMOP_MASK))) begin
        cause = 19;
        return e;
      end
      if (!active_of(u, e)) continue;
      if (is_indexed(u) && index_poisoned(u, seg_of(u, e))) begin
        cause = 19;
        return e;
      end
      for (int b = 0; b < (1 << eew_of(u)); b++) begin
        kind = ref_xlate(va_of(u, e) + b, u.is_store, pa);
        if (kind != MMU_OK) begin
          cause = (kind == MMU_PAGE_FAULT) ? (u.is_store ? 15 : 13) : (u.is_store ? 7 : 5);
          tval  = va_of(u, e);
          return e;
        end
        if (!u.is_store && rd_err_beat.exists(pa & ~64'd31)) begin
          cause = 5;
          tval  = va_of(u, e);
          bus   = 1;
          return e;
        end
      end
    end
    return -1;
  endfunction

  // Applies elements [vstart, last) of an instruction in program order
  task automatic ref_apply(uop_t u, int last);
    longint pa;
    int kind;
    int rbyte;
    for (int e = mem_start(u); e < last; e++) begin
      if (!active_of(u, e)) continue;
      for (int b = 0; b < (1 << eew_of(u)); b++) begin
        kind  = ref_xlate(va_of(u, e) + b, u.is_store, pa);
        rbyte = rbyte_of(u, e, b);
        if (kind != MMU_OK) begin
          fail($sformatf("reference applies untranslatable element %0d", e));
          continue;
        end
        if (u.is_store) begin
          if (!poison_word[rbyte/8]) gold_mem[pa] = gold_vrf[rbyte];
        end else begin
          gold_vrf[rbyte] = gold_rd(pa);
        end
      end
    end
  endtask

  // Store elements that carry poisoned data are dropped and logged.
  function automatic bit has_poison(uop_t u, int first, int last);
    for (int e = first; e < last; e++) begin
      if (!active_of(u, e)) continue;
      if (poison_word[rbyte_of(u, e, 0)/8]) return 1;
    end
    return 0;
  endfunction

  task automatic retire(slot_t s);
    int k;
    int ks;  // segment of k, or k itself
    int fields;
    int cause;
    longint tval;
    bit bus;
    uop_t u;
    u = s.p.u;
    fields = fields_of(u);
    k = ref_fault(u, cause, tval, bus);
    ks = k < 0 ? k : k / fields;
    checks++;
    if (s.c.trap) begin
      traps_seen++;
      if (k < 0) begin
        fail($sformatf("id %0d: trap at %0d cause %0d, none expected", s.p.id, s.c.vstart, s.c.cause
             ));
      end else if (is_ff(u) && ks > 0 && cause != 19) begin
        fail($sformatf("id %0d: trap at %0d, expected vl trimmed to %0d", s.p.id, s.c.vstart, ks));
      end else if (int'(s.c.vstart) != ks || s.c.cause != 6'(cause) || s.c.tval != tval) begin
        fail($sformatf(
             "id %0d: trap at %0d cause %0d tval %h, expected %0d cause %0d tval %h",
             s.p.id,
             s.c.vstart,
             s.c.cause,
             s.c.tval,
             ks,
             cause,
             tval
             ));
      end
      ref_apply(u, k < 0 ? int'(s.c.vstart) * fields : k);
    end else if (s.c.trim) begin
      trims_seen++;
      if (!is_ff(u) || ks <= 0 || int'(s.c.vstart) != ks) begin
        fail($sformatf(
             "id %0d: vl trimmed to %0d, expected a fault-only-first fault at %0d",
             s.p.id,
             s.c.vstart,
             ks
             ));
      end
      ref_apply(u, int'(s.c.vstart) * fields);
    end else if (s.c.stopped) begin
      stops_seen++;
      if (int'(s.c.vstart) > int'(u.vstart) && int'(s.c.vstart) < evl_of(u)) inner_stops++;
      if (int'(s.c.vstart) < int'(u.vstart) || (k >= 0 && int'(s.c.vstart) > ks)
          || int'(s.c.vstart) >= evl_of(
              u
          )) begin
        fail($sformatf("id %0d: stopped at %0d outside [%0d, %0d]", s.p.id, s.c.vstart, u.vstart, ks
             ));
      end
      ref_apply(u, int'(s.c.vstart) * fields);
    end else begin
      if (k >= 0)
        fail($sformatf(
             "id %0d: completed, expected a trap at element %0d cause %0d", s.p.id, k, cause));
      ref_apply(u, mem_evl(u));
    end
    if (u.is_store && has_poison(
            u,
            mem_start(
                u
            ),
            s.c.trap ? (k < 0 ? int'(s.c.vstart) * fields : k)
                           : s.c.stopped ? int'(s.c.vstart) * fields : mem_evl(
                u)
        )) begin
      st_expect_err++;
    end
    retired++;
  endtask

  // The first read error of a load is in the queued status with its element
  // (segment) and address by the time the load completes, so that commit can
  // trap or trim there ahead of the load's writes. A stop can end a load
  // before the read of its faulting element.
  bit status_err_ids[int];  // loads whose read error was checked there

  task automatic check_read_error_status(int s);
    int k;
    int ks;
    int cause;
    longint tval;
    bit bus;
    uop_t u;
    u = sl[s].p.u;
    if (sl[s].c.stopped) return;
    k = ref_fault(u, cause, tval, bus);
    checks++;
    if (k >= 0 && bus) begin
      ks = k / fields_of(u);
      status_err_ids[sl[s].p.id] = 1;
      if (!mctl.q_err) begin
        fail($sformatf("id %0d: read error at %0d missing from the queued status", sl[s].p.id, ks));
      end else if (int'(mctl.q_vstart) != ks || mctl.q_tval != tval ||
                   mctl.q_cause != CAUSE_LD_ACCESS ||
                   (is_ff(u) && ks > 0 ? !mctl.q_trim || mctl.q_fault : !mctl.q_fault)) begin
        fail($sformatf(
             "id %0d: queued status %0d tval %h fault %0d trim %0d, expected %0d tval %h",
             sl[s].p.id,
             mctl.q_vstart,
             mctl.q_tval,
             mctl.q_fault,
             mctl.q_trim,
             ks,
             tval
             ));
      end
    end else if (mctl.q_err) begin
      fail($sformatf("id %0d: read error in the queued status, none expected", sl[s].p.id));
    end
  endtask

  // ================================================================
  // SEQUENCER STUB: DISPATCH AND PRESENTATION
  // ================================================================

  function automatic int older_first(int slot_a);
    logic [SLOT_W-1:0] age;
    age = 3'(slot_a) - head[SLOT_W-1:0];
    return int'(age);
  endfunction

  // Oldest slot not yet handed to the unit; memory instructions are handed over in program order
  function automatic int first_waiting();
    for (int i = 0; i < win_count(); i++) begin
      int s;
      s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
      if (sl[s].valid && !sl[s].presented) return s;
    end
    return -1;
  endfunction

  int pres = -1;

  always_comb begin
    mdisp.valid = 1'b0;
    mdisp.uop   = '0;
    mdisp.mid   = '0;
    if (pres >= 0) begin
      mdisp.valid = 1'b1;
      mdisp.uop = sl[pres].p.u;
      mdisp.uop.fu = sl[pres].p.u.is_store ? FU_ST : FU_LD;
      mdisp.mid = head + MID_W'(older_first(pres));
    end
  end

  // ================================================================
  // OPERAND READS
  // ================================================================

  // A read waits for every older load that writes the group, as the scoreboard would.
  function automatic bit raw_hazard(int slot, int grp, bit is_mask);
    for (int i = 0; i < older_first(slot); i++) begin
      int s;
      s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
      if (sl[s].valid && sl[s].p.u.is_load && !sl[s].completed) begin
        int lo;
        int hi;
        lo = int'(sl[s].p.u.vd) * 2;
        hi = lo + 2 * nregs_of(sl[s].p.u);
        if (is_mask ? (lo <= 1) : (grp >= lo && grp < hi)) return 1;
      end
    end
    return 0;
  endfunction

  // A load write waits for every older store that still reads the group.
  function automatic bit war_hazard(int slot, int grp);
    for (int i = 0; i < older_first(slot); i++) begin
      int s;
      s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
      if (sl[s].valid && sl[s].p.u.is_store && !sl[s].completed) begin
        int lo;
        int hi;
        lo = int'(sl[s].p.u.vd) * 2;
        hi = lo + 2 * nregs_of(sl[s].p.u);
        if (grp >= lo && grp < hi) return 1;
        if (!sl[s].p.u.vm && grp <= 1) return 1;
      end
      if (sl[s].valid && is_indexed(sl[s].p.u) && !sl[s].completed) begin
        int lo;
        lo = int'(sl[s].p.u.vs2) * 2;
        if (grp >= lo && grp < lo + 2 * index_regs(sl[s].p.u)) return 1;
      end
    end
    return 0;
  endfunction

  bit grant_roll_ld;
  bit grant_roll_st;
  bit grant_roll_wb;

  always_comb begin
    op_ld.req_grant = op_ld.req_valid && grant_roll_ld &&
        !(op_ld.req_mask_en && raw_hazard(int'(op_ld.req_slot), 0, 1'b1)) &&
        !(op_ld.req_en[0] && raw_hazard(int'(op_ld.req_slot), int'(op_ld.req_grp[0]), 1'b0));
    op_st.req_grant = op_st.req_valid && grant_roll_st &&
        !(op_st.req_en[2] && raw_hazard(int'(op_st.req_slot), int'(op_st.req_grp[2]), 1'b0)) &&
        !(op_st.req_en[1] && raw_hazard(int'(op_st.req_slot), int'(op_st.req_grp[1]), 1'b0)) &&
        !(op_st.req_mask_en && raw_hazard(int'(op_st.req_slot), 0, 1'b1));
    wb_ld.grant = wb_ld.valid && grant_roll_wb && !war_hazard(int'(wb_ld.slot), int'(wb_ld.grp));
  end

  always @(posedge clk) begin
    if (!rst && op_st.req_valid && op_st.req_grant && op_st.req_en[2] && raw_hazard(
            int'(op_st.req_slot), int'(op_st.req_grp[2]), 1'b0
        )) begin
      fail($sformatf(
           "stub granted a read of group %0d with an older write pending", op_st.req_grp[2]));
    end
    if (!rst && op_ld.req_valid && op_ld.req_grant && op_ld.req_en[0])
      check_index_read(int'(op_ld.req_slot), int'(op_ld.req_grp[0]));
    if (!rst && op_st.req_valid && op_st.req_grant && op_st.req_en[1])
      check_index_read(int'(op_st.req_slot), int'(op_st.req_grp[1]));
  end

  // An index read names a group of the slot's own index register group
  task automatic check_index_read(int slot, int grp);
    uop_t u;
    u = sl[slot].p.u;
    if (!sl[slot].valid || !is_indexed(u)) begin
      fail($sformatf("index read of group %0d for slot %0d, which is not indexed", grp, slot));
    end else if (grp < int'(u.vs2) * 2 || grp >= int'(u.vs2) * 2 + 2 * index_regs(u)) begin
      fail($sformatf(
           "index read of group %0d outside v%0d to v%0d",
           grp,
           u.vs2,
           int'(u.vs2) + index_regs(
               u
           ) - 1
           ));
    end
  endtask

  typedef struct packed {
    logic              valid;
    logic [DLEN-1:0]   data;
    logic [LANES-1:0]  poison;
    logic [MASK_W-1:0] mask;
    logic              mask_poison;
  } oprsp_t;

  oprsp_t ld_p1, ld_p2, st_p1, st_p2;

  function automatic oprsp_t read_op(logic en, logic [GRP_W-1:0] grp, logic mask_en,
                                     logic [ELEM_W-1:0] mask_elem);
    oprsp_t r;
    r = '0;
    r.valid = 1'b1;
    if (en) begin
      for (int b = 0; b < DLEN_B; b++) r.data[8*b+:8] = vrf[int'(grp)*DLEN_B+b];
      for (int l = 0; l < LANES; l++) r.poison[l] = poison_word[int'(grp)*LANES+l];
    end
    if (mask_en) begin
      for (int b = 0; b < MASK_W; b++) begin
        int e;
        e = int'(mask_elem) + b;
        r.mask[b] = (e < 512) ? vrf[e/8][e%8] : 1'b0;
      end
      r.mask_poison = poison_word[int'(mask_elem)/64];
    end
    return r;
  endfunction

  always @(posedge clk) begin
    ld_p1 <= op_ld.req_grant ? read_op(
        op_ld.req_en[0], op_ld.req_grp[0], op_ld.req_mask_en, op_ld.req_mask_elem
    ) : '0;
    st_p1 <= op_st.req_grant ? read_op(
        op_st.req_en[2] || op_st.req_en[1],
        op_st.req_en[2] ? op_st.req_grp[2] : op_st.req_grp[1],
        op_st.req_mask_en,
        op_st.req_mask_elem
    ) : '0;
    ld_p2 <= ld_p1;
    st_p2 <= st_p1;
    grant_roll_ld <= chance(grant_pct);
    grant_roll_st <= chance(grant_pct);
    grant_roll_wb <= chance(grant_pct);
  end

  always_comb begin
    op_ld.rsp_valid       = ld_p2.valid;
    op_ld.rsp_data        = '0;
    op_ld.rsp_data[0]     = ld_p2.data;
    op_ld.rsp_poison      = '0;
    op_ld.rsp_poison[0]   = ld_p2.poison;
    op_ld.rsp_mask        = ld_p2.mask;
    op_ld.rsp_mask_poison = ld_p2.mask_poison;
    op_st.rsp_valid       = st_p2.valid;
    op_st.rsp_data        = '0;
    op_st.rsp_data[2]     = st_p2.data;
    op_st.rsp_data[1]     = st_p2.data;
    op_st.rsp_poison      = '0;
    op_st.rsp_poison[2]   = st_p2.poison;
    op_st.rsp_poison[1]   = st_p2.poison;
    op_st.rsp_mask        = st_p2.mask;
    op_st.rsp_mask_poison = st_p2.mask_poison;
  end

  // ================================================================
  // WRITE-BACK AND UNDO
  // ================================================================

  typedef struct {
    int id;
    int grp;
    byte unsigned old[DLEN_B];
  } undo_t;

  undo_t undo_log[$];
  bit    squash_ids[int];

  function automatic int oldest_uc();
    for (int i = 0; i < win_count(); i++) begin
      int s;
      s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
      if (!sl[s].committed) return s;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst && wb_ld.valid && wb_ld.grant) begin
      int s;
      s = int'(wb_ld.slot);
      if (!sl[s].valid || !sl[s].p.u.is_load)
        fail($sformatf("write-back for slot %0d with no load", s));
      if (!wb_ld.last) fail("write-back without last");
      if (s != oldest_uc()) begin
        undo_t entry;
        entry.id  = sl[s].p.id;
        entry.grp = int'(wb_ld.grp);
        for (int b = 0; b < DLEN_B; b++) entry.old[b] = vrf[int'(wb_ld.grp)*DLEN_B+b];
        undo_log.push_back(entry);
      end
      for (int b = 0; b < DLEN_B; b++) begin
        if (wb_ld.be[b]) vrf[int'(wb_ld.grp)*DLEN_B+b] = wb_ld.data[8*b+:8];
      end
    end
    if (!rst && ctl.squash_valid) begin
      for (int i = undo_log.size() - 1; i >= 0; i--) begin
        if (squash_ids.exists(undo_log[i].id)) begin
          for (int b = 0; b < DLEN_B; b++) vrf[undo_log[i].grp*DLEN_B+b] = undo_log[i].old[b];
          undo_log.delete(i);
        end
      end
    end
  end

  // ================================================================
  // COMMIT STUB
  // ================================================================

  int               squash_wait = -1;  // cycles until the pending squash
  int               squash_from = 0;
  logic [SLOTS-1:0] committed_mask;
  int               rel_slot_q;
  int               rel_count_q;
  bit               rel_valid_q;

  always_comb begin
    int o;
    ctl.head_ptr        = head;
    ctl.oldest_uc_valid = 1'b0;
    ctl.oldest_uc_slot  = '0;
    o                   = oldest_uc();
    if (o >= 0) begin
      ctl.oldest_uc_valid = 1'b1;
      ctl.oldest_uc_slot  = SLOT_W'(o);
    end
    ctl.committed  = committed_mask;
    mctl.rel_valid = rel_valid_q;
    mctl.rel_slot  = SLOT_W'(rel_slot_q);
    mctl.rel_count = VL_W'(rel_count_q);
  end

  assign ctl.tail_ptr = tail;

  always @(posedge clk) begin
    ctl.squash_valid <= 1'b0;
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) sl[s].valid = 0;
      head = '0;
      tail = '0;
      committed_mask <= '0;
      rel_valid_q <= 1'b0;
      ctl.stop_valid <= 1'b0;
      squash_wait = -1;
      pres = -1;
    end else begin
      int o;

      // Completions
      if (cpl_ld.valid) begin
        int s;
        s = int'(cpl_ld.cpl.slot);
        if (!sl[s].valid || !sl[s].p.u.is_load || sl[s].completed) begin
          fail($sformatf("unexpected load completion for slot %0d", s));
        end
        sl[s].completed = 1;
        sl[s].c = cpl_ld.cpl;
        check_read_error_status(s);
      end
      if (cpl_st.valid) begin
        int s;
        s = int'(cpl_st.cpl.slot);
        if (!sl[s].valid || !sl[s].p.u.is_store || sl[s].completed) begin
          fail($sformatf("unexpected store completion for slot %0d", s));
        end
        sl[s].completed = 1;
        sl[s].c = cpl_st.cpl;
      end

      // Progress may only describe a store that this unit has accepted. The
      // stub dispatches again in the squash cycle, so that cycle is skipped.
      o = oldest_uc();
      if (o >= 0 && mctl.st_prog_valid && int'(mctl.st_prog_slot) == o && !sl[o].presented
          && !ctl.squash_valid) begin
        fail($sformatf("store progress reported for slot %0d before the store was accepted", o));
      end

      // Presentation handshakes
      if (pres >= 0 && mdisp.ready) begin
        sl[pres].presented = 1;
        pres = -1;
      end

      // Release follows translation progress of the oldest uncommitted store
      o = oldest_uc();
      rel_valid_q <= 1'b0;
      if (o >= 0 && sl[o].p.u.is_store && mctl.st_prog_valid && int'(mctl.st_prog_slot) == o) begin
        rel_valid_q <= 1'b1;
        rel_slot_q  <= o;
        rel_count_q <= int'(mctl.st_prog_count);
        if (mctl.st_prog_done && !sl[o].committed && squash_wait < 0) begin
          sl[o].committed = 1;
          committed_mask[o] <= 1'b1;
        end
      end

      // Commit, trap and stop of the oldest uncommitted instruction
      o = oldest_uc();
      if (squash_wait > 0) begin
        squash_wait--;
      end else if (squash_wait == 0) begin
        logic [SLOTS-1:0] mask;
        pentry_t again[$];
        again.delete();
        mask = '0;
        for (int i = older_first(squash_from); i < win_count(); i++) begin
          int s;
          s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
          mask[s] = 1'b1;
        end
        ctl.squash_valid <= 1'b1;
        ctl.squash_mask  <= mask;
        ctl.squash_slot  <= SLOT_W'(squash_from);
        ctl.stop_valid   <= 1'b0;

        // Younger writes are undone once the squash is visible, after the last granted write
        squash_ids.delete();
        for (int s = 0; s < SLOTS; s++) begin
          if (mask[s] && s != squash_from && sl[s].valid) squash_ids[sl[s].p.id] = 1;
        end

        // The trapping instruction retires, and it and the younger ones go again
        retire(sl[squash_from]);
        begin
          uop_t u;
          u = sl[squash_from].p.u;
          if (reissue && int'(sl[squash_from].c.vstart) < evl_of(u)) begin
            fix_fault(u, int'(sl[squash_from].c.vstart));
            u.vstart = sl[squash_from].c.vstart;
            again.push_back('{u: u, id: next_id});
            next_id++;
          end
        end
        for (int i = older_first(squash_from) + 1; i < win_count(); i++) begin
          int s;
          s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
          again.push_back(sl[s].p);
          squashed_seen++;
        end
        for (int i = again.size() - 1; i >= 0; i--) prog.push_front(again[i]);
        for (int i = older_first(squash_from); i < win_count(); i++) begin
          int s;
          s = int'(3'(head[SLOT_W-1:0] + 3'(i)));
          sl[s].valid = 0;
          committed_mask[s] <= 1'b0;
        end
        tail = head + (SLOT_W + 1)'(older_first(squash_from));
        if (pres >= 0 && !sl[pres].valid) pres = -1;
        squash_wait = -1;
      end else if (o >= 0 && sl[o].completed) begin
        if (sl[o].c.trap || sl[o].c.stopped) begin
          squash_wait = 2;
          squash_from = o;
        end else begin
          sl[o].committed = 1;
          committed_mask[o] <= 1'b1;
        end
      end

      // Interrupt stop requests
      if (squash_wait < 0) begin
        o = oldest_uc();
        if (o >= 0 && sl[o].stop && !sl[o].completed) begin
          ctl.stop_valid <= 1'b1;
          ctl.stop_slot  <= SLOT_W'(o);
        end else begin
          ctl.stop_valid <= 1'b0;
        end
      end

      // Retire in order, a cycle after the commit is visible, as the commit unit does
      if (squash_wait < 0 && win_count() > 0 && sl[head[SLOT_W-1:0]].committed
          && committed_mask[head[SLOT_W-1:0]] && sl[head[SLOT_W-1:0]].completed) begin
        int s;
        s = int'(head[SLOT_W-1:0]);
        retire(sl[s]);
        for (int i = undo_log.size() - 1; i >= 0; i--) begin
          if (undo_log[i].id == sl[s].p.id) undo_log.delete(i);
        end
        sl[s].valid = 0;
        committed_mask[s] <= 1'b0;
        head = head + 1'b1;
      end
      // Writes of the oldest uncommitted instruction are never undone
      begin
        int oo;
        oo = oldest_uc();
        if (oo >= 0) begin
          for (int i = undo_log.size() - 1; i >= 0; i--) begin
            if (undo_log[i].id == sl[oo].p.id) undo_log.delete(i);
          end
        end
      end

      // Dispatch
      if (squash_wait < 0 && win_count() < SLOTS && prog.size() > 0 && chance(80)) begin
        int s;
        pentry_t p;
        p = prog.pop_front();
        s = int'(tail[SLOT_W-1:0]);
        p.u.slot = SLOT_W'(s);
        p.u.tag = TAG_W'(p.id);
        sl[s] = '{
            valid: 1,
            p: p,
            completed: 0,
            c: '0,
            committed: 0,
            presented: 0,
            stop: p.u.vstart == '0 && chance(stop_pct)
        };
        map_store(s, p.u);
        tail = tail + 1'b1;
      end

      // Present the oldest waiting instruction
      if (squash_wait < 0 && pres < 0) pres = first_waiting();
    end
  end

  // The trap handler maps the page or clears the bus error, so the retry makes progress.
  task automatic fix_fault(uop_t u, int e);
    longint pa;
    for (int b = 0; b < (fields_of(u) << eew_of(u)); b++) begin
      longint va;
      longint vpn;
      va  = va_of(u, e * fields_of(u) + (b >> eew_of(u))) + (b % (1 << eew_of(u)));
      vpn = va >>> 12;
      if (ref_xlate(va, u.is_store, pa) != MMU_OK) begin
        if (pt4k.exists(vpn)) begin
          pt4k[vpn].valid = 1;
          pt4k[vpn].access_fault = 0;
          pt4k[vpn].readable = 1;
          pt4k[vpn].writable = 1;
        end else if (!pt2m.exists(vpn >>> 9)) begin
          map_page(vpn, 1'b1, 1'b1);
        end
      end else if (rd_err_beat.exists(pa & ~64'd31)) begin
        rd_err_beat.delete(pa & ~64'd31);
      end
    end
  endtask

  // ================================================================
  // MMU MODEL
  // ================================================================

  typedef struct {
    longint vpn;
    bit     store;
    longint due;
  } mmu_txn_t;

  mmu_txn_t mmu_q        [$];
  int       mmu_reqs = 0;

  always @(posedge clk) begin
    mmu_rsp_valid <= 1'b0;
    if (rst) begin
      mmu_q.delete();
      mmu_req_ready <= 1'b0;
    end else begin
      if (mmu_req_valid && mmu_req_ready) begin
        mmu_q.push_back('{vpn: longint'(mmu_req_vpn), store: mmu_req_store,
                        due: longint'(cycle) + rnd_range(1, mmu_lat_max)});
        mmu_reqs++;
      end
      mmu_req_ready <= chance(ready_pct);
      if (mmu_q.size() > 0 && mmu_q[0].due <= longint'(cycle)) begin
        mmu_txn_t t;
        pte_t pte;
        longint ppn;
        t = mmu_q.pop_front();
        mmu_rsp_valid <= 1'b1;
        mmu_rsp_size  <= PAGE_4K;
        mmu_rsp_ppn   <= '0;
        if (!pt_find(t.vpn, pte, ppn) || !pte.valid) begin
          mmu_rsp_fault <= MMU_PAGE_FAULT;
        end else if (pte.access_fault) begin
          mmu_rsp_fault <= MMU_ACCESS_FAULT;
        end else if (t.store ? !pte.writable : !pte.readable) begin
          mmu_rsp_fault <= MMU_PAGE_FAULT;
        end else begin
          mmu_rsp_fault <= MMU_OK;
          mmu_rsp_ppn   <= PPN_W'(ppn);
          mmu_rsp_size  <= 2'(pte.size);
        end
      end
    end
  end

  // ================================================================
  // AXI SLAVE MODEL
  // ================================================================

  typedef struct {
    longint addr;
    int     len;
    longint due;
  } burst_t;

  burst_t ar_q               [$];
  burst_t aw_q               [$];
  burst_t b_q                [$];
  int     r_beat = 0;
  int     w_beat = 0;
  int     ar_count = 0;
  int     aw_count = 0;
  int     w_count = 0;
  int     b_count = 0;
  int     b_err_count = 0;
  int     w_first_cycle = -1;
  int     w_last_cycle = 0;

  // Bursts written and not yet answered on B, for the overlap check
  burst_t wr_open            [$];

  function automatic bit burst_ok(longint addr, int len, logic [2:0] size, logic [1:0] burst);
    return (addr & 31) == 0 && len <= 3 && size == 3'd5 && burst == 2'b01
        && ((addr >> 12) == ((addr + (len + 1) * 32 - 1) >> 12));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      wr_open.delete();
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      r_beat = 0;
      w_beat = 0;
    end else begin
      // AR
      if (arvalid && arready) begin
        checks++;
        if (!burst_ok(longint'(araddr), int'(arlen), arsize, arburst) || arid != '0) begin
          fail($sformatf("bad read burst addr %h len %0d", araddr, arlen));
        end
        foreach (wr_open[i]) begin
          if (longint'(araddr) < wr_open[i].addr + (wr_open[i].len + 1) * 32
              && wr_open[i].addr < longint'(araddr) + (int'(arlen) + 1) * 32) begin
            fail($sformatf("read %h overlaps a write burst %h awaiting B", araddr, wr_open[i].addr
                 ));
          end
        end
        ar_q.push_back('{addr: longint'(araddr), len: int'(arlen),
                       due: longint'(cycle) + rnd_range(axi_lat_min, axi_lat_max)});
        ar_count++;
      end
      arready <= chance(ready_pct);

      // R
      if (rvalid && rready) begin
        if (rlast) begin
          void'(ar_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (ar_q.size() > 0 && ar_q[0].due <= longint'(cycle) && (!rvalid || rready) && chance(
              r_busy_pct
          )) begin
        longint pa;
        pa = ar_q[0].addr + r_beat * 32;
        rvalid <= 1'b1;
        rid    <= '0;
        rlast  <= (r_beat == ar_q[0].len);
        rresp  <= rd_err_beat.exists(pa) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        for (int b = 0; b < 32; b++) rdata[8*b+:8] <= phys_rd(pa + b);
      end else if (rready) begin
        rvalid <= 1'b0;
      end

      // AW
      if (awvalid && awready) begin
        checks++;
        if (!burst_ok(longint'(awaddr), int'(awlen), awsize, awburst) || awid != '0) begin
          fail($sformatf("bad write burst addr %h len %0d", awaddr, awlen));
        end
        aw_q.push_back('{addr: longint'(awaddr), len: int'(awlen), due: 0});
        wr_open.push_back('{addr: longint'(awaddr), len: int'(awlen), due: 0});
        aw_count++;
      end
      awready <= chance(ready_pct);

      // W
      if (wvalid && wready) begin
        longint pa;
        pa = aw_q[0].addr + w_beat * 32;
        check_release(pa, wstrb);
        for (int b = 0; b < 32; b++) begin
          if (wstrb[b]) phys[pa+b] = wdata[8*b+:8];
        end
        if (wlast != (w_beat == aw_q[0].len)) fail("wlast does not match the burst length");
        w_count++;
        if (w_first_cycle < 0) w_first_cycle = int'(cycle);
        w_last_cycle = int'(cycle);
        if (first_b_cycle < 0) w_beats_before_b++;
        if (wlast) begin
          burst_t bt;
          bt = aw_q.pop_front();
          bt.due = longint'(cycle) + rnd_range(b_lat_min, b_lat_max);
          b_q.push_back(bt);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      wready <= (aw_q.size() > 0 || (awvalid && awready)) && chance(ready_pct);

      // B
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        void'(wr_open.pop_front());
        b_count++;
        if (first_b_cycle < 0) first_b_cycle = int'(cycle);
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= longint'(cycle) && chance(ready_pct)) begin
          bvalid <= 1'b1;
          bid    <= '0;
          bresp  <= wr_err_burst.exists(b_q[0].addr) ? 2'b10 : 2'b00;
          if (wr_err_burst.exists(b_q[0].addr)) b_err_count++;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // ================================================================
  // STORE RELEASE CHECK
  // ================================================================

  // Every strobed byte must belong to an element that commit has released.
  int st_map[SLOTS][longint];  // physical byte to the first element of the store writing it

  task automatic map_store(int s, uop_t u);
    longint pa;
    st_map[s].delete();
    if (!u.is_store) return;
    for (int e = mem_evl(u) - 1; e >= mem_start(u); e--) begin
      for (int k = 0; k < (1 << eew_of(u)); k++) begin
        if (ref_xlate(va_of(u, e) + k, 1'b1, pa) == MMU_OK) st_map[s][pa] = e;
      end
    end
  endtask

  task automatic check_release(longint pa, logic [MEM_DB-1:0] strb);
    for (int b = 0; b < 32; b++) begin
      bit found;
      if (!strb[b]) continue;
      found = gold_mem.exists(pa + b);  // written by a store that has already retired
      for (int s = 0; s < SLOTS && !found; s++) begin
        int released;
        if (!sl[s].valid || !sl[s].p.u.is_store || !st_map[s].exists(pa + b)) continue;
        released = committed_mask[s] ?
            mem_evl(sl[s].p.u) : (rel_valid_q && rel_slot_q == s) ? rel_count_q : 0;
        if (st_map[s][pa+b] < released) found = 1;
      end
      if (!found) begin
        fail($sformatf("W byte %h carries no released element", pa + b));
        return;
      end
    end
    checks++;
  endtask

  // ================================================================
  // TRACE
  // ================================================================

  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  // Translation requests, for the address pipeline rate
  int xl_count = 0;
  int xl_first_cycle = -1;
  int xl_last_cycle = -1;

  always @(posedge clk) begin
    if (!rst && xl.req_valid && xl.req_ready) begin
      xl_count++;
      if (xl_first_cycle < 0) xl_first_cycle = int'(cycle);
      xl_last_cycle = int'(cycle);
    end
  end

  // Requests of a load sent after its first read error is known. Commit
  // sends the trap a few cycles later, and a translation asked for after
  // that would be answered in the trap handler's context. The one read
  // request that the issue stage already holds may still go.
  int err_cycle = -1;
  int err_mid = -1;
  int late_xl = 0;
  int late_rd = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (mctl.rd_err_valid && err_cycle < 0) begin
        err_cycle = int'(cycle);
        err_mid   = int'(mctl.rd_err_mid);
      end
      if (err_cycle >= 0 && int'(cycle) > err_cycle) begin
        if (xl.req_valid && xl.req_ready && int'(xl.req_slot) == err_mid % SLOTS) late_xl++;
        if (mem.rd_valid && mem.rd_ready && int'(mem.rd_mid) == err_mid) late_rd++;
      end
    end
  end

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (xl.req_valid && xl.req_ready)
        $display(
            "%0d XL va %h bytes %0d st %0d slot %0d",
            cycle,
            xl.req_vaddr,
            xl.req_bytes,
            xl.req_store,
            xl.req_slot
        );
      if (xl.rsp_valid && xl.rsp_ready)
        $display("%0d XR pa %h fault %0d", cycle, xl.rsp_paddr, xl.rsp_fault);
      if (mem.sa_valid && mem.sa_ready)
        $display("%0d SA pa %h beats %0d mid %0d", cycle, mem.sa_addr, mem.sa_beats, mem.sa_mid);
      if (mem.sd_valid && mem.sd_ready)
        $display(
            "%0d SD strb %h elast %0d last %0d slot %0d",
            cycle,
            mem.sd_strb,
            mem.sd_elem_last,
            mem.sd_last,
            mem.sd_mid
        );
      if (mem.rd_valid && mem.rd_ready)
        $display("%0d RD pa %h beats %0d mid %0d", cycle, mem.rd_addr, mem.rd_beats, mem.rd_mid);
      if (awvalid && awready) $display("%0d AW %h len %0d", cycle, awaddr, awlen);
      if (wvalid && wready) $display("%0d W strb %h last %0d", cycle, wstrb, wlast);
      if (bvalid && bready) $display("%0d B %0d", cycle, bresp);
      if (wb_ld.valid && wb_ld.grant)
        $display("%0d WB slot %0d grp %0d be %h", cycle, wb_ld.slot, wb_ld.grp, wb_ld.be);
      if (cpl_ld.valid)
        $display(
            "%0d CPL_LD slot %0d trap %0d stop %0d vstart %0d",
            cycle,
            cpl_ld.cpl.slot,
            cpl_ld.cpl.trap,
            cpl_ld.cpl.stopped,
            cpl_ld.cpl.vstart
        );
      if (cpl_st.valid)
        $display(
            "%0d CPL_ST slot %0d trap %0d stop %0d vstart %0d",
            cycle,
            cpl_st.cpl.slot,
            cpl_st.cpl.trap,
            cpl_st.cpl.stopped,
            cpl_st.cpl.vstart
        );
      if (ctl.squash_valid) $display("%0d SQUASH %b", cycle, ctl.squash_mask);
      if (op_st.req_valid && op_st.req_grant)
        $display(
            "%0d OPST slot %0d en %b grp %0d mask %0d",
            cycle,
            op_st.req_slot,
            op_st.req_en,
            op_st.req_grp[2],
            op_st.req_mask_en
        );
      if (mdisp.valid && mdisp.ready)
        $display(
            "%0d ACC mid %0d store %0d mop %0d vd %0d base %h stride %0d eew %0d vl %0d vstart %0d vm %0d",
            cycle,
            mdisp.mid,
            mdisp.uop.is_store,
            mdisp.uop.mop,
            mdisp.uop.vd,
            mdisp.uop.rs1_val,
            $signed(
                mdisp.uop.rs2_val
            ),
            mdisp.uop.eew,
            mdisp.uop.vl,
            mdisp.uop.vstart,
            mdisp.uop.vm
        );
      if (mctl.rel_valid)
        $display("%0d REL slot %0d count %0d", cycle, mctl.rel_slot, mctl.rel_count);
    end
  end

  // ================================================================
  // ERROR LOG SINKS
  // ================================================================

  int lsu_err_count = 0;
  int mem_err_count = 0;
  assign err_lsu.ready = 1'b1;
  assign err_mem.ready = 1'b1;

  always @(posedge clk) begin
    if (!rst && err_lsu.valid) begin
      lsu_err_count++;
      if (err_lsu.rec.kind != ERR_POISON_ST) fail("load-store log record of the wrong kind");
    end
    if (!rst && err_mem.valid) begin
      mem_err_count++;
      if (err_mem.rec.kind != ERR_BUS_WRITE || !err_mem.rec.irq) fail("bad write error record");
    end
  end

  // ================================================================
  // SHOOTDOWN
  // ================================================================

  int sfence_acks = 0;
  int rlast_count = 0;

  int r_beats = 0;
  int r_first_cycle = -1;
  int r_last_cycle = 0;

  always @(posedge clk) begin
    if (!rst && rvalid && rready && rlast) rlast_count++;
    if (!rst && rvalid && rready) begin
      r_beats++;
      if (r_first_cycle < 0) r_first_cycle = int'(cycle);
      r_last_cycle = int'(cycle);
    end
  end

  task automatic shootdown(int kind, longint vpn);
    int ars;
    int aws;
    int start;
    int open_rd;
    int open_wr;
    @(negedge clk);
    ars = ar_count + ((arvalid && arready) ? 1 : 0);
    aws = aw_count + ((awvalid && awready) ? 1 : 0);
    sfence_req = 1'b1;
    sfence_kind = 2'(kind);
    sfence_asid = 16'd0;
    sfence_vpn = VPN_W'(vpn);
    start = int'(cycle);
    open_rd = ars - rlast_count;
    open_wr = aws - b_count;
    do @(negedge clk); while (!sfence_ack);
    $display("shootdown %0d acknowledged after %0d cycles with %0d reads and %0d writes open",
             sfence_acks, int'(cycle) - start, open_rd, open_wr);
    // Every burst sent before the request has finished by the acknowledgement
    checks++;
    if (rlast_count < ars || b_count < aws) begin
      fail($sformatf(
           "shootdown acknowledged with %0d reads and %0d writes outstanding",
           ars - rlast_count,
           aws - b_count
           ));
    end
    @(negedge clk);
    sfence_req = 1'b0;
    sfence_acks++;
  endtask

  // ================================================================
  // TESTS
  // ================================================================

  localparam longint BASE = 64'h0000_0040_0000_0000;

  task automatic fill_vrf();
    for (int i = 0; i < 32 * 64; i++) begin
      vrf[i] = byte'(rnd());
      gold_vrf[i] = vrf[i];
    end
  endtask

  function automatic int rand_eew();
    return rnd_range(0, 3);
  endfunction

  // Index registers v24 to v31 hold 64-bit words below 64 KiB, so an index
  // of any EEW stays within the 16 pages of a random program or just past it.
  task automatic fill_index_regs();
    for (int w = 24 * 8; w < 32 * 8; w++) begin
      longint value;
      value = longint'(rnd_range(0, 65535));
      for (int b = 0; b < 8; b++) begin
        vrf[w*8+b] = byte'(value >> (8 * b));
        gold_vrf[w*8+b] = vrf[w*8+b];
      end
    end
  endtask

  // One random indexed segment access with its index group in v24 to v31
  task automatic random_ixseg();
    int sew;
    int ieew;
    int fields;
    int fregs;
    int vl;
    int vd;
    int vs2;
    int iregs;
    bit store;
    bit vm;
    sew = rand_eew();
    ieew = rand_eew();
    store = chance(45);
    vm = chance(70);
    fields = rnd_range(2, 8);
    fregs = 1;
    if (fields <= 4 && chance(40)) fregs = 2;
    if (fields == 2 && chance(30)) fregs = 4;
    vl = rnd_range(1, (fregs * 64) >> sew);
    if (vl > (512 >> ieew)) vl = 512 >> ieew;
    iregs = 1;
    while (iregs * 64 < (vl << ieew)) iregs = iregs * 2;
    vs2 = 24 + rnd_range(0, 8 / iregs - 1) * iregs;
    vd = (rnd_range(1, 24 - fields * fregs) / fregs) * fregs;
    if (vd == 0) vd = fregs;
    add(mk_ixseg(store, chance(50), ieew, sew, fields - 1, fregs, vm, vd, vs2,
                 BASE + longint'(rnd_range(0, 255)), vl,
                 chance(10) ? rnd_range(0, vl - 1) : 0));
  endtask

  // One random indexed access with its index group in v24 to v31
  task automatic random_indexed();
    int sew;
    int ieew;
    int regs;
    int iregs;
    int vl;
    int vd;
    int vs2;
    bit store;
    bit vm;
    sew   = rand_eew();
    ieew  = rand_eew();
    store = chance(45);
    vm    = chance(70);
    regs  = 1 << rnd_range(0, 3);
    vl    = rnd_range(1, (regs * 64) >> sew);
    if (vl > (512 >> ieew)) vl = 512 >> ieew;
    iregs = 1;
    while (iregs * 64 < (vl << ieew)) iregs = iregs * 2;
    vs2 = 24 + rnd_range(0, 8 / iregs - 1) * iregs;
    vd  = rnd_range(vm ? 0 : 1, (store ? 32 : 24) - regs) & ~(regs - 1);
    if (vd == 0 && !vm) vd = regs;
    add(mk_ix(
        store,
        chance(
            50
        ),
        ieew,
        sew,
        vm,
        vd,
        vs2,
        BASE + longint'(rnd_range(
            0, 255
        )),
        vl,
        chance(
            10
        ) ? rnd_range(
            0, vl - 1) : 0
        ));
  endtask

  // One random instruction on the mapped region
  task automatic random_insn(int region_pages);
    int eew;
    int kind;
    int vl;
    int vd;
    int emul_regs;
    bit store;
    bit vm;
    longint base;
    longint stride;
    int nf;
    mop_e mop;
    logic [4:0] umop;
    if (ix_pct != 0 && chance(ix_pct)) begin
      if (ixseg_pct != 0 && chance(ixseg_pct)) random_ixseg();
      else random_indexed();
      return;
    end
    eew = rand_eew();
    store = chance(45);
    kind = rnd_range(0, 9);
    vm = 1;
    nf = 0;
    mop = MOP_UNIT;
    umop = LUMOP_UNIT;
    stride = 0;
    emul_regs = 1 << rnd_range(0, 3);
    vl = rnd_range(1, (emul_regs * 64) >> eew);
    if (kind <= 3) begin
      mop = MOP_UNIT;
    end else if (kind <= 7) begin
      mop = MOP_STRIDE;
      case (rnd_range(
          0, 5
      ))
        0: stride = 0;
        1: stride = -longint'(rnd_range(1, 200));
        2: stride = longint'(1 << eew);
        default: stride = longint'(rnd_range(1, 300));
      endcase
    end else if (kind == 8) begin
      umop = LUMOP_WHOLE;
      nf = (1 << rnd_range(0, 3)) - 1;
      emul_regs = nf + 1;
    end else begin
      umop = LUMOP_MASK;
      eew = 0;
      emul_regs = 1;
      vl = rnd_range(1, 512);
    end
    if (ff_pct != 0 && !store && mop == MOP_UNIT && umop == LUMOP_UNIT && chance(ff_pct))
      umop = LUMOP_FF;
    if (mop != MOP_UNIT || umop == LUMOP_UNIT || umop == LUMOP_FF) vm = chance(70);
    vd = rnd_range(vm ? 0 : 1, (ix_pct != 0 && !store ? 24 : 32) - emul_regs) & ~(emul_regs - 1);
    if (vd == 0 && !vm) vd = emul_regs;
    base = BASE + longint'(rnd_range(0, region_pages * 4096 - 1));
    if (mop == MOP_STRIDE && stride < 0) base = base + (-stride) * vl;
    if (mop == MOP_STRIDE) begin
      longint lo;
      longint hi;
      lo = base < base + stride * (vl - 1) ? base : base + stride * (vl - 1);
      hi = base < base + stride * (vl - 1) ? base + stride * (vl - 1) : base;
      if (hi + 8 >= BASE + region_pages * 4096)
        base = base - (hi + 8 - BASE - region_pages * 4096) - 64;
      if (lo < BASE) base = base + (BASE - lo) + 64;
    end else if (base + (emul_regs * 64) >= BASE + region_pages * 4096) begin
      base = BASE + region_pages * 4096 - emul_regs * 64 - rnd_range(0, 63);
    end
    add(mk(store, mop, umop, eew, nf, vm, vd, base, stride, vl, 0));
  endtask

  // One random segment access on the mapped region
  task automatic random_seg_insn(int region_pages);
    int eew;
    int fields;
    int fregs;
    int vl;
    int vd;
    int span;
    bit store;
    bit vm;
    longint base;
    longint stride;
    mop_e mop;
    eew = rand_eew();
    store = chance(45);
    fields = rnd_range(2, 8);
    fregs = 1;
    if (fields <= 4 && chance(40)) fregs = 2;
    if (fields == 2 && chance(30)) fregs = 4;
    span = fields * fregs;
    vl   = rnd_range(1, (fregs * 64) >> eew);
    vm   = chance(70);
    vd   = (rnd_range(1, 32 - span) / fregs) * fregs;
    if (vd == 0) vd = fregs;
    mop = chance(50) ? MOP_UNIT : MOP_STRIDE;
    stride = 0;
    if (mop == MOP_STRIDE) begin
      case (rnd_range(
          0, 3
      ))
        0: stride = longint'(fields << eew);
        1: stride = -longint'(rnd_range(fields << eew, 200));
        default: stride = longint'(rnd_range(1, 300));
      endcase
    end
    base = BASE + longint'(rnd_range(0, region_pages * 4096 - 1));
    if (mop == MOP_STRIDE) begin
      longint lo;
      longint hi;
      lo = base < base + stride * (vl - 1) ? base : base + stride * (vl - 1);
      hi = (base < base + stride * (vl - 1) ? base + stride * (vl - 1) : base) + (fields << eew);
      if (hi + 8 >= BASE + region_pages * 4096)
        base = base - (hi + 8 - BASE - region_pages * 4096) - 64;
      if (lo < BASE) base = base + (BASE - lo) + 64;
    end else if (base + (vl * fields << eew) >= BASE + region_pages * 4096) begin
      base = BASE + region_pages * 4096 - (vl * fields << eew) - rnd_range(0, 63);
    end
    add(mk_seg(store, mop, eew, fields - 1, fregs, vm, vd, base, stride, vl, 0));
  endtask

  // Adds a load with a read error on the beat of field element e, or of
  // the first active one from e on
  task automatic add_read_error(uop_t u, int e);
    longint pa;
    while (e < mem_evl(u) - 1 && !active_of(u, e)) e++;
    void'(ref_xlate(va_of(u, e), 0, pa));
    rd_err_beat[pa&~64'd31] = 1;
    add(u);
  endtask

  task automatic setup_region(int pages);
    map_range(BASE, pages);
  endtask

  task automatic run_until_idle(int limit);
    int start;
    start = int'(cycle);
    while ((prog.size() > 0 || win_count() > 0 || !mctl.wr_idle || !mctl.rd_idle)
           && int'(cycle) - start < limit) begin
      @(posedge clk);
    end
    if (prog.size() > 0 || win_count() > 0)
      fail($sformatf("timeout with %0d queued, %0d in flight", prog.size(), win_count()));
    repeat (20) @(posedge clk);
    if (!mctl.wr_idle || !mctl.rd_idle) fail("memory side not idle at the end");
  endtask

  // Random program with holes in the page table and bus errors
  task automatic random_program(int holes);
    int n;
    setup_region(16);
    stop_pct = 5;
    make_holes(holes);
    n = 150;
    void'($value$plusargs("n=%d", n));
    for (int i = 0; i < n; i++) random_insn(16);
    run_until_idle(400000);
  endtask

  // A fault-only-first load that runs from one page into the next
  task automatic ff_across_page(int region_pages);
    int eew;
    int vl;
    int regs;
    int vd;
    bit vm;
    longint page;
    longint start;
    eew = rand_eew();
    regs = 1 << rnd_range(0, 3);
    vl = rnd_range(2, (regs * 64) >> eew);
    vm = chance(60);
    vd = rnd_range(1, 32 / regs - 1) * regs;
    page = BASE + longint'(rnd_range(1, region_pages - 1)) * 4096;
    start = page - longint'(rnd_range(1, (vl << eew) - 1));
    add(mk(0, MOP_UNIT, LUMOP_FF, eew, 0, vm, vd, start, 0, vl, 0));
  endtask

  task automatic make_holes(int holes);
    for (int i = 0; i < holes; i++) begin
      longint vpn;
      vpn = (BASE >>> 12) + rnd_range(0, 15);
      if (chance(50)) pt4k[vpn].valid = 0;
      else if (chance(50)) pt4k[vpn].access_fault = 1;
      else pt4k[vpn].writable = 0;
    end
    for (int i = 0; i < 4; i++) begin
      longint pa;
      if (ref_xlate(BASE + rnd_range(0, 16 * 4096 - 1), 0, pa) == MMU_OK)
        rd_err_beat[pa&~64'd31] = 1;
    end
  endtask

  task automatic final_checks();
    int bad;
    bad = 0;
    foreach (gold_mem[pa]) begin
      if (phys_rd(pa) != gold_mem[pa]) begin
        bad++;
        if (bad <= 5) fail($sformatf("memory %h = %h, expected %h", pa, phys_rd(pa), gold_mem[pa]));
      end
    end
    foreach (phys[pa]) begin
      if (!gold_mem.exists(pa) && phys[pa] != init_byte(pa)) begin
        bad++;
        if (bad <= 5) fail($sformatf("memory %h written with %h, nothing expected", pa, phys[pa]));
      end
    end
    for (int i = 0; i < 32 * 64; i++) begin
      if (vrf[i] != gold_vrf[i]) begin
        bad++;
        if (bad <= 10)
          fail($sformatf("v%0d byte %0d = %h, expected %h", i / 64, i % 64, vrf[i], gold_vrf[i]));
      end
    end
    checks++;
    if (st_expect_err > 0 && lsu_err_count == 0) fail("poisoned store data was not logged");
  endtask

  initial begin
    int seed;
    int n;
    sfence_req  = 1'b0;
    sfence_kind = '0;
    sfence_asid = '0;
    sfence_vpn  = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101) ^ 32'h1;
    fill_vrf();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    case (test_name)
      // 128 single-beat bursts from one strided store
      "stride_store_128": begin
        setup_region(4);
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 8, BASE + 16, 64, 128, 0));
        run_until_idle(20000);
        checks++;
        if (aw_count != 128) fail($sformatf("%0d write bursts, expected 128", aw_count));
      end

      // Page fault at element 64 of an LMUL 8 unit-stride store
      "fault_elem64": begin
        reissue = 0;
        map_page(BASE >>> 12, 1, 1);
        pt4k[(BASE>>>12)+1] = '{
            valid: 0,
            readable: 1,
            writable: 1,
            access_fault: 0,
            ppn: 64'h7777,
            size: PAGE_4K
        };
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 8, BASE + 4096 - 256, 0, 128, 0));
        run_until_idle(20000);
        checks++;
        if (traps_seen != 1) fail("no trap taken");
      end

      // A slot freed by a clean store is reused by a store that faults at element 0
      "slot_reuse": begin
        reissue = 0;
        setup_region(2);
        pt4k[(BASE>>>12)+2] = '{
            valid: 0,
            readable: 1,
            writable: 1,
            access_fault: 0,
            ppn: 64'h9999,
            size: PAGE_4K
        };
        for (int i = 0; i < SLOTS; i++)
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 8, BASE + 256 * i, 0, 8, 0));
        run_until_idle(20000);
        mmu_lat_max = 40;
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 16, BASE + 2 * 4096 + 64, 0, 8, 0));
        run_until_idle(20000);
        checks++;
        if (traps_seen != 1) fail($sformatf("%0d traps, expected 1", traps_seen));
      end

      // Store data is freed at W, so a long B latency does not hold W back
      "free_at_w": begin
        setup_region(4);
        b_lat_min = 400;
        b_lat_max = 400;
        ready_pct = 100;
        for (int i = 0; i < 3; i++)
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 8 * i, BASE + 512 * i, 0, 64, 0));
        run_until_idle(20000);
        checks++;
        if (w_beats_before_b != 48)
          fail($sformatf("%0d of 48 W beats before the first B", w_beats_before_b));
      end

      // A load that overlaps a store burst waits for its B
      "load_after_store": begin
        setup_region(2);
        b_lat_min = 150;
        b_lat_max = 150;
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 8, BASE + 8, 0, 32, 0));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 1, 16, BASE + 100, 0, 64, 0));
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 24, BASE + 8, 8, 32, 0));
        run_until_idle(20000);
      end

      // Zero and negative strides, misaligned bases
      "strides": begin
        setup_region(8);
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 8, BASE + 1000, 0, 40, 0));
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 16, BASE + 1000, 0, 40, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 4, BASE + 8000, -24, 64, 0));
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 1, 0, 1, 20, BASE + 9001, -7, 100, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 24, BASE + 12003, 0, 64, 0));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 1, 0, 1, 0, BASE + 12001, 0, 256, 0));
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 8, BASE + 20005, 4093, 7, 0));
        run_until_idle(40000);
      end

      // Stores whose elements share bytes write every element in its own burst
      "overlap_store": begin
        setup_region(4);
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 0, 0, 1, 8, BASE + 16, 0, 32, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 12, BASE + 512, 1, 8, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 16, BASE + 1024 + 80, -3, 4, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 1, 0, 1, 20, BASE + 2048 + 16, -2, 8, 0));
        run_until_idle(20000);
        checks++;
        if (aw_count != 32 + 8 + 4 + 1)
          fail($sformatf("%0d write bursts, expected %0d", aw_count, 32 + 8 + 4 + 1));
      end

      // Elements that straddle pages, with the second page faulting
      "straddle": begin
        setup_region(2);
        pt4k[(BASE>>>12)+2] = '{
            valid: 0,
            readable: 1,
            writable: 1,
            access_fault: 0,
            ppn: 64'h8888,
            size: PAGE_4K
        };
        map_page((BASE >>> 12) + 3, 1, 1);
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 8, BASE + 4096 - 4 - 64, 0, 32, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 16, BASE + 4096 - 2 - 8 * 100, 100, 20, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 24, BASE + 2 * 4096 - 3 - 8 * 8, 0, 16, 0));
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 1, 0, 1, 4, BASE + 4 * 4096 - 1 - 2 * 300, 300, 5, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen < 2) fail($sformatf("%0d traps, expected at least 2", traps_seen));
      end

      // Shootdown while a translation miss is outstanding
      "shootdown": begin
        setup_region(8);
        mmu_lat_max = 80;
        for (int i = 0; i < 6; i++)
        add(mk(i % 2, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 8 * (i % 4), BASE + 4096 * i + 40, 0, 64, 0));
        repeat (30) @(posedge clk);
        shootdown(SFENCE_ALL, 0);
        repeat (40) @(posedge clk);
        shootdown(SFENCE_PAGE, (BASE >>> 12) + 2);
        run_until_idle(40000);
        // Remap a page with everything idle, then the next load must see the new frame
        shootdown(SFENCE_ASID, 0);
        map_page((BASE >>> 12) + 1, 1, 1);
        shootdown(SFENCE_PAGE, (BASE >>> 12) + 1);
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 16, BASE + 4096 + 8, 0, 64, 0));
        run_until_idle(40000);
        checks++;
        if (sfence_acks != 4) fail("missing shootdown acknowledgement");
      end

      // A read error in the middle of every load form, each found in the
      // queued status with its element and address
      "read_error_forms": begin
        setup_region(16);
        fill_index_regs();
        add_read_error(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 8, BASE + 8, 0, 64, 0), 20);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 10, BASE + 4096 + 4, 40, 32, 0), 9);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 1, 0, 1, 12, BASE + 4096 + 2050, 6, 40, 0),
                       25);
        add_read_error(mk_ix(0, 1, 0, 2, 1, 14, 24, BASE + 2 * 4096, 16, 0), 11);
        add_read_error(mk_ix(0, 0, 0, 1, 1, 16, 24, BASE + 3 * 4096 + 1, 20, 0), 13);
        add_read_error(mk_seg(0, MOP_UNIT, 2, 2, 1, 1, 18, BASE + 4 * 4096 + 12, 0, 16, 0), 23);
        add_read_error(mk_seg(0, MOP_STRIDE, 1, 1, 1, 1, 22, BASE + 5 * 4096 + 6, 40, 30, 0), 23);
        add_read_error(mk_ixseg(0, 1, 0, 2, 1, 1, 1, 4, 24, BASE + 6 * 4096, 12, 0), 11);
        add_read_error(mk(0, MOP_UNIT, LUMOP_WHOLE, 3, 1, 1, 6, BASE + 7 * 4096 + 64, 0, 0, 0), 10);
        add_read_error(mk(0, MOP_UNIT, LUMOP_MASK, 0, 0, 1, 2, BASE + 7 * 4096 + 1000, 0, 400, 0),
                       40);
        add_read_error(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 8, BASE + 8 * 4096 + 3, 0, 200, 0), 100);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 0, 12, BASE + 9 * 4096 + 4, 24, 40, 0),
                       15);
        add_read_error(mk_seg(0, MOP_UNIT, 1, 1, 1, 0, 20, BASE + 10 * 4096 + 2000, 0, 20, 0), 13);
        add_read_error(mk(0, MOP_UNIT, LUMOP_FF, 2, 0, 1, 14, BASE + 11 * 4096 + 16, 0, 32, 0), 0);
        add_read_error(mk(0, MOP_UNIT, LUMOP_FF, 2, 0, 1, 16, BASE + 11 * 4096 + 512, 0, 32, 0), 12);
        add_read_error(mk(0, MOP_UNIT, LUMOP_FF, 0, 0, 0, 18, BASE + 12 * 4096 + 100, 0, 100, 0),
                       30);
        run_until_idle(80000);
        checks++;
        if (status_err_ids.size() != 16)
          fail($sformatf("%0d loads with a read error checked in the queued status, expected 16",
                         status_err_ids.size()));
      end

      // Read errors of strided loads with negative, zero and small strides,
      // and of an element that straddles a page with the error in its second half
      "read_error_strides": begin
        longint pa;
        setup_region(16);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 8, BASE + 13 * 4096 + 2000, -40, 20, 0), 7);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 12, BASE + 14 * 4096 + 8, 0, 16, 0), 0);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 16, BASE + 13 * 4096 + 3000, -4, 24, 0), 9);
        add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 0, 20, BASE + 12 * 4096 + 3000, -4, 24, 0), 9);
        void'(ref_xlate(BASE + 15 * 4096, 0, pa));
        rd_err_beat[pa] = 1;
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 3, 0, 1, 24, BASE + 15 * 4096 - 4 - 3 * 72, 72, 8, 0));
        run_until_idle(80000);
        checks++;
        if (status_err_ids.size() != 5)
          fail($sformatf("%0d loads with a read error checked in the queued status, expected 5",
                         status_err_ids.size()));
      end

      // A load with a read error on an early beat sends no further
      // translation or read request once the error is known
      "read_error_drop": begin
        reissue = 0;
        setup_region(16);
        mmu_lat_max = 60;
        for (int i = 0; i < 2; i++) begin
          err_cycle = -1;
          late_xl   = 0;
          late_rd   = 0;
          if (i == 0) begin
            add_read_error(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 1, 8, BASE + 4096 - 128, 0, 512, 0), 0);
          end else begin
            add_read_error(mk(0, MOP_STRIDE, LUMOP_UNIT, 2, 0, 1, 16, BASE + 2 * 4096 + 8, 4100, 12,
                              0), 1);
          end
          run_until_idle(40000);
          checks++;
          if (err_cycle < 0 || late_xl != 0 || late_rd > 1)
            fail($sformatf(
                 "load %0d: after the read error %0d translation and %0d read requests were sent",
                 i,
                 late_xl,
                 late_rd
                 ));
        end
        checks++;
        if (status_err_ids.size() != 2)
          fail($sformatf("%0d loads with a read error checked in the queued status, expected 2",
                         status_err_ids.size()));
      end

      // Read bus errors, write bus errors and poisoned store data
      "bus_errors": begin
        longint pa;
        setup_region(4);
        void'(ref_xlate(BASE + 4096 + 96, 0, pa));
        rd_err_beat[pa] = 1;
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 8, BASE + 4096 + 2, 0, 64, 0));
        void'(ref_xlate(BASE + 2 * 4096, 1, pa));
        wr_err_burst[pa] = 1;
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 3, 0, 1, 16, BASE + 2 * 4096, 0, 16, 0));
        poison_word[24*8+3] = 1;
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 24, BASE + 3 * 4096, 0, 32, 0));
        run_until_idle(40000);
        checks++;
        if (mem_err_count != 1)
          fail($sformatf("%0d write error records, expected 1", mem_err_count));
        if (traps_seen != 1) fail($sformatf("%0d traps, expected 1", traps_seen));
      end

      // Interrupt stops, then restart from vstart
      "stops": begin
        setup_region(16);
        stop_pct = 60;
        for (int i = 0; i < 60; i++) random_insn(16);
        run_until_idle(200000);
        checks++;
        if (stops_seen == 0) fail("no instruction was stopped");
      end

      // Reset in the middle of traffic, then a new program from the first cycle after it
      "reset_mid": begin
        setup_region(16);
        stop_pct = 5;
        for (int i = 0; i < 80; i++) random_insn(16);
        repeat (2500) @(posedge clk);
        @(negedge clk);
        rst = 1'b1;
        prog.delete();
        undo_log.delete();
        repeat (3) @(negedge clk);
        foreach (phys[pa]) gold_mem[pa] = phys[pa];
        for (int i = 0; i < 32 * 64; i++) gold_vrf[i] = vrf[i];
        poison_word = '{default: 0};
        for (int i = 0; i < 60; i++) random_insn(16);
        n   = retired;
        rst = 1'b0;
        run_until_idle(400000);
        checks++;
        if (retired - n < 60) fail($sformatf("%0d retired after the reset", retired - n));
      end

      // Back-to-back LMUL 8 loads at a fixed 60-cycle latency: read channel occupancy
      "stream": begin
        setup_region(16);
        axi_lat_min = 60;
        axi_lat_max = 60;
        ready_pct   = 100;
        grant_pct   = 100;
        mmu_lat_max = 1;
        r_busy_pct  = 100;
        for (int i = 0; i < 32; i++)
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 8 * (i % 4), BASE + 512 * i, 0, 128, 0));
        run_until_idle(40000);
        checks++;
        if (r_beats != 512) fail($sformatf("%0d read beats, expected 512", r_beats));
        $display("read channel busy in %0d of %0d cycles from first to last beat", r_beats,
                 r_last_cycle - r_first_cycle + 1);
      end

      // Back-to-back LMUL 8 stores: write channel occupancy
      "stream_st": begin
        setup_region(16);
        b_lat_min   = 60;
        b_lat_max   = 60;
        ready_pct   = 100;
        grant_pct   = 100;
        mmu_lat_max = 1;
        for (int i = 0; i < 32; i++) begin
          add(mk(1, MOP_UNIT, LUMOP_UNIT, 2, 0, 1, 8 * (i % 4), BASE + 512 * i, 0, 128, 0));
        end
        run_until_idle(40000);
        checks++;
        if (w_count != 512) fail($sformatf("%0d write beats, expected 512", w_count));
        $display("write channel busy in %0d of %0d cycles from first to last beat", w_count,
                 w_last_cycle - w_first_cycle + 1);
      end

      // Back-to-back vluxseg4ei32 loads of 16 segments, one beat per segment,
      // with no backpressure: address pipeline cycles per segment
      "idxseg_rate": begin
        setup_region(16);
        ready_pct   = 100;
        grant_pct   = 100;
        mmu_lat_max = 1;
        r_busy_pct  = 100;
        for (int e = 0; e < 16; e++) begin
          for (int b = 0; b < 4; b++) begin
            vrf[24*64+4*e+b] = byte'((e * 32) >> (8 * b));
            gold_vrf[24*64+4*e+b] = vrf[24*64+4*e+b];
          end
        end
        for (int i = 0; i < 16; i++) begin
          add(mk_ixseg(0, i % 2, 2, 2, 3, 1, 1, 4 * (i % 4), 24, BASE + 512 * i, 16, 0));
        end
        run_until_idle(40000);
        checks++;
        if (xl_count != 256) fail($sformatf("%0d translation requests, expected 256", xl_count));
        $display("256 segments in %0d cycles from the first to the last translation request",
                 xl_last_cycle - xl_first_cycle + 1);
      end

      // A poisoned mask word drops the store elements it covers and is logged
      "mask_poison": begin
        setup_region(4);
        poison_word[1] = 1;
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 0, 0, 0, 8, BASE + 100, 3, 200, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 1, 0, 0, 16, BASE + 2000, 0, 150, 0));
        run_until_idle(40000);
        checks++;
        if (lsu_err_count == 0) fail("poisoned mask was not logged");
      end

      // A poisoned mask word makes a masked load trap with cause 19 at the
      // first element it governs from vstart on, while a masked store still
      // drops those elements
      "mask_poison_load": begin
        setup_region(4);
        reissue = 0;
        poison_word[1] = 1;
        add(mk(0, MOP_STRIDE, LUMOP_UNIT, 0, 0, 0, 8, BASE + 100, 3, 200, 0));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 1, 0, 0, 16, BASE + 2000, 0, 150, 100));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 0, 24, BASE + 4000, 0, 120, 0));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 8, BASE + 3000, 0, 200, 130));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 0, 16, BASE + 5000, 0, 60, 0));
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 24, BASE + 4 * 4096 - 40, 0, 100, 0));
        add(mk(1, MOP_STRIDE, LUMOP_UNIT, 0, 0, 0, 8, BASE + 6000, 3, 200, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen < 4) fail($sformatf("%0d traps, expected at least 4", traps_seen));
        if (lsu_err_count == 0) fail("poisoned store mask was not logged");
      end

      // Sparse masks go in full bursts of active beats only. The upper half of
      // each access lies on an unmapped page with every element inactive, so
      // it must not fault. A poisoned mask word then traps a masked load at
      // its first element and makes a masked store drop and log its elements.
      "masked_burst": begin
        int ar_before;
        int aw_before;
        reissue = 0;
        setup_region(4);
        pt4k[(BASE>>>12)+2].valid = 0;
        for (int i = 0; i < 64; i++) begin
          vrf[i] = 8'h00;
        end
        vrf[0]  = 8'h08;  // element 3
        vrf[5]  = 8'h01;  // element 40
        vrf[8]  = 8'h40;  // element 70
        vrf[16] = 8'h04;  // element 130
        vrf[25] = 8'h01;  // element 200
        vrf[31] = 8'h04;  // element 250
        for (int i = 0; i < 64; i++) gold_vrf[i] = vrf[i];
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 8, BASE + 2 * 4096 - 256, 0, 512, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 16, BASE + 2 * 4096 - 256, 0, 512, 0));
        run_until_idle(40000);
        checks++;
        if (ar_count != 3 || aw_count != 3)
          fail($sformatf("%0d read and %0d write bursts, expected 3 and 3", ar_count, aw_count));
        if (traps_seen != 0) fail("an inactive element faulted");
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 2, 0, 0, 24, BASE + 4096 + 3, 0, 64, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 1, 0, 0, 8, BASE + 3 * 4096 + 1001, 0, 100, 1));
        add(mk(0, MOP_UNIT, LUMOP_FF, 3, 0, 0, 16, BASE + 2 * 4096 - 40, 0, 64, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 0 || trims_seen != 1)
          fail("the masked fault-only-first load did not trim at element 40");
        ar_before = ar_count;
        aw_before = aw_count;
        poison_word[1] = 1;
        add(mk(0, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 24, BASE + 100, 0, 300, 0));
        add(mk(1, MOP_UNIT, LUMOP_UNIT, 0, 0, 0, 24, BASE + 3 * 4096 + 7, 0, 300, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 1)
          fail($sformatf("%0d traps, expected one on the poisoned mask", traps_seen));
        if (lsu_err_count == 0) fail("poisoned store mask was not logged");
        if (ar_count - ar_before != 2 || aw_count - aw_before != 4)
          fail($sformatf(
               "%0d read and %0d write bursts around the poisoned word, expected 2 and 4",
               ar_count - ar_before,
               aw_count - aw_before
               ));
      end

      // Random program on one 2 MiB page
      "big_page": begin
        pt2m[BASE>>>21] = '{
            valid: 1,
            readable: 1,
            writable: 1,
            access_fault: 0,
            ppn: 64'h20_0000 >> 3,
            size: PAGE_2M
        };
        for (int i = 0; i < 60; i++) random_insn(16);
        run_until_idle(200000);
      end

      // Fault-only-first loads: element 0 traps, a later fault or read error trims vl
      "fof": begin
        longint hole;
        longint pa;
        reissue = 0;
        setup_region(4);
        hole = BASE + 2 * 4096;
        pt4k[hole>>>12].valid = 0;
        add(mk(0, MOP_UNIT, LUMOP_FF, 2, 0, 1, 8, hole - 64, 0, 32, 0));
        add(mk(0, MOP_UNIT, LUMOP_FF, 2, 0, 1, 10, hole, 0, 16, 0));
        add(mk(0, MOP_UNIT, LUMOP_FF, 1, 0, 1, 12, hole - 16, 0, 40, 8));
        vrf[0] = 8'h20;
        gold_vrf[0] = 8'h20;
        add(mk(0, MOP_UNIT, LUMOP_FF, 0, 0, 0, 14, hole - 4, 0, 64, 0));
        void'(ref_xlate(BASE + 4096 + 64, 0, pa));
        rd_err_beat[pa] = 1;
        add(mk(0, MOP_UNIT, LUMOP_FF, 0, 0, 1, 16, BASE + 4096 + 5, 0, 200, 0));
        add(mk(0, MOP_UNIT, LUMOP_FF, 2, 0, 1, 20, hole - 62, 0, 32, 0));
        void'(ref_xlate(BASE + 3 * 4096 + 32, 0, pa));
        rd_err_beat[pa] = 1;
        add(mk(0, MOP_UNIT, LUMOP_FF, 3, 0, 1, 24, BASE + 3 * 4096 + 32, 0, 4, 0));
        run_until_idle(40000);
        checks++;
        if (trims_seen != 5) fail($sformatf("%0d trims, expected 5", trims_seen));
        if (traps_seen != 2) fail($sformatf("%0d traps, expected 2", traps_seen));
      end

      // Random programs with fault-only-first loads across page boundaries. Holes
      // stay unmapped, because trapped instructions are not restarted.
      "fof_random": begin
        reissue = 0;
        setup_region(16);
        stop_pct = 5;
        ff_pct   = 30;
        make_holes(8);
        for (int i = 0; i < 150; i++) begin
          if (chance(40)) ff_across_page(16);
          else random_insn(16);
        end
        run_until_idle(400000);
        checks++;
        if (trims_seen == 0) fail("no load was trimmed");
      end

      // Segment accesses of 2, 3 and 8 fields, unit-stride and strided
      "seg_nf": begin
        setup_region(8);
        add(mk_seg(0, MOP_UNIT, 2, 1, 1, 1, 8, BASE + 12, 0, 16, 0));
        add(mk_seg(1, MOP_UNIT, 2, 1, 1, 1, 8, BASE + 4096 + 20, 0, 16, 0));
        add(mk_seg(0, MOP_STRIDE, 1, 2, 2, 1, 10, BASE + 2 * 4096 + 6, 40, 50, 0));
        add(mk_seg(1, MOP_STRIDE, 1, 2, 2, 1, 16, BASE + 3 * 4096 + 100, -24, 60, 0));
        add(mk_seg(0, MOP_UNIT, 0, 7, 1, 1, 20, BASE + 4 * 4096 - 300, 0, 64, 0));
        add(mk_seg(1, MOP_UNIT, 0, 7, 1, 1, 20, BASE + 5 * 4096 + 3, 0, 64, 0));
        add(mk_seg(0, MOP_STRIDE, 3, 7, 1, 0, 24, BASE + 6 * 4096 + 8, 72, 8, 0));
        add(mk_seg(1, MOP_UNIT, 3, 1, 4, 1, 24, BASE + 7 * 4096 + 64, 0, 32, 0));
        run_until_idle(40000);
      end

      // A fault on field 3 of segment 5, load and store, restarted from vstart 5
      "seg_fault_field3": begin
        longint hole;
        setup_region(4);
        hole = BASE + 2 * 4096;
        pt4k[hole>>>12].valid = 0;
        add(mk_seg(0, MOP_UNIT, 2, 4, 1, 1, 8, hole - 20 * 5 - 12, 0, 12, 0));
        run_until_idle(40000);
        pt4k[hole>>>12].valid = 0;
        add(mk_seg(1, MOP_STRIDE, 2, 4, 1, 1, 8, hole - 64 * 5 - 12, 64, 12, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 2) fail($sformatf("%0d traps, expected 2", traps_seen));
      end

      // Restart from a vstart in the middle of the vector
      "seg_restart": begin
        setup_region(8);
        add(mk_seg(0, MOP_UNIT, 1, 2, 1, 1, 8, BASE + 100, 0, 40, 13));
        add(mk_seg(1, MOP_UNIT, 1, 2, 1, 1, 8, BASE + 4096 + 7, 0, 40, 29));
        add(mk_seg(0, MOP_STRIDE, 2, 5, 1, 0, 12, BASE + 2 * 4096 + 4, 52, 16, 9));
        add(mk_seg(1, MOP_STRIDE, 0, 1, 4, 1, 20, BASE + 4 * 4096 + 1, 3, 200, 77));
        run_until_idle(40000);
      end

      // Fault-only-first segment loads: a fault in segment 0 traps, a later one trims
      "seg_fof": begin
        longint hole;
        uop_t   u;
        reissue = 0;
        setup_region(4);
        hole = BASE + 2 * 4096;
        pt4k[hole>>>12].valid = 0;
        u = mk_seg(0, MOP_UNIT, 2, 3, 1, 1, 8, hole - 8, 0, 8, 0);
        u.umop = LUMOP_FF;
        add(u);
        u = mk_seg(0, MOP_UNIT, 2, 3, 1, 1, 12, hole - 16 * 3 - 4, 0, 8, 0);
        u.umop = LUMOP_FF;
        add(u);
        u = mk_seg(0, MOP_UNIT, 0, 2, 1, 0, 16, hole - 3 * 20 - 1, 0, 40, 0);
        u.umop = LUMOP_FF;
        add(u);
        run_until_idle(40000);
        checks++;
        if (trims_seen != 2) fail($sformatf("%0d trims, expected 2", trims_seen));
        if (traps_seen != 1) fail($sformatf("%0d traps, expected 1", traps_seen));
      end

      // Random segment accesses with other accesses, holes, bus errors and stops
      "seg_random": begin
        setup_region(16);
        stop_pct = 10;
        make_holes(6);
        for (int i = 0; i < 120; i++) begin
          if (chance(60)) random_seg_insn(16);
          else random_insn(16);
        end
        run_until_idle(400000);
      end

      // Every index EEW with every data SEW, masked and unmasked, ordered and not
      "indexed": begin
        setup_region(17);
        fill_index_regs();
        for (int ieew = 0; ieew < 4; ieew++) begin
          for (int sew = 0; sew < 4; sew++) begin
            for (int store = 0; store < 2; store++) begin
              int vl;
              int vd;
              vl = rnd_range(1, 64 >> (ieew > sew ? ieew : sew)) * (store + 1);
              vd = 8 * rnd_range(1, 2);
              add(mk_ix(
                  store,
                  (ieew + sew) % 2,
                  ieew,
                  sew,
                  chance(
                      50
                  ),
                  vd,
                  24,
                  BASE + 64 * ieew,
                  vl,
                  chance(
                      25
                  ) ? rnd_range(
                      0, vl - 1) : 0
                  ));
            end
          end
        end
        run_until_idle(80000);
      end

      // Ordered stores with repeated indices on elements that straddle a page,
      // the second time into an unmapped page that the trap handler maps
      "indexed_repeat": begin
        longint offsets[8] = '{
            64'hff8,
            64'hffc,
            64'hff8,
            64'hffc,
            64'h1000,
            64'hffc,
            64'hff8,
            64'hffe
        };
        setup_region(2);
        pt4k[(BASE>>>12)+2] = '{
            valid: 0,
            readable: 1,
            writable: 1,
            access_fault: 0,
            ppn: 64'h6666,
            size: PAGE_4K
        };
        for (int e = 0; e < 8; e++) begin
          for (int b = 0; b < 8; b++) begin
            vrf[24*64+8*e+b] = byte'(offsets[e] >> (8 * b));
            gold_vrf[24*64+8*e+b] = vrf[24*64+8*e+b];
          end
        end
        add(mk_ix(1, 1, 3, 3, 1, 8, 24, BASE, 8, 0));
        add(mk_ix(0, 0, 3, 3, 1, 16, 24, BASE, 8, 0));
        add(mk_ix(1, 1, 3, 3, 1, 9, 24, BASE + 4096, 8, 0));
        add(mk_ix(1, 1, 3, 2, 1, 10, 24, BASE + 4096 + 2, 8, 0));
        add(mk_ix(0, 1, 3, 3, 1, 17, 24, BASE + 4096, 8, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 1) fail($sformatf("%0d traps, expected 1", traps_seen));
      end

      // A poisoned index word of an active element traps with cause 19 at that
      // element, load or store; an inactive or prestart element does not trap
      "index_poison": begin
        reissue = 0;
        setup_region(17);
        fill_index_regs();
        poison_word[24*8+1] = 1;
        add(mk_ix(0, 0, 3, 2, 1, 8, 24, BASE, 6, 0));
        add(mk_ix(1, 1, 0, 3, 1, 9, 24, BASE, 20, 0));
        add(mk_ix(1, 0, 1, 1, 1, 10, 24, BASE, 20, 2));
        add(mk_ix(0, 1, 3, 3, 1, 16, 24, BASE, 8, 2));
        vrf[0] = 8'hff;
        vrf[1] = 8'h00;
        vrf[2] = 8'hff;
        gold_vrf[0] = 8'hff;
        gold_vrf[1] = 8'h00;
        gold_vrf[2] = 8'hff;
        add(mk_ix(0, 0, 0, 0, 0, 4, 24, BASE, 24, 0));
        add(mk_ix(1, 1, 0, 1, 0, 5, 24, BASE, 24, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 3) fail($sformatf("%0d traps, expected 3", traps_seen));
      end

      // Indexed segments of 2 to 8 fields at every index EEW and data SEW,
      // masked and unmasked, ordered and not
      "idxseg": begin
        setup_region(17);
        fill_index_regs();
        for (int ieew = 0; ieew < 4; ieew++) begin
          for (int sew = 0; sew < 4; sew++) begin
            for (int store = 0; store < 2; store++) begin
              int fields;
              int vl;
              fields = rnd_range(2, 8);
              vl = rnd_range(1, 64 >> (ieew > sew ? ieew : sew));
              add(mk_ixseg(store, (ieew + sew + store) % 2, ieew, sew, fields - 1, 1, chance(50),
                           rnd_range(1, 24 - fields), 24, BASE + 64 * sew, vl,
                           chance(25) ? rnd_range(0, vl - 1) : 0));
            end
          end
        end
        run_until_idle(80000);
      end

      // vluxseg3ei32 and vsoxseg3ei32 with field 2 of segment 5 on an
      // unmapped page: fields 0 and 1 of segment 5 are written, no later
      // field is, and the trap reports vstart 5.
      "idxseg_fault_field2": begin
        longint hole;
        longint offsets[8];
        byte unsigned old_vrf[32*64];
        reissue = 0;
        setup_region(4);
        hole = BASE + 2 * 4096;
        for (int i = 0; i < 8; i++) offsets[i] = longint'(i * 40);
        offsets[5] = 2 * 4096 - 8;
        offsets[6] = 48;
        offsets[7] = 4096 + 4;
        for (int e = 0; e < 8; e++) begin
          for (int b = 0; b < 4; b++) begin
            vrf[24*64+4*e+b] = byte'(offsets[e] >> (8 * b));
            gold_vrf[24*64+4*e+b] = vrf[24*64+4*e+b];
          end
        end
        for (int i = 0; i < 32 * 64; i++) old_vrf[i] = vrf[i];
        pt4k[hole>>>12].valid = 0;
        add(mk_ixseg(0, 0, 2, 2, 2, 1, 1, 8, 24, BASE, 8, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 1) fail($sformatf("%0d traps on the load, expected 1", traps_seen));
        for (int f = 0; f < 3; f++) begin
          for (int seg = 5; seg < 8; seg++) begin
            for (int b = 0; b < 4; b++) begin
              longint pa;
              int rbyte;
              bit written;
              rbyte = (8 + f) * 64 + 4 * seg + b;
              written = seg == 5 && f < 2;
              if (written && ref_xlate(BASE + offsets[seg] + 4 * f + b, 0, pa) == MMU_OK
                  && vrf[rbyte] != phys_rd(pa))
                fail($sformatf("field %0d of segment %0d not written", f, seg));
              if (!written && vrf[rbyte] != old_vrf[rbyte])
                fail($sformatf("field %0d of segment %0d written past the fault", f, seg));
            end
          end
        end
        add(mk_ixseg(1, 1, 2, 2, 2, 1, 1, 8, 24, BASE, 8, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 2) fail($sformatf("%0d traps, expected 2", traps_seen));
      end

      // Interrupt stops of indexed segment accesses fall between two segments
      "idxseg_irq": begin
        setup_region(17);
        fill_index_regs();
        stop_pct = 60;
        ix_pct = 70;
        ixseg_pct = 80;
        for (int i = 0; i < 80; i++) random_insn(16);
        run_until_idle(400000);
        checks++;
        if (inner_stops == 0) fail("no access was stopped between its first and last element");
      end

      // A poisoned index word of an active segment traps with cause 19 at that
      // segment; the same word under an inactive segment or below vstart does not
      "idxseg_poison_index": begin
        reissue = 0;
        setup_region(17);
        fill_index_regs();
        poison_word[24*8+1] = 1;
        add(mk_ixseg(0, 0, 3, 2, 2, 1, 1, 8, 24, BASE, 6, 0));
        add(mk_ixseg(1, 1, 0, 1, 3, 1, 1, 4, 24, BASE, 20, 0));
        add(mk_ixseg(0, 1, 1, 1, 7, 1, 1, 12, 24, BASE, 20, 8));
        vrf[0] = 8'hfd;
        gold_vrf[0] = 8'hfd;
        add(mk_ixseg(0, 0, 3, 0, 4, 1, 0, 16, 24, BASE, 8, 0));
        run_until_idle(40000);
        checks++;
        if (traps_seen != 2) fail($sformatf("%0d traps, expected 2", traps_seen));
      end

      // Random programs with indexed segment accesses among the other forms
      "idxseg_random": begin
        ix_pct = 40;
        ixseg_pct = 50;
        fill_index_regs();
        random_program(6);
      end

      // Random programs with indexed accesses among the other forms
      "indexed_random": begin
        ix_pct = 40;
        fill_index_regs();
        random_program(6);
      end

      default: random_program(6);
    endcase

    final_checks();
    $display(
        "%s seed %0d: %0d retired, %0d traps, %0d trims, %0d stops, %0d squashed, %0d AR, %0d AW, %0d checks",
        test_name, seed, retired, traps_seen, trims_seen, stops_seen, squashed_seen, ar_count,
        aw_count, checks);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL %s (simulation time limit)", test_name);
    $finish;
  end

endmodule
