// FIFO whose entries carry a memory id and die when that id is squashed.
module pv_lsu_qfifo
  import pv_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit HEAD_REG = 1'b0,  // head entry from registers of its own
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
  assign head_dead_o = dead[rd_ptr] || (squash_valid_i && squash_mask_i[head_mid_o]);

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

  // HEAD
  // With HEAD_REG the head entry is copied into registers as it arrives, so
  // its readers see no storage multiplexer. The pop then only selects
  // between the copy, the next entry and the push.
  if (HEAD_REG) begin : g_head_reg
    logic [WIDTH-1:0] head_q;
    logic [MID_W-1:0] head_mid_q;
    logic [WIDTH-1:0] next_data;
    logic [MID_W-1:0] next_mid;
    logic [WIDTH-1:0] stay_data;
    logic [MID_W-1:0] stay_mid;

    assign next_data = (count > CNT_W'(1)) ? storage[next_ptr(rd_ptr)] : push_data_i;
    assign next_mid  = (count > CNT_W'(1)) ? mid[next_ptr(rd_ptr)] : push_mid_i;
    assign stay_data = empty_o ? push_data_i : head_q;
    assign stay_mid  = empty_o ? push_mid_i : head_mid_q;

    always_ff @(posedge clk_i) begin
      head_q     <= do_pop ? next_data : stay_data;
      head_mid_q <= do_pop ? next_mid : stay_mid;
    end

    assign head_data_o = head_q;
    assign head_mid_o  = head_mid_q;
  end else begin : g_head_mux
    assign head_data_o = storage[rd_ptr];
    assign head_mid_o  = mid[rd_ptr];
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage[wr_ptr] <= push_data_i;
      mid[wr_ptr]     <= push_mid_i;
    end
  end

endmodule
