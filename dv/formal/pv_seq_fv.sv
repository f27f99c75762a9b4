// Formal harness of the sequencer: operand read grants against older pending writes.
module pv_seq_fv
  import pv_pkg::*;
#(
    localparam int NOPS   = 3,
    localparam int NUM_WB = 5
) (
    input logic clk_i,
    input logic rst_i,

    // DISPATCH AND WINDOW CONTROL
    input logic              disp_valid_i,
    input uop_t              disp_uop_i,
    input logic              mdisp_ready_i,
    input logic [  SLOT_W:0] head_ptr_i,
    input logic              oldest_uc_valid_i,
    input logic [SLOT_W-1:0] oldest_uc_slot_i,
    input logic [ SLOTS-1:0] committed_i,
    input logic              squash_valid_i,
    input logic [SLOT_W-1:0] squash_slot_i,
    input logic [ SLOTS-1:0] squash_mask_i,
    input logic              stop_valid_i,
    input logic [SLOT_W-1:0] stop_slot_i,
    input logic [       3:0] fu_ready_i,

    // UNIT REQUESTS
    input logic [NUM_FU-1:0]                        rd_valid_i,
    input logic [NUM_FU-1:0][SLOT_W-1:0]            rd_slot_i,
    input logic [NUM_FU-1:0][  NOPS-1:0]            rd_en_i,
    input logic [NUM_FU-1:0][  NOPS-1:0][GRP_W-1:0] rd_grp_i,
    input logic [NUM_FU-1:0][  NOPS-1:0]            rd_last_i,
    input logic [NUM_FU-1:0]                        rd_mask_en_i,
    input logic [NUM_FU-1:0][ELEM_W-1:0]            rd_mask_elem_i,
    input logic [NUM_WB-1:0]                        wb_valid_i,
    input logic [NUM_WB-1:0][SLOT_W-1:0]            wb_slot_i,
    input logic [NUM_WB-1:0][ GRP_W-1:0]            wb_grp_i,
    input logic [NUM_WB-1:0]                        wb_last_i,
    input logic [NUM_FU-1:0]                        cpl_valid_i,
    input logic [NUM_FU-1:0][SLOT_W-1:0]            cpl_slot_i,

    // REGISTER FILE AND UNDO LOG
    input logic [               BANKS-1:0][RD_PORTS-1:0][ DLEN-1:0] vrf_data_i,
    input logic [               BANKS-1:0][RD_PORTS-1:0][LANES-1:0] vrf_poison_i,
    input logic [              NUM_FU-1:0][  MASK_W-1:0]            mask_data_i,
    input logic [              NUM_FU-1:0]                          mask_poison_i,
    input logic [$clog2(UNDO_DEPTH+1)-1:0]                          undo_free_i,
    input logic                                                     undo_rst_valid_i,
    input logic [               GRP_W-1:0]                          undo_rst_grp_i,

    // WATCHED PAIR
    input logic [SLOT_W-1:0] watch_slot_i,
    input logic [ GRP_W-1:0] watch_grp_i
);

  // INTERFACES
  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_mdisp_if mdisp ();
  pv_ctl_if ctl ();
  pv_fu_if fu_alu ();
  pv_fu_if fu_mul ();
  pv_fu_if fu_fpu ();
  pv_fu_if fu_perm ();
  pv_opreq_if op_alu ();
  pv_opreq_if op_mul ();
  pv_opreq_if op_fpu ();
  pv_opreq_if op_perm ();
  pv_opreq_if op_ld ();
  pv_opreq_if op_st ();
  pv_wb_if wb_alu ();
  pv_wb_if wb_mul ();
  pv_wb_if wb_fpu ();
  pv_wb_if wb_perm ();
  pv_wb_if wb_ld ();
  pv_cpl_if cpl_alu ();
  pv_cpl_if cpl_mul ();
  pv_cpl_if cpl_fpu ();
  pv_cpl_if cpl_perm ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();
  pv_vrf_rd_if vrf_rd ();
  pv_vrf_wr_if vrf_wr ();
  pv_mask_if mask ();
  pv_undo_if undo ();

  assign disp.valid = disp_valid_i;
  assign disp.uop = disp_uop_i;
  assign mdisp.ready = mdisp_ready_i;

  assign ctl.head_ptr = head_ptr_i;
  for (genvar s = 0; s < SLOTS; s++) begin : g_head_age
    assign ctl.head_age[s] = slot_age(SLOT_W'(s), head_ptr_i[SLOT_W-1:0]);
    for (genvar t = 0; t < SLOTS; t++) begin : g_older
      assign ctl.older[s][t] = slot_age(
          SLOT_W'(t), head_ptr_i[SLOT_W-1:0]
      ) < slot_age(
          SLOT_W'(s), head_ptr_i[SLOT_W-1:0]
      );
    end
  end
  assign ctl.oldest_uc_valid = oldest_uc_valid_i;
  assign ctl.oldest_uc_slot = oldest_uc_slot_i;
  assign ctl.committed = committed_i;
  assign ctl.squash_valid = squash_valid_i;
  assign ctl.squash_slot = squash_slot_i;
  assign ctl.squash_mask = squash_mask_i;
  assign ctl.stop_valid = stop_valid_i;
  assign ctl.stop_slot = stop_slot_i;

  assign fu_alu.ready = fu_ready_i[0];
  assign fu_mul.ready = fu_ready_i[1];
  assign fu_fpu.ready = fu_ready_i[2];
  assign fu_perm.ready = fu_ready_i[3];

  assign vrf_rd.rsp_data = vrf_data_i;
  assign vrf_rd.rsp_poison = vrf_poison_i;
  assign mask.rsp_mask = mask_data_i;
  assign mask.rsp_poison = mask_poison_i;
  assign undo.free_count = undo_free_i;
  assign undo.rst_valid = undo_rst_valid_i;
  assign undo.rst_grp = undo_rst_grp_i;
  assign undo.rst_cw = '0;

  `define PV_FV_OP(IDX, OP) \
  assign OP.req_valid = rd_valid_i[IDX]; \
  assign OP.req_slot = rd_slot_i[IDX]; \
  assign OP.req_en = rd_en_i[IDX]; \
  assign OP.req_grp = rd_grp_i[IDX]; \
  assign OP.req_last = rd_last_i[IDX]; \
  assign OP.req_mask_en = rd_mask_en_i[IDX]; \
  assign OP.req_mask_elem = rd_mask_elem_i[IDX]; \
  assign rd_grant[IDX] = OP.req_grant;

  `define PV_FV_WB(IDX, WB) \
  assign WB.valid = wb_valid_i[IDX]; \
  assign WB.slot = wb_slot_i[IDX]; \
  assign WB.grp = wb_grp_i[IDX]; \
  assign WB.data = '0; \
  assign WB.be = '1; \
  assign WB.poison = '0; \
  assign WB.last = wb_last_i[IDX]; \
  assign wb_grant[IDX] = WB.grant;

  `define PV_FV_CPL(IDX, CPL) \
  assign CPL.valid = cpl_valid_i[IDX]; \
  always_comb begin \
    CPL.cpl = '0; \
    CPL.cpl.slot = cpl_slot_i[IDX]; \
  end

  logic [NUM_FU-1:0] rd_grant;
  logic [NUM_WB-1:0] wb_grant;

  `PV_FV_OP(FU_ALU, op_alu)
  `PV_FV_OP(FU_MUL, op_mul)
  `PV_FV_OP(FU_FPU, op_fpu)
  `PV_FV_OP(FU_PERM, op_perm)
  `PV_FV_OP(FU_LD, op_ld)
  `PV_FV_OP(FU_ST, op_st)

  `PV_FV_WB(FU_ALU, wb_alu)
  `PV_FV_WB(FU_MUL, wb_mul)
  `PV_FV_WB(FU_FPU, wb_fpu)
  `PV_FV_WB(FU_PERM, wb_perm)
  `PV_FV_WB(FU_LD, wb_ld)

  `PV_FV_CPL(FU_ALU, cpl_alu)
  `PV_FV_CPL(FU_MUL, cpl_mul)
  `PV_FV_CPL(FU_FPU, cpl_fpu)
  `PV_FV_CPL(FU_PERM, cpl_perm)
  `PV_FV_CPL(FU_LD, cpl_ld)
  `PV_FV_CPL(FU_ST, cpl_st)

  `undef PV_FV_OP
  `undef PV_FV_WB
  `undef PV_FV_CPL

  pv_seq dut (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .disp    (disp),
      .enter   (enter),
      .mdisp   (mdisp),
      .ctl     (ctl),
      .fu_alu  (fu_alu),
      .fu_mul  (fu_mul),
      .fu_fpu  (fu_fpu),
      .fu_perm (fu_perm),
      .op_alu  (op_alu),
      .op_mul  (op_mul),
      .op_fpu  (op_fpu),
      .op_perm (op_perm),
      .op_ld   (op_ld),
      .op_st   (op_st),
      .wb_alu  (wb_alu),
      .wb_mul  (wb_mul),
      .wb_fpu  (wb_fpu),
      .wb_perm (wb_perm),
      .wb_ld   (wb_ld),
      .cpl_alu (cpl_alu),
      .cpl_mul (cpl_mul),
      .cpl_fpu (cpl_fpu),
      .cpl_perm(cpl_perm),
      .cpl_ld  (cpl_ld),
      .cpl_st  (cpl_st),
      .vrf_rd  (vrf_rd),
      .vrf_wr  (vrf_wr),
      .mask    (mask),
      .undo    (undo)
  );

  // RESET
  // The proof starts in reset and reset is not raised again.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end else begin
      assume (!rst_i);
    end
  end

  // WATCHED SLOT AND GROUP
  // The slot and group are chosen freely in the reset cycle and then held, so
  // the proof covers every pair.
  logic [SLOT_W-1:0] watch_slot;
  logic [ GRP_W-1:0] watch_grp;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      watch_slot <= watch_slot_i;
      watch_grp  <= watch_grp_i;
    end
  end

  // SHADOW PENDING WRITE
  // Set when an instruction whose destination covers the watched group takes
  // the watched slot, cleared by its last write grant of that group, by its
  // completion and by a squash of the slot.
  function automatic logic covers_group(input vreg_range_t range, input logic [GRP_W-1:0] grp);
    int reg_index;
    reg_index = int'(grp) / GROUPS_PER_REG;
    return range.en && reg_index >= int'(range.base) &&
        reg_index < int'(range.base) + int'(range.nregs);
  endfunction

  logic shadow_wr;
  logic shadow_wr_next;

  always_comb begin
    shadow_wr_next = shadow_wr;
    for (int w = 0; w < NUM_WB; w++) begin
      if (wb_grant[w] && wb_last_i[w] && wb_slot_i[w] == watch_slot && wb_grp_i[w] == watch_grp) begin
        shadow_wr_next = 1'b0;
      end
    end
    for (int u = 0; u < NUM_FU; u++) begin
      if (cpl_valid_i[u] && cpl_slot_i[u] == watch_slot) shadow_wr_next = 1'b0;
    end
    if (squash_valid_i && squash_mask_i[watch_slot]) shadow_wr_next = 1'b0;
    if (enter.valid && ctl.tail_ptr[SLOT_W-1:0] == watch_slot) begin
      shadow_wr_next = covers_group(enter.uop.rd_vd, watch_grp);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) shadow_wr <= 1'b0;
    else shadow_wr <= shadow_wr_next;
  end

  // CHAINING ORDER
  // No read of the watched group, and no mask read when it is a v0 group, is
  // granted to a slot younger than the watched slot while the write is pending.
  // The proof is split in two. The grant half shows that a granted read meets
  // no pending-write bit of an older slot in the sequencer's own masks, and
  // the pending half shows that those masks hold the shadow bit. Together
  // they give the property for the shadow bit, which the Verilator checker
  // states directly.
  logic grant_ok;

  always_comb begin
    grant_ok = 1'b1;
    for (int r = 0; r < NUM_FU; r++) begin
      logic older;
      older = SLOT_W'(watch_slot - head_ptr_i[SLOT_W-1:0]) <
          SLOT_W'(rd_slot_i[r] - head_ptr_i[SLOT_W-1:0]);
      if (rd_grant[r] && older && dut.pend_wr_q[watch_slot][watch_grp]) begin
        for (int i = 0; i < NOPS; i++) begin
          if (rd_en_i[r][i] && rd_grp_i[r][i] == watch_grp) grant_ok = 1'b0;
        end
        if (rd_mask_en_i[r] && int'(watch_grp) < GROUPS_PER_REG) grant_ok = 1'b0;
      end
    end
  end

`ifdef PV_FV_CHAIN_GRANT
  always_comb begin
    if (!rst_i) a_chain_grant : assert (grant_ok);
  end
`endif

`ifdef PV_FV_CHAIN_PENDING
  always_comb begin
    if (!rst_i && shadow_wr) a_chain_pending : assert (dut.pend_wr_q[watch_slot][watch_grp]);
  end
`endif

endmodule
