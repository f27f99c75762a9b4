// Cover points of the full issue queue, dispatch queue and window.
module pv_seq_cov (
    input logic clk_i,
    input logic rst_i,
    input logic window_full,
    input logic dispatch_queue_full
);

  // FULL QUEUES
  covergroup cg_seq_full @(posedge clk_i);
    cp_window: coverpoint window_full iff (!rst_i) {bins full = {1'b1};}
    cp_dispatch_queue: coverpoint dispatch_queue_full iff (!rst_i) {bins full = {1'b1};}
    x_both: cross cp_window, cp_dispatch_queue;
  endgroup

  cg_seq_full u_full = new();

endmodule

bind pv_seq pv_seq_cov u_seq_cov (
    .clk_i              (clk_i),
    .rst_i              (rst_i),
    .window_full        (window_full),
    .dispatch_queue_full(dq_full)
);
