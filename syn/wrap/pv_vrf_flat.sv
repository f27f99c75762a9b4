// Flat-port wrapper that lets the register file be synthesized and timed alone.
module pv_vrf_flat
  import pv_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_i,
    output logic                                           ready_o,
    input  logic     [ BANKS-1:0][RD_PORTS-1:0]            rd_req_valid_i,
    input  logic     [ BANKS-1:0][RD_PORTS-1:0][ROW_W-1:0] rd_req_row_i,
    output logic     [ BANKS-1:0][RD_PORTS-1:0][ DLEN-1:0] rd_rsp_data_o,
    output logic     [ BANKS-1:0][RD_PORTS-1:0][LANES-1:0] rd_rsp_poison_o,
    input  logic     [ BANKS-1:0]                          wr_valid_i,
    input  logic     [ BANKS-1:0][   ROW_W-1:0]            wr_row_i,
    input  logic     [ BANKS-1:0][    DLEN-1:0]            wr_data_i,
    input  logic     [ BANKS-1:0][  DLEN_B-1:0]            wr_be_i,
    input  logic     [ BANKS-1:0][   LANES-1:0]            wr_poison_i,
    input  logic     [ BANKS-1:0]                          wr_raw_i,
    input  logic     [ BANKS-1:0][   LANES-1:0][ CW_W-1:0] wr_raw_cw_i,
    input  logic     [ BANKS-1:0]                          wr_log_i,
    input  logic     [ BANKS-1:0][  SLOT_W-1:0]            wr_slot_i,
    input  logic     [NUM_FU-1:0]                          mask_req_valid_i,
    input  logic     [NUM_FU-1:0][  ELEM_W-1:0]            mask_req_elem_i,
    output logic     [NUM_FU-1:0][  MASK_W-1:0]            mask_rsp_mask_o,
    output logic     [NUM_FU-1:0]                          mask_rsp_poison_o,
    output logic     [ BANKS-1:0]                          cap_valid_o,
    output logic     [ BANKS-1:0][  SLOT_W-1:0]            cap_slot_o,
    output logic     [ BANKS-1:0][   GRP_W-1:0]            cap_grp_o,
    output logic     [ BANKS-1:0][   LANES-1:0][ CW_W-1:0] cap_cw_o,
    output logic                                           err_valid_o,
    input  logic                                           err_ready_i,
    output err_rec_t                                       err_rec_o,
    input  logic                                           csr_valid_i,
    input  logic     [      11:0]                          csr_addr_i,
    input  logic                                           csr_wen_i,
    input  logic     [  XLEN-1:0]                          csr_wdata_i,
    output logic                                           csr_hit_o,
    output logic     [  XLEN-1:0]                          csr_rdata_o
);
  // INTERFACES
  pv_vrf_rd_if rd ();
  pv_vrf_wr_if wr ();
  pv_mask_if mask ();
  pv_undo_if undo ();
  pv_err_if err ();
  pv_csr_if csr ();

  // FLAT PORTS
  assign rd.req_valid = rd_req_valid_i;
  assign rd.req_row = rd_req_row_i;
  assign rd_rsp_data_o = rd.rsp_data;
  assign rd_rsp_poison_o = rd.rsp_poison;
  assign wr.valid = wr_valid_i;
  assign wr.row = wr_row_i;
  assign wr.data = wr_data_i;
  assign wr.be = wr_be_i;
  assign wr.poison = wr_poison_i;
  assign wr.raw = wr_raw_i;
  assign wr.raw_cw = wr_raw_cw_i;
  assign wr.log = wr_log_i;
  assign wr.slot = wr_slot_i;
  assign mask.req_valid = mask_req_valid_i;
  assign mask.req_elem = mask_req_elem_i;
  assign mask_rsp_mask_o = mask.rsp_mask;
  assign mask_rsp_poison_o = mask.rsp_poison;
  assign cap_valid_o = undo.cap_valid;
  assign cap_slot_o = undo.cap_slot;
  assign cap_grp_o = undo.cap_grp;
  assign cap_cw_o = undo.cap_cw;
  assign err_valid_o = err.valid;
  assign err.ready = err_ready_i;
  assign err_rec_o = err.rec;
  assign csr.valid = csr_valid_i;
  assign csr.addr = csr_addr_i;
  assign csr.wen = csr_wen_i;
  assign csr.wdata = csr_wdata_i;
  assign csr_hit_o = csr.hit;
  assign csr_rdata_o = csr.rdata;

  pv_vrf u_vrf (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .ready_o(ready_o),
      .rd     (rd),
      .wr     (wr),
      .mask   (mask),
      .undo   (undo),
      .err    (err),
      .csr    (csr)
  );

endmodule
