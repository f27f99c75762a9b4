// Store progress and queued access status of the load-store unit, read by commit.
module pv_lsu_status
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              squash_valid_i,
    input logic [  MIDS-1:0] dead_i,          // squashed this cycle
    input logic [  MIDS-1:0] live_i,          // holds a window slot
    input logic [ MID_W-1:0] head_ptr_i,
    input logic              uc_valid_i,      // oldest uncommitted instruction
    input logic [SLOT_W-1:0] uc_slot_i,
    input logic [ MID_W-1:0] uc_mid_i,

    // ENTRIES AND DESCRIPTORS
    input logic                   disp_valid_i,
    input logic       [MID_W-1:0] disp_mid_i,
    input logic                   accept_i,
    input lsu_entry_t             entry_i,
    input logic                   st_push_i,
    input logic                   ld_push_i,
    input lsu_desc_t              walk_i,

    // FIRST READ ERROR
    input logic [MIDS-1:0][VA_W-1:0] ctx_base_i,
    input logic rd_err_valid_i,
    input logic [MID_W-1:0] rd_err_mid_i,
    input logic [ELEM_W-1:0] rd_err_elem_i,
    input logic [VA_W-1:0] rd_err_va_i,

    // STORE PROGRESS
    output logic [  MIDS-1:0][VL_W-1:0] st_front_o,
    output logic [  MIDS-1:0]           st_final_o,
    output logic                        st_prog_valid_o,
    output logic [SLOT_W-1:0]           st_prog_slot_o,
    output logic [  VL_W-1:0]           st_prog_count_o,
    output logic                        st_prog_done_o,

    // QUEUED ACCESS
    output logic [ MIDS-1:0] stop_cut_o,   // a stop may end it at any element
    input  logic [MID_W-1:0] q_mid_i,
    output logic             q_started_o,
    output logic             q_end_o,
    output logic             q_clean_o,
    output logic             q_fault_o,
    output logic             q_trim_o,
    output logic             q_stop_o,
    output logic [      5:0] q_cause_o,
    output logic [ VA_W-1:0] q_tval_o,
    output logic [ VL_W-1:0] q_vstart_o,
    output logic             q_err_o,
    output logic [ MIDS-1:0] rd_err_o,     // first read error held

    // STOP CUT
    output logic [MIDS-1:0]      stop_floor_o,  // a stop may cut into what it issued
    output logic [MIDS-1:0][3:0] fields_o
);

  logic [MIDS-1:0] st_clean;  // every element translated without fault
  logic [MIDS-1:0] st_known;
  logic [MID_W-1:0] seen_head;
  logic [MIDS-1:0] mid_freed;
  logic [MIDS-1:0] st_known_next;
  logic [MIDS-1:0] st_told;  // reported fully translated while younger than the commit point
  logic [MIDS-1:0] st_ahead;
  logic st_pick_valid;
  logic [MID_W-1:0] st_pick_mid;
  logic st_ahead_q;
  logic [MID_W-1:0] st_ahead_mid;
  logic st_ahead_valid;

  // STORE PROGRESS
  // An id can be dispatched again before this unit accepts the new store, so
  // its progress is withdrawn as the head passes it.
  always_comb begin
    st_known_next = st_known & ~mid_freed & ~dead_i;
    if (accept_i) st_known_next[entry_i.mid] = entry_i.store;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_final_o <= '0;
      st_clean   <= '0;
      st_known   <= '0;
    end else begin
      st_known <= st_known_next;
      if (accept_i) begin
        st_final_o[entry_i.mid] <= 1'b0;
        st_clean[entry_i.mid]   <= 1'b0;
      end
      if (st_push_i && walk_i.is_end) begin
        st_final_o[walk_i.mid] <= 1'b1;
        st_clean[walk_i.mid]   <= !walk_i.trap && !walk_i.stopped;
      end
    end
  end

  // A push and an accept in one cycle name different ids, so both are kept
  always_ff @(posedge clk_i) begin
    if (st_push_i) begin
      st_front_o[walk_i.mid] <= walk_i.is_end ? walk_i.limit : walk_i.front;
    end
    if (accept_i) begin
      st_front_o[entry_i.mid] <= VL_W'(entry_i.vstart);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      seen_head <= '0;
    end else begin
      seen_head <= head_ptr_i;
    end
  end

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_freed[m] = MID_W'(MID_W'(m) - seen_head) < MID_W'(head_ptr_i - seen_head);
    end
  end

  // A younger store in the window that is translated without fault is
  // reported while the commit point is elsewhere, so that it can commit in
  // the same cycle as the instructions ahead of it. It is picked a cycle
  // ahead from registers, so the report adds only a select behind the
  // lookup of the commit point's store.
  always_comb begin
    st_ahead = live_i & st_known & st_final_o & st_clean & ~st_told;
    if (uc_valid_i) st_ahead[uc_mid_i] = 1'b0;
    st_pick_valid = 1'b0;
    st_pick_mid   = '0;
    for (int m = MIDS - 1; m >= 0; m--) begin
      if (st_ahead[m]) begin
        st_pick_valid = 1'b1;
        st_pick_mid   = MID_W'(m);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_ahead_q <= 1'b0;
    end else begin
      st_ahead_q <= st_pick_valid && !squash_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    st_ahead_mid <= st_pick_mid;
  end

  assign st_ahead_valid = st_ahead_q && live_i[st_ahead_mid] && st_known[st_ahead_mid] &&
      st_final_o[st_ahead_mid] && st_clean[st_ahead_mid] && !squash_valid_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_told <= '0;
    end else begin
      st_told <= st_told & st_known_next;
      if (accept_i) st_told[entry_i.mid] <= 1'b0;
      if (!(uc_valid_i && st_known[uc_mid_i]) && st_ahead_valid) begin
        st_told[st_ahead_mid] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (uc_valid_i && st_known[uc_mid_i]) begin
      st_prog_valid_o = 1'b1;
      st_prog_slot_o  = uc_slot_i;
      st_prog_count_o = st_front_o[uc_mid_i];
      st_prog_done_o  = st_final_o[uc_mid_i] && st_clean[uc_mid_i];
    end else begin
      st_prog_valid_o = st_ahead_valid;
      st_prog_slot_o  = SLOT_W'(st_ahead_mid);
      st_prog_count_o = st_front_o[st_ahead_mid];
      st_prog_done_o  = 1'b1;
    end
  end

  // QUEUED ACCESS STATUS
  // The end token of a load or store records how its requests ended, so that
  // commit can retire, trap or stop it while it waits in the dispatch queue.
  // The record of an id is withdrawn when the id is dispatched again or
  // squashed.
  logic [MIDS-1:0] ld_started;
  logic [MIDS-1:0] ld_end;
  logic [MIDS-1:0] ld_clean;
  logic [MIDS-1:0] ld_fault;
  logic [MIDS-1:0] ld_stopped;
  logic [MIDS-1:0] ld_ff;
  logic [MIDS-1:0] ld_seg;
  logic [MIDS-1:0] ld_single;  // requests of single elements
  logic [MIDS-1:0][3:0] ld_fields;
  logic [MIDS-1:0][5:0] ld_cause;
  logic [MIDS-1:0][VA_W-1:0] ld_tval;
  logic [MIDS-1:0][VL_W-1:0] ld_limit;
  logic [MIDS-1:0][1:0] ld_eew;
  logic [MIDS-1:0] err_valid;  // first read error held with its element
  logic [MIDS-1:0][ELEM_W-1:0] err_limit;
  logic [MIDS-1:0][VA_W-1:0] err_tval;
  logic ld_end_push;
  logic entry_seg;
  logic entry_single;

  assign ld_end_push = (ld_push_i || st_push_i) && walk_i.is_end;
  assign entry_seg = entry_i.nf != '0 &&
      !(entry_i.mop == MOP_UNIT && (entry_i.umop == LUMOP_WHOLE || entry_i.umop == LUMOP_MASK));
  assign entry_single = !(entry_i.mop == MOP_UNIT && (entry_i.vm || entry_i.nf == '0 ||
      entry_i.umop == LUMOP_WHOLE || entry_i.umop == LUMOP_MASK));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ld_end     <= '0;
      ld_started <= '0;
    end else begin
      ld_end     <= ld_end & ~dead_i;
      ld_started <= ld_started & ~dead_i;
      if (disp_valid_i) begin
        ld_end[disp_mid_i]     <= 1'b0;
        ld_started[disp_mid_i] <= 1'b0;
      end
      if (accept_i) ld_started[entry_i.mid] <= 1'b1;
      if (ld_end_push) ld_end[walk_i.mid] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      stop_cut_o[entry_i.mid] <= entry_i.nf == '0;
      ld_seg[entry_i.mid] <= entry_seg;
      ld_single[entry_i.mid] <= entry_single;
      ld_ff[entry_i.mid] <= !entry_i.store && entry_i.mop == MOP_UNIT && entry_i.umop == LUMOP_FF;
      ld_fields[entry_i.mid] <= {1'b0, entry_i.nf} + 4'd1;
      ld_eew[entry_i.mid] <= entry_i.eew[1:0];
    end
    if (ld_end_push) begin
      ld_clean[walk_i.mid] <= !walk_i.trap && !walk_i.stopped;
      ld_fault[walk_i.mid] <= walk_i.trap && !walk_i.stopped;
      ld_stopped[walk_i.mid] <= walk_i.stopped && !walk_i.trap;
      ld_cause[walk_i.mid] <= walk_i.cause;
      ld_tval[walk_i.mid] <= walk_i.tval;
      // A segment access reports the segment of its limit
      ld_limit[walk_i.mid] <= ld_seg[walk_i.mid] ? VL_W'(seg_index(
          walk_i.limit, ld_fields[walk_i.mid]
      )) : walk_i.limit;
    end
  end

  // FIRST READ ERROR
  // Reads return in element order, so the first error of an id has every
  // earlier element back without error. Its element is converted to a
  // segment and an address here, a cycle before commit can use it. A request
  // of single elements brings the address with it.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      err_valid <= '0;
    end else begin
      err_valid <= err_valid & ~dead_i;
      if (disp_valid_i) err_valid[disp_mid_i] <= 1'b0;
      if (rd_err_valid_i && !dead_i[rd_err_mid_i]) err_valid[rd_err_mid_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_err_valid_i) begin
      err_limit[rd_err_mid_i] <= ld_seg[rd_err_mid_i] ? seg_index(
          {1'b0, rd_err_elem_i}, ld_fields[rd_err_mid_i]
      ) : rd_err_elem_i;
      err_tval[rd_err_mid_i] <= ld_single[rd_err_mid_i] ? rd_err_va_i :
          ctx_base_i[rd_err_mid_i] + (VA_W'(rd_err_elem_i) << ld_eew[rd_err_mid_i]);
    end
  end

  // A read error comes before any fault that the end token carries, because
  // no read is sent past a fault. Reads already sent can lie past a stop.
  assign q_err_o = err_valid[q_mid_i];
  assign rd_err_o = err_valid;

  // A fault-only-first load trims vl at a fault past its first element or
  // segment, unless the fault is poison.
  assign q_trim_o = q_err_o ? ld_ff[q_mid_i] && err_limit[q_mid_i] != '0 :
      ld_fault[q_mid_i] && ld_ff[q_mid_i] && ld_limit[q_mid_i] != '0 &&
      ld_cause[q_mid_i] != CAUSE_HW_ERROR;

  // A store that holds no slot has packed nothing, and a segment load there
  // has written nothing, so a stop can still cut either back to the start of
  // an element or segment that it has partly issued. Write-back clips the
  // load's fields at its end limit.
  assign stop_floor_o = (st_known | ld_seg) & ~live_i;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      fields_o[m] = ld_seg[m] ? ld_fields[m] : 4'd1;
    end
  end

  assign q_started_o = ld_started[q_mid_i];
  assign q_end_o = ld_end[q_mid_i];
  assign q_clean_o = ld_clean[q_mid_i] && !q_err_o;
  assign q_fault_o = (q_err_o || ld_fault[q_mid_i]) && !q_trim_o;
  assign q_stop_o = ld_stopped[q_mid_i] && !q_err_o;
  assign q_cause_o = q_err_o ? CAUSE_LD_ACCESS : ld_cause[q_mid_i];
  assign q_tval_o = q_err_o ? err_tval[q_mid_i] : ld_tval[q_mid_i];
  assign q_vstart_o = q_err_o ? VL_W'(err_limit[q_mid_i]) : ld_limit[q_mid_i];

  logic unused_fields;
  assign unused_fields = ^{entry_i, walk_i};

endmodule
