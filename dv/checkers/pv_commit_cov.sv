// Cover points of traps, interrupts, squashes and the undo log.
module pv_commit_cov
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              event_now,
    input logic [       1:0] event_status,
    input logic [       5:0] event_cause,
    input logic              event_slotted,
    input logic              disp_fire,
    input logic              disp_irq,
    input logic              squash_now,
    input logic [ SLOTS-1:0] restore_from,
    input logic              undo_full,
    input logic              response_queue_full,
    input logic              fence_ack_o
);

  logic taken;
  logic restores;

  assign taken    = !rst_i && event_now;
  assign restores = restore_from != '0;

  // TRAPS AND INTERRUPTS AT THE COMMIT POINT
  // An event of an instruction that holds no slot was taken in the dispatch queue.
  covergroup cg_commit_event @(posedge clk_i);
    cp_status: coverpoint event_status iff (taken) {
      bins trap = {RET_TRAP};
      bins interrupted = {RET_INTERRUPTED};
    }
    cp_place: coverpoint event_slotted iff (taken) {
      bins queue = {1'b0};
      bins window = {1'b1};
    }
    cp_cause: coverpoint event_cause iff (taken && event_status == RET_TRAP) {
      bins illegal = {6'd2};
      bins load_access = {6'd5};
      bins store_access = {6'd7};
      bins load_page = {6'd13};
      bins store_page = {6'd15};
      bins poison = {6'd19};
    }
    x_status_place: cross cp_status, cp_place;
  endgroup

  // INTERRUPT BEFORE AN INSTRUCTION STARTS
  covergroup cg_commit_stop_before_start @(posedge clk_i);
    cp_stop: coverpoint disp_irq iff (!rst_i && disp_fire) {bins stopped = {1'b1};}
  endgroup

  // SQUASH AND UNDO
  covergroup cg_commit_squash @(posedge clk_i);
    cp_restore: coverpoint restores iff (!rst_i && squash_now) {
      bins no_undo = {1'b0};
      bins undo = {1'b1};
    }
    cp_undo_full: coverpoint undo_full iff (!rst_i) {bins full = {1'b1};}
    cp_response_queue_full: coverpoint response_queue_full iff (!rst_i) {bins full = {1'b1};}
    cp_fence: coverpoint fence_ack_o iff (!rst_i) {bins ack = {1'b1};}
  endgroup

  cg_commit_event u_event = new();
  cg_commit_stop_before_start u_stop_before_start = new();
  cg_commit_squash u_squash = new();

endmodule

bind pv_commit pv_commit_cov u_commit_cov (
    .clk_i              (clk_i),
    .rst_i              (rst_i),
    .event_now          (event_now && state == ST_RUN),
    .event_status       (event_status),
    .event_cause        (event_cause),
    .event_slotted      (event_slotted),
    .disp_fire          (disp_fire),
    .disp_irq           (disp_irq),
    .squash_now         (squash_now),
    .restore_from       (squash_mask & ~(SLOTS'(1) << trap_slot)),
    .undo_full          (undo.free_count == '0),
    .response_queue_full(rq_count == RQ_CNT_W'(RQ_DEPTH)),
    .fence_ack_o        (fence_ack_o)
);
