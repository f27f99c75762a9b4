// Unit testbench of the TCM interface with a TCM model and a program-order memory reference.
module tb_pv_tcm;
  import pv_pkg::*;

  localparam logic [31:0] MEM_BASE = 32'h8000_0000;
  localparam int MEM_BEATS = 64;  // small, so that accesses overlap often
  localparam int MAX_LATENCY = 6;

  logic clk = 1'b0;
  logic rst = 1'b1;
  bit   rst_req;  // applied by the next cycle at its falling edge

  always #5 clk = !clk;

  pv_mem_if mem ();
  pv_memctl_if mctl ();
  pv_ctl_if ctl ();
  pv_sdrain_if sdrain ();
  pv_err_if err ();

  logic              tcm_req_valid;
  logic              tcm_req_ready;
  logic [      31:0] tcm_req_addr;
  logic              tcm_req_we;
  logic [MEM_DW-1:0] tcm_req_wdata;
  logic [MEM_DB-1:0] tcm_req_strb;
  logic              tcm_rsp_valid;
  logic [MEM_DW-1:0] tcm_rsp_rdata;
  logic              tcm_rsp_err;

  // Traps in these tests are all taken in the window
  assign ctl.squash_queued = 1'b0;
  assign ctl.squash_dq_keep = '0;
  assign ctl.enter_hold = 1'b0;
  assign ctl.squash_mids = mid_squash(
      ctl.squash_valid, ctl.squash_mask, ctl.head_ptr, ctl.tail_ptr
  );

  pv_tcm u_dut (
      .clk_i          (clk),
      .rst_i          (rst),
      .mem            (mem),
      .mctl           (mctl),
      .ctl            (ctl),
      .sdrain         (sdrain),
      .err            (err),
      .tcm_req_valid_o(tcm_req_valid),
      .tcm_req_ready_i(tcm_req_ready),
      .tcm_req_addr_o (tcm_req_addr),
      .tcm_req_we_o   (tcm_req_we),
      .tcm_req_wdata_o(tcm_req_wdata),
      .tcm_req_strb_o (tcm_req_strb),
      .tcm_rsp_valid_i(tcm_rsp_valid),
      .tcm_rsp_rdata_i(tcm_rsp_rdata),
      .tcm_rsp_err_i  (tcm_rsp_err)
  );

  // ================================================================
  // TESTBENCH STATE
  // ================================================================

  typedef logic [MEM_DW-1:0] beat_t;
  typedef logic [AXI_MAX_BEATS-1:0][ELEM_W-1:0] elems_t;  // element of each beat of a read

  // Memory in program order, and the memory behind the TCM port
  beat_t ref_mem[MEM_BEATS];
  beat_t tcm_mem[MEM_BEATS];

  typedef enum int {
    SLOT_FREE,
    SLOT_READ,
    SLOT_STORE
  } slot_use_e;

  typedef struct {
    slot_use_e kind;
    bit        squash;        // fate chosen when the access is made
    int        due;           // cycle of the commit or the squash
    bit        data_done;     // every store beat handed over
    bit        released;
    int        free_at;
    bit        rel_by_count;
  } slot_t;

  slot_t slots[SLOTS];

  typedef struct {
    int                slot;
    logic [31:0]       addr;
    int                beats;
    logic [TAG_W-1:0]  tag;
    logic [VA_W-1:0]   vaddr;
    beat_t             data[4];
    logic [MEM_DB-1:0] strb[4];
    int                elem_last;
    bit                squash;
    bit                released;
  } store_t;

  typedef struct {
    int                slot;
    beat_t             data;
    bit                last;
    logic [ELEM_W-1:0] elem;       // element a read error of this beat names
    logic [VA_W-1:0]   elem_va;    // address of a single-element request
    bit                err;
    bit                served;     // the TCM has performed it
    bit                dead;       // its load was squashed
    bit                delivered;
  } rbeat_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [VA_W-1:0]  vaddr;
  } errrec_t;

  // Store bursts in order of their address, for the TCM model
  store_t stores_live   [$];
  int     beat_in_burst;
  bit     burst_err;

  // Store beats still to hand over
  typedef struct {
    int                slot;
    beat_t             data;
    logic [MEM_DB-1:0] strb;
    int                elem_last;
    bit                last;
  } sbeat_t;
  sbeat_t  sd_queue                                   [$];

  // Read beats in the order they were taken, kept until served and delivered or dropped
  rbeat_t  rd_beats                                   [$];
  int      rd_serve_idx;  // next entry the TCM serves

  errrec_t err_expect                                 [$];

  // TCM model
  typedef struct {
    int                ready_at;
    bit                write;
    beat_t             data;
    bit                err;
    int                slot;
    logic [ELEM_W-1:0] elem;
    logic [VA_W-1:0]   elem_va;
  } tcm_rsp_t;
  tcm_rsp_t        tcm_pending                                                  [$];

  // Offers
  bit              rd_offer;
  logic     [31:0] rd_offer_addr;
  int              rd_offer_beats;
  int              rd_offer_slot;
  elems_t          rd_offer_elem;
  logic     [63:0] rd_offer_va;
  bit              rd_offer_squash;
  bit              sa_offer;
  store_t          sa_offer_store;

  int              cycle = 0;
  int              errors = 0;
  int              seed = 1;
  int              reads_done = 0;
  int              writes_done = 0;
  int              err_logged = 0;
  int              read_errs = 0;
  int              squashed = 0;
  int              ready_pct = 70;
  int              err_pct = 3;
  int              err_at = -1;  // beat index that always answers with an error
  tcm_rsp_t        err_rsp_q;  // read error answered in the previous cycle
  bit              err_rsp_valid_q;
  int              err_reports = 0;
  bit              traffic_on = 1'b0;
  bit              stream = 1'b0;  // back-to-back reads of stream_len beats
  int              stream_len = AXI_MAX_BEATS;
  int              stream_beats = 0;
  bit              hold_rdat = 1'b0;  // read data not taken
  int              read_span = MEM_BEATS;  // reads stay in the beats below
  int              max_latency = MAX_LATENCY;

  task automatic fail(input string msg);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  function automatic int beat_index(input logic [31:0] addr);
    return int'((addr - MEM_BASE) >> MEM_BEAT_OFS_W);
  endfunction

  function automatic int free_slot();
    int candidates[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[s].kind == SLOT_FREE && slots[s].free_at <= cycle) candidates.push_back(s);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // ================================================================
  // NEW ACCESSES
  // ================================================================

  task automatic new_offers();
    int s;
    if (!traffic_on) return;
    if (!rd_offer && !sa_offer && (stream || $urandom_range(0, 99) < 60)) begin
      s = free_slot();
      if (s < 0) return;
      if (stream || $urandom_range(0, 1) == 0) begin
        rd_offer        = 1'b1;
        rd_offer_beats  = stream ? stream_len : $urandom_range(1, AXI_MAX_BEATS);
        rd_offer_addr   = MEM_BASE + 32'(8 * $urandom_range(0, read_span - rd_offer_beats));
        rd_offer_slot   = s;
        rd_offer_elem   = {$urandom, $urandom};
        rd_offer_va     = {32'h0, $urandom};  // the range checks pass nothing above 4 GiB
        rd_offer_squash = !stream && $urandom_range(0, 9) == 0;
        slots[s].kind   = SLOT_READ;
        slots[s].squash = 1'b0;
        slots[s].due    = -1;
      end else begin
        store_t st;
        st.slot  = s;
        st.beats = $urandom_range(1, AXI_MAX_BEATS);
        st.addr  = MEM_BASE + 32'(8 * $urandom_range(0, MEM_BEATS - st.beats));
        st.tag   = TAG_W'($urandom);
        st.vaddr = {$urandom, $urandom};
        for (int b = 0; b < 4; b++) begin
          st.data[b] = {$urandom, $urandom};
          st.strb[b] = MEM_DB'($urandom);
          if ($urandom_range(0, 3) == 0) st.strb[b] = '1;
        end
        st.elem_last = $urandom_range(0, 60);
        st.squash = $urandom_range(0, 7) == 0;
        st.released = 1'b0;
        sa_offer = 1'b1;
        sa_offer_store = st;
        slots[s].kind = SLOT_STORE;
        slots[s].squash = st.squash;
        slots[s].data_done = 1'b0;
        slots[s].released = 1'b0;
        slots[s].rel_by_count = $urandom_range(0, 1);
        slots[s].due = -1;
      end
    end
  endtask

  // ================================================================
  // ONE CYCLE
  // ================================================================

  // Inputs are driven at the falling edge and outputs sampled one unit later.
  logic [SLOTS-1:0] squash_now;

  task automatic step();
    tcm_rsp_t head;
    bit rsp_now;

    @(negedge clk);
    rst = rst_req;

    // TCM response
    rsp_now = !rst && tcm_pending.size() != 0 && tcm_pending[0].ready_at <= cycle;
    tcm_rsp_valid = rsp_now;
    tcm_rsp_rdata = rsp_now ? tcm_pending[0].data : {$urandom, $urandom};
    tcm_rsp_err = rsp_now ? tcm_pending[0].err : 1'($urandom);
    tcm_req_ready = $urandom_range(0, 99) < ready_pct;

    // Squash and release
    squash_now = '0;
    mctl.rel_valid = 1'b0;
    mctl.rel_slot = '0;
    mctl.rel_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[s].kind != SLOT_FREE && slots[s].squash && slots[s].due >= 0
          && slots[s].due == cycle) begin
        squash_now[s] = 1'b1;
      end
      if (slots[s].kind == SLOT_STORE && !slots[s].squash && slots[s].due == cycle
          && slots[s].data_done) begin
        if (slots[s].rel_by_count && !mctl.rel_valid) begin
          store_t st;
          foreach (stores_live[i]) if (stores_live[i].slot == s) st = stores_live[i];
          mctl.rel_valid = 1'b1;
          mctl.rel_slot  = SLOT_W'(s);
          mctl.rel_count = VL_W'(st.elem_last + 1);
        end else begin
          ctl.committed[s] = 1'b1;
        end
      end
    end
    ctl.squash_valid = squash_now != '0;
    ctl.squash_mask  = squash_now;
    ctl.squash_slot  = '0;

    new_offers();
    mem.rd_valid = rd_offer;
    mem.rd_addr  = PA_W'(rd_offer_addr);
    mem.rd_beats = 3'(rd_offer_beats);
    mem.rd_mid   = MID_W'(rd_offer_slot);
    mem.rd_elem  = rd_offer_elem;
    mem.rd_elem_va = rd_offer_va;
    mem.sa_valid = sa_offer;
    mem.sa_addr  = PA_W'(sa_offer_store.addr);
    mem.sa_beats = 3'(sa_offer_store.beats);
    mem.sa_mid   = MID_W'(sa_offer_store.slot);
    mem.sa_tag   = sa_offer_store.tag;
    mem.sa_vaddr = sa_offer_store.vaddr;
    mem.sd_valid = sd_queue.size() != 0 && $urandom_range(0, 99) < 80;
    if (sd_queue.size() != 0) begin
      mem.sd_data      = sd_queue[0].data;
      mem.sd_strb      = sd_queue[0].strb;
      mem.sd_elem_last = ELEM_W'(sd_queue[0].elem_last);
      mem.sd_last      = sd_queue[0].last;
      mem.sd_mid       = MID_W'(sd_queue[0].slot);
    end
    mem.rdat_ready = !hold_rdat && $urandom_range(0, 99) < ready_pct;
    err.ready = $urandom_range(0, 99) < 60;

    #1;

    if (rst) begin
      if (tcm_req_valid || mem.rd_ready || mem.sa_ready || mem.sd_ready) begin
        fail("request or ready output high in reset");
      end
      return;
    end

    // TCM REQUEST
    if (tcm_req_valid) begin
      if (tcm_req_addr[2:0] != 3'd0) fail($sformatf("TCM address %h not aligned", tcm_req_addr));
      if (tcm_req_addr < MEM_BASE || beat_index(tcm_req_addr) >= MEM_BEATS) begin
        fail($sformatf("TCM address %h outside the test memory", tcm_req_addr));
      end
    end
    if (tcm_req_valid && tcm_req_ready) tcm_serve();
    if (stream && tcm_req_valid && tcm_req_ready && !tcm_req_we) stream_beats++;

    // READ ERROR REPORT
    // The first error of an id is reported in the cycle after its response,
    // and it must name that beat's own element.
    if (mctl.rd_err_valid) begin
      if (!err_rsp_valid_q) begin
        fail("read error reported without a read error response");
      end else if (int'(mctl.rd_err_mid) != err_rsp_q.slot || mctl.rd_err_elem !== err_rsp_q.elem
                   || mctl.rd_err_va !== err_rsp_q.elem_va) begin
        fail($sformatf(
             "read error reported for id %0d element %0d address %h, want id %0d element %0d address %h",
             mctl.rd_err_mid,
             mctl.rd_err_elem,
             mctl.rd_err_va,
             err_rsp_q.slot,
             err_rsp_q.elem,
             err_rsp_q.elem_va
             ));
      end
      err_reports++;
    end
    err_rsp_valid_q = rsp_now && !tcm_pending[0].write && tcm_pending[0].err;
    if (rsp_now) err_rsp_q = tcm_pending[0];
    if (rsp_now) void'(tcm_pending.pop_front());

    // READ DATA
    if (mem.rdat_valid && mem.rdat_ready) begin
      int found;
      found = -1;
      foreach (rd_beats[i]) begin
        if (!rd_beats[i].dead && !rd_beats[i].delivered) begin
          found = i;
          break;
        end
      end
      if (found < 0 || !rd_beats[found].served) begin
        fail("read data without a read served by the TCM");
      end else begin
        rbeat_t want;
        want = rd_beats[found];
        rd_beats[found].delivered = 1'b1;
        if (mem.rdat_data !== want.data || int'(mem.rdat_mid) != want.slot
            || mem.rdat_last !== want.last || mem.rdat_err !== want.err) begin
          fail($sformatf(
               "read data %h slot %0d last %0d err %0d, want %h slot %0d last %0d err %0d",
               mem.rdat_data,
               mem.rdat_mid,
               mem.rdat_last,
               mem.rdat_err,
               want.data,
               want.slot,
               want.last,
               want.err
               ));
        end
        if (want.last) begin
          slots[want.slot].kind = SLOT_FREE;
          slots[want.slot].due = -1;
          slots[want.slot].free_at = cycle + 1;
          reads_done++;
        end
      end
    end

    // ERROR LOG
    if (err.valid && err.ready) begin
      if (err_expect.size() == 0) begin
        fail("write error record without an error");
      end else begin
        errrec_t want;
        want = err_expect.pop_front();
        if (err.rec.kind != ERR_BUS_WRITE || err.rec.tag != want.tag || err.rec.addr != want.vaddr
            || !err.rec.irq) begin
          fail($sformatf(
               "error record tag %0d addr %h, want tag %0d addr %h",
               err.rec.tag,
               err.rec.addr,
               want.tag,
               want.vaddr
               ));
        end
        err_logged++;
      end
    end

    // READ BURST TAKEN
    if (mem.rd_valid && mem.rd_ready) begin
      for (int b = 0; b < rd_offer_beats; b++) begin
        rbeat_t rb;
        rb.slot = rd_offer_slot;
        rb.data = ref_mem[beat_index(rd_offer_addr)+b];
        rb.last = b == rd_offer_beats - 1;
        rb.elem = rd_offer_elem[b];
        rb.elem_va = rd_offer_va;
        rb.err = 1'b0;
        rb.served = 1'b0;
        rb.dead = 1'b0;
        rb.delivered = 1'b0;
        rd_beats.push_back(rb);
      end
      slots[rd_offer_slot].squash = rd_offer_squash;
      slots[rd_offer_slot].due = rd_offer_squash ? cycle + $urandom_range(1, 12) : -1;
      rd_offer = 1'b0;
    end

    // STORE BURST TAKEN
    if (mem.sa_valid && mem.sa_ready) begin
      store_t st;
      st = sa_offer_store;
      stores_live.push_back(st);
      for (int b = 0; b < st.beats; b++) begin
        sbeat_t sb;
        sb.slot = st.slot;
        sb.data = st.data[b];
        sb.strb = st.strb[b];
        sb.elem_last = st.elem_last;
        sb.last = b == st.beats - 1;
        sd_queue.push_back(sb);
        if (!st.squash) begin
          for (int k = 0; k < MEM_DB; k++) begin
            if (st.strb[b][k]) ref_mem[beat_index(st.addr)+b][8*k+:8] = st.data[b][8*k+:8];
          end
        end
      end
      if (st.squash) slots[st.slot].due = cycle + $urandom_range(1, 10);
      sa_offer = 1'b0;
    end

    // STORE DATA TAKEN
    if (mem.sd_valid && mem.sd_ready) begin
      sbeat_t sb;
      sb = sd_queue.pop_front();
      if (sb.last && !slots[sb.slot].squash) begin
        slots[sb.slot].data_done = 1'b1;
        slots[sb.slot].due = cycle + $urandom_range(1, 15);
      end
    end

    // SQUASH
    for (int s = 0; s < SLOTS; s++) begin
      if (!squash_now[s]) continue;
      squashed++;
      foreach (rd_beats[i]) begin
        if (rd_beats[i].slot == s && !rd_beats[i].delivered) rd_beats[i].dead = 1'b1;
      end
      for (int i = sd_queue.size() - 1; i >= 0; i--) begin
        if (sd_queue[i].slot == s) sd_queue.delete(i);
      end
      for (int i = stores_live.size() - 1; i >= 0; i--) begin
        if (stores_live[i].slot == s && !stores_live[i].released) stores_live.delete(i);
      end
      slots[s].kind = SLOT_FREE;
      slots[s].free_at = cycle + 1;
    end

    // Beats leave the list once served and either delivered or dropped.
    while (rd_beats.size() != 0 && rd_serve_idx > 0
           && (rd_beats[0].dead || rd_beats[0].delivered)) begin
      void'(rd_beats.pop_front());
      rd_serve_idx--;
    end

    // RELEASE BOOKKEEPING
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[s].kind == SLOT_STORE && !slots[s].squash && slots[s].data_done
          && slots[s].due == cycle) begin
        slots[s].released = 1'b1;
        foreach (stores_live[i]) if (stores_live[i].slot == s) stores_live[i].released = 1'b1;
      end
      // The committed bit is held for two cycles, longer than the latch needs.
      if (slots[s].kind == SLOT_STORE && slots[s].released && slots[s].due + 2 == cycle) begin
        ctl.committed[s] = 1'b0;
        slots[s].kind = SLOT_FREE;
        slots[s].free_at = cycle + 1;
      end
    end
  endtask

  // TCM MODEL
  // Requests are performed in order at their handshake.
  task automatic tcm_serve();
    tcm_rsp_t rsp;
    int index;
    int last_ready;
    index = beat_index(tcm_req_addr);
    last_ready = tcm_pending.size() != 0 ? tcm_pending[$].ready_at : cycle;
    rsp.ready_at = cycle + $urandom_range(1, max_latency);
    if (rsp.ready_at <= last_ready) rsp.ready_at = last_ready + 1;
    rsp.write = tcm_req_we;
    rsp.err   = $urandom_range(0, 99) < err_pct || (!tcm_req_we && index == err_at);
    rsp.data  = tcm_mem[index];
    rsp.slot  = -1;
    rsp.elem  = '0;
    rsp.elem_va = '0;
    if (tcm_req_we) begin
      store_t st;
      if (stores_live.size() == 0) begin
        fail($sformatf("write to %h with no store burst", tcm_req_addr));
      end else begin
        st = stores_live[0];
        if (!st.released) fail($sformatf("write of slot %0d before release", st.slot));
        if (tcm_req_addr != st.addr + 32'(8 * beat_in_burst)
            || tcm_req_wdata !== st.data[beat_in_burst] || tcm_req_strb !== st.strb[beat_in_burst]) begin
          fail($sformatf(
               "write beat %0d of the burst at %h: addr %h data %h strb %h",
               beat_in_burst,
               st.addr,
               tcm_req_addr,
               tcm_req_wdata,
               tcm_req_strb
               ));
        end
        burst_err |= rsp.err;
        beat_in_burst++;
        if (beat_in_burst == st.beats) begin
          if (burst_err) err_expect.push_back('{tag: st.tag, vaddr: st.vaddr});
          void'(stores_live.pop_front());
          beat_in_burst = 0;
          burst_err = 1'b0;
          writes_done++;
        end
      end
      for (int k = 0; k < MEM_DB; k++) begin
        if (tcm_req_strb[k]) tcm_mem[index][8*k+:8] = tcm_req_wdata[8*k+:8];
      end
    end else begin
      // The TCM must return what the program-order memory held when the burst was taken.
      if (rd_serve_idx >= rd_beats.size()) begin
        fail($sformatf("TCM read at %h with no read burst", tcm_req_addr));
      end else begin
        if (!rd_beats[rd_serve_idx].dead && tcm_mem[index] !== rd_beats[rd_serve_idx].data) begin
          fail($sformatf(
               "TCM read at %h returns %h, program order says %h",
               tcm_req_addr,
               tcm_mem[index],
               rd_beats[rd_serve_idx].data
               ));
        end
        rd_beats[rd_serve_idx].err = rsp.err;
        rd_beats[rd_serve_idx].served = 1'b1;
        rsp.slot = rd_beats[rd_serve_idx].slot;
        rsp.elem = rd_beats[rd_serve_idx].elem;
        rsp.elem_va = rd_beats[rd_serve_idx].elem_va;
        if (rsp.err && !rd_beats[rd_serve_idx].dead) read_errs++;
        rd_serve_idx++;
      end
    end
    tcm_pending.push_back(rsp);
  endtask

  // ================================================================
  // SEQUENCES
  // ================================================================

  task automatic clear_state();
    rd_beats.delete();
    err_expect.delete();
    sd_queue.delete();
    stores_live.delete();
    tcm_pending.delete();
    rd_serve_idx = 0;
    beat_in_burst = 0;
    burst_err = 1'b0;
    rd_offer = 1'b0;
    sa_offer = 1'b0;
    err_rsp_valid_q = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      slots[s] = '{
          kind: SLOT_FREE,
          squash: 1'b0,
          due: -1,
          data_done: 1'b0,
          released: 1'b0,
          free_at: 0,
          rel_by_count: 1'b0
      };
    end
    ctl.committed = '0;
    // Writes cut short by a reset may have landed, so the reference follows the TCM.
    ref_mem = tcm_mem;
  endtask

  task automatic do_reset(input int cycles);
    rst_req = 1'b1;
    for (int i = 0; i < cycles; i++) step();
    clear_state();
    rst_req = 1'b0;
  endtask

  // A read squashed by mistake in the reference would leave its slot busy, so
  // the end of a run waits for every slot and both status flags.
  task automatic drain(input string what);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (waited < 3000) begin
      bit busy;
      busy = rd_offer || sa_offer || rd_beats.size() != 0 || sd_queue.size() != 0
          || stores_live.size() != 0 || err_expect.size() != 0 || tcm_pending.size() != 0;
      for (int s = 0; s < SLOTS; s++) if (slots[s].kind != SLOT_FREE) busy = 1'b1;
      if (!busy && mctl.wr_idle && mctl.rd_idle && !err.valid) break;
      step();
      waited++;
    end
    if (waited >= 3000) begin
      fail($sformatf(
           "%s: not idle after 3000 cycles (reads %0d, stores %0d, sd %0d, errors %0d)",
           what,
           rd_beats.size(),
           stores_live.size(),
           sd_queue.size(),
           err_expect.size()
           ));
    end
    if (tcm_mem != ref_mem) fail($sformatf("%s: TCM contents differ from program order", what));
  endtask

  task automatic run(input int cycles);
    traffic_on = 1'b1;
    for (int i = 0; i < cycles; i++) step();
  endtask

  // A burst offered in the first cycle after reset is served normally.
  task automatic first_cycle_access();
    int s;
    rst_req = 1'b1;
    step();
    step();
    clear_state();
    rst_req         = 1'b0;
    s               = free_slot();
    rd_offer        = 1'b1;
    rd_offer_beats  = 2;
    rd_offer_addr   = MEM_BASE + 32'h40;
    rd_offer_slot   = s;
    rd_offer_squash = 1'b0;
    slots[s].kind   = SLOT_READ;
    drain("read in the first cycle after reset");
    if (reads_done == 0) fail("first read after reset not completed");

    rst_req = 1'b1;
    step();
    clear_state();
    rst_req = 1'b0;
    traffic_on = 1'b1;
    while (!sa_offer) begin
      rd_offer = 1'b0;
      new_offers();
      if (rd_offer) begin
        slots[rd_offer_slot].kind = SLOT_FREE;
        rd_offer = 1'b0;
      end
    end
    traffic_on = 1'b0;
    drain("store offered in the first cycle after reset");
  endtask

  // A released store must write while the read buffer is full and a younger
  // read waits for room, because in the unit that read's load can wait on
  // the store through the register file.
  task automatic store_passes_full_read_buffer();
    store_t st;
    int s;
    int writes_before;
    int waited;
    int ready_before;
    ready_before = ready_pct;
    traffic_on = 1'b0;
    ready_pct = 100;
    hold_rdat = 1'b1;

    s = free_slot();
    st.slot = s;
    st.beats = AXI_MAX_BEATS;
    st.addr = MEM_BASE;
    st.tag = TAG_W'($urandom);
    st.vaddr = {$urandom, $urandom};
    for (int b = 0; b < 4; b++) begin
      st.data[b] = {$urandom, $urandom};
      st.strb[b] = '1;
    end
    st.elem_last = 3;
    st.squash = 1'b0;
    st.released = 1'b0;
    slots[s] = '{
        kind: SLOT_STORE,
        squash: 1'b0,
        due: -1,
        data_done: 1'b0,
        released: 1'b0,
        free_at: 0,
        rel_by_count: 1'b0
    };
    sa_offer = 1'b1;
    sa_offer_store = st;
    while (sa_offer || !slots[s].data_done) step();
    slots[s].due = -1;

    // Three four-beat reads behind it: two fill the buffer, the third waits.
    for (int r = 0; r < 3; r++) begin
      int rs;
      rs               = free_slot();
      rd_offer         = 1'b1;
      rd_offer_beats   = AXI_MAX_BEATS;
      rd_offer_addr    = MEM_BASE + 32'(8 * (8 + 4 * r));
      rd_offer_slot    = rs;
      rd_offer_squash  = 1'b0;
      slots[rs].kind   = SLOT_READ;
      slots[rs].squash = 1'b0;
      slots[rs].due    = -1;
      while (rd_offer) step();
    end
    repeat (20) step();

    writes_before = writes_done;
    slots[s].due = cycle + 1;
    waited = 0;
    while (writes_done == writes_before && waited < 50) begin
      step();
      waited++;
    end
    if (writes_done == writes_before)
      fail("released store not written while the read buffer is full");
    hold_rdat = 1'b0;
    ready_pct = ready_before;
    drain("store released behind a full read buffer");
  endtask

  // A released store must be written within a bounded time while short reads
  // keep the port busy. The store holds a slot, so two-beat reads are needed
  // to fill the port with the slots left, and reads keep clear of the store
  // so that no overlap check pauses them.
  task automatic store_during_read_stream();
    store_t st;
    int s;
    int writes_before;
    int waited;
    ready_pct   = 100;
    max_latency = 2;
    stream_len  = 2;
    read_span   = MEM_BEATS - AXI_MAX_BEATS;
    stream      = 1'b1;
    run(50);

    s = -1;
    while (s < 0 || rd_offer || sa_offer) begin
      step();
      s = free_slot();
    end
    st.slot  = s;
    st.beats = AXI_MAX_BEATS;
    st.addr  = MEM_BASE + 32'(8 * (MEM_BEATS - AXI_MAX_BEATS));
    st.tag   = TAG_W'($urandom);
    st.vaddr = {$urandom, $urandom};
    for (int b = 0; b < 4; b++) begin
      st.data[b] = {$urandom, $urandom};
      st.strb[b] = '1;
    end
    st.elem_last = 3;
    st.squash = 1'b0;
    st.released = 1'b0;
    slots[s] = '{
        kind: SLOT_STORE,
        squash: 1'b0,
        due: -1,
        data_done: 1'b0,
        released: 1'b0,
        free_at: 0,
        rel_by_count: 1'b0
    };
    sa_offer = 1'b1;
    sa_offer_store = st;
    while (sa_offer || !slots[s].data_done) step();

    writes_before = writes_done;
    slots[s].due = cycle + 1;
    waited = 0;
    while (writes_done == writes_before && waited < 100) begin
      step();
      waited++;
    end
    $display("store during a read stream: written %0d cycles after release", waited);
    if (writes_done == writes_before)
      fail("released store not written within 100 cycles of a read stream");
    stream      = 1'b0;
    stream_len  = AXI_MAX_BEATS;
    read_span   = MEM_BEATS;
    max_latency = MAX_LATENCY;
    drain("store during a read stream");
  endtask

  // READ ERROR BEHIND A HELD BURST
  task automatic offer_read(input int beats, input int addr_beat, input elems_t elem,
                            input logic [63:0] va, output int slot);
    slot               = free_slot();
    rd_offer           = 1'b1;
    rd_offer_beats     = beats;
    rd_offer_addr      = MEM_BASE + 32'(8 * addr_beat);
    rd_offer_slot      = slot;
    rd_offer_elem      = elem;
    rd_offer_va        = va;
    rd_offer_squash    = 1'b0;
    slots[slot].kind   = SLOT_READ;
    slots[slot].squash = 1'b0;
    slots[slot].due    = -1;
    while (rd_offer) step();
  endtask

  // With the request port stalled, one load fills the send stage, a second
  // holds the check entry and a third waits in the skid entry. Beat err_beat
  // of the third load answers with an error, which must name that load's
  // element and address and not those of the burst ahead.
  task automatic read_error_in_skid(input int beats, input int err_beat, input logic [63:0] va);
    int ahead;
    int held;
    int skid;
    int reports_before;
    elems_t elem;

    // A reset clears the per-id error flags left by the random traffic
    do_reset(1);
    traffic_on = 1'b0;
    ready_pct = 0;
    err_pct = 0;
    max_latency = 2;

    for (int b = 0; b < AXI_MAX_BEATS; b++) elem[b] = ELEM_W'(b);
    offer_read(AXI_MAX_BEATS, 0, elem, 64'h8000_0000, ahead);
    elem = '0;
    elem[0] = ELEM_W'(8);
    offer_read(1, 16, elem, 64'h8000_0084, held);
    for (int b = 0; b < AXI_MAX_BEATS; b++) elem[b] = ELEM_W'(20 + 4 * b);
    err_at = 32 + err_beat;
    offer_read(beats, 32, elem, va, skid);
    step();
    if (!u_dut.rs_valid || int'(u_dut.rs_mid) != skid)
      fail("the erroring load is not in the skid entry");

    reports_before = err_reports;
    ready_pct = 100;
    drain($sformatf("read error in beat %0d of a load in the skid entry", err_beat));
    if (err_reports != reports_before + 1)
      fail($sformatf(
           "%0d read error reports for the load in the skid entry, want 1",
           err_reports - reports_before
           ));
    err_at = -1;
    err_pct = 3;
    ready_pct = 70;
    max_latency = MAX_LATENCY;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  bit trace;
  always @(posedge clk) begin
    if (trace && !rst) begin
      if (mem.sa_valid && mem.sa_ready)
        $display("%0d sa slot %0d addr %h beats %0d", cycle, mem.sa_mid, mem.sa_addr, mem.sa_beats);
      if (mem.sd_valid && mem.sd_ready)
        $display("%0d sd slot %0d last %0d", cycle, mem.sd_mid, mem.sd_last);
      if (ctl.squash_valid) $display("%0d squash %b", cycle, ctl.squash_mask);
      if (mctl.rel_valid)
        $display("%0d rel slot %0d count %0d", cycle, mctl.rel_slot, mctl.rel_count);
      if (ctl.committed != 0) $display("%0d committed %b", cycle, ctl.committed);
      if (tcm_req_valid && tcm_req_ready)
        $display("%0d tcm we %0d addr %h", cycle, tcm_req_we, tcm_req_addr);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int i = 0; i < MEM_BEATS; i++) tcm_mem[i] = {$urandom, $urandom};
    ctl.head_ptr = '0;
    // Every memory id below SLOTS is the window slot of the same number
    ctl.tail_ptr = (SLOT_W + 1)'(SLOTS);
    ctl.oldest_uc_valid = 1'b0;
    ctl.oldest_uc_slot = '0;
    ctl.stop_valid = 1'b0;
    ctl.stop_slot = '0;
    ctl.committed = '0;
    sdrain.mem_req = 1'b0;
    tcm_rsp_valid = 1'b0;
    rst_req = 1'b1;
    clear_state();
    do_reset(4);

    // Normal traffic at several ready rates
    foreach (ready_pct_list[i]) begin
      ready_pct = ready_pct_list[i];
      run(1500);
      drain($sformatf("traffic at %0d%% ready", ready_pct));
    end

    // A stream of four-beat reads must fill the port when the TCM is always
    // ready and answers within two cycles.
    ready_pct = 100;
    max_latency = 2;
    stream = 1'b1;
    run(50);
    stream_beats = 0;
    run(1000);
    stream = 1'b0;
    drain("read stream");
    $display("read stream: %0d beats in 1000 cycles", stream_beats);
    if (stream_beats < 990)
      fail($sformatf("read stream carried %0d beats in 1000 cycles", stream_beats));

    // Single-beat reads, as strided loads send them, must fill it as well.
    stream_len = 1;
    stream = 1'b1;
    run(50);
    stream_beats = 0;
    run(1000);
    stream = 1'b0;
    drain("single-beat read stream");
    $display("single-beat read stream: %0d beats in 1000 cycles", stream_beats);
    if (stream_beats < 990)
      fail($sformatf("single-beat read stream carried %0d beats in 1000 cycles", stream_beats));
    stream_len  = AXI_MAX_BEATS;
    max_latency = MAX_LATENCY;

    store_passes_full_read_buffer();
    store_during_read_stream();

    // Error-heavy traffic
    err_pct = 30;
    run(1500);
    drain("traffic with errors");
    err_pct   = 3;

    read_error_in_skid(1, 0, 64'h8000_0104);
    read_error_in_skid(2, 1, 64'h8000_0100);
    read_error_in_skid(1, 0, 64'h8000_01f8);

    // Reset alone, then in mid-traffic, then an access right after it
    ready_pct = 70;
    do_reset(1);
    run(500);
    drain("traffic after a lone reset");
    run(300);
    do_reset(2);
    run(800);
    drain("traffic after a reset in mid-traffic");
    first_cycle_access();

    if (reads_done < 100 || writes_done < 100 || err_logged == 0 || read_errs == 0 || squashed == 0) begin
      fail($sformatf(
           "coverage too thin: reads %0d writes %0d logged %0d read errors %0d squashed %0d",
           reads_done,
           writes_done,
           err_logged,
           read_errs,
           squashed
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS tcm seed %0d: %0d reads, %0d store bursts, %0d write errors logged, %0d read errors, %0d squashed",
          seed, reads_done, writes_done, err_logged, read_errs, squashed);
    end else begin
      $display("FAIL tcm seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

  int ready_pct_list[3] = '{100, 70, 25};

endmodule
