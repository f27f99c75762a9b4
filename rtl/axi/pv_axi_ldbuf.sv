// Load data buffer between the R channel and load write-back, with space reserved per read burst.
module pv_axi_ldbuf
  import pv_pkg::*;
#(
    localparam int PTR_W = $clog2(LDBUF_BEATS) + 1
) (
    input logic clk_i,
    input logic rst_i,

    // RESERVATION
    input  logic             res_valid_i,
    input  logic [      2:0] res_beats_i,
    input  logic [MID_W-1:0] res_mid_i,
    output logic [PTR_W-1:0] space_o,

    // SQUASH
    input logic             squash_valid_i,
    input logic [ MIDS-1:0] mid_dead_i,
    input logic [MID_W-1:0] head_ptr_i,

    // BEATS OF LIVE READS, IN READ ORDER
    input logic              wr_valid_i,
    input logic [MEM_DW-1:0] wr_data_i,
    input logic              wr_err_i,
    input logic              wr_last_i,
    input logic [ MID_W-1:0] wr_mid_i,

    // TO LOAD WRITE-BACK
    output logic              rdat_valid_o,
    output logic [MEM_DW-1:0] rdat_data_o,
    output logic              rdat_err_o,
    output logic              rdat_last_o,
    output logic [ MID_W-1:0] rdat_mid_o,
    input  logic              rdat_ready_i,

    output logic empty_o
);

  localparam int IDX_W = PTR_W - 1;
  localparam int OB_DEPTH = 2;

  typedef struct packed {
    logic [MEM_DW-1:0] data;
    logic              err;
    logic              last;
    logic [MID_W-1:0]  mid;
  } beat_t;

  // Positions run modulo twice the depth. Every position from cons_ptr up to
  // res_ptr is reserved, those below wr_ptr have arrived and those below
  // rd_ptr have left the RAM for the output stage.
  logic [PTR_W-1:0] res_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] cons_ptr;
  logic             cons_take;  // load write-back takes a live beat
  logic [MID_W-1:0] cons_mid;

  function automatic logic [PTR_W-1:0] offset(input logic [PTR_W-1:0] pos,
                                              input logic [PTR_W-1:0] base);
    return pos - base;
  endfunction

  // FALLBACK ON A SQUASH
  // Squashed loads are the youngest, so their beats are the positions from
  // the first reservation of the oldest squashed load on.
  logic [ MIDS-1:0]            has_res;
  logic [ MIDS-1:0][PTR_W-1:0] pos_start;
  logic [MID_W-1:0]            seen_head;
  logic [ MIDS-1:0]            mid_freed;
  logic                        fall_found;
  logic [PTR_W-1:0]            fall_ptr;

  // Beats a squashed load has already written stay consumed, and so does a
  // beat that load write-back takes in the squash cycle itself, which the
  // interface allows. The fallback therefore never goes behind the position
  // after that beat.
  always_comb begin
    logic [PTR_W-1:0] start;
    logic [PTR_W-1:0] cons_next;
    fall_found = 1'b0;
    start      = res_ptr;
    for (int k = MIDS - 1; k >= 0; k--) begin
      logic [MID_W-1:0] m;
      m = head_ptr_i + MID_W'(k);
      if (mid_dead_i[m] && has_res[m]) begin
        fall_found = 1'b1;
        start      = pos_start[m];
      end
    end
    cons_next = cons_ptr + PTR_W'(cons_take);
    fall_ptr  = (offset(start, cons_next) > offset(res_ptr, cons_next)) ? cons_next : start;
    for (int m = 0; m < MIDS; m++) begin
      mid_freed[m] = MID_W'(MID_W'(m) - seen_head) < MID_W'(head_ptr_i - seen_head);
    end
  end

  function automatic logic [PTR_W-1:0] clamp(input logic [PTR_W-1:0] ptr);
    return (squash_valid_i && offset(ptr, cons_ptr) > offset(fall_ptr, cons_ptr)) ? fall_ptr : ptr;
  endfunction

  function automatic logic squashed(input logic [PTR_W-1:0] pos);
    return squash_valid_i && fall_found && offset(pos, cons_ptr) >= offset(fall_ptr, cons_ptr);
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      has_res   <= '0;
      seen_head <= '0;
    end else begin
      seen_head <= head_ptr_i;
      has_res   <= has_res & ~mid_freed & ~(squash_valid_i ? mid_dead_i : '0);
      if (res_valid_i && !has_res[res_mid_i]) has_res[res_mid_i] <= 1'b1;
    end
  end

  // OUTPUT STAGE
  beat_t [OB_DEPTH-1:0]            ob_beat;
  logic  [OB_DEPTH-1:0][PTR_W-1:0] ob_pos;
  logic  [OB_DEPTH-1:0]            ob_dead;
  logic                            ob_wr;
  logic                            ob_rd;
  logic  [         1:0]            ob_count;
  logic                            ob_push;
  beat_t                           ob_in;
  logic  [   PTR_W-1:0]            ob_in_pos;
  logic                            ob_in_dead;
  logic                            ob_pop;

  // RAM
  logic                            stream;  // the arriving beat goes straight to write-back
  logic                            stream_take;
  logic                            bypass;
  logic                            ram_write;
  logic                            ram_read;
  beat_t                           ram_out;
  logic                            rr_valid;  // RAM read in flight
  logic  [   PTR_W-1:0]            rr_pos;
  beat_t                           wr_beat;

  assign wr_beat = '{data: wr_data_i, err: wr_err_i, last: wr_last_i, mid: wr_mid_i};

  // A beat that finds nothing ahead of it is offered to load write-back in
  // the cycle it arrives. If write-back does not take it, it waits in the
  // output stage, and only a beat that finds that stage full goes to the RAM.
  assign stream = wr_valid_i && rd_ptr == wr_ptr && !rr_valid && ob_count == '0;
  assign stream_take = stream && rdat_ready_i;
  assign bypass = wr_valid_i && rd_ptr == wr_ptr && !rr_valid && ob_count < 2'(OB_DEPTH) &&
      !stream_take;
  assign ram_write = wr_valid_i && !bypass && !stream_take;
  assign ram_read = rd_ptr != wr_ptr && !squash_valid_i &&
      (3'(ob_count) + 3'(rr_valid) - 3'(ob_pop)) < 3'(OB_DEPTH);

  pv_common_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(LDBUF_BEATS)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_ptr[IDX_W-1:0]),
      .rd_data_o(ram_out),
      .wr_en_i  (ram_write),
      .wr_addr_i(wr_ptr[IDX_W-1:0]),
      .wr_data_i(wr_beat)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rr_valid <= 1'b0;
    end else begin
      rr_valid <= ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_read) rr_pos <= rd_ptr;
  end

  always_comb begin
    ob_push    = bypass || rr_valid;
    ob_in      = bypass ? wr_beat : ram_out;
    ob_in_pos  = bypass ? wr_ptr : rr_pos;
    ob_in_dead = !bypass && squashed(rr_pos);
  end

  assign ob_pop = ob_count != '0 && (ob_dead[ob_rd] || rdat_ready_i);
  // The output stage is empty whenever a beat streams, so the two never meet
  assign cons_take = (ob_pop && !ob_dead[ob_rd]) || stream_take;
  assign cons_mid = stream_take ? wr_mid_i : ob_beat[ob_rd].mid;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ob_wr    <= 1'b0;
      ob_rd    <= 1'b0;
      ob_count <= '0;
      ob_dead  <= '0;
    end else begin
      if (ob_push) ob_wr <= !ob_wr;
      if (ob_pop) ob_rd <= !ob_rd;
      ob_count <= ob_count + 2'(ob_push) - 2'(ob_pop);
      for (int i = 0; i < OB_DEPTH; i++) begin
        if (squashed(ob_pos[i])) ob_dead[i] <= 1'b1;
      end
      if (ob_push) ob_dead[ob_wr] <= ob_in_dead;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ob_push) begin
      ob_beat[ob_wr] <= ob_in;
      ob_pos[ob_wr]  <= ob_in_pos;
    end
  end

  assign rdat_valid_o = (ob_count != '0) ? !ob_dead[ob_rd] : stream;
  assign rdat_data_o  = (ob_count != '0) ? ob_beat[ob_rd].data : wr_beat.data;
  assign rdat_err_o   = (ob_count != '0) ? ob_beat[ob_rd].err : wr_beat.err;
  assign rdat_last_o  = (ob_count != '0) ? ob_beat[ob_rd].last : wr_beat.last;
  assign rdat_mid_o   = (ob_count != '0) ? ob_beat[ob_rd].mid : wr_beat.mid;

  // A load that has written some beats keeps the position of its next one,
  // because its first reservation can lie more than a lap of positions back.
  always_ff @(posedge clk_i) begin
    if (res_valid_i && !has_res[res_mid_i]) pos_start[res_mid_i] <= res_ptr;
    if (cons_take) pos_start[cons_mid] <= cons_ptr + 1'b1;
  end

  // POINTERS
  logic [PTR_W-1:0] used;

  assign used    = offset(res_ptr, cons_ptr);
  assign space_o = PTR_W'(LDBUF_BEATS) - used;
  assign empty_o = used == '0 && ob_count == '0 && !rr_valid;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      res_ptr  <= '0;
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      cons_ptr <= '0;
    end else begin
      if (squash_valid_i) res_ptr <= fall_ptr;
      else if (res_valid_i) res_ptr <= res_ptr + PTR_W'(res_beats_i);
      wr_ptr <= clamp(wr_ptr + PTR_W'(wr_valid_i));
      rd_ptr <= clamp(rd_ptr + PTR_W'(bypass || ram_read || stream_take));
      if (cons_take) cons_ptr <= cons_ptr + 1'b1;
    end
  end

endmodule
