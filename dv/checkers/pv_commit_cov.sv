// Cover points of traps, interrupts, squashes and the undo log.
module pv_commit_cov
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              event_now,
    input logic [       1:0] event_status,
    input logic [       5:0] event_cause,
    input logic              event_slotted,    // the instruction takes a slot
    input logic              event_in_window,  // and holds it
    input logic              disp_fire,
    input logic              disp_irq,
    input logic              squash_now,
    input logic [UNDO_DEPTH-1:0] undo_entries,
    input logic              undo_full,
    input logic              response_queue_full,
    input logic              fence_ack_o,
    input logic              read_error_trap,  // a load in the queue
    input logic              read_error_trim
);

  logic       taken;
  logic       restores;
  logic [1:0] place;

  assign taken    = !rst_i && event_now;
  assign restores = undo_entries != '0;
  assign place    = !event_slotted ? 2'd0 : event_in_window ? 2'd2 : 2'd1;

  // TRAPS AND INTERRUPTS AT THE COMMIT POINT
  // An instruction without a slot is one stopped before it starts.
  covergroup cg_commit_event @(posedge clk_i);
    cp_status: coverpoint event_status iff (taken) {
      bins trap = {RET_TRAP};
      bins interrupted = {RET_INTERRUPTED};
    }
    cp_place: coverpoint place iff (taken) {
      bins no_slot = {2'd0};
      bins queue = {2'd1};
      bins window = {2'd2};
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

  // READ ERROR OF A QUEUED FAULT-ONLY-FIRST LOAD
  covergroup cg_commit_queued_read_error @(posedge clk_i);
    cp_trap: coverpoint read_error_trap iff (!rst_i) {bins trap = {1'b1};}
    cp_trim: coverpoint read_error_trim iff (!rst_i) {bins trim = {1'b1};}
  endgroup

  cg_commit_event u_event = new();
  cg_commit_stop_before_start u_stop_before_start = new();
  cg_commit_squash u_squash = new();
  cg_commit_queued_read_error u_queued_read_error = new();

endmodule

bind pv_commit pv_commit_cov u_commit_cov (
    .clk_i              (clk_i),
    .rst_i              (rst_i),
    .event_now          (event_now && state == ST_RUN),
    .event_status       (event_status),
    .event_cause        (event_cause),
    .event_slotted      (event_slotted),
    .event_in_window    (MID_W'(rq_mid[event_index] - head_ptr) < MID_W'(ctl.tail_ptr - head_ptr)),
    .disp_fire          (disp_fire),
    .disp_irq           (disp_irq),
    .squash_now         (squash_now),
    .undo_entries       (u_undo.entry_valid),
    .undo_full          (undo.free_count == '0),
    .response_queue_full(rq_count == RQ_CNT_W'(RQ_DEPTH)),
    .fence_ack_o        (fence_ack_o),
    .read_error_trap    (event_in_queue && mctl.q_err),
    .read_error_trim    (qtrim_now && mctl.q_err)
);
