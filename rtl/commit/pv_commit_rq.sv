// Response queue of the commit unit: every dispatched instruction in program order until it retires.
module pv_commit_rq
  import pv_pkg::*;
#(
    parameter  int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS,
    localparam int RQ_W     = $clog2(RQ_DEPTH),
    localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_i,

    // DISPATCH
    input logic             disp_fire_i,
    input uop_t             disp_uop_i,
    input logic [MID_W-1:0] disp_mid_i,
    input logic             disp_vset_i,
    input logic             disp_csr_i,
    input logic             disp_irq_i,

    // COMMIT, RESPONSE AND SQUASH
    input logic [RQ_DEPTH-1:0]           commit_now_i,  // by age
    input logic [RQ_DEPTH-1:0][RQ_W-1:0] order_index_i,
    input logic                          early_sent_i,
    input logic [    RQ_W-1:0]           early_index_i,
    input logic                          pop_i,
    input logic                          squash_i,      // drop every entry younger than trap_index
    input logic [    RQ_W-1:0]           trap_index_i,

    // QUEUE
    output logic [    RQ_W-1:0]             head_o,
    output logic [    RQ_W-1:0]             tail_o,
    output logic [RQ_CNT_W-1:0]             count_o,
    output logic [RQ_DEPTH-1:0]             committed_o,
    output logic [RQ_DEPTH-1:0]             early_o,          // early result still to send
    output logic [RQ_DEPTH-1:0]             slotted_o,
    output logic [RQ_DEPTH-1:0]             vset_o,
    output logic [RQ_DEPTH-1:0]             csr_o,
    output logic [RQ_DEPTH-1:0]             irq_o,
    output logic [RQ_DEPTH-1:0]             load_o,
    output logic [RQ_DEPTH-1:0]             store_o,
    output logic [RQ_DEPTH-1:0]             scalar_ret_o,
    output logic [RQ_DEPTH-1:0]             illegal_o,
    output logic [RQ_DEPTH-1:0][      31:0] insn_o,
    output logic [RQ_DEPTH-1:0][ MID_W-1:0] mid_o,
    output logic [RQ_DEPTH-1:0][ TAG_W-1:0] tag_o,
    output logic [RQ_DEPTH-1:0][  XLEN-1:0] result_o,
    output logic [RQ_DEPTH-1:0][  VL_W-1:0] vl_o,
    output vtype_t [RQ_DEPTH-1:0]           vtype_o,
    output logic [RQ_DEPTH-1:0][ELEM_W-1:0] vstart_o
);

  function automatic logic [RQ_W-1:0] rq_wrap(input logic [RQ_W:0] sum);
    return (sum >= (RQ_W + 1)'(RQ_DEPTH)) ? RQ_W'(sum - (RQ_W + 1)'(RQ_DEPTH)) : RQ_W'(sum);
  endfunction

  // Distance from a to b going forward around the queue
  function automatic logic [RQ_W-1:0] rq_dist(input logic [RQ_W-1:0] a, input logic [RQ_W-1:0] b);
    return (b >= a) ? RQ_W'(b - a) : RQ_W'((RQ_W + 1)'(b) + (RQ_W + 1)'(RQ_DEPTH) - (RQ_W + 1)'(a));
  endfunction

  logic [RQ_W-1:0] head_after_pop;

  assign tail_o         = rq_wrap((RQ_W + 1)'(head_o) + (RQ_W + 1)'(count_o));
  assign head_after_pop = pop_i ? rq_wrap((RQ_W + 1)'(head_o) + 1'b1) : head_o;

  // POINTERS AND STATUS
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_o      <= '0;
      count_o     <= '0;
      committed_o <= '0;
      early_o     <= '0;
    end else begin
      head_o <= head_after_pop;
      if (squash_i) begin
        count_o <= RQ_CNT_W'(rq_dist(head_after_pop, trap_index_i)) + 1'b1;
      end else begin
        count_o <= count_o + RQ_CNT_W'(disp_fire_i) - RQ_CNT_W'(pop_i);
      end
      for (int k = 0; k < RQ_DEPTH; k++) begin
        if (commit_now_i[k]) committed_o[order_index_i[k]] <= 1'b1;
      end
      if (early_sent_i) early_o[early_index_i] <= 1'b0;
      if (disp_fire_i) begin
        committed_o[tail_o] <= 1'b0;
        early_o[tail_o]     <= disp_vset_i;
      end
    end
  end

  // ENTRY ATTRIBUTES
  always_ff @(posedge clk_i) begin
    if (disp_fire_i) begin
      slotted_o[tail_o]    <= !disp_uop_i.no_slot;
      vset_o[tail_o]       <= disp_vset_i;
      csr_o[tail_o]        <= disp_csr_i;
      irq_o[tail_o]        <= disp_irq_i;
      load_o[tail_o]       <= disp_uop_i.is_load && !disp_uop_i.illegal;
      store_o[tail_o]      <= disp_uop_i.is_store && !disp_uop_i.illegal;
      scalar_ret_o[tail_o] <= disp_uop_i.scalar_ret && !disp_uop_i.illegal;
      illegal_o[tail_o]    <= disp_uop_i.illegal;
      insn_o[tail_o]       <= disp_uop_i.insn;
      mid_o[tail_o]        <= disp_mid_i;
      tag_o[tail_o]        <= disp_uop_i.tag;
      result_o[tail_o]     <= disp_uop_i.result;
      vl_o[tail_o]         <= disp_uop_i.vl;
      vtype_o[tail_o]      <= disp_uop_i.vtype;
      vstart_o[tail_o]     <= disp_uop_i.vstart;
    end
  end

  logic unused_uop;
  assign unused_uop = ^disp_uop_i;

endmodule
