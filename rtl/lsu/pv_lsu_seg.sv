// Segment load write-back: turns field-interleaved groups into whole field groups.
module pv_lsu_seg
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic             clk_i,
    input logic             rst_i,
    input logic             squash_valid_i,
    input logic [ MIDS-1:0] squash_mask_i,
    input logic [MID_W-1:0] head_ptr_i,

    // CONTEXT AT DISPATCH
    input logic             disp_valid_i,
    input logic [MID_W-1:0] disp_mid_i,
    input logic             disp_seg_i,
    input logic             disp_ff_i,
    input logic [      2:0] disp_nf_i,
    input logic [      1:0] disp_eew_i,
    input logic [      4:0] disp_vd_i,
    input logic [      1:0] disp_flog_i,   // log2 of the registers of one field

    pv_wb_if.seq   wb_in,
    pv_wb_if.fu    wb_out,
    pv_cpl_if.sink cpl_in,
    pv_cpl_if.fu   cpl_out
);

  localparam int FIELDS_MAX = 8;
  localparam int EEW_MAX = $clog2(ELEN / 8);
  localparam int SGRP_W = LGRP_W;  // segment group within the access
  localparam int CQ_DEPTH = SLOTS;

  typedef enum logic [2:0] {
    END_IDLE,
    END_DIV,
    END_REM,
    END_FLUSH,
    END_SEND
  } end_state_e;

  // ================================================================
  // DECLARATIONS
  // ================================================================

  // Per-instruction context
  logic       [              MIDS-1:0]             ctx_seg;
  logic       [              MIDS-1:0]             ctx_ff;
  logic       [              MIDS-1:0][       2:0] ctx_nf;
  logic       [              MIDS-1:0][       1:0] ctx_eew;
  logic       [              MIDS-1:0][       4:0] ctx_vd;
  logic       [              MIDS-1:0][       1:0] ctx_flog;

  // Incoming group
  logic       [             MID_W-1:0]             in_mid;
  logic                                            in_seg;
  logic       [                   3:0]             in_fields;
  logic       [            LGRP_W-1:0]             in_vgrp;
  logic       [            SGRP_W-1:0]             in_sgrp;
  logic       [                   2:0]             in_pos;  // group within its segment group
  logic                                            in_take;
  logic                                            in_pass;

  // Staged group
  logic                                            sg_valid;
  logic                                            sg_load;
  logic       [             MID_W-1:0]             sg_mid;
  logic       [            SGRP_W-1:0]             sg_sgrp;
  logic       [                   2:0]             sg_pos;
  logic       [                   3:0]             sg_fields;
  logic       [                   1:0]             sg_eew;
  logic       [              DLEN-1:0]             sg_data;
  logic       [            DLEN_B-1:0]             sg_be;
  logic                                            sg_kill;

  // Field accumulators
  logic                                            acc_any;
  logic       [             MID_W-1:0]             acc_mid;
  logic       [            SGRP_W-1:0]             acc_sgrp;
  logic       [                   3:0]             acc_fields;
  logic       [                   1:0]             acc_eew;
  logic       [                   4:0]             acc_vd;
  logic       [                   1:0]             acc_flog;
  logic       [        FIELDS_MAX-1:0][  DLEN-1:0] acc_data;
  logic       [        FIELDS_MAX-1:0][DLEN_B-1:0] acc_be;
  logic       [        FIELDS_MAX-1:0][  DLEN-1:0] scat_data;
  logic       [        FIELDS_MAX-1:0][DLEN_B-1:0] scat_be;
  logic                                            acc_kill;

  // Drain
  logic                                            drain;
  logic       [                   2:0]             drain_field;
  logic                                            drain_last;
  logic       [            DLEN_B-1:0]             drain_be;
  logic       [            DLEN_B-1:0]             clip_be;
  logic                                            drain_step;
  logic       [                   4:0]             drain_reg;

  // End of instruction
  end_state_e                                      end_state;
  logic                                            cq_full;
  logic                                            cq_empty;
  logic                                            cq_dead;
  logic                                            cq_pop;
  cpl_t                                            cq_head;
  logic       [             MID_W-1:0]             cq_mid;
  logic       [$clog2(CQ_DEPTH+1)-1:0]             unused_cq_count;
  logic       [             MID_W-1:0]             cpl_in_mid;
  logic                                            cpl_in_seg;
  logic       [                   3:0]             end_fields;
  logic       [            ELEM_W-1:0]             end_seg;
  logic       [                   2:0]             end_field;  // faulting field within end_seg
  logic                                            end_clip;
  logic                                            end_ready;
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
      ctx_ff[disp_mid_i]   <= disp_ff_i;
      ctx_nf[disp_mid_i]   <= disp_nf_i;
      ctx_eew[disp_mid_i]  <= disp_eew_i;
      ctx_vd[disp_mid_i]   <= disp_vd_i;
      ctx_flog[disp_mid_i] <= disp_flog_i;
    end
  end

  // ================================================================
  // INCOMING GROUPS
  // ================================================================

  assign in_mid = slot_mid(wb_in.slot, head_ptr_i);
  assign in_seg = ctx_seg[in_mid];
  assign in_fields = {1'b0, ctx_nf[in_mid]} + 4'd1;
  assign in_vgrp = LGRP_W'(wb_in.grp - GRP_W'(GRP_W'(ctx_vd[in_mid]) * GRP_W'(GROUPS_PER_REG)));

  always_comb begin
    logic [LGRP_W+SGRP_FRAC_W+1:0] product;
    product = (LGRP_W + SGRP_FRAC_W + 2)'(in_vgrp) *
        (LGRP_W + SGRP_FRAC_W + 2)'(seg_reciprocal(in_fields, SGRP_FRAC_W));
    in_sgrp = SGRP_W'(product >> SGRP_FRAC_W);
    in_pos = 3'(in_vgrp - LGRP_W'(times_fields(RO_W'(in_sgrp), in_fields)));
  end

  // Writes of other loads pass straight through while nothing is held. A
  // segment group is staged with its place in the segment group first, so the
  // scatter starts from registers, and it is taken only into empty or matching
  // accumulators. The last group of a load may still be staged when its
  // completion arrives, and it is taken before the completion goes on.
  assign end_kill = squash_valid_i && end_state != END_IDLE && squash_mask_i[cq_mid];
  assign acc_kill = squash_valid_i && acc_any && squash_mask_i[acc_mid];
  assign sg_kill = squash_valid_i && sg_valid && squash_mask_i[sg_mid];
  assign in_pass = wb_in.valid && !in_seg && !sg_valid && !acc_any && !drain
                && end_state == END_IDLE && cq_empty;
  assign in_take = sg_valid && !drain && end_state == END_IDLE && (cq_empty || cq_mid == sg_mid)
                && !squash_valid_i && (!acc_any || (acc_mid == sg_mid && acc_sgrp == sg_sgrp));
  assign sg_load = wb_in.valid && in_seg && !squash_valid_i && (!sg_valid || in_take);

  always_ff @(posedge clk_i) begin
    if (rst_i || sg_kill) begin
      sg_valid <= 1'b0;
    end else if (sg_load) begin
      sg_valid <= 1'b1;
    end else if (in_take) begin
      sg_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sg_load) begin
      sg_mid    <= in_mid;
      sg_sgrp   <= in_sgrp;
      sg_pos    <= in_pos;
      sg_fields <= in_fields;
      sg_eew    <= ctx_eew[in_mid];
      sg_data   <= wb_in.data;
      sg_be     <= wb_in.be;
    end
  end

  // SCATTER
  // Byte d of field f holds segment t = d >> eew of the group. In memory order
  // that element is number t * fields + f of the segment group, so its group
  // and byte are fixed by the field count and element width alone.
  always_comb begin
    scat_data = '0;
    scat_be   = '0;
    for (int f = 0; f < FIELDS_MAX; f++) begin
      for (int d = 0; d < DLEN_B; d++) begin
        for (int n = 2; n <= FIELDS_MAX; n++) begin
          for (int e = 0; e <= EEW_MAX; e++) begin
            if (f < n) begin
              automatic int k = (d >> e) * n + f;
              automatic int src = ((k % (DLEN_B >> e)) << e) + (d % (1 << e));
              if (int'(sg_fields) == n && int'(sg_eew) == e && int'(sg_pos) == k / (DLEN_B >> e)) begin
                scat_data[f][8*d+:8] = scat_data[f][8*d+:8] | sg_data[8*src+:8];
                scat_be[f][d] = scat_be[f][d] | sg_be[src];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || acc_kill) begin
      acc_any <= 1'b0;
    end else if (in_take) begin
      acc_any <= 1'b1;
    end else if (drain_step && drain_last) begin
      acc_any <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      acc_mid    <= sg_mid;
      acc_sgrp   <= sg_sgrp;
      acc_fields <= sg_fields;
      acc_eew    <= sg_eew;
      acc_vd     <= ctx_vd[sg_mid];
      acc_flog   <= ctx_flog[sg_mid];
      for (int f = 0; f < FIELDS_MAX; f++) begin
        for (int d = 0; d < DLEN_B; d++) begin
          if (scat_be[f][d]) acc_data[f][8*d+:8] <= scat_data[f][8*d+:8];
        end
        acc_be[f] <= (acc_any ? acc_be[f] : '0) | scat_be[f];
      end
    end else if (drain_step && drain_last) begin
      acc_be <= '0;
    end
  end

  // ================================================================
  // DRAIN
  // ================================================================

  // The accumulators are written out field by field when the last group of
  // their segment group has arrived, when a later segment group arrives, or
  // at the end of the instruction. A fault-only-first load keeps a complete
  // segment group until a later one arrives, because a trim inside it must
  // still remove the fields of the segment it lands in.
  always_ff @(posedge clk_i) begin
    if (rst_i || acc_kill) begin
      drain <= 1'b0;
    end else if (drain) begin
      if (drain_step && drain_last) drain <= 1'b0;
    end else if (in_take) begin
      drain <= 3'(sg_pos) == 3'(sg_fields - 4'd1) && !ctx_ff[sg_mid];
    end else if (acc_any && sg_valid && acc_mid == sg_mid && acc_sgrp != sg_sgrp
                 && end_state == END_IDLE) begin
      drain <= 1'b1;
    end else if (acc_any && end_state == END_FLUSH) begin
      drain <= 1'b1;
    end
  end

  always_comb begin
    for (int d = 0; d < DLEN_B; d++) begin
      automatic logic [ELEM_W:0] seg_of_byte;
      automatic logic [ELEM_W:0] limit;
      seg_of_byte = ((ELEM_W + 1)'(acc_sgrp) << (BEAT_W - int'(acc_eew)))
                  + (ELEM_W + 1)'(d >> acc_eew);
      limit = (ELEM_W + 1)'(end_seg) + (ELEM_W + 1)'(drain_field < end_field);
      clip_be[d] = !end_clip || seg_of_byte < limit;
    end
  end

  assign drain_be   = acc_be[drain_field] & clip_be;
  assign drain_last = 4'(drain_field) == acc_fields - 4'd1;
  assign drain_step = drain && (drain_be == '0 || wb_out.grant);
  assign drain_reg  = acc_vd + (5'(drain_field) << acc_flog);

  always_ff @(posedge clk_i) begin
    if (rst_i || !drain || (drain_step && drain_last)) begin
      drain_field <= '0;
    end else if (drain_step) begin
      drain_field <= drain_field + 1'b1;
    end
  end

  // ================================================================
  // WRITE-BACK
  // ================================================================

  always_comb begin
    if (drain) begin
      wb_out.valid = drain_be != '0 && !acc_kill;
      wb_out.slot  = SLOT_W'(acc_mid);
      wb_out.grp   = GRP_W'(GRP_W'(drain_reg) * GRP_W'(GROUPS_PER_REG)) + GRP_W'(acc_sgrp);
      wb_out.data  = acc_data[drain_field];
      wb_out.be    = drain_be;
    end else begin
      wb_out.valid = in_pass;
      wb_out.slot  = wb_in.slot;
      wb_out.grp   = wb_in.grp;
      wb_out.data  = wb_in.data;
      wb_out.be    = wb_in.be;
    end
  end

  assign wb_out.poison = drain ? '0 : wb_in.poison;
  assign wb_out.last = drain ? 1'b1 : wb_in.last;
  assign wb_in.grant = sg_load || (in_pass && wb_out.grant);

  // ================================================================
  // COMPLETION
  // ================================================================

  // Completions of segment loads queue here, one per slot at most, and leave
  // with the element count turned into a segment index once their held
  // groups are written. Others pass by, ahead of a segment load still held.
  assign cpl_in_mid = slot_mid(cpl_in.cpl.slot, head_ptr_i);
  assign cpl_in_seg = ctx_seg[cpl_in_mid];

  pv_lsu_qfifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(squash_valid_i),
      .squash_mask_i (squash_mask_i),
      .push_i        (cpl_in.valid && cpl_in_seg),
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

  assign end_ready = end_state == END_FLUSH && !acc_any && !drain;
  assign cq_pop = !cq_empty && (cq_dead || (end_state == END_SEND && !(cpl_in.valid && !cpl_in_seg)));

  always_ff @(posedge clk_i) begin
    if (rst_i || end_kill) begin
      end_state <= END_IDLE;
    end else begin
      case (end_state)
        END_IDLE: begin
          if (!cq_empty && !cq_dead && !squash_valid_i && !(sg_valid && sg_mid == cq_mid)) begin
            end_state <= END_DIV;
          end
        end
        END_DIV:   end_state <= END_REM;
        END_REM:   end_state <= END_FLUSH;
        END_FLUSH: if (end_ready) end_state <= END_SEND;
        END_SEND:  if (cq_pop) end_state <= END_IDLE;
        default:   end_state <= END_IDLE;
      endcase
    end
  end

  // A fault-only-first load trimmed inside segment 0 traps, and a trimmed
  // load writes no field of the segment it was trimmed at.
  always_ff @(posedge clk_i) begin
    if (end_state == END_IDLE) begin
      end_fields <= {1'b0, ctx_nf[cq_mid]} + 4'd1;
      end_clip   <= 1'b0;
    end
    if (end_state == END_DIV) begin
      end_seg <= seg_index(cq_head.vstart, end_fields);
    end
    if (end_state == END_REM) begin
      end_field <= (cq_head.trim && end_seg != '0) ? 3'd0 : 3'(cq_head.vstart - VL_W'(times_fields(
          RO_W'(end_seg), end_fields
      )));
      end_clip <= cq_head.trap || cq_head.trim || cq_head.stopped;
    end
  end

  always_comb begin
    end_cpl        = cq_head;
    end_cpl.vstart = VL_W'(end_seg);
    if (cq_head.trim && end_seg == '0) begin
      end_cpl.trap = 1'b1;
      end_cpl.trim = 1'b0;
    end
  end

  assign cpl_out.valid = (cpl_in.valid && !cpl_in_seg)
                      || (end_state == END_SEND && !cq_dead && !cq_empty);
  assign cpl_out.cpl = (cpl_in.valid && !cpl_in_seg) ? cpl_in.cpl : end_cpl;

  logic unused_seg;
  assign unused_seg = cq_full;

endmodule
