// FIFO whose entries carry a memory id and die when that id is squashed.
module pv_lsu_qfifo
  import pv_pkg::*;
#(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_i,
    input  logic             squash_valid_i,
    input  logic [ MIDS-1:0] squash_mask_i,
    input  logic             push_i,
    input  logic [MID_W-1:0] push_mid_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             full_o,
    input  logic             pop_i,
    output logic [WIDTH-1:0] head_data_o,
    output logic [MID_W-1:0] head_mid_o,
    output logic             head_dead_o,
    output logic             empty_o,
    output logic [CNT_W-1:0] count_o
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] storage;
  logic [DEPTH-1:0][MID_W-1:0] mid;
  logic [DEPTH-1:0]            dead;
  logic [PTR_W-1:0]            wr_ptr;
  logic [PTR_W-1:0]            rd_ptr;
  logic [CNT_W-1:0]            count;
  logic                        do_push;
  logic                        do_pop;

  assign do_push     = push_i && !full_o;
  assign do_pop      = pop_i && !empty_o;
  assign full_o      = (count == CNT_W'(DEPTH));
  assign empty_o     = (count == '0);
  assign count_o     = count;
  assign head_data_o = storage[rd_ptr];
  assign head_mid_o  = mid[rd_ptr];
  assign head_dead_o = dead[rd_ptr] || (squash_valid_i && squash_mask_i[mid[rd_ptr]]);

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      dead   <= '0;
    end else begin
      if (do_push) wr_ptr <= next_ptr(wr_ptr);
      if (do_pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CNT_W'(do_push) - CNT_W'(do_pop);
      for (int i = 0; i < DEPTH; i++) begin
        if (squash_valid_i && squash_mask_i[mid[i]]) dead[i] <= 1'b1;
      end
      if (do_push) dead[wr_ptr] <= squash_valid_i && squash_mask_i[push_mid_i];
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage[wr_ptr] <= push_data_i;
      mid[wr_ptr]     <= push_mid_i;
    end
  end

endmodule
