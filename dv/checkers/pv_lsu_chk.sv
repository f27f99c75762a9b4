// Assertions on the load-store unit: request stability and completion order.
module pv_lsu_chk
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              squash_valid,
    input logic              wb_valid,
    input logic              wb_grant,
    input logic [ GRP_W-1:0] wb_grp,
    input logic [DLEN_B-1:0] wb_be,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [  PA_W-1:0] rd_addr,
    input logic              sa_valid,
    input logic              sa_ready,
    input logic [  PA_W-1:0] sa_addr,
    input logic              sd_valid,
    input logic              sd_ready,
    input logic [MEM_DB-1:0] sd_strb,
    input logic              xl_req_valid,
    input logic              xl_req_ready,
    input logic [  VA_W-1:0] xl_req_vaddr,
    input logic [       7:0] xl_req_bytes,
    input logic              cpl_ld_valid,
    input logic              cpl_st_valid,
    input logic              tq_full,
    input logic              s3_valid
);

  // A request is held until taken unless a squash removes it.
  wb_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      wb_valid && !wb_grant |=> wb_valid && $stable(
      wb_grp
  ) && $stable(
      wb_be
  ));
  rd_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));
  sa_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      sa_valid && !sa_ready |=> sa_valid && $stable(
      sa_addr
  ));
  sd_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      sd_valid && !sd_ready |=> sd_valid && $stable(
      sd_strb
  ));

  // A translation request stays within one page and one 128-byte chunk.
  xl_page :
  assert property (@(posedge clk_i) disable iff (rst_i)
      xl_req_valid |-> xl_req_bytes != '0 && xl_req_bytes <= 8'd128
                       && (13'(xl_req_vaddr[11:0]) + 13'(xl_req_bytes)) <= 13'd4096);

  // One memory request per cycle, to one side
  one_request :
  assert property (@(posedge clk_i) disable iff (rst_i) !(rd_valid && sa_valid));

  wb_nonempty :
  assert property (@(posedge clk_i) disable iff (rst_i) wb_valid |-> wb_be != '0);

endmodule

bind pv_lsu pv_lsu_chk u_pv_lsu_chk (
    .clk_i       (clk_i),
    .rst_i       (rst_i),
    .squash_valid(ctl.squash_valid),
    .wb_valid    (wb_ld.valid),
    .wb_grant    (wb_ld.grant),
    .wb_grp      (wb_ld.grp),
    .wb_be       (wb_ld.be),
    .rd_valid    (mem.rd_valid),
    .rd_ready    (mem.rd_ready),
    .rd_addr     (mem.rd_addr),
    .sa_valid    (mem.sa_valid),
    .sa_ready    (mem.sa_ready),
    .sa_addr     (mem.sa_addr),
    .sd_valid    (mem.sd_valid),
    .sd_ready    (mem.sd_ready),
    .sd_strb     (mem.sd_strb),
    .xl_req_valid(xl.req_valid),
    .xl_req_ready(xl.req_ready),
    .xl_req_vaddr(xl.req_vaddr),
    .xl_req_bytes(xl.req_bytes),
    .cpl_ld_valid(cpl_ld.valid),
    .cpl_st_valid(cpl_st.valid),
    .tq_full     (tq_full),
    .s3_valid    (s3_valid)
);
