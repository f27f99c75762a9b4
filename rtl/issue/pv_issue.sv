// Issue queue, dispatch and the dispatch-time vector state.
module pv_issue
  import pv_pkg::*;
  import pv_issue_pkg::*;
#(
    parameter logic [NUM_FU-1:0] FU_EN = FU_PRESENT,
    parameter logic [3:0] MEM_FORMS_EN = MEM_FORMS_PRESENT,
    parameter bit RANGE_CSR = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_i,
    input  logic                             issue_valid_i,
    output logic                             issue_ready_o,
    input  logic                 [     31:0] issue_insn_i,
    input  logic                 [ XLEN-1:0] issue_rs1_i,
    input  logic                 [ XLEN-1:0] issue_rs2_i,
    input  logic                 [      2:0] issue_frm_i,
    input  logic                 [TAG_W-1:0] issue_tag_i,
    input  logic                             commit_valid_i,
    input  logic                 [TAG_W-1:0] commit_tag_i,
    input  logic                             kill_valid_i,
    input  logic                 [TAG_W-1:0] kill_tag_i,
    input  logic                             vrf_ready_i,
`ifdef PV_BUILD_E
    output logic                             csr_range_valid_o,
    output logic                 [     11:0] csr_range_addr_o,
    output logic                             csr_range_wen_o,
    output logic                 [ XLEN-1:0] csr_range_wdata_o,
    input  logic                 [ XLEN-1:0] csr_range_rdata_i = '0,
`endif
           pv_dispatch_if.issue              disp,
           pv_issue_ctl_if.issue             ctl,
           pv_csr_if.master                  csr_commit,
           pv_csr_if.master                  csr_vrf,
           pv_csr_if.master                  csr_err
);

  localparam int PTR_W = $clog2(IQ_DEPTH);
  localparam int CNT_W = $clog2(IQ_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] count_t;

  typedef struct packed {
    logic [31:0]      insn;
    logic [XLEN-1:0]  rs1;
    logic [XLEN-1:0]  rs2;
    logic [2:0]       frm;
    logic [TAG_W-1:0] tag;
    predecode_t       pd;
  } entry_t;

  // QUEUE STORAGE
  entry_t queue_q[IQ_DEPTH];
  ptr_t head_q;
  count_t count_q;
  count_t committed_q;  // entries from the head that the core has committed

  // DISPATCH-TIME STATE
  vtype_t vtype_q;
  logic [VL_W-1:0] vl_q;
  logic [ELEM_W-1:0] vstart_q;
  logic [1:0] vxrm_q;
  logic ff_busy_q;  // a fault-only-first load may still trim vl
  logic dispatched_q;  // window_empty may not reflect the last dispatch yet
  logic check_valid_q;
  check_t check_q;

  // PRE-DECODE ON ENTRY
  predecode_t issue_pd;

  pv_issue_decode #(
      .FU_EN       (FU_EN),
      .MEM_FORMS_EN(MEM_FORMS_EN),
      .RANGE_CSR   (RANGE_CSR)
  ) u_decode (
      .insn_i(issue_insn_i),
      .rs1_i (issue_rs1_i),
      .rs2_i (issue_rs2_i),
      .pd_o  (issue_pd)
  );

  // TAG LOOKUP
  logic   commit_hit;
  count_t commit_age;
  logic   kill_hit;
  count_t kill_age;

  always_comb begin
    commit_hit = 1'b0;
    commit_age = '0;
    kill_hit   = 1'b0;
    kill_age   = '0;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      ptr_t age;
      age = ptr_t'(i) - head_q;
      if (count_t'(age) < count_q) begin
        if (queue_q[i].tag == commit_tag_i) begin
          commit_hit = 1'b1;
          commit_age = count_t'(age);
        end
        if (queue_q[i].tag == kill_tag_i) begin
          kill_hit = 1'b1;
          kill_age = count_t'(age);
        end
      end
    end
  end

  // COMMIT, KILL AND FLUSH
  // A kill acts on the queue after this cycle's commit. A kill that names a
  // committed entry is a protocol error and is dropped, so the head stays safe.
  count_t committed_mid;
  logic   kill_take;
  count_t count_mid;
  logic   issue_killed;
  logic   push;
  ptr_t   push_index;
  logic   pop;
  count_t count_left;
  count_t committed_left;

  assign issue_ready_o = !rst_i && vrf_ready_i && (count_q != count_t'(IQ_DEPTH));

  always_comb begin
    committed_mid = committed_q;
    if (commit_valid_i && commit_hit && (commit_age + 1'b1 > committed_q)) begin
      committed_mid = commit_age + 1'b1;
    end
  end

  assign kill_take      = kill_valid_i && kill_hit && (kill_age >= committed_mid);
  assign count_mid      = kill_take ? kill_age : count_q;

  // The incoming instruction is younger than anything queued, so any kill that
  // takes effect drops it as well.
  assign issue_killed   = kill_take || (kill_valid_i && kill_tag_i == issue_tag_i);
  assign push           = issue_valid_i && issue_ready_o && !ctl.flush && !issue_killed;
  assign push_index     = head_q + ptr_t'(count_mid);

  assign count_left     = count_mid - count_t'(pop);
  assign committed_left = committed_mid - count_t'(pop);

  always_ff @(posedge clk_i) begin
    if (rst_i || ctl.flush) begin
      head_q      <= '0;
      count_q     <= '0;
      committed_q <= '0;
    end else begin
      head_q  <= head_q + ptr_t'(pop);
      count_q <= count_left + count_t'(push);
      if (push && commit_valid_i && commit_tag_i == issue_tag_i) begin
        committed_q <= count_left + 1'b1;
      end else begin
        committed_q <= committed_left;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[push_index] <= '{
          insn: issue_insn_i,
          rs1: issue_rs1_i,
          rs2: issue_rs2_i,
          frm: issue_frm_i,
          tag: issue_tag_i,
          pd: issue_pd
      };
    end
  end

  // DISPATCH CHECK STAGE
  // The vtype-dependent checks of the next head are registered. Both the
  // current head and the entry behind it are checked, so that the dispatch
  // handshake only selects a result. An instruction that changes vector state
  // leaves a one-cycle bubble, so its successor is checked against the new state.
  entry_t            head;
  predecode_t        second_pd;
  logic       [31:0] second_insn;
  check_t            check_head;
  check_t            check_second;
  logic              head_state_change;

  assign head        = queue_q[head_q];
  assign second_pd   = queue_q[head_q+1'b1].pd;
  assign second_insn = queue_q[head_q+1'b1].insn;

  pv_issue_legal u_legal_head (
      .pd_i    (head.pd),
      .insn_i  (head.insn),
      .vtype_i (vtype_q),
      .vl_i    (vl_q),
      .vstart_i(vstart_q),
      .frm_i   (head.frm),
      .check_o (check_head)
  );

  // Behind a dispatched vector instruction vstart is always zero.
  pv_issue_legal u_legal_second (
      .pd_i    (second_pd),
      .insn_i  (second_insn),
      .vtype_i (vtype_q),
      .vl_i    (vl_q),
      .vstart_i('0),
      .frm_i   (queue_q[head_q+1'b1].frm),
      .check_o (check_second)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= (count_left != '0) && !ctl.flush && !ctl.restore &&
          !(pop && head_state_change);
    end
  end

  always_ff @(posedge clk_i) begin
    check_q <= pop ? check_second : check_head;
  end

  // DISPATCH
  logic            stop;
  logic            head_ready;
  logic            csr_blocked;
  logic            fire;
  logic            head_legal;
  logic            csr_access;
  logic [XLEN-1:0] csr_result;
  uop_t            uop;

  assign stop = ctl.irq_stop_next;
  assign head_legal = !check_q.illegal;
  assign head_state_change = stop || (head.pd.cls != CLS_VEC);

  // QUEUE STATE FOR THE FENCE
  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) ctl.queue_tag[i] = queue_q[i].tag;
  end

  assign ctl.queue_head = head_q;
  assign ctl.queue_count = count_q;

  // An instruction accepted during a trap flush is dropped as well, and the
  // fence must learn that it is dead.
  assign ctl.accept_killed = issue_valid_i && issue_ready_o && (ctl.flush || issue_killed);
  assign ctl.accept_killed_tag = issue_tag_i;

  assign head_ready  = !rst_i && check_valid_q && (committed_q != '0) && !ctl.hold &&
      !ctl.flush && !ctl.restore && !ff_busy_q;
  assign csr_blocked = (head.pd.cls == CLS_CSR) && !(ctl.window_empty && !dispatched_q);
  assign disp.valid = head_ready && (stop || !csr_blocked);
  assign fire = disp.valid && disp.ready;
  assign pop = fire;

  always_comb begin
    uop         = '0;
    uop.tag     = head.tag;
    uop.slot    = disp.alloc_slot;
    uop.insn    = head.insn;
    uop.funct6  = head.insn[31:26];
    uop.funct3  = opcat_e'(head.insn[14:12]);
    uop.vm      = head.insn[25];
    uop.vd      = head.insn[11:7];
    uop.vs1     = head.insn[19:15];
    uop.vs2     = head.insn[24:20];
    uop.rs1_val = head.rs1;
    uop.rs2_val = head.rs2;
    uop.frm     = head.frm;
    uop.vtype   = vtype_q;
    uop.vl      = vl_q;
    uop.vstart  = vstart_q;
    uop.vxrm    = vxrm_q;
    uop.fu      = FU_NONE;

    if (stop) begin
      uop.no_slot  = 1'b1;
      uop.irq_stop = 1'b1;
    end else if (!head_legal) begin
      uop.illegal = 1'b1;
    end else begin
      unique case (head.pd.cls)
        CLS_CFG: begin
          uop.no_slot = 1'b1;
          uop.vtype   = head.pd.cfg_vtype;
          uop.vl      = check_q.cfg_vl;
          uop.result  = XLEN'(check_q.cfg_vl);
        end
        CLS_CSR: begin
          uop.no_slot = 1'b1;
          uop.result  = csr_result;
        end
        default: begin
          uop.fu       = head.pd.fu;
          uop.is_load  = head.pd.is_load;
          uop.is_store = head.pd.is_store;
          if (head.pd.is_load || head.pd.is_store) begin
            uop.mop  = mop_e'(head.insn[27:26]);
            uop.umop = head.insn[24:20];
            uop.nf   = head.insn[31:29];
            uop.eew  = head.pd.eew;
          end
          uop.rd_vd      = check_q.rd_vd;
          uop.rs_vd      = check_q.rs_vd;
          uop.rs_vs1     = check_q.rs_vs1;
          uop.rs_vs2     = check_q.rs_vs2;
          uop.rs_v0      = check_q.rs_v0;
          uop.wide_vd    = head.pd.wide_vd;
          uop.wide_vs2   = head.pd.wide_vs2;
          uop.mask_vd    = head.pd.mask_vd;
          uop.scalar_ret = head.pd.scalar_ret;
          uop.is_fp      = head.pd.is_fp;
        end
      endcase
    end
  end

  assign disp.uop = uop;

  // CSR ACCESS
  // The access is made while the instruction is presented. The sequencer is
  // always ready for a slotless instruction, so it leaves in the same cycle.
  logic              vxrm_we;
  logic [       1:0] vxrm_new;
  logic              vstart_we;
  logic [ELEM_W-1:0] vstart_new;
  logic [      11:0] csr_addr;
  logic              csr_wen;
  logic [  XLEN-1:0] csr_wdata;
  logic              csr_range_valid;
  logic [  XLEN-1:0] csr_range_rdata;

  assign csr_access = disp.valid && !stop && head_legal && (head.pd.cls == CLS_CSR);

  pv_issue_csr u_csr (
      .access_i      (csr_access),
      .insn_i        (head.insn),
      .rs1_i         (head.rs1),
      .port_i        (head.pd.csr_port),
      .wen_i         (head.pd.csr_wen),
      .vtype_i       (vtype_q),
      .vl_i          (vl_q),
      .vxrm_i        (vxrm_q),
      .commit_rdata_i(csr_commit.rdata),
      .vrf_rdata_i   (csr_vrf.rdata),
      .err_rdata_i   (csr_err.rdata),
      .range_rdata_i (csr_range_rdata),
      .commit_valid_o(csr_commit.valid),
      .vrf_valid_o   (csr_vrf.valid),
      .err_valid_o   (csr_err.valid),
      .range_valid_o (csr_range_valid),
      .addr_o        (csr_addr),
      .wen_o         (csr_wen),
      .wdata_o       (csr_wdata),
      .result_o      (csr_result),
      .vxrm_we_o     (vxrm_we),
      .vxrm_o        (vxrm_new),
      .vstart_we_o   (vstart_we),
      .vstart_o      (vstart_new)
  );

  assign csr_commit.addr  = csr_addr;
  assign csr_commit.wen   = csr_wen;
  assign csr_commit.wdata = csr_wdata;
  assign csr_vrf.addr     = csr_addr;
  assign csr_vrf.wen      = csr_wen;
  assign csr_vrf.wdata    = csr_wdata;
  assign csr_err.addr     = csr_addr;
  assign csr_err.wen      = csr_wen;
  assign csr_err.wdata    = csr_wdata;

  // The range regions use flat ports that exist only in PV-E, so that PV-A and
  // the issue testbench connect nothing new. RANGE_CSR makes their addresses legal.
`ifdef PV_BUILD_E
  assign csr_range_valid_o = csr_range_valid;
  assign csr_range_addr_o  = csr_addr;
  assign csr_range_wen_o   = csr_wen;
  assign csr_range_wdata_o = csr_wdata;
  assign csr_range_rdata   = csr_range_rdata_i;
`else
  assign csr_range_rdata = '0;
  logic unused_range;
  assign unused_range = csr_range_valid;
`endif

  // VECTOR STATE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      vtype_q  <= '{vill: 1'b1, default: '0};
      vl_q     <= '0;
      vstart_q <= '0;
      vxrm_q   <= '0;
    end else if (ctl.restore) begin
      vtype_q  <= ctl.arch_vtype;
      vl_q     <= ctl.arch_vl;
      vstart_q <= ctl.arch_vstart;
    end else if (fire && !stop) begin
      if (head_legal && head.pd.cls == CLS_CFG) begin
        vtype_q  <= head.pd.cfg_vtype;
        vl_q     <= check_q.cfg_vl;
        vstart_q <= '0;
      end else if (head_legal && head.pd.cls == CLS_CSR) begin
        if (vxrm_we) vxrm_q <= vxrm_new;
        if (vstart_we) vstart_q <= vstart_new;
      end else begin
        vstart_q <= '0;
      end
    end
  end

  // The CSR responders answer every address they own, so hit carries no news.
  logic unused_hit;
  assign unused_hit = csr_commit.hit ^ csr_vrf.hit ^ csr_err.hit;

  // FAULT-ONLY-FIRST STALL
  // Dispatch waits until the load's final vl has been restored by commit or
  // the window has drained. window_empty is not trusted in the cycle right
  // after a dispatch, because commit registers the allocation.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ff_busy_q    <= 1'b0;
      dispatched_q <= 1'b0;
    end else begin
      dispatched_q <= fire;
      if (fire && !stop && head_legal && head.pd.is_ff) begin
        ff_busy_q <= 1'b1;
      end else if (ctl.restore || ctl.flush || (ctl.window_empty && !dispatched_q)) begin
        ff_busy_q <= 1'b0;
      end
    end
  end

endmodule
