// Cover points of the AXI trackers, buffers and bus errors.
module pv_axi_cov (
    input logic clk_i,
    input logic rst_i,
    input logic squash_valid,
    input logic reads_outstanding,
    input logic load_buffer_full,
    input logic read_bursts_full,
    input logic write_bursts_full,
    input logic store_buffer_full,
    input logic read_error,
    input logic write_error
);

  // FULL BUFFERS
  covergroup cg_axi_full @(posedge clk_i);
    cp_load_buffer: coverpoint load_buffer_full iff (!rst_i) {bins full = {1'b1};}
    cp_read_bursts: coverpoint read_bursts_full iff (!rst_i) {bins full = {1'b1};}
    cp_write_bursts: coverpoint write_bursts_full iff (!rst_i) {bins full = {1'b1};}
    cp_store_buffer: coverpoint store_buffer_full iff (!rst_i) {bins full = {1'b1};}
  endgroup

  // SQUASH WITH READS OUTSTANDING
  covergroup cg_axi_squash @(posedge clk_i);
    cp_reads: coverpoint reads_outstanding iff (!rst_i && squash_valid) {
      bins none = {1'b0};
      bins outstanding = {1'b1};
    }
    cp_buffer: coverpoint load_buffer_full iff (!rst_i && squash_valid) {
      bins space = {1'b0};
      bins full = {1'b1};
    }
    x_reads_buffer: cross cp_reads, cp_buffer;
  endgroup

  // BUS ERRORS
  covergroup cg_axi_error @(posedge clk_i);
    cp_read: coverpoint read_error iff (!rst_i) {bins error = {1'b1};}
    cp_write: coverpoint write_error iff (!rst_i) {bins error = {1'b1};}
  endgroup

  cg_axi_full u_full = new();
  cg_axi_squash u_squash = new();
  cg_axi_error u_error = new();

endmodule

bind pv_axi pv_axi_cov u_axi_cov (
    .clk_i            (clk_i),
    .rst_i            (rst_i),
    .squash_valid     (ctl.squash_valid),
    .reads_outstanding(rt_count != '0),
    .load_buffer_full (lb_space == '0),
    .read_bursts_full (rt_count == (BURST_W + 1)'(BURSTS)),
    .write_bursts_full(aq_count == (BURST_W + 1)'(BURSTS)),
    .store_buffer_full(db_count == (DB_W + 1)'(DB_DEPTH)),
    .read_error       (m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i[1]),
    .write_error      (m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1])
);
