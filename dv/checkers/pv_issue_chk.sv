// Assertions on the issue, commit, kill and dispatch handshakes of pv_issue.
module pv_issue_chk
  import pv_pkg::*;
#(
    parameter logic [NUM_FU-1:0] FU_EN = FU_PRESENT,
    parameter int PTR_W = 2,
    parameter int CNT_W = 3
) (
    input logic              clk_i,
    input logic              rst_i,
    // issue port
    input logic              issue_valid_i,
    input logic              issue_ready_o,
    input logic [ TAG_W-1:0] issue_tag_i,
    input logic              vrf_ready_i,
    // commit and kill
    input logic              commit_valid_i,
    input logic [ TAG_W-1:0] commit_tag_i,
    input logic              kill_valid_i,
    input logic [ TAG_W-1:0] kill_tag_i,
    // queue state
    input logic [ PTR_W-1:0] head_q,
    input logic [ CNT_W-1:0] count_q,
    input logic [ CNT_W-1:0] committed_q,
    input logic [ CNT_W-1:0] committed_mid,
    input logic              commit_hit,
    input logic              kill_hit,
    input logic [ CNT_W-1:0] kill_age,
    input logic [ TAG_W-1:0] entry_tag       [IQ_DEPTH],
    input logic              ff_busy_q,
    input logic              dispatched_q,
    // dispatch
    input logic              disp_valid,
    input logic              disp_ready,
    input logic [SLOT_W-1:0] disp_alloc_slot,
    input uop_t              disp_uop,
    // commit control
    input logic              flush,
    input logic              hold,
    input logic              restore,
    input logic              irq_stop_next,
    input logic              window_empty,
    // CSR ports
    input logic              csr_commit_valid,
    input logic              csr_vrf_valid,
    input logic              csr_err_valid
);

  logic any_csr;
  assign any_csr = csr_commit_valid || csr_vrf_valid || csr_err_valid;

  logic unused_uop;
  assign unused_uop = ^disp_uop;

  function automatic logic range_ok(input vreg_range_t range);
    return !range.en || (range.nregs != 4'd0 && range.nregs <= 4'd8 &&
                         ({1'b0, range.base} + {2'b00, range.nregs}) <= 6'd32);
  endfunction

  function automatic logic tag_queued(input logic [TAG_W-1:0] tag);
    for (int i = 0; i < IQ_DEPTH; i++) begin
      logic [PTR_W-1:0] age;
      age = PTR_W'(i) - head_q;
      if (CNT_W'(age) < count_q && entry_tag[i] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ISSUE PORT
  a_ready_in_reset :
  assert property (@(posedge clk_i) rst_i |-> !issue_ready_o);
  a_ready_vrf :
  assert property (@(posedge clk_i) !vrf_ready_i |-> !issue_ready_o);
  a_ready_full :
  assert property (@(posedge clk_i) disable iff (rst_i)
      count_q == CNT_W'(IQ_DEPTH) |-> !issue_ready_o);
  a_issue_tag_unique :
  assert property (@(posedge clk_i) disable iff (rst_i)
      issue_valid_i && issue_ready_o && !flush |-> !tag_queued(
      issue_tag_i
  ));

  // QUEUE
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (rst_i)
      count_q <= CNT_W'(IQ_DEPTH) && committed_q <= count_q);

  // COMMIT AND KILL
  // Killing a committed instruction, or committing one that is killed in the
  // same cycle, is a protocol error of the core.
  a_kill_uncommitted :
  assert property (@(posedge clk_i) disable iff (rst_i)
      kill_valid_i && kill_hit && !flush |-> kill_age >= committed_mid);
  a_commit_kill_distinct :
  assert property (@(posedge clk_i) disable iff (rst_i)
      commit_valid_i && kill_valid_i && (commit_hit || issue_valid_i && issue_ready_o &&
      commit_tag_i == issue_tag_i) |-> commit_tag_i != kill_tag_i);

  // DISPATCH
  a_no_dispatch_in_reset :
  assert property (@(posedge clk_i) rst_i |-> !disp_valid);
  a_dispatch_control :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid |-> !hold && !flush && !restore && !ff_busy_q);
  a_dispatch_committed :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_valid |-> committed_q != '0);
  a_slotless_ready :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && disp_uop.no_slot |-> disp_ready);
  a_slot_bound :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && !disp_uop.no_slot |-> disp_uop.slot == disp_alloc_slot);
  a_slotless_no_unit :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && disp_uop.no_slot |-> disp_uop.fu == FU_NONE && !disp_uop.illegal);
  a_illegal_shape :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && disp_uop.illegal |-> disp_uop.fu == FU_NONE && !disp_uop.rd_vd.en &&
      !disp_uop.rs_vd.en && !disp_uop.rs_vs1.en && !disp_uop.rs_vs2.en && !disp_uop.rs_v0);
  a_stop_shape :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && irq_stop_next |-> disp_uop.irq_stop && disp_uop.no_slot);
  a_ranges :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_valid |-> range_ok(
      disp_uop.rd_vd
  ) && range_ok(
      disp_uop.rs_vd
  ) && range_ok(
      disp_uop.rs_vs1
  ) && range_ok(
      disp_uop.rs_vs2
  ));
  a_unit_present :
  assert property (@(posedge clk_i) disable iff (rst_i)
      disp_valid && disp_uop.fu != FU_NONE |-> FU_EN[disp_uop.fu]);

  // CSR ACCESS
  a_csr_window_empty :
  assert property (@(posedge clk_i) disable iff (rst_i)
      any_csr |-> disp_valid && disp_uop.no_slot && window_empty && !dispatched_q);
  a_csr_one_port :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(
      {csr_commit_valid, csr_vrf_valid, csr_err_valid}
  ));

  // PROGRESS
  c_kill_with_commit :
  cover property (@(posedge clk_i) disable iff (rst_i)
      commit_valid_i && commit_hit && kill_valid_i && kill_hit);
  c_ff_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) ff_busy_q && committed_q != '0);

