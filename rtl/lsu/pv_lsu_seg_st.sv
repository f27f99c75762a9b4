// Segment store data: reads the field groups of a segment group and serves them interleaved.
module pv_lsu_seg_st
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic             clk_i,
    input logic             rst_i,
    input logic             squash_valid_i,
    input logic [ MIDS-1:0] squash_mask_i,
    input logic [MID_W-1:0] head_ptr_i,
    input logic             uc_valid_i,      // oldest uncommitted instruction
    input logic [MID_W-1:0] uc_mid_i,
    input logic [ MIDS-1:0] committed_i,     // holds a committed window slot

    // CONTEXT AT DISPATCH
    input logic             disp_valid_i,
    input logic [MID_W-1:0] disp_mid_i,
    input logic             disp_seg_i,
    input logic [      2:0] disp_nf_i,
    input logic [      1:0] disp_eew_i,
    input logic [      4:0] disp_vd_i,
    input logic [      1:0] disp_flog_i,

    // READS OF THE PACKER
    input  logic              pk_valid_i,
    input  logic [ MID_W-1:0] pk_mid_i,
    input  logic [ GRP_W-1:0] pk_grp_i,
    input  logic [LGRP_W-1:0] pk_lgrp_i,
    output logic              pk_grant_o,
    output logic              pk_rsp_valid_o,
    output logic              pk_rsp_alive_o,
    output logic [ MID_W-1:0] pk_rsp_mid_o,
    output logic [LGRP_W-1:0] pk_rsp_lgrp_o,
    output logic [  DLEN-1:0] pk_rsp_data_o,
    output logic [ LANES-1:0] pk_rsp_poison_o,

    // OPERAND READS
    // A read is taken into the request register and comes back as one event,
    // with data when it is alive.
    output logic              rd_valid_o,
    output logic              rd_fill_o,
    output logic [ MID_W-1:0] rd_mid_o,
    output logic [ GRP_W-1:0] rd_grp_o,
    output logic [LGRP_W-1:0] rd_lgrp_o,
    input  logic              rd_take_i,
    input  logic              rsp_valid_i,
    input  logic              rsp_fill_i,
    input  logic              rsp_alive_i,
    input  logic [ MID_W-1:0] rsp_mid_i,
    input  logic [LGRP_W-1:0] rsp_lgrp_i,
    input  logic [  DLEN-1:0] rsp_data_i,
    input  logic [ LANES-1:0] rsp_poison_i,

    pv_cpl_if.sink cpl_in,
    pv_cpl_if.fu   cpl_out
);

  localparam int FIELDS_MAX = 8;
  localparam int EEW_MAX = $clog2(ELEN / 8);
  localparam int SGRP_W = LGRP_W;
  localparam int LANE_B = LANE_W / 8;
  localparam int CQ_DEPTH = SLOTS;
  localparam int SETTLE = 3;  // cycles of release before a trap count shrinks

  typedef enum logic [2:0] {
    END_IDLE,
    END_DIV,
    END_OLDEST,
    END_SEND
  } end_state_e;

  // ================================================================
  // DECLARATIONS
  // ================================================================

  logic       [              MIDS-1:0]             ctx_seg;
  logic       [              MIDS-1:0][       2:0] ctx_nf;
  logic       [              MIDS-1:0][       1:0] ctx_eew;
  logic       [              MIDS-1:0][       4:0] ctx_vd;
  logic       [              MIDS-1:0][       1:0] ctx_flog;

  // Packer request
  logic                                            pk_seg;
  logic       [                   3:0]             pk_fields;
  logic       [            LGRP_W-1:0]             pk_vgrp;
  logic       [            SGRP_W-1:0]             pk_sgrp;
  logic       [                   2:0]             pk_pos;
  logic                                            buf_hit;
  logic                                            serve;

  // Field buffer
  logic                                            buf_valid;
  logic       [             MID_W-1:0]             buf_mid;
  logic       [            SGRP_W-1:0]             buf_sgrp;
  logic       [                   3:0]             buf_fields;
  logic       [                   1:0]             buf_eew;
  logic       [                   4:0]             buf_vd;
  logic       [                   1:0]             buf_flog;
  logic       [                   3:0]             buf_asked;  // field reads granted
  logic       [                   3:0]             buf_filled;  // field reads returned
  logic       [        FIELDS_MAX-1:0][  DLEN-1:0] buf_data;
  logic       [        FIELDS_MAX-1:0][ LANES-1:0] buf_poison;
  logic                                            buf_kill;
  logic                                            fill_start;
  logic                                            fill_req;
  logic       [                   4:0]             fill_reg;
  logic       [                   3:0]             fill_out;  // field reads taken, not yet back
  logic                                            fill_rsp;

  // Serving
  logic       [                   1:0]             srv_valid;
  logic       [                   1:0]             srv_alive;
  logic       [                   1:0][ MID_W-1:0] srv_mid;
  logic       [                   1:0][LGRP_W-1:0] srv_lgrp;
  logic       [                   2:0]             srv_pos;
  logic       [              DLEN-1:0]             srv_data;
  logic       [             LANES-1:0]             srv_poison;
  logic       [              DLEN-1:0]             gath_data;
  logic       [            DLEN_B-1:0]             gath_poison;

  // Completion
  end_state_e                                      end_state;
  logic                                            cq_full;
  logic                                            cq_empty;
  logic                                            cq_dead;
  logic                                            cq_pop;
  cpl_t                                            cq_head;
  logic       [             MID_W-1:0]             cq_mid;
  logic       [$clog2(CQ_DEPTH+1)-1:0]             unused_cq_count;
  logic       [             MID_W-1:0]             cpl_in_mid;
  logic                                            cpl_in_hold;
  logic       [            ELEM_W-1:0]             end_seg;
  logic       [                   1:0]             end_settle;
  logic                                            end_kill;
  cpl_t                                            end_cpl;

  // ================================================================
  // CONTEXT
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ctx_seg <= '0;
    end else if (disp_valid_i) begin
      ctx_seg[disp_mid_i] <= disp_seg_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      ctx_nf[disp_mid_i]   <= disp_nf_i;
      ctx_eew[disp_mid_i]  <= disp_eew_i;
      ctx_vd[disp_mid_i]   <= disp_vd_i;
      ctx_flog[disp_mid_i] <= disp_flog_i;
    end
  end

  // ================================================================
  // PACKER REQUESTS
  // ================================================================

  assign pk_seg = ctx_seg[pk_mid_i];
  assign pk_fields = {1'b0, ctx_nf[pk_mid_i]} + 4'd1;
  assign pk_vgrp = LGRP_W'(pk_grp_i - GRP_W'(GRP_W'(ctx_vd[pk_mid_i]) * GRP_W'(GROUPS_PER_REG)));

  always_comb begin
    logic [LGRP_W+SGRP_FRAC_W+1:0] product;
    product = (LGRP_W + SGRP_FRAC_W + 2)'(pk_vgrp) *
        (LGRP_W + SGRP_FRAC_W + 2)'(seg_reciprocal(pk_fields, SGRP_FRAC_W));
    pk_sgrp = SGRP_W'(product >> SGRP_FRAC_W);
    pk_pos = 3'(pk_vgrp - LGRP_W'(times_fields(RO_W'(pk_sgrp), pk_fields)));
  end

  // A group is served from the buffer once every field of its segment group
  // has returned. Other stores read the register file directly.
  assign buf_hit = buf_valid && buf_mid == pk_mid_i && buf_sgrp == pk_sgrp
                && buf_filled == buf_fields;
  assign serve = pk_valid_i && pk_seg && buf_hit && !squash_valid_i;
  assign fill_start = pk_valid_i && pk_seg && !squash_valid_i
                   && !(buf_valid && buf_mid == pk_mid_i && buf_sgrp == pk_sgrp)
                   && fill_out == '0 && srv_valid == '0 && !(fill_req && rd_take_i);

  assign pk_grant_o = serve || (pk_valid_i && !pk_seg && !fill_req && rd_take_i);

  // ================================================================
  // FIELD READS
  // ================================================================

  assign buf_kill = squash_valid_i && buf_valid && squash_mask_i[buf_mid];
  assign fill_req = buf_valid && buf_asked != buf_fields && !squash_valid_i;
  assign fill_reg = buf_vd + (5'(buf_asked) << buf_flog);

  assign rd_valid_o = fill_req || (pk_valid_i && !pk_seg);
  assign rd_fill_o = fill_req;
  assign rd_lgrp_o = pk_lgrp_i;
  assign rd_mid_o = fill_req ? buf_mid : pk_mid_i;
  assign rd_grp_o = fill_req ? GRP_W'(GRP_W'(fill_reg) * GRP_W'(GROUPS_PER_REG)) + GRP_W'(buf_sgrp)
                             : pk_grp_i;

  // A memory id that is dispatched again names a new store, so its old groups go.
  always_ff @(posedge clk_i) begin
    if (rst_i || buf_kill || (disp_valid_i && disp_mid_i == buf_mid)) begin
      buf_valid <= 1'b0;
    end else if (fill_start) begin
      buf_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start) begin
      buf_mid    <= pk_mid_i;
      buf_sgrp   <= pk_sgrp;
      buf_fields <= pk_fields;
      buf_eew    <= ctx_eew[pk_mid_i];
      buf_vd     <= ctx_vd[pk_mid_i];
      buf_flog   <= ctx_flog[pk_mid_i];
      buf_asked  <= '0;
      buf_filled <= '0;
    end else begin
      if (fill_req && rd_take_i) buf_asked <= buf_asked + 1'b1;
      if (fill_rsp) buf_filled <= buf_filled + 1'b1;
    end
    if (fill_rsp) begin
      buf_data[buf_filled[2:0]]   <= rsp_data_i;
      buf_poison[buf_filled[2:0]] <= rsp_poison_i;
    end
  end

  // Field data of a squashed store is dropped on arrival.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fill_out <= '0;
    end else begin
      fill_out <= fill_out + 4'(fill_req && rd_take_i) - 4'(rsp_valid_i && rsp_fill_i);
    end
  end

  assign fill_rsp = rsp_valid_i && rsp_fill_i && rsp_alive_i && !buf_kill;

  // ================================================================
  // SERVING
  // ================================================================

  // GATHER
  // Byte b of group pos of the segment group is element k = pos * G + (b >> eew)
  // in memory order, which is field k mod fields of segment k / fields.
  always_comb begin
    gath_data   = '0;
    gath_poison = '0;
    for (int b = 0; b < DLEN_B; b++) begin
      for (int n = 2; n <= FIELDS_MAX; n++) begin
        for (int e = 0; e <= EEW_MAX; e++) begin
          for (int p = 0; p < n; p++) begin
            automatic int k = p * (DLEN_B >> e) + (b >> e);
            automatic int f = k % n;
            automatic int src = ((k / n) << e) + (b % (1 << e));
            if (int'(buf_fields) == n && int'(buf_eew) == e && int'(srv_pos) == p) begin
              gath_data[8*b+:8] = gath_data[8*b+:8] | buf_data[f][8*src+:8];
              gath_poison[b]    = gath_poison[b] | buf_poison[f][src/LANE_B];
            end
          end
        end
      end
    end
  end

  // The group is gathered in the cycle after the grant and returned in the
  // next, the same two cycles as a register file read.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      srv_valid <= '0;
      srv_alive <= '0;
    end else begin
      srv_valid[0] <= serve;
      srv_valid[1] <= srv_valid[0];
      srv_alive[0] <= serve;
      srv_alive[1] <= srv_alive[0] && !buf_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    srv_mid[0]  <= pk_mid_i;
    srv_mid[1]  <= srv_mid[0];
    srv_lgrp[0] <= pk_lgrp_i;
    srv_lgrp[1] <= srv_lgrp[0];
    if (serve) srv_pos <= pk_pos;
    if (srv_valid[0]) begin
      srv_data <= gath_data;
      for (int l = 0; l < LANES; l++) begin
        srv_poison[l] <= |gath_poison[LANE_B*l+:LANE_B];
      end
    end
  end

  // A served group never meets a passed read, because a segment group is
  // served only after its own field reads, which follow every earlier read.
  assign pk_rsp_valid_o  = srv_valid[1] || (rsp_valid_i && !rsp_fill_i);
  assign pk_rsp_alive_o  = srv_valid[1] ? srv_alive[1] : rsp_alive_i;
  assign pk_rsp_mid_o    = srv_valid[1] ? srv_mid[1] : rsp_mid_i;
  assign pk_rsp_lgrp_o   = srv_valid[1] ? srv_lgrp[1] : rsp_lgrp_i;
  assign pk_rsp_data_o   = srv_valid[1] ? srv_data : rsp_data_i;
  assign pk_rsp_poison_o = srv_valid[1] ? srv_poison : rsp_poison_i;

  // ================================================================
  // COMPLETION
  // ================================================================

  // Commit releases the store buffer up to the element count of a trap or
  // stop, and that count is in fields here. The completion of a segment store
  // that traps or stops is therefore held until the store has been the oldest
  // uncommitted instruction for a few cycles, so that every beat below the
  // faulting field is released before the count becomes a segment index. A
  // store that trapped or stopped in the dispatch queue enters its slot
  // committed, which releases all its beats, so it is not held.
  assign cpl_in_mid  = slot_mid(cpl_in.cpl.slot, head_ptr_i);
  assign cpl_in_hold = ctx_seg[cpl_in_mid];
  assign end_kill    = squash_valid_i && end_state != END_IDLE && squash_mask_i[cq_mid];

  pv_lsu_qfifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(squash_valid_i),
      .squash_mask_i (squash_mask_i),
      .push_i        (cpl_in.valid && cpl_in_hold),
      .push_mid_i    (cpl_in_mid),
      .push_data_i   (cpl_in.cpl),
      .full_o        (cq_full),
      .pop_i         (cq_pop),
      .head_data_o   (cq_head),
      .head_mid_o    (cq_mid),
      .head_dead_o   (cq_dead),
      .empty_o       (cq_empty),
      .count_o       (unused_cq_count)
  );

  assign cq_pop = !cq_empty && (cq_dead || (end_state == END_SEND && !(cpl_in.valid && !cpl_in_hold)));

  always_ff @(posedge clk_i) begin
    if (rst_i || end_kill) begin
      end_state <= END_IDLE;
    end else begin
      case (end_state)
        END_IDLE: if (!cq_empty && !cq_dead && !squash_valid_i) end_state <= END_DIV;
        END_DIV: begin
          if (cq_head.trap || cq_head.stopped) end_state <= END_OLDEST;
          else end_state <= END_SEND;
        end
        END_OLDEST: begin
          if (end_settle == 2'(SETTLE - 1) || committed_i[cq_mid]) end_state <= END_SEND;
        end
        END_SEND: if (cq_pop) end_state <= END_IDLE;
        default:  end_state <= END_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_state != END_OLDEST || !(uc_valid_i && uc_mid_i == cq_mid)) begin
      end_settle <= '0;
    end else begin
      end_settle <= end_settle + 1'b1;
    end
    if (end_state == END_IDLE) begin
      end_seg <= seg_index(cq_head.vstart, {1'b0, ctx_nf[cq_mid]} + 4'd1);
    end
  end

  always_comb begin
    end_cpl        = cq_head;
    end_cpl.vstart = VL_W'(end_seg);
  end

  assign cpl_out.valid = (cpl_in.valid && !cpl_in_hold)
                      || (end_state == END_SEND && !cq_dead && !cq_empty);
  assign cpl_out.cpl = (cpl_in.valid && !cpl_in_hold) ? cpl_in.cpl : end_cpl;

  logic unused_seg_st;
  assign unused_seg_st = cq_full;

endmodule
