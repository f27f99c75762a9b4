// Mask, index and store data reads of the load-store unit onto its two operand ports.
module pv_lsu_opreq
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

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
    output logic                m_grant_o,
    output logic                m_rsp_o,
    output logic [MCHUNK_W-1:0] m_rsp_idx_o,
    output logic [  MASK_W-1:0] m_rsp_bits_o,
    output logic                m_rsp_poison_o,

    // INDEX READS
    input  logic             ix_req_i,
    input  logic [GRP_W-1:0] ix_grp_i,
    output logic             ix_grant_o,
    output logic             ix_rsp_o,
    output logic [ DLEN-1:0] ix_rsp_data_o,
    output logic [LANES-1:0] ix_rsp_poison_o,

    // STORE DATA READS
    input  logic             sr_valid_i,
    input  logic [MID_W-1:0] sr_mid_i,
    input  logic [GRP_W-1:0] sr_grp_i,
    output logic             sr_grant_o,
    output logic             sr_rsp_o,
    output logic [ DLEN-1:0] sr_rsp_data_o,
    output logic [LANES-1:0] sr_rsp_poison_o,

    pv_opreq_if.fu op_ld,
    pv_opreq_if.fu op_st
);

  logic                          ix_store;
  logic [MIDS-1:0]               mid_indexed;
  logic [     1:0]               ld_tag_mask;
  logic [     1:0]               ld_tag_index;
  logic [     1:0][MCHUNK_W-1:0] ld_tag_idx;
  logic [     1:0]               st_tag_mask;
  logic [     1:0]               st_tag_sr;
  logic [     1:0]               st_tag_index;
  logic [     1:0][MCHUNK_W-1:0] st_tag_idx;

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

  // OPERAND PORTS
  // Mask and index reads of one access never overlap, because the mask is
  // read whole before the first index. Store data reads go first, since they
  // belong to an older or the same store.
  assign op_ld.req_valid = (m_req_i && !m_store_i) || (ix_req_i && !ix_store);
  assign op_ld.req_slot = SLOT_W'(m_mid_i);
  assign op_ld.req_en = {2'b00, ix_req_i};
  assign op_ld.req_grp = {{GRP_W{1'b0}}, {GRP_W{1'b0}}, ix_grp_i};
  assign op_ld.req_last = '0;
  assign op_ld.req_mask_en = !ix_req_i;
  assign op_ld.req_mask_elem = m_elem_i;

  assign op_st.req_valid = sr_valid_i || (m_req_i && m_store_i) || (ix_req_i && ix_store);
  assign op_st.req_slot = SLOT_W'(sr_valid_i ? sr_mid_i : m_mid_i);
  assign op_st.req_en = sr_valid_i ? 3'b100 : {1'b0, ix_req_i, 1'b0};
  assign op_st.req_grp = {sr_grp_i, ix_grp_i, {GRP_W{1'b0}}};
  assign op_st.req_last = (sr_valid_i && !mid_indexed[sr_mid_i]) ? 3'b100 : 3'b000;
  assign op_st.req_mask_en = !sr_valid_i && !ix_req_i;
  assign op_st.req_mask_elem = m_elem_i;

  assign sr_grant_o = op_st.req_grant && sr_valid_i;
  assign m_grant_o = m_store_i ? (op_st.req_grant && !sr_valid_i) : op_ld.req_grant;
  assign ix_grant_o = ix_store ? (op_st.req_grant && !sr_valid_i) : op_ld.req_grant;

  // RESPONSE TAGS
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ld_tag_mask  <= '0;
      st_tag_mask  <= '0;
      st_tag_sr    <= '0;
      ld_tag_index <= '0;
      st_tag_index <= '0;
    end else begin
      ld_tag_index <= {ld_tag_index[0], ix_grant_o && ix_req_i && !ix_store};
      st_tag_index <= {st_tag_index[0], ix_grant_o && ix_req_i && ix_store};
      ld_tag_mask  <= {ld_tag_mask[0], op_ld.req_grant && m_req_i && !m_store_i};
      st_tag_mask  <= {st_tag_mask[0], op_st.req_grant && !sr_valid_i && m_req_i && m_store_i};
      st_tag_sr    <= {st_tag_sr[0], sr_grant_o};
    end
  end

  always_ff @(posedge clk_i) begin
    ld_tag_idx <= {ld_tag_idx[0], MCHUNK_W'(m_elem_i >> $clog2(MASK_W))};
    st_tag_idx <= {st_tag_idx[0], MCHUNK_W'(m_elem_i >> $clog2(MASK_W))};
  end

  assign m_rsp_o = m_store_i ? (op_st.rsp_valid && st_tag_mask[1])
                             : (op_ld.rsp_valid && ld_tag_mask[1]);
  assign m_rsp_idx_o = m_store_i ? st_tag_idx[1] : ld_tag_idx[1];
  assign m_rsp_bits_o = m_store_i ? op_st.rsp_mask : op_ld.rsp_mask;
  assign m_rsp_poison_o = m_store_i ? op_st.rsp_mask_poison : op_ld.rsp_mask_poison;

  assign ix_rsp_o = ix_store ? (op_st.rsp_valid && st_tag_index[1])
                             : (op_ld.rsp_valid && ld_tag_index[1]);
  assign ix_rsp_data_o = ix_store ? op_st.rsp_data[1] : op_ld.rsp_data[0];
  assign ix_rsp_poison_o = ix_store ? op_st.rsp_poison[1] : op_ld.rsp_poison[0];

  assign sr_rsp_o = op_st.rsp_valid && st_tag_sr[1];
  assign sr_rsp_data_o = op_st.rsp_data[2];
  assign sr_rsp_poison_o = op_st.rsp_poison[2];

  logic unused_rsp;
  assign unused_rsp = ^{op_st.rsp_data[0], op_st.rsp_poison[0], op_ld.rsp_data[2:1],
                        op_ld.rsp_poison[2:1]};

endmodule
