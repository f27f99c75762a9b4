// Cover points of the issue queue and core kills.
module pv_issue_cov (
    input logic clk_i,
    input logic rst_i,
    input logic queue_full,
    input logic kill_valid_i,
    input logic commit_valid_i
);

  // QUEUE AND KILLS
  covergroup cg_issue @(posedge clk_i);
    cp_full: coverpoint queue_full iff (!rst_i) {bins full = {1'b1};}
    cp_kill: coverpoint kill_valid_i iff (!rst_i) {bins kill = {1'b1};}
    cp_commit: coverpoint commit_valid_i iff (!rst_i && kill_valid_i) {bins with_kill = {1'b1};}
  endgroup

  cg_issue u_issue = new();

endmodule

bind pv_issue pv_issue_cov u_issue_cov (
    .clk_i         (clk_i),
    .rst_i         (rst_i),
    .queue_full    (count_q == count_t'(IQ_DEPTH)),
    .kill_valid_i  (kill_valid_i),
    .commit_valid_i(commit_valid_i)
);
