// End events of trapped and interrupted loads and stores, in program order.
module pv_commit_end
  import pv_pkg::*;
#(
    parameter  int DEPTH    = 4,
    localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1)
) (
    input logic clk_i,
    input logic rst_i,

    // NEW MARK
    input  logic             mark_i,
    input  logic [TAG_W-1:0] mark_tag_i,
    input  logic             mark_store_i,
    input  logic             mark_late_i,   // due when its instruction's slot is released
    input  logic             late_done_i,
    output logic             full_o,

    // WRITE PROGRESS
    input logic [WR_CNT_W-1:0] wr_unsent_i,
    input logic                wr_burst_out_i,
    input logic                wr_beat_held_i,

    // EVENT
    output logic             end_valid_o,
    output logic [TAG_W-1:0] end_tag_o
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0] mark_valid;
  logic [DEPTH-1:0] mark_store;
  logic [DEPTH-1:0] mark_late;
  logic [DEPTH-1:0] late_pick;  // oldest late mark still open
  logic [DEPTH-1:0] mark_done;
  logic [DEPTH-1:0][TAG_W-1:0] mark_tag;
  logic [DEPTH-1:0][WR_CNT_W-1:0] mark_unsent;  // bursts ahead of the mark still to go out
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic pop;

  assign full_o      = &mark_valid;
  assign end_valid_o = mark_valid[head] && mark_done[head];
  assign end_tag_o   = mark_tag[head];
  assign pop         = end_valid_o;

  always_comb begin
    logic found;
    found     = 1'b0;
    late_pick = '0;
    for (int k = 0; k < DEPTH; k++) begin
      logic [PTR_W-1:0] i;
      i = head + PTR_W'(k);
      if (!found && mark_valid[i] && mark_late[i] && !mark_done[i]) begin
        found        = 1'b1;
        late_pick[i] = 1'b1;
      end
    end
  end

  // A store mark counts the write bursts allocated before it. Bursts leave in
  // allocation order, so its writes are out once that count reaches zero and
  // the port register no longer holds a beat that was waiting.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mark_valid <= '0;
      mark_done  <= '0;
      head       <= '0;
      tail       <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (mark_valid[i]) begin
          if (wr_burst_out_i && mark_unsent[i] != '0) mark_unsent[i] <= mark_unsent[i] - 1'b1;
          if (mark_late[i]) begin
            if (late_done_i && late_pick[i]) mark_done[i] <= 1'b1;
          end else if (!mark_store[i] || (mark_unsent[i] == '0 && !wr_beat_held_i)) begin
            mark_done[i] <= 1'b1;
          end
        end
      end

      if (pop) begin
        mark_valid[head] <= 1'b0;
        head             <= head + 1'b1;
      end

      if (mark_i && !full_o) begin
        mark_valid[tail]  <= 1'b1;
        mark_done[tail]   <= 1'b0;
        mark_store[tail]  <= mark_store_i;
        mark_late[tail]   <= mark_late_i;
        mark_tag[tail]    <= mark_tag_i;
        mark_unsent[tail] <= wr_unsent_i - WR_CNT_W'(wr_burst_out_i);
        tail              <= tail + 1'b1;
      end
    end
  end

endmodule
