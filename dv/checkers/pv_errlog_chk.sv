// Assertions on the error log FIFO and its source arbitration.
module pv_errlog_chk
  import pv_pkg::*;
(
    input logic       clk_i,
    input logic       rst_i,
    input logic [2:0] src_valid,
    input logic [2:0] src_ready,
    input logic       fifo_push,
    input logic       fifo_pop,
    input logic       fifo_full,
    input logic       fifo_empty,
    input logic [3:0] fifo_count,
    input logic [3:0] irq_count,
    input logic       drop,
    input logic       uncorrectable,
    input logic       err_irq_o
);

  localparam int DEPTH = 8;
  localparam int RESERVED = 2;

  // FIFO SANITY
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) fifo_count <= 4'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (rst_i) fifo_push |-> !fifo_full);

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (rst_i) fifo_pop |-> !fifo_empty);

  a_irq_count :
  assert property (@(posedge clk_i) disable iff (rst_i) irq_count <= fifo_count);

  a_drop_no_push :
  assert property (@(posedge clk_i) disable iff (rst_i) drop |-> !fifo_push);

  // Only uncorrectable register-file records enter the reserved places
  a_reserved :
  assert property (@(posedge clk_i) disable iff (rst_i)
      fifo_push && !uncorrectable |-> fifo_count - 4'(fifo_pop) < 4'(DEPTH - RESERVED));

  // ARBITRATION
  a_one_taken :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(src_valid & src_ready));

  a_priority :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (src_ready[1] && src_valid[1] |-> !src_valid[0]) and
      (src_ready[2] && src_valid[2] |-> src_valid[1:0] == '0));

  a_no_stall :
  assert property (@(posedge clk_i) disable iff (rst_i) src_valid[0] && !fifo_pop |-> src_ready[0]);

  // INTERRUPT IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> !err_irq_o);

endmodule

bind pv_errlog pv_errlog_chk u_errlog_chk (
    .clk_i        (clk_i),
    .rst_i        (rst_i),
    .src_valid    ({src_mem.valid, src_lsu.valid, src_vrf.valid}),
    .src_ready    ({src_mem.ready, src_lsu.ready, src_vrf.ready}),
    .fifo_push    (fifo_push),
    .fifo_pop     (fifo_pop),
    .fifo_full    (fifo_full),
    .fifo_empty   (fifo_empty),
    .fifo_count   (u_fifo.count),
    .irq_count    (irq_count),
    .drop         (drop),
    .uncorrectable(uncorrectable),
    .err_irq_o    (err_irq_o)
);