endmodule

bind pv_issue pv_issue_chk #(
    .FU_EN(FU_EN),
    .PTR_W(PTR_W),
    .CNT_W(CNT_W)
) u_issue_chk (
    .clk_i           (clk_i),
    .rst_i           (rst_i),
    .issue_valid_i   (issue_valid_i),
    .issue_ready_o   (issue_ready_o),
    .issue_tag_i     (issue_tag_i),
    .vrf_ready_i     (vrf_ready_i),
    .commit_valid_i  (commit_valid_i),
    .commit_tag_i    (commit_tag_i),
    .kill_valid_i    (kill_valid_i),
    .kill_tag_i      (kill_tag_i),
    .head_q          (head_q),
    .count_q         (count_q),
    .committed_q     (committed_q),
    .committed_mid   (committed_mid),
    .commit_hit      (commit_hit),
    .kill_hit        (kill_hit),
    .kill_age        (kill_age),
    .entry_tag       ('{queue_q[0].tag, queue_q[1].tag, queue_q[2].tag, queue_q[3].tag}),
    .ff_busy_q       (ff_busy_q),
    .dispatched_q    (dispatched_q),
    .disp_valid      (disp.valid),
    .disp_ready      (disp.ready),
    .disp_alloc_slot (disp.alloc_slot),
    .disp_uop        (disp.uop),
    .flush           (ctl.flush),
    .hold            (ctl.hold),
    .restore         (ctl.restore),
    .irq_stop_next   (ctl.irq_stop_next),
    .window_empty    (ctl.window_empty),
    .csr_commit_valid(csr_commit.valid),
    .csr_vrf_valid   (csr_vrf.valid),
    .csr_err_valid   (csr_err.valid)
);
