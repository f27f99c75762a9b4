// Issue stage of the load-store unit: takes translations, tracks the first fault and sends requests.
module pv_lsu_issue
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic [MIDS-1:0] squash_mask_i,

    // INTERRUPT STOP
    input logic             stop_valid_i,
    input logic [MID_W-1:0] stop_mid_i,
    input logic [ MIDS-1:0] stop_cut_i,    // a stop may end it at any element
    input logic [ MIDS-1:0] stop_floor_i,  // a stop may cut into what it issued

    // FIELDS PER SEGMENT
    input logic [MIDS-1:0][3:0] fields_i,

    // TRANSLATION QUEUE HEAD
    input  logic      tq_valid_i,
    input  logic      tq_dead_i,
    input  lsu_desc_t tq_head_i,
    output logic      tq_pop_o,

    // TRANSLATION RESPONSES
    input  logic                  xl_rsp_valid_i,
    output logic                  xl_rsp_ready_o,
    input  logic       [PA_W-1:0] xl_rsp_paddr_i,
    input  mmu_fault_e            xl_rsp_fault_i,

    // FIRST FAULT
    output logic             fault_valid_o,
    output logic [MID_W-1:0] fault_mid_o,
    input  logic [ MIDS-1:0] rd_err_i,       // first read error known

    // END RECORD AHEAD OF THE END TOKEN
    output logic      cut_valid_o,
    output lsu_desc_t cut_desc_o,

    // READ AND STORE-ADDRESS REQUESTS
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [ PA_W-1:0] rd_addr_o,
    output logic [      2:0] rd_beats_o,
    output logic [MID_W-1:0] rd_mid_o,
    output logic             sa_valid_o,
    input  logic             sa_ready_i,
    output logic [ PA_W-1:0] sa_addr_o,
    output logic [      2:0] sa_beats_o,
    output logic [MID_W-1:0] sa_mid_o,
    output logic [TAG_W-1:0] sa_tag_o,
    output logic [ VA_W-1:0] sa_vaddr_o,

    // ELEMENT OF EACH READ BEAT
    output logic [AXI_MAX_BEATS-1:0][ELEM_W-1:0] rd_elem_o,
    output logic [         VA_W-1:0]             rd_elem_va_o,

    // WALKER QUEUES
    input  logic        ldq_full_i,
    input  logic        stq_full_i,
    input  logic        rgq_full_i,
    output logic        ldq_push_o,
    output logic        stq_push_o,
    output logic        s3_valid_o,
    output lsu_desc_t   walk_desc_o,
    output lsu_grange_t range_o,

    // SHOOTDOWN DRAIN
    input  logic drain_req_i,
    output logic drain_mem_req_o,
    output logic drain_done_o
);

  // Issue stage
  logic s3_valid;
  lsu_desc_t s3_desc;
  logic [PA_W-1:0] s3_paddr;
  mmu_fault_e s3_fault;
  logic s3_leave;
  logic s3_load;
  logic s3_dead;
  logic s3_dropped;
  logic s3_faults;
  logic s3_stops;
  logic s3_stop_q;  // taken from the queue after the stop
  logic s3_err_q;  // taken from the queue after a read error
  logic tq_whole;  // starts on an element boundary
  logic tq_cut;  // a stop may end the access at the queue head
  logic [ELEM_W-1:0] tq_floor;
  logic [ELEM_W-1:0] s3_floor;
  logic s3_issue;
  lsu_desc_t s3_end;
  lsu_grange_t rgq_in;
  logic ldq_push;
  logic stq_push;

  // First fault
  logic drop_valid;
  logic [MID_W-1:0] drop_mid;
  logic [ELEM_W-1:0] drop_elem;
  logic [5:0] drop_cause;
  logic [VA_W-1:0] drop_tval;
  logic drop_stopped;
  logic drop_store;
  logic drop_new_q;  // set in the cycle before
  logic s3_drop;

  // Stop behind a translation
  logic tq_waits;
  logic wait_cut_q;
  logic [ELEM_W-1:0] wait_elem_q;
  logic wait_cut;

  // Shootdown drain
  logic drain_pend;
  logic s3_old;

  // ================================================================
  // ISSUE STAGE
  // ================================================================

  // Translations of squashed requests are still taken off the response port.
  assign xl_rsp_ready_o = tq_valid_i && !tq_head_i.is_end && (tq_dead_i || !s3_valid || s3_leave) && !rst_i;
  assign s3_load      = tq_valid_i && !tq_dead_i && (tq_head_i.is_end || xl_rsp_valid_i)
                     && (!s3_valid || s3_leave);
  assign tq_pop_o = tq_valid_i && (tq_dead_i ? (tq_head_i.is_end || xl_rsp_valid_i) : s3_load);

  assign s3_dead = squash_mask_i[s3_desc.mid];
  assign s3_dropped = (s3_err_q || (drop_valid && drop_mid == s3_desc.mid)) && !s3_desc.is_end;
  assign s3_faults = !s3_desc.is_end && s3_fault != MMU_OK;
  // A request whose translation comes back while the interrupt stop is asked
  // is not sent, so the stop does not wait for the requests queued behind a
  // TLB miss. The decision is taken as the request enters this stage, so a
  // request once offered is held. A store or segment load that holds no slot
  // has moved no data, so it is cut back to the start of the element or
  // segment that the request starts in. The store packer clears the strobes
  // issued past that point, and load write-back drops those fields. Other
  // segment accesses stop only on the segment boundaries that address
  // generation picks.
  assign tq_whole = tq_head_i.contig ?
      (tq_head_i.ro_lo[2:0] & ((3'd1 << tq_head_i.eew) - 3'd1)) == '0 : tq_head_i.first_lo == '0;
  assign tq_cut = !tq_head_i.is_end && stop_valid_i && stop_mid_i == tq_head_i.mid &&
      ((tq_whole && stop_cut_i[tq_head_i.mid]) || stop_floor_i[tq_head_i.mid]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s3_stop_q <= 1'b0;
    end else if (s3_load) begin
      s3_stop_q <= tq_cut;
    end
  end

  // A read error ends the access like a fault, so the requests that enter
  // behind it are dropped. Commit sends the trap some cycles later, and a
  // translation asked for after that would be answered in the trap
  // handler's context.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s3_err_q <= 1'b0;
    end else if (s3_load) begin
      s3_err_q <= rd_err_i[tq_head_i.mid];
    end
  end

  assign s3_floor = segment_floor(s3_desc.e_first, fields_i[s3_desc.mid]);

  assign s3_stops = s3_valid && s3_stop_q && !s3_dead && !s3_dropped;
  assign s3_issue = s3_valid && !s3_dead && !s3_dropped && !s3_faults && !s3_stops;

  always_comb begin
    s3_end = s3_desc;
    if (drop_valid && drop_mid == s3_desc.mid) begin
      s3_end.trap    = !drop_stopped;
      s3_end.limit   = VL_W'(drop_elem);
      s3_end.cause   = drop_cause;
      s3_end.tval    = drop_tval;
      s3_end.stopped = drop_stopped;
    end
  end

  always_comb begin
    s3_leave = 1'b0;
    if (s3_valid) begin
      if (!s3_issue) begin
        s3_leave = 1'b1;
      end else if (s3_desc.is_end) begin
        s3_leave = s3_desc.store ? (!stq_full_i && !rgq_full_i) : !ldq_full_i;
      end else if (s3_desc.store) begin
        s3_leave = sa_ready_i && !stq_full_i && !rgq_full_i;
      end else begin
        s3_leave = rd_ready_i && !ldq_full_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s3_valid <= 1'b0;
    end else if (!s3_valid || s3_leave) begin
      s3_valid <= s3_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      s3_desc  <= tq_head_i;
      s3_paddr <= xl_rsp_paddr_i;
      s3_fault <= tq_head_i.is_end ? MMU_OK : xl_rsp_fault_i;
    end
  end

  // FIRST FAULT
  // Requests of a faulting instruction behind the fault are dropped up to its end token.
  assign s3_drop = s3_stops || (s3_valid && !s3_dead && !s3_dropped && s3_faults);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drop_valid <= 1'b0;
    end else if (s3_drop || wait_cut) begin
      drop_valid <= 1'b1;
    end else if ((s3_valid && s3_desc.is_end && s3_leave && drop_mid == s3_desc.mid)
                 || squash_mask_i[drop_mid]) begin
      drop_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_cut) begin
      drop_stopped <= 1'b1;
      drop_store <= tq_head_i.store;
      drop_mid <= tq_head_i.mid;
      drop_elem <= wait_elem_q;
      drop_tval <= tq_head_i.tval;
      drop_cause <= '0;
    end else if (s3_drop) begin
      drop_stopped <= s3_stops;
      drop_store <= s3_desc.store;
      drop_mid <= s3_desc.mid;
      drop_elem <= s3_stops ? s3_floor : s3_desc.e_first;
      drop_tval <= s3_desc.tval;
      drop_cause <= (s3_fault == MMU_PAGE_FAULT)
                  ? (s3_desc.store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE)
                  : (s3_desc.store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS);
    end
  end

  // STOP BEHIND A TRANSLATION
  // A stop also ends the access at a queue head that still waits for its
  // translation, so a stop taken in the dispatch queue never waits for a TLB
  // miss. The head must have waited one cycle before, which gives the cut
  // element a register of its own. The request and those behind it are
  // dropped when their translations come back. The issue stage must be empty,
  // so that no request of the access is left to report a front after the cut.
  assign tq_waits = tq_valid_i && !tq_dead_i && !tq_head_i.is_end && !xl_rsp_valid_i;
  assign tq_floor = segment_floor(tq_head_i.e_first, fields_i[tq_head_i.mid]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_cut_q <= 1'b0;
    end else begin
      wait_cut_q <= tq_waits && tq_cut && !wait_cut;
    end
  end

  always_ff @(posedge clk_i) begin
    wait_elem_q <= tq_floor;
  end

  assign wait_cut = wait_cut_q && tq_waits && tq_cut && !s3_valid && !drop_valid;

  // END RECORD
  // The end of an access is known once its fault or stop is, so it is
  // recorded in the next cycle for commit rather than when the end token
  // leaves, which would wait for the translations of the requests behind.
  // That cycle pushes no request, and at most the end token itself, which
  // carries the same record.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drop_new_q <= 1'b0;
    end else begin
      drop_new_q <= s3_drop || wait_cut;
    end
  end

  always_comb begin
    cut_desc_o         = '0;
    cut_desc_o.is_end  = 1'b1;
    cut_desc_o.mid     = drop_mid;
    cut_desc_o.store   = drop_store;
    cut_desc_o.limit   = VL_W'(drop_elem);
    cut_desc_o.stopped = drop_stopped;
    cut_desc_o.trap    = !drop_stopped;
    cut_desc_o.cause   = drop_cause;
    cut_desc_o.tval    = drop_tval;
  end

  assign cut_valid_o = drop_new_q && drop_valid && !squash_mask_i[drop_mid];

  function automatic logic [ELEM_W-1:0] segment_floor(input logic [ELEM_W-1:0] elem,
                                                      input logic [3:0] fields);
    if (fields <= 4'd1) return elem;
    return ELEM_W'(times_fields(RO_W'(seg_index({1'b0, elem}, fields)), fields));
  endfunction

  // MEMORY SIDE
  assign rd_valid_o = s3_issue && !s3_desc.is_end && !s3_desc.store && !ldq_full_i;
  assign rd_addr_o  = {s3_paddr[PA_W-1:MEM_BEAT_OFS_W], {MEM_BEAT_OFS_W{1'b0}}};
  assign rd_beats_o = s3_desc.beats;
  assign rd_mid_o   = s3_desc.mid;

  assign sa_valid_o = s3_issue && !s3_desc.is_end && s3_desc.store && !stq_full_i && !rgq_full_i;
  assign sa_addr_o  = {s3_paddr[PA_W-1:MEM_BEAT_OFS_W], {MEM_BEAT_OFS_W{1'b0}}};
  assign sa_beats_o = s3_desc.beats;
  assign sa_mid_o   = s3_desc.mid;
  assign sa_tag_o   = s3_desc.tag;
  assign sa_vaddr_o = s3_desc.tval;

  assign ldq_push   = s3_issue && s3_leave && !s3_desc.store;
  assign stq_push   = s3_issue && s3_leave && s3_desc.store;

  // ELEMENT OF EACH READ BEAT
  // A read error traps or trims at the first active element with a body byte
  // in its beat. Every beat of a masked burst holds an active byte, and a
  // single-element request has one beat at its element's address. These are
  // registered here so that the memory side takes them from flops.
  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      for (int b = 0; b < AXI_MAX_BEATS; b++) begin
        logic [BEAT_W-1:0] first;
        logic [  RO_W-1:0] ro;
        first = (b == 0) ? tq_head_i.bo_first : '0;
        if (tq_head_i.masked) begin
          for (int j = MEM_DB - 1; j >= 0; j--) begin
            if (tq_head_i.act[b*MEM_DB+j]) first = BEAT_W'(j);
          end
        end
        ro = tq_head_i.ro_lo - RO_W'(tq_head_i.bo_first) + RO_W'(b * MEM_DB) + RO_W'(first);
        rd_elem_o[b] <= ELEM_W'(ro >> tq_head_i.eew);
      end
    end
  end

  assign rd_elem_va_o = s3_desc.va;

  always_comb begin
    rgq_in        = '0;
    rgq_in.is_end = s3_desc.is_end;
    rgq_in.mid    = s3_desc.mid;
    rgq_in.vd     = s3_desc.vd;
    rgq_in.grp_lo = LGRP_W'(s3_desc.ro_lo >> BEAT_W);
    rgq_in.grp_hi = LGRP_W'((s3_desc.ro_hi - 1'b1) >> BEAT_W);
  end

  // ================================================================
  // SHOOTDOWN DRAIN
  // ================================================================

  // Only the issue stage holds a translated request inside this unit.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drain_pend <= 1'b0;
      s3_old     <= 1'b0;
    end else begin
      if (drain_req_i) begin
        drain_pend <= 1'b1;
      end else if (drain_mem_req_o) begin
        drain_pend <= 1'b0;
      end
      if (drain_req_i) begin
        s3_old <= s3_valid && !s3_leave;
      end else if (s3_leave) begin
        s3_old <= 1'b0;
      end
    end
  end

  assign drain_mem_req_o = drain_pend && !(s3_valid && s3_old);
  assign drain_done_o    = !drain_pend;

  assign fault_valid_o   = s3_valid && !s3_dead && !s3_dropped && s3_faults && !s3_stops;
  assign fault_mid_o     = s3_desc.mid;
  assign s3_valid_o      = s3_valid;
  assign walk_desc_o     = s3_desc.is_end ? s3_end : s3_desc;
  assign range_o         = rgq_in;
  assign ldq_push_o      = ldq_push;
  assign stq_push_o      = stq_push;

  logic unused_issue;
  assign unused_issue = ^{s3_paddr[MEM_BEAT_OFS_W-1:0]};

endmodule
