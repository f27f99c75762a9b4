// Mask, index and store data reads of the load-store unit, presented from request registers.
module pv_lsu_opreq
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            squash_valid_i,
    input logic [MIDS-1:0] squash_mask_i,

    // ENTRY
    input logic             accept_i,
    input logic [MID_W-1:0] accept_mid_i,
    input logic             accept_store_i,
    input logic             accept_indexed_i,

    // MASK READS
    input  logic                m_req_i,
    input  logic                m_store_i,
    input  logic [   MID_W-1:0] m_mid_i,
    input  logic [  ELEM_W-1:0] m_elem_i,
    output logic                m_take_o,
    output logic                m_rsp_o,
    output logic [MCHUNK_W-1:0] m_rsp_idx_o,
    output logic [  MASK_W-1:0] m_rsp_bits_o,
    output logic                m_rsp_poison_o,

    // INDEX READS
    input  logic             ix_req_i,
    input  logic [GRP_W-1:0] ix_grp_i,
    output logic             ix_take_o,
    output logic             ix_rsp_o,
    output logic [ DLEN-1:0] ix_rsp_data_o,
    output logic [LANES-1:0] ix_rsp_poison_o,

    // STORE DATA READS
    input  logic              sr_valid_i,
    input  logic              sr_fill_i,       // field group of a segment store
    input  logic [ MID_W-1:0] sr_mid_i,
    input  logic [ GRP_W-1:0] sr_grp_i,
    input  logic [LGRP_W-1:0] sr_lgrp_i,
    output logic              sr_take_o,
    output logic              sr_rsp_o,
    output logic              sr_rsp_fill_o,
    output logic              sr_rsp_alive_o,
    output logic [ MID_W-1:0] sr_rsp_mid_o,
    output logic [LGRP_W-1:0] sr_rsp_lgrp_o,
    output logic [  DLEN-1:0] sr_rsp_data_o,
    output logic [ LANES-1:0] sr_rsp_poison_o,

    pv_opreq_if.fu op_ld,
    pv_opreq_if.fu op_st
);

  // One request register for each source group: mask and index reads on the
  // load port (LD) and on the store port (SC), and store data reads (SD).
  localparam int REGS = 3;
  localparam int LD = 0;
  localparam int SC = 1;
  localparam int SD = 2;

  logic                                           ix_store;
  logic         [MIDS-1:0]                        mid_indexed;

  // Prepared requests
  logic         [REGS-1:0]                        next_valid;
  logic         [REGS-1:0][SLOT_W-1:0]            next_slot;
  logic         [REGS-1:0][       2:0]            next_en;
  logic         [REGS-1:0][       2:0][GRP_W-1:0] next_grp;
  logic         [REGS-1:0][       2:0]            next_last;
  logic         [REGS-1:0]                        next_mask_en;
  lsu_rd_step_t [REGS-1:0]                        next_step;
  lsu_rd_kind_e                                   agen_kind;

  // Held requests
  logic         [REGS-1:0]                        take;
  logic         [REGS-1:0]                        fire;
  logic         [REGS-1:0]                        held;
  logic         [REGS-1:0]                        drop;
  lsu_rd_step_t [REGS-1:0]                        held_step;

  // Reads in flight
  logic         [REGS-1:0][RD_LAT-1:0]            wait_valid;
  logic         [REGS-1:0][RD_LAT-1:0]            wait_alive;
  lsu_rd_step_t [REGS-1:0][RD_LAT-1:0]            wait_step;
  logic         [REGS-1:0]                        rsp;
  logic         [REGS-1:0]                        rsp_alive;
  lsu_rd_step_t [REGS-1:0]                        rsp_step;

  pv_opreq_if req_sc ();
  pv_opreq_if req_sd ();

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ix_store <= 1'b0;
    end else if (accept_i && accept_indexed_i) begin
      ix_store <= accept_store_i;
    end
  end

  // An indexed store may hold its index and its data in one group, so its
  // data reads leave the pending-read bits to its completion.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mid_indexed <= '0;
    end else if (accept_i) begin
      mid_indexed[accept_mid_i] <= accept_indexed_i;
    end
  end

  // ================================================================
  // NEXT REQUESTS
  // ================================================================

  // Mask and index reads of one access never overlap, because the mask is
  // read whole before the first index.
  always_comb begin
    agen_kind = ix_req_i ? RD_INDEX : RD_MASK;

    next_valid[LD] = (m_req_i && !m_store_i) || (ix_req_i && !ix_store);
    next_valid[SC] = (m_req_i && m_store_i) || (ix_req_i && ix_store);
    for (int r = LD; r <= SC; r++) begin
      next_slot[r] = SLOT_W'(m_mid_i);
      next_last[r] = '0;
      next_mask_en[r] = !ix_req_i;
      next_step[r] = '{
          kind: agen_kind,
          mid: m_mid_i,
          lgrp: '0,
          chunk: MCHUNK_W'(m_elem_i >> $clog2(MASK_W))
      };
    end
    next_en[LD] = {2'b00, ix_req_i};
    next_grp[LD] = {{GRP_W{1'b0}}, {GRP_W{1'b0}}, ix_grp_i};
    next_en[SC] = {1'b0, ix_req_i, 1'b0};
    next_grp[SC] = {{GRP_W{1'b0}}, ix_grp_i, {GRP_W{1'b0}}};

    next_valid[SD] = sr_valid_i;
    next_slot[SD] = SLOT_W'(sr_mid_i);
    next_en[SD] = 3'b100;
    next_grp[SD] = {sr_grp_i, {GRP_W{1'b0}}, {GRP_W{1'b0}}};
    next_last[SD] = mid_indexed[sr_mid_i] ? 3'b000 : 3'b100;
    next_mask_en[SD] = 1'b0;
    next_step[SD] = '{
        kind: sr_fill_i ? RD_FILL : RD_PASS,
        mid: sr_mid_i,
        lgrp: sr_lgrp_i,
        chunk: '0
    };
  end

  assign sr_take_o = take[SD];
  assign m_take_o  = m_req_i && (m_store_i ? take[SC] : take[LD]);
  assign ix_take_o = ix_req_i && (ix_store ? take[SC] : take[LD]);

  // ================================================================
  // REQUEST REGISTERS
  // ================================================================

  // A held request of a squashed id is dropped, and it still returns an
  // event to its source so that the source's count of reads comes back.
  pv_common_opreq #(
      .step_t(lsu_rd_step_t)
  ) u_ld (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (squash_valid_i),
      .squash_mask_i   ({SLOTS{squash_mask_i[held_step[LD].mid]}}),
      .next_valid_i    (next_valid[LD]),
      .next_read_i     (1'b1),
      .next_slot_i     (next_slot[LD]),
      .next_en_i       (next_en[LD]),
      .next_grp_i      (next_grp[LD]),
      .next_last_i     (next_last[LD]),
      .next_mask_en_i  (next_mask_en[LD]),
      .next_mask_elem_i(m_elem_i),
      .next_step_i     (next_step[LD]),
      .take_o          (take[LD]),
      .fire_o          (fire[LD]),
      .held_o          (held[LD]),
      .step_o          (held_step[LD]),
      .op              (op_ld)
  );

  pv_common_opreq #(
      .step_t(lsu_rd_step_t)
  ) u_sc (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (squash_valid_i),
      .squash_mask_i   ({SLOTS{squash_mask_i[held_step[SC].mid]}}),
      .next_valid_i    (next_valid[SC]),
      .next_read_i     (1'b1),
      .next_slot_i     (next_slot[SC]),
      .next_en_i       (next_en[SC]),
      .next_grp_i      (next_grp[SC]),
      .next_last_i     (next_last[SC]),
      .next_mask_en_i  (next_mask_en[SC]),
      .next_mask_elem_i(m_elem_i),
      .next_step_i     (next_step[SC]),
      .take_o          (take[SC]),
      .fire_o          (fire[SC]),
      .held_o          (held[SC]),
      .step_o          (held_step[SC]),
      .op              (req_sc)
  );

  pv_common_opreq #(
      .step_t(lsu_rd_step_t)
  ) u_sd (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (squash_valid_i),
      .squash_mask_i   ({SLOTS{squash_mask_i[held_step[SD].mid]}}),
      .next_valid_i    (next_valid[SD]),
      .next_read_i     (1'b1),
      .next_slot_i     (next_slot[SD]),
      .next_en_i       (next_en[SD]),
      .next_grp_i      (next_grp[SD]),
      .next_last_i     (next_last[SD]),
      .next_mask_en_i  (next_mask_en[SD]),
      .next_mask_elem_i('0),
      .next_step_i     (next_step[SD]),
      .take_o          (take[SD]),
      .fire_o          (fire[SD]),
      .held_o          (held[SD]),
      .step_o          (held_step[SD]),
      .op              (req_sd)
  );

  // STORE PORT
  // Store data reads belong to an older or the same store, so their register
  // is presented first. A younger mask or index read that waits in its own
  // register can then never hold back the data of an older store. The select
  // is the held bit alone, which keeps the squash out of the request fields
  // in front of the read grant. A squashed data read therefore hides the
  // other register for its one cycle, which holds a read of the same or a
  // younger store and is squashed with it.
  assign op_st.req_valid     = held[SD] ? req_sd.req_valid : req_sc.req_valid;
  assign op_st.req_slot      = held[SD] ? req_sd.req_slot : req_sc.req_slot;
  assign op_st.req_en        = held[SD] ? req_sd.req_en : req_sc.req_en;
  assign op_st.req_grp       = held[SD] ? req_sd.req_grp : req_sc.req_grp;
  assign op_st.req_last      = held[SD] ? req_sd.req_last : req_sc.req_last;
  assign op_st.req_mask_en   = held[SD] ? req_sd.req_mask_en : req_sc.req_mask_en;
  assign op_st.req_mask_elem = req_sc.req_mask_elem;
  assign req_sd.req_grant    = op_st.req_grant && held[SD];
  assign req_sc.req_grant    = op_st.req_grant && !held[SD];

  // ================================================================
  // READS IN FLIGHT
  // ================================================================

  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      drop[r] = held[r] && !fire[r] && squash_valid_i && squash_mask_i[held_step[r].mid];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_valid <= '0;
      wait_alive <= '0;
    end else begin
      for (int r = 0; r < REGS; r++) begin
        wait_valid[r][0] <= fire[r] || drop[r];
        wait_alive[r][0] <= fire[r];
        for (int i = 1; i < RD_LAT; i++) begin
          wait_valid[r][i] <= wait_valid[r][i-1];
          wait_alive[r][i] <= wait_alive[r][i-1] &&
              !(squash_valid_i && squash_mask_i[wait_step[r][i-1].mid]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < REGS; r++) begin
      wait_step[r][0] <= held_step[r];
      for (int i = 1; i < RD_LAT; i++) wait_step[r][i] <= wait_step[r][i-1];
    end
  end

  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      rsp[r] = wait_valid[r][RD_LAT-1];
      rsp_step[r] = wait_step[r][RD_LAT-1];
      rsp_alive[r] = wait_alive[r][RD_LAT-1] && !(squash_valid_i && squash_mask_i[rsp_step[r].mid]);
    end
  end

  // ================================================================
  // RESPONSES
  // ================================================================

  // Every taken read comes back as one event to its source, with data only
  // when it was granted and its id is still alive.
  assign m_rsp_o = (rsp[LD] && rsp_step[LD].kind == RD_MASK) ||
      (rsp[SC] && rsp_step[SC].kind == RD_MASK);
  assign m_rsp_idx_o = (rsp[SC] && rsp_step[SC].kind == RD_MASK) ? rsp_step[SC].chunk :
      rsp_step[LD].chunk;
  assign m_rsp_bits_o = (rsp[SC] && rsp_step[SC].kind == RD_MASK) ? op_st.rsp_mask : op_ld.rsp_mask;
  assign m_rsp_poison_o = (rsp[SC] && rsp_step[SC].kind == RD_MASK) ? op_st.rsp_mask_poison :
      op_ld.rsp_mask_poison;

  assign ix_rsp_o = (rsp[LD] && rsp_step[LD].kind == RD_INDEX) ||
      (rsp[SC] && rsp_step[SC].kind == RD_INDEX);
  assign ix_rsp_data_o = ix_store ? op_st.rsp_data[1] : op_ld.rsp_data[0];
  assign ix_rsp_poison_o = ix_store ? op_st.rsp_poison[1] : op_ld.rsp_poison[0];

  assign sr_rsp_o = rsp[SD];
  assign sr_rsp_fill_o = rsp_step[SD].kind == RD_FILL;
  assign sr_rsp_alive_o = rsp_alive[SD];
  assign sr_rsp_mid_o = rsp_step[SD].mid;
  assign sr_rsp_lgrp_o = rsp_step[SD].lgrp;
  assign sr_rsp_data_o = op_st.rsp_data[2];
  assign sr_rsp_poison_o = op_st.rsp_poison[2];

  // The local request interfaces carry no data back.
  assign req_sc.rsp_valid = 1'b0;
  assign req_sc.rsp_data = '0;
  assign req_sc.rsp_poison = '0;
  assign req_sc.rsp_mask = '0;
  assign req_sc.rsp_mask_poison = 1'b0;
  assign req_sd.rsp_valid = 1'b0;
  assign req_sd.rsp_data = '0;
  assign req_sd.rsp_poison = '0;
  assign req_sd.rsp_mask = '0;
  assign req_sd.rsp_mask_poison = 1'b0;

  logic unused_rsp;
  assign unused_rsp = ^{op_st.rsp_valid, op_ld.rsp_valid, op_st.rsp_data[0], op_st.rsp_poison[0],
                        op_ld.rsp_data[2:1], op_ld.rsp_poison[2:1], rsp_alive[LD], rsp_alive[SC],
                        req_sd.req_mask_elem, rsp_step[SD].chunk};

endmodule
