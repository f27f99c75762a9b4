// Load descriptor FIFO that also shows its second entry, so an end token can leave with the last request.
module pv_lsu_ldq
  import pv_pkg::*;
  import pv_lsu_pkg::*;
#(
    parameter  int DEPTH = 24,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_i,
    input  logic                  squash_valid_i,
    input  logic      [ MIDS-1:0] squash_mask_i,
    input  logic                  push_i,
    input  lsu_desc_t             push_data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    input  logic                  pop_two_i,       // with pop_i, the second entry leaves too
    output lsu_desc_t             head_data_o,
    output logic                  head_dead_o,
    output logic                  empty_o,
    output logic                  second_valid_o,
    output lsu_desc_t             second_data_o,
    output logic                  second_dead_o,
    output logic      [CNT_W-1:0] count_o
);

  localparam int PTR_W = $clog2(DEPTH);

  lsu_desc_t [DEPTH-1:0] storage;
  logic      [DEPTH-1:0] dead;
  logic      [PTR_W-1:0] wr_ptr;
  logic      [PTR_W-1:0] rd_ptr;
  logic      [PTR_W-1:0] rd_next;
  logic      [CNT_W-1:0] count;
  logic                  do_push;
  logic      [      1:0] pops;
  lsu_desc_t             head_q;  // copy of the entry at rd_ptr
  lsu_desc_t             second_q;  // copy of the entry after it
  lsu_desc_t [      3:0] ahead;  // first four entries, the push in place of the first empty one
  logic                  head_dead_q;  // dead bit of the entry at rd_ptr
  logic                  second_dead_q;
  logic      [      3:0] ahead_dead;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic killed(input logic [MID_W-1:0] mid);
    return squash_valid_i && squash_mask_i[mid];
  endfunction

  assign do_push = push_i && !full_o;
  assign pops = (pop_i && !empty_o) ? ((pop_two_i && second_valid_o) ? 2'd2 : 2'd1) : 2'd0;
  assign rd_next = next_ptr(rd_ptr);
  assign full_o = (count == CNT_W'(DEPTH));
  assign empty_o = (count == '0);
  assign count_o = count;

  assign head_data_o = head_q;
  assign head_dead_o = head_dead_q || killed(head_q.mid);
  assign second_valid_o = count > CNT_W'(1);
  assign second_data_o = second_q;
  assign second_dead_o = second_dead_q || killed(second_q.mid);

  // HEAD COPIES
  // The first two entries are kept in registers of their own, so the walker
  // reads no storage multiplexer. The pops select between entries read from
  // registered pointers.
  always_comb begin
    ahead[0]      = head_q;
    ahead[1]      = second_q;
    ahead[2]      = storage[next_ptr(rd_next)];
    ahead[3]      = storage[next_ptr(next_ptr(rd_next))];
    ahead_dead[0] = head_dead_q;
    ahead_dead[1] = second_dead_q;
    ahead_dead[2] = dead[next_ptr(rd_next)];
    ahead_dead[3] = dead[next_ptr(next_ptr(rd_next))];
    for (int i = 0; i < 4; i++) begin
      if (count <= CNT_W'(i)) begin
        ahead[i]      = push_data_i;
        ahead_dead[i] = 1'b0;
      end
      ahead_dead[i] = ahead_dead[i] || killed(ahead[i].mid);
    end
  end

  always_ff @(posedge clk_i) begin
    head_q   <= ahead[pops];
    second_q <= ahead[pops+2'd1];
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_dead_q   <= 1'b0;
      second_dead_q <= 1'b0;
    end else begin
      head_dead_q   <= ahead_dead[pops];
      second_dead_q <= ahead_dead[pops+2'd1];
    end
  end

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      dead   <= '0;
    end else begin
      if (do_push) wr_ptr <= next_ptr(wr_ptr);
      if (pops == 2'd1) rd_ptr <= rd_next;
      else if (pops == 2'd2) rd_ptr <= next_ptr(rd_next);
      count <= count + CNT_W'(do_push) - CNT_W'(pops);
      for (int i = 0; i < DEPTH; i++) begin
        if (killed(storage[i].mid)) dead[i] <= 1'b1;
      end
      if (do_push) dead[wr_ptr] <= killed(push_data_i.mid);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) storage[wr_ptr] <= push_data_i;
  end

endmodule
