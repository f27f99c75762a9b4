// Cover points of the TCM port queues and errors.
module pv_tcm_cov (
    input logic clk_i,
    input logic rst_i,
    input logic squash_valid,
    input logic reads_outstanding,
    input logic pending_full,
    input logic read_buffer_full,
    input logic store_bursts_full,
    input logic store_buffer_full,
    input logic read_error,
    input logic write_error
);

  // FULL BUFFERS
  covergroup cg_tcm_full @(posedge clk_i);
    cp_pending: coverpoint pending_full iff (!rst_i) {bins full = {1'b1};}
    cp_read_buffer: coverpoint read_buffer_full iff (!rst_i) {bins full = {1'b1};}
    cp_store_bursts: coverpoint store_bursts_full iff (!rst_i) {bins full = {1'b1};}
    cp_store_buffer: coverpoint store_buffer_full iff (!rst_i) {bins full = {1'b1};}
  endgroup

  // SQUASH WITH READS OUTSTANDING
  covergroup cg_tcm_squash @(posedge clk_i);
    cp_reads: coverpoint reads_outstanding iff (!rst_i && squash_valid) {
      bins none = {1'b0};
      bins outstanding = {1'b1};
    }
  endgroup

  // TCM ERRORS
  covergroup cg_tcm_error @(posedge clk_i);
    cp_read: coverpoint read_error iff (!rst_i) {bins error = {1'b1};}
    cp_write: coverpoint write_error iff (!rst_i) {bins error = {1'b1};}
  endgroup

  cg_tcm_full u_full = new();
  cg_tcm_squash u_squash = new();
  cg_tcm_error u_error = new();

endmodule

bind pv_tcm pv_tcm_cov u_tcm_cov (
    .clk_i            (clk_i),
    .rst_i            (rst_i),
    .squash_valid     (ctl.squash_valid),
    .reads_outstanding(rd_bursts != '0),
    .pending_full     (pq_count == (PEND_W + 1)'(PENDING)),
    .read_buffer_full (rb_count == (RB_W + 1)'(RB_DEPTH)),
    .store_bursts_full(u_st.aq_count >= BURSTS),
    .store_buffer_full(u_st.db_count >= DB_DEPTH),
    .read_error       (tcm_rsp_valid_i && tcm_rsp_err_i && rsp_read),
    .write_error      (tcm_rsp_valid_i && tcm_rsp_err_i && rsp_write)
);
