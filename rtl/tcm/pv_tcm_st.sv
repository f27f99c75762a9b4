// Store bursts, store data buffer and write-beat progress of the PV-E TCM port.
module pv_tcm_st
  import pv_pkg::*;
#(
    parameter  int BURSTS   = 8,
    parameter  int DB_DEPTH = 16,
    localparam int BURST_W  = $clog2(BURSTS),
    localparam int DB_W     = $clog2(DB_DEPTH),
    localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1)
) (
    input logic clk_i,
    input logic rst_i,

    // STORE ADDRESSES
    input  logic             sa_valid_i,
    output logic             sa_ready_o,
    input  logic [ PA_W-1:0] sa_addr_i,
    input  logic [      2:0] sa_beats_i,
    input  logic [MID_W-1:0] sa_mid_i,
    input  logic [TAG_W-1:0] sa_tag_i,
    input  logic [ VA_W-1:0] sa_vaddr_i,

    // STORE DATA
    input  logic              sd_valid_i,
    output logic              sd_ready_o,
    input  logic [MEM_DW-1:0] sd_data_i,
    input  logic [MEM_DB-1:0] sd_strb_i,
    input  logic [ELEM_W-1:0] sd_elem_last_i,
    input  logic              sd_last_i,
    input  logic [ MID_W-1:0] sd_mid_i,

    // RELEASE AND SQUASH
    input logic [ MIDS-1:0] mid_dead_i,
    input logic [ MIDS-1:0] mid_committed_i,
    input logic             rel_valid_i,
    input logic [MID_W-1:0] rel_mid_i,
    input logic [ VL_W-1:0] rel_count_i,

    // BURSTS FOR THE READ OVERLAP CHECK
    output logic [ BURSTS-1:0]           live_o,
    output logic [ BURSTS-1:0]           dead_o,
    output logic [ BURSTS-1:0][PA_W-1:0] addr_o,
    output logic [ BURSTS-1:0][     2:0] beats_o,
    output logic [BURST_W-1:0]           head_o,
    output logic [BURST_W-1:0]           tail_o,
    output logic                         head_pop_o,
    output logic                         sa_fire_o,
    output logic [  BURST_W:0]           older_o,       // bursts allocated and not yet sent

    // NEXT WRITE BEAT
    input  logic                  send_i,        // the beat goes to the request register
    output logic                  send_ready_o,  // a released beat waits
    output logic [   PA_W-1:0]    send_addr_o,
    output logic [ MEM_DW-1:0]    send_data_o,
    output logic [ MEM_DB-1:0]    send_strb_o,
    output logic                  send_last_o,
    output logic [BURST_W-1:0]    send_burst_o,
    output logic                  burst_out_o,   // a burst has sent or dropped its last beat

    // WRITE RESPONSES
    input logic               rsp_valid_i,
    input logic [BURST_W-1:0] rsp_burst_i,
    input logic               rsp_last_i,
    input logic               rsp_err_i,

    // WRITE ERRORS
    output logic     err_valid_o,
    output err_rec_t err_rec_o,
    input  logic     err_ready_i,

    // STATUS
    output logic                idle_o,
    output logic                owed_o,  // a released burst awaits its last response
    output logic [WR_CNT_W-1:0] unsent_o,
    output logic [   BURST_W:0] count_next_o
);

  logic [ BURSTS-1:0][  MID_W-1:0] aq_mid;
  logic [ BURSTS-1:0][  TAG_W-1:0] aq_tag;
  logic [ BURSTS-1:0][   VA_W-1:0] aq_vaddr;
  logic [ BURSTS-1:0][        2:0] aq_filled;
  logic [ BURSTS-1:0][ ELEM_W-1:0] aq_elem_last;
  logic [ BURSTS-1:0]              aq_complete;
  logic [ BURSTS-1:0]              aq_released;
  logic [ BURSTS-1:0]              aq_done;  // last response received
  logic [ BURSTS-1:0]              aq_err;  // a beat came back with an error
  logic [ BURSTS-1:0]              aq_rel_now;
  logic [  BURST_W:0]              aq_head_ptr;  // pointers carry a wrap bit
  logic [  BURST_W:0]              aq_tail_ptr;
  logic [  BURST_W:0]              aq_fill_ptr;
  logic [  BURST_W:0]              aq_send_ptr;
  logic [BURST_W-1:0]              aq_fill;
  logic [BURST_W-1:0]              aq_send;
  logic [  BURST_W:0]              aq_count;
  logic [  BURST_W:0]              fill_dist;
  logic [  BURST_W:0]              send_dist;
  logic                            sd_fire;
  logic                            sd_keep;
  logic                            fill_skip;
  logic [ DB_DEPTH-1:0][MEM_DW-1:0] db_data;
  logic [ DB_DEPTH-1:0][MEM_DB-1:0] db_strb;
  logic [     DB_W-1:0]             db_wr;
  logic [     DB_W-1:0]             db_rd;
  logic [       DB_W:0]             db_count;
  logic                             db_pop;
  logic [          2:0]             w_sent;  // beats of the current burst sent or dropped
  logic                             w_discard;

  // STORE BURSTS
  assign sa_ready_o   = aq_count < (BURST_W + 1)'(BURSTS) && !rst_i;
  assign sa_fire_o    = sa_valid_i && sa_ready_o;
  assign count_next_o = aq_count + (BURST_W + 1)'(sa_fire_o) - (BURST_W + 1)'(head_pop_o);

  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      logic [BURST_W-1:0] offset;
      offset = BURST_W'(i) - head_o;
      live_o[i] = {1'b0, offset} < aq_count;
    end
  end

  assign head_o    = aq_head_ptr[BURST_W-1:0];
  assign tail_o    = aq_tail_ptr[BURST_W-1:0];
  assign aq_fill   = aq_fill_ptr[BURST_W-1:0];
  assign aq_send   = aq_send_ptr[BURST_W-1:0];
  assign fill_dist = aq_fill_ptr - aq_head_ptr;
  assign send_dist = aq_send_ptr - aq_head_ptr;
  assign older_o   = aq_tail_ptr - aq_send_ptr;

  // Release is latched per burst because the slot can be reused once the store completes.
  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      aq_rel_now[i] = aq_released[i]
                   || (aq_complete[i] && !dead_o[i]
                       && (mid_committed_i[aq_mid[i]]
                           || (rel_valid_i && rel_mid_i == aq_mid[i]
                               && rel_count_i > VL_W'(aq_elem_last[i]))));
    end
  end

  // Store data intake
  assign fill_skip = fill_dist < aq_count && (dead_o[aq_fill] || aq_complete[aq_fill]);
  assign sd_ready_o = fill_dist < aq_count && !dead_o[aq_fill] && !aq_complete[aq_fill]
                   && db_count < (DB_W + 1)'(DB_DEPTH) && !rst_i;
  assign sd_fire = sd_valid_i && sd_ready_o;
  assign sd_keep = sd_fire && !mid_dead_i[sd_mid_i];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      aq_head_ptr <= '0;
      aq_tail_ptr <= '0;
      aq_fill_ptr <= '0;
      aq_send_ptr <= '0;
      aq_count    <= '0;
      aq_complete <= '0;
      aq_released <= '0;
      dead_o      <= '0;
      aq_done     <= '0;
      aq_err      <= '0;
      aq_filled   <= '0;
    end else begin
      aq_count <= count_next_o;
      if (sa_fire_o) aq_tail_ptr <= aq_tail_ptr + 1'b1;
      if (head_pop_o) aq_head_ptr <= aq_head_ptr + 1'b1;
      if (fill_skip || (sd_keep && sd_last_i)) aq_fill_ptr <= aq_fill_ptr + 1'b1;
      if (burst_out_o) aq_send_ptr <= aq_send_ptr + 1'b1;

      for (int i = 0; i < BURSTS; i++) begin
        if (aq_rel_now[i]) aq_released[i] <= 1'b1;
        if (mid_dead_i[aq_mid[i]] && !aq_rel_now[i]) begin
          dead_o[i] <= 1'b1;
        end
      end

      if (rsp_valid_i) begin
        if (rsp_err_i) aq_err[rsp_burst_i] <= 1'b1;
        if (rsp_last_i) aq_done[rsp_burst_i] <= 1'b1;
      end

      if (sd_keep) begin
        aq_filled[aq_fill] <= aq_filled[aq_fill] + 1'b1;
        if (sd_last_i) aq_complete[aq_fill] <= 1'b1;
      end

      if (sa_fire_o) begin
        aq_filled[tail_o]   <= '0;
        aq_complete[tail_o] <= 1'b0;
        aq_released[tail_o] <= 1'b0;
        aq_done[tail_o]     <= 1'b0;
        aq_err[tail_o]      <= 1'b0;
        dead_o[tail_o]      <= mid_dead_i[sa_mid_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sa_fire_o) begin
      addr_o[tail_o]   <= sa_addr_i;
      beats_o[tail_o]  <= sa_beats_i;
      aq_mid[tail_o]   <= sa_mid_i;
      aq_tag[tail_o]   <= sa_tag_i;
      aq_vaddr[tail_o] <= sa_vaddr_i;
    end
    if (sd_keep && sd_last_i) aq_elem_last[aq_fill] <= sd_elem_last_i;
  end

  // STORE DATA BUFFER
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      db_wr    <= '0;
      db_rd    <= '0;
      db_count <= '0;
    end else begin
      if (sd_keep) db_wr <= db_wr + 1'b1;
      if (db_pop) db_rd <= db_rd + 1'b1;
      db_count <= db_count + (DB_W + 1)'(sd_keep) - (DB_W + 1)'(db_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sd_keep) begin
      db_data[db_wr] <= sd_data_i;
      db_strb[db_wr] <= sd_strb_i;
    end
  end

  // WRITE BEATS
  assign send_ready_o = send_dist < aq_count && !dead_o[aq_send] && aq_rel_now[aq_send];
  assign send_addr_o  = addr_o[aq_send] + (PA_W'(w_sent) << MEM_BEAT_OFS_W);
  assign send_data_o  = db_data[db_rd];
  assign send_strb_o  = db_strb[db_rd];
  assign send_last_o  = w_sent == beats_o[aq_send] - 3'd1;
  assign send_burst_o = aq_send;

  // A dead burst gives back whatever data it had collected, one beat per cycle.
  assign w_discard = send_dist < aq_count && dead_o[aq_send] && w_sent != aq_filled[aq_send];
  assign db_pop = send_i || w_discard;
  assign burst_out_o = send_dist < aq_count
                    && (dead_o[aq_send] ? (w_sent == aq_filled[aq_send])
                                        : (send_i && w_sent == beats_o[aq_send] - 3'd1));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      w_sent <= '0;
    end else if (burst_out_o) begin
      w_sent <= '0;
    end else if (db_pop) begin
      w_sent <= w_sent + 1'b1;
    end
  end

  // WRITE ERRORS
  // Bursts finish in order, so the error of the head burst is logged before
  // the burst leaves. A write error is only logged because its store has
  // already retired.
  assign err_valid_o = aq_count != '0 && aq_done[head_o] && aq_err[head_o];
  always_comb begin
    err_rec_o      = '0;
    err_rec_o.kind = ERR_BUS_WRITE;
    err_rec_o.tag  = aq_tag[head_o];
    err_rec_o.addr = aq_vaddr[head_o];
    err_rec_o.irq  = 1'b1;
  end

  assign head_pop_o = aq_count != '0
                   && ((aq_done[head_o] && (!aq_err[head_o] || err_ready_i))
                       || (dead_o[head_o] && send_dist != '0));

  // STATUS
  assign idle_o   = (aq_count == '0) && (db_count == '0);

  // Released bursts, for the fence
  always_comb begin
    owed_o = 1'b0;
    for (int i = 0; i < BURSTS; i++) begin
      if (live_o[i] && !dead_o[i] && aq_released[i]) owed_o = 1'b1;
    end
  end

  assign unsent_o = WR_CNT_W'(older_o);

endmodule
