// Response selection and the response register: early results, retirements, traps and flags.
module pv_commit_rsp
  import pv_pkg::*;
#(
    parameter  int RQ_DEPTH = IQ_DEPTH + DQ_DEPTH + SLOTS,
    localparam int RQ_W     = $clog2(RQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_i,

    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output logic [      1:0] rsp_kind_o,
    output logic [TAG_W-1:0] rsp_tag_o,
    output logic [      1:0] rsp_status_o,
    output logic [ XLEN-1:0] rsp_scalar_o,
    output logic [     15:0] rsp_vl_o,
    output logic [      5:0] rsp_cause_o,
    output logic [ XLEN-1:0] rsp_tval_o,
    output logic [     15:0] rsp_vstart_o,
    output logic [      4:0] rsp_fflags_o,
    output logic             flags_pending_o,

    // TRAP SEQUENCE
    input logic                   early_enable_i,  // no squash this cycle
    input logic                   respond_i,       // trap response may go
    input logic        [RQ_W-1:0] trap_index_i,
    input ret_status_e            trap_status_i,
    input logic        [     5:0] trap_cause_i,
    input logic        [XLEN-1:0] trap_tval_i,
    input logic        [VL_W-1:0] trap_vstart_i,

    // RESPONSE QUEUE
    input logic [    RQ_W-1:0]             rq_head_i,
    input logic [RQ_DEPTH-1:0][  RQ_W-1:0] order_index_i,
    input logic [RQ_DEPTH-1:0]             order_live_i,
    input logic [RQ_DEPTH-1:0]             rq_early_i,
    input logic [RQ_DEPTH-1:0]             rq_committed_i,
    input logic [RQ_DEPTH-1:0]             rq_slotted_i,
    input logic [RQ_DEPTH-1:0]             rq_vset_i,
    input logic [RQ_DEPTH-1:0]             rq_csr_i,
    input logic [RQ_DEPTH-1:0][SLOT_W-1:0] rq_slot_i,
    input logic [RQ_DEPTH-1:0][ TAG_W-1:0] rq_tag_i,
    input logic [RQ_DEPTH-1:0][  XLEN-1:0] rq_result_i,
    input logic [RQ_DEPTH-1:0][  VL_W-1:0] rq_vl_i,

    // WINDOW AND ARCHITECTURAL STATE
    input logic [ SLOTS-1:0]           slot_trim_i,
    input logic [ SLOTS-1:0]           slot_scalar_ret_i,
    input logic [ SLOTS-1:0][VL_W-1:0] slot_vstart_i,
    input logic [ SLOTS-1:0][XLEN-1:0] slot_scalar_i,
    input logic                        fp_committed_i,     // a committed FP slot is still held
    input logic [  VL_W-1:0]           arch_vl_i,
    input logic [ELEM_W-1:0]           arch_vstart_i,

    // FLAGS UPDATES
    input  logic             flags_push_i,
    input  logic [TAG_W-1:0] flags_push_tag_i,
    input  logic [      4:0] flags_push_value_i,
    output logic             flags_full_o,

    // RESPONSES TAKEN
    output logic              retire_load_o,
    output logic              trap_load_o,
    output logic              early_load_o,
    output logic [  RQ_W-1:0] early_index_o,
    output logic [  RQ_W-1:0] head_index_o,
    output logic [SLOT_W-1:0] head_slot_o,
    output logic              retire_trim_o,
    output logic [ELEM_W-1:0] retire_vstart_o
);

  // RESPONSE REGISTER
  logic                     rsp_valid;
  rsp_kind_e                rsp_kind;
  logic        [ TAG_W-1:0] rsp_tag;
  ret_status_e              rsp_status;
  logic        [  XLEN-1:0] rsp_scalar;
  logic        [  VL_W-1:0] rsp_vl;
  logic        [       5:0] rsp_cause;
  logic        [  XLEN-1:0] rsp_tval;
  logic        [  VL_W-1:0] rsp_vstart;
  logic        [       4:0] rsp_fflags;

  // RESPONSE SELECTION
  // Early results go first and never wait behind retirement responses. They
  // are held in the squash cycle, after which no younger entry is left. One
  // loaded in the cycle the trap reaches the commit point still leaves, and
  // the core voids it with the trap.
  logic                     load_en;
  logic                     early_sel;
  logic                     retire_sel;
  logic                     trap_sel;
  logic                     flags_sel;
  logic                     flags_empty;
  logic                     flags_load;
  logic        [ TAG_W-1:0] flags_tag;
  logic        [       4:0] flags_value;
  logic        [  RQ_W-1:0] head_index;
  logic        [SLOT_W-1:0] head_slot;

  assign load_en = !rsp_valid || rsp_ready_i;
  assign head_index = rq_head_i;
  assign head_slot = rq_slot_i[head_index];

  always_comb begin
    early_sel     = 1'b0;
    early_index_o = '0;
    for (int k = RQ_DEPTH - 1; k >= 0; k--) begin
      if (order_live_i[k] && rq_early_i[order_index_i[k]]) begin
        early_sel     = early_enable_i;
        early_index_o = order_index_i[k];
      end
    end
  end

  assign trap_sel = !early_sel && respond_i && order_live_i[0] && (head_index == trap_index_i);
  assign retire_sel = !early_sel && !trap_sel && order_live_i[0] && rq_committed_i[head_index] &&
                      !rq_early_i[head_index];
  assign flags_sel = !early_sel && !trap_sel && !retire_sel && !flags_empty;

  logic [VL_W-1:0] retire_vl;

  assign retire_load_o = load_en && retire_sel;
  assign trap_load_o   = load_en && trap_sel;
  assign early_load_o  = load_en && early_sel;
  assign flags_load    = load_en && flags_sel;
  assign retire_trim_o = rq_slotted_i[head_index] && slot_trim_i[head_slot];
  assign head_index_o  = head_index;
  assign head_slot_o   = head_slot;

  always_comb begin
    retire_vl = arch_vl_i;
    if (rq_vset_i[head_index]) retire_vl = rq_vl_i[head_index];
    else if (retire_trim_o) retire_vl = slot_vstart_i[head_slot];
  end

  // Retirement resets vstart, except for a CSR access, which may have written it
  assign retire_vstart_o = rq_csr_i[head_index] ? arch_vstart_i : '0;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rsp_valid <= 1'b0;
    end else if (load_en) begin
      rsp_valid <= early_sel || trap_sel || retire_sel || flags_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_en) begin
      rsp_status <= RET_DONE;
      rsp_scalar <= '0;
      rsp_vl     <= arch_vl_i;
      rsp_cause  <= '0;
      rsp_tval   <= '0;
      rsp_vstart <= '0;
      rsp_fflags <= '0;
      if (early_sel) begin
        rsp_kind   <= RSP_EARLY;
        rsp_tag    <= rq_tag_i[early_index_o];
        rsp_scalar <= rq_result_i[early_index_o];
        rsp_vl     <= rq_vl_i[early_index_o];
      end else if (trap_sel) begin
        rsp_kind   <= RSP_RETIRE;
        rsp_tag    <= rq_tag_i[head_index];
        rsp_status <= trap_status_i;
        rsp_cause  <= trap_cause_i;
        rsp_tval   <= trap_tval_i;
        rsp_vstart <= trap_vstart_i;
      end else if (retire_sel) begin
        rsp_kind   <= RSP_RETIRE;
        rsp_tag    <= rq_tag_i[head_index];
        rsp_vl     <= retire_vl;
        rsp_vstart <= VL_W'(retire_vstart_o);
        if (!rq_slotted_i[head_index]) rsp_scalar <= rq_result_i[head_index];
        else if (slot_scalar_ret_i[head_slot]) rsp_scalar <= slot_scalar_i[head_slot];
      end else begin
        rsp_kind   <= RSP_FLAGS;
        rsp_tag    <= flags_tag;
        rsp_fflags <= flags_value;
      end
    end
  end

  // The register clears only at the first edge of a reset, so valid is gated
  // with the reset itself to be low in its first cycle.
  assign rsp_valid_o  = rsp_valid && !rst_i;
  assign rsp_kind_o   = rsp_kind;
  assign rsp_tag_o    = rsp_tag;
  assign rsp_status_o = rsp_status;
  assign rsp_scalar_o = rsp_scalar;
  assign rsp_vl_o     = 16'(rsp_vl);
  assign rsp_cause_o  = rsp_cause;
  assign rsp_tval_o   = rsp_tval;
  assign rsp_vstart_o = 16'(rsp_vstart);
  assign rsp_fflags_o = rsp_fflags;

  // FLAGS UPDATES
  pv_common_fifo #(
      .WIDTH(TAG_W + 5),
      .DEPTH(SLOTS)
  ) u_flags_fifo (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .flush_i    (1'b0),
      .push_i     (flags_push_i),
      .push_data_i({flags_push_tag_i, flags_push_value_i}),
      .full_o     (flags_full_o),
      .pop_i      (flags_load),
      .pop_data_o ({flags_tag, flags_value}),
      .empty_o    (flags_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // only full and empty are used
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign flags_pending_o = fp_committed_i || !flags_empty || (rsp_valid && rsp_kind == RSP_FLAGS);

endmodule
