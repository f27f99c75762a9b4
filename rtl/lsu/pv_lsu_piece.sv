// Walks the pieces of the request at the head of a descriptor queue.
module pv_lsu_piece
  import pv_pkg::*;
  import pv_lsu_pkg::*;
#(
    parameter int ELEMS = 1  // elements of one beat taken per piece
) (
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  lsu_desc_t               desc_i,
    input  logic       [  VA_W-1:0] stride_i,
    input  logic                    restart_i,    // drop progress through the head request
    input  logic                    advance_i,
    output lsu_piece_t              piece_o,
    output logic       [ELEM_W-1:0] elem_o,       // element of the piece, element-wise requests
    output logic       [  VA_W-1:0] elem_va_o,    // its address
    output logic       [       2:0] beat_o,       // beat of the piece within its request
    output logic                    beat_first_o  // first piece of its beat
);

  localparam int COUNT_W = $clog2(ELEMS + 1);

  logic              first;
  logic [       2:0] beat_q;
  logic [  RO_W-1:0] ro_q;
  logic [ELEM_W-1:0] elem_q;
  logic [  VA_W-1:0] va_q;

  logic [       2:0] beat;
  logic [  RO_W-1:0] ro_contig;
  logic [ELEM_W-1:0] elem;
  logic [  VA_W-1:0] va;
  logic [  BEAT_W:0] start;
  logic [  BEAT_W:0] stop;
  logic [       3:0] elem_bytes;
  logic [       2:0] lo;

  // Elements of the piece
  logic              dense;  // elements touch in memory, so any number fit one piece
  logic [ELEM_W-1:0] left;  // elements after this one in the request
  logic [ COUNT_W:0] cap;
  logic              to_last;  // the piece ends with the last element of the request
  logic [  BEAT_W:0] len_last;
  logic [  BEAT_W:0] len_cap;
  logic [  VA_W-1:0] step;

  assign beat       = first ? 3'd0 : beat_q;
  assign ro_contig  = first ? desc_i.ro_lo : ro_q;
  assign elem       = first ? desc_i.e_first : elem_q;
  assign va         = first ? desc_i.va : va_q;
  assign elem_bytes = 4'd1 << desc_i.eew;
  assign lo         = (elem == desc_i.e_first) ? desc_i.first_lo : 3'd0;

  // ELEMENTS OF THE PIECE
  // A piece never holds more register bytes than a group, so that it spans
  // at most two groups.
  assign dense      = ELEMS > 1 && stride_i == VA_W'(elem_bytes);
  assign left       = desc_i.e_last - elem;
  assign cap        = piece_cap(desc_i.eew);
  assign to_last    = dense || (ELEM_W + 1)'(left) < (ELEM_W + 1)'(cap);
  assign len_last   = (BEAT_W + 1)'(desc_i.ro_hi - piece_o.ro);
  assign len_cap    = (BEAT_W + 1)'((RO_W'(cap) << desc_i.eew) - RO_W'(lo));

  always_comb begin
    step = '0;
    for (int n = 1; n <= ELEMS; n++) begin
      if (int'(cap) == n) step = stride_i * VA_W'(n);
    end
  end

  function automatic logic [COUNT_W:0] piece_cap(input logic [1:0] eew);
    if ((DLEN_B >> eew) < ELEMS) return (COUNT_W + 1)'(DLEN_B >> eew);
    return (COUNT_W + 1)'(ELEMS);
  endfunction

  // CURRENT PIECE
  always_comb begin
    if (desc_i.contig) begin
      start            = (beat == 3'd0) ? {1'b0, desc_i.bo_first} : '0;
      stop             = (beat == desc_i.beats - 3'd1) ? desc_i.end_last : (BEAT_W + 1)'(MEM_DB);
      piece_o.bo       = start[BEAT_W-1:0];
      piece_o.ro       = ro_contig;
      piece_o.len      = stop - start;
      piece_o.beat_end = 1'b1;
      piece_o.req_end  = (beat == desc_i.beats - 3'd1);
      beat_first_o     = 1'b1;
    end else begin
      start            = '0;
      stop             = '0;
      piece_o.bo       = va[BEAT_W-1:0] + BEAT_W'(lo);
      piece_o.ro       = (RO_W'(elem) << desc_i.eew) + RO_W'(lo);
      piece_o.len      = to_last ? len_last : len_cap;
      piece_o.beat_end = to_last;
      piece_o.req_end  = to_last;
      beat_first_o     = (elem == desc_i.e_first);
    end
  end

  // Fields of the descriptor that only other stages read
  logic unused_desc;
  assign unused_desc = ^desc_i;

  assign elem_o    = elem;
  assign beat_o    = beat;
  assign elem_va_o = va;

  // PROGRESS
  always_ff @(posedge clk_i) begin
    if (rst_i || restart_i) begin
      first <= 1'b1;
    end else if (advance_i) begin
      first <= piece_o.req_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      beat_q <= beat + 3'd1;
      ro_q   <= ro_contig + RO_W'(piece_o.len);
      elem_q <= elem + ELEM_W'(cap);
      va_q   <= va + step;
    end
  end

endmodule
