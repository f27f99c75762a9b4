// Mask, index and store data reads of the load-store unit, held in one request register per port.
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

  localparam int PORTS = 2;
  localparam int LD = 0;
  localparam int ST = 1;

  logic                                            ix_store;
  logic         [ MIDS-1:0]                        mid_indexed;

  // Prepared requests
  logic         [PORTS-1:0]                        next_valid;
  logic         [PORTS-1:0][SLOT_W-1:0]            next_slot;
  logic         [PORTS-1:0][       2:0]            next_en;
  logic         [PORTS-1:0][       2:0][GRP_W-1:0] next_grp;
  logic         [PORTS-1:0][       2:0]            next_last;
  logic         [PORTS-1:0]                        next_mask_en;
  lsu_rd_step_t [PORTS-1:0]                        next_step;
  lsu_rd_kind_e                                    st_kind;

  // Held requests
  logic         [PORTS-1:0]                        take;
  logic         [PORTS-1:0]                        fire;
  logic         [PORTS-1:0]                        held;
  logic         [PORTS-1:0]                        drop;
  lsu_rd_step_t [PORTS-1:0]                        held_step;

  // Reads in flight
  logic         [PORTS-1:0][RD_LAT-1:0]            wait_valid;
  logic         [PORTS-1:0][RD_LAT-1:0]            wait_alive;
  lsu_rd_step_t [PORTS-1:0][RD_LAT-1:0]            wait_step;
  logic         [PORTS-1:0]                        rsp;
  logic         [PORTS-1:0]                        rsp_alive;
  lsu_rd_step_t [PORTS-1:0]                        rsp_step;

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
  // read whole before the first index. Store data reads go first, since they
  // belong to an older or the same store.
  always_comb begin
    if (sr_valid_i) st_kind = sr_fill_i ? RD_FILL : RD_PASS;
    else if (ix_req_i && ix_store) st_kind = RD_INDEX;
    else st_kind = RD_MASK;

    next_valid[LD] = (m_req_i && !m_store_i) || (ix_req_i && !ix_store);
    next_slot[LD] = SLOT_W'(m_mid_i);
    next_en[LD] = {2'b00, ix_req_i};
    next_grp[LD] = {{GRP_W{1'b0}}, {GRP_W{1'b0}}, ix_grp_i};
    next_last[LD] = '0;
    next_mask_en[LD] = !ix_req_i;
    next_step[LD] = '{
        kind: (ix_req_i && !ix_store) ? RD_INDEX : RD_MASK,
        mid: m_mid_i,
        lgrp: '0,
        chunk: MCHUNK_W'(m_elem_i >> $clog2(MASK_W))
    };

    next_valid[ST] = sr_valid_i || (m_req_i && m_store_i) || (ix_req_i && ix_store);
    next_slot[ST] = SLOT_W'(sr_valid_i ? sr_mid_i : m_mid_i);
    next_en[ST] = sr_valid_i ? 3'b100 : {1'b0, ix_req_i, 1'b0};
    next_grp[ST] = {sr_grp_i, ix_grp_i, {GRP_W{1'b0}}};
    next_last[ST] = (sr_valid_i && !mid_indexed[sr_mid_i]) ? 3'b100 : 3'b000;
    next_mask_en[ST] = !sr_valid_i && !ix_req_i;
    next_step[ST] = '{
        kind: st_kind,
        mid: sr_valid_i ? sr_mid_i : m_mid_i,
        lgrp: sr_lgrp_i,
        chunk: MCHUNK_W'(m_elem_i >> $clog2(MASK_W))
    };
  end

  assign sr_take_o = take[ST] && sr_valid_i;
  assign m_take_o  = m_store_i ? (take[ST] && !sr_valid_i) : take[LD];
  assign ix_take_o = ix_store ? (take[ST] && !sr_valid_i) : take[LD];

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
  ) u_st (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (squash_valid_i),
      .squash_mask_i   ({SLOTS{squash_mask_i[held_step[ST].mid]}}),
      .next_valid_i    (next_valid[ST]),
      .next_read_i     (1'b1),
      .next_slot_i     (next_slot[ST]),
      .next_en_i       (next_en[ST]),
      .next_grp_i      (next_grp[ST]),
      .next_last_i     (next_last[ST]),
      .next_mask_en_i  (next_mask_en[ST]),
      .next_mask_elem_i(m_elem_i),
      .next_step_i     (next_step[ST]),
      .take_o          (take[ST]),
      .fire_o          (fire[ST]),
      .held_o          (held[ST]),
      .step_o          (held_step[ST]),
      .op              (op_st)
  );

  // ================================================================
  // READS IN FLIGHT
  // ================================================================

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      drop[p] = held[p] && !fire[p] && squash_valid_i && squash_mask_i[held_step[p].mid];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_valid <= '0;
      wait_alive <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        wait_valid[p][0] <= fire[p] || drop[p];
        wait_alive[p][0] <= fire[p];
        for (int i = 1; i < RD_LAT; i++) begin
          wait_valid[p][i] <= wait_valid[p][i-1];
          wait_alive[p][i] <= wait_alive[p][i-1] &&
              !(squash_valid_i && squash_mask_i[wait_step[p][i-1].mid]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PORTS; p++) begin
      wait_step[p][0] <= held_step[p];
      for (int i = 1; i < RD_LAT; i++) wait_step[p][i] <= wait_step[p][i-1];
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rsp[p] = wait_valid[p][RD_LAT-1];
      rsp_step[p] = wait_step[p][RD_LAT-1];
      rsp_alive[p] = wait_alive[p][RD_LAT-1] && !(squash_valid_i && squash_mask_i[rsp_step[p].mid]);
    end
  end

  // ================================================================
  // RESPONSES
  // ================================================================

  // Every taken read comes back as one event to its source, with data only
  // when it was granted and its id is still alive.
  assign m_rsp_o = (rsp[LD] && rsp_step[LD].kind == RD_MASK) ||
      (rsp[ST] && rsp_step[ST].kind == RD_MASK);
  assign m_rsp_idx_o = (rsp[ST] && rsp_step[ST].kind == RD_MASK) ? rsp_step[ST].chunk :
      rsp_step[LD].chunk;
  assign m_rsp_bits_o = (rsp[ST] && rsp_step[ST].kind == RD_MASK) ? op_st.rsp_mask : op_ld.rsp_mask;
  assign m_rsp_poison_o = (rsp[ST] && rsp_step[ST].kind == RD_MASK) ? op_st.rsp_mask_poison :
      op_ld.rsp_mask_poison;

  assign ix_rsp_o = (rsp[LD] && rsp_step[LD].kind == RD_INDEX) ||
      (rsp[ST] && rsp_step[ST].kind == RD_INDEX);
  assign ix_rsp_data_o = ix_store ? op_st.rsp_data[1] : op_ld.rsp_data[0];
  assign ix_rsp_poison_o = ix_store ? op_st.rsp_poison[1] : op_ld.rsp_poison[0];

  assign sr_rsp_o = rsp[ST] && (rsp_step[ST].kind == RD_FILL || rsp_step[ST].kind == RD_PASS);
  assign sr_rsp_fill_o = rsp_step[ST].kind == RD_FILL;
  assign sr_rsp_alive_o = rsp_alive[ST];
  assign sr_rsp_mid_o = rsp_step[ST].mid;
  assign sr_rsp_lgrp_o = rsp_step[ST].lgrp;
  assign sr_rsp_data_o = op_st.rsp_data[2];
  assign sr_rsp_poison_o = op_st.rsp_poison[2];

  logic unused_rsp;
  assign unused_rsp = ^{op_st.rsp_valid, op_ld.rsp_valid, op_st.rsp_data[0], op_st.rsp_poison[0],
                        op_ld.rsp_data[2:1], op_ld.rsp_poison[2:1], rsp_alive[LD]};

endmodule
