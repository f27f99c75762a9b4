// Assertions on the load-store unit: request stability and completion order.
module pv_lsu_chk
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              squash_valid,
    input logic              wb_valid,
    input logic              wb_grant,
    input logic [ GRP_W-1:0] wb_grp,
    input logic [DLEN_B-1:0] wb_be,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [  PA_W-1:0] rd_addr,
    input logic              sa_valid,
    input logic              sa_ready,
    input logic [  PA_W-1:0] sa_addr,
    input logic              sd_valid,
    input logic              sd_ready,
    input logic [MEM_DB-1:0] sd_strb,
    input logic              xl_req_valid,
    input logic              xl_req_ready,
    input logic [  VA_W-1:0] xl_req_vaddr,
    input logic [       7:0] xl_req_bytes,
    input logic              cpl_ld_valid,
    input logic              cpl_st_valid,
    input logic              tq_full,
    input logic              s3_valid,

    // STOP POINTS
    input logic                   accept,
    input lsu_entry_t             entry,
    input logic       [MID_W-1:0] head_ptr,
    input logic                   emit_fire,
    input lsu_desc_t              emit_desc,
    input logic                   status_push,
    input lsu_desc_t              status_desc,
    input logic                   cpl_ld_fields_valid,
    input cpl_t                   cpl_ld_fields,
    input logic                   cpl_st_fields_valid,
    input cpl_t                   cpl_st_fields,
    input cpl_t                   cpl_ld,
    input cpl_t                   cpl_st,
    input logic       [MID_W-1:0] q_mid,
    input logic                   q_end,
    input logic                   q_stop,
    input logic       [ VL_W-1:0] q_vstart
);

  // A request is held until taken unless a squash removes it.
  wb_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      wb_valid && !wb_grant |=> wb_valid && $stable(
      wb_grp
  ) && $stable(
      wb_be
  ));
  rd_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));
  sa_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      sa_valid && !sa_ready |=> sa_valid && $stable(
      sa_addr
  ));
  sd_hold :
  assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
      sd_valid && !sd_ready |=> sd_valid && $stable(
      sd_strb
  ));

  // A translation request stays within one page and one 128-byte chunk.
  xl_page :
  assert property (@(posedge clk_i) disable iff (rst_i)
      xl_req_valid |-> xl_req_bytes != '0 && xl_req_bytes <= 8'd128
                       && (13'(xl_req_vaddr[11:0]) + 13'(xl_req_bytes)) <= 13'd4096);

  // One memory request per cycle, to one side
  one_request :
  assert property (@(posedge clk_i) disable iff (rst_i) !(rd_valid && sa_valid));

  wb_nonempty :
  assert property (@(posedge clk_i) disable iff (rst_i) wb_valid |-> wb_be != '0);

  // ELEMENT COUNT OF EACH ACCESS
  int elements[MIDS];  // elements or segments below vl
  int fields  [MIDS];  // fields per element

  always_ff @(posedge clk_i) begin
    if (accept) begin
      if (entry.mop == MOP_UNIT && entry.umop == LUMOP_WHOLE) begin
        elements[entry.mid] <= ((int'(entry.nf) + 1) * (VLEN / 8)) >> entry.eew[1:0];
        fields[entry.mid]   <= 1;
      end else if (entry.mop == MOP_UNIT && entry.umop == LUMOP_MASK) begin
        elements[entry.mid] <= (int'(entry.vl) + 7) / 8;
        fields[entry.mid]   <= 1;
      end else begin
        elements[entry.mid] <= int'(entry.vl);
        fields[entry.mid]   <= int'(entry.nf) + 1;
      end
    end
  end

  function automatic int field_count(input logic [MID_W-1:0] mid);
    return elements[mid] * fields[mid];
  endfunction

  // An interrupted access names a point below its element count, in fields
  // along the address pipeline and in elements or segments at completion.
  stop_below_count_emit :
  assert property (@(posedge clk_i) disable iff (rst_i)
      emit_fire && emit_desc.is_end && emit_desc.stopped |->
      int'(emit_desc.limit) < field_count(
      emit_desc.mid
  ));
  stop_below_count_end :
  assert property (@(posedge clk_i) disable iff (rst_i)
      status_push && status_desc.is_end && status_desc.stopped && !status_desc.trap |->
      int'(status_desc.limit) < field_count(
      status_desc.mid
  ));
  stop_below_count_ld_fields :
  assert property (@(posedge clk_i) disable iff (rst_i)
      cpl_ld_fields_valid && cpl_ld_fields.stopped |->
      int'(cpl_ld_fields.vstart) < field_count(
      slot_mid(cpl_ld_fields.slot, head_ptr)
  ));
  stop_below_count_st_fields :
  assert property (@(posedge clk_i) disable iff (rst_i)
      cpl_st_fields_valid && cpl_st_fields.stopped |->
      int'(cpl_st_fields.vstart) < field_count(
      slot_mid(cpl_st_fields.slot, head_ptr)
  ));
  stop_below_count_ld :
  assert property (@(posedge clk_i) disable iff (rst_i)
      cpl_ld_valid && cpl_ld.stopped |->
      int'(cpl_ld.vstart) < elements[slot_mid(
      cpl_ld.slot, head_ptr
  )]);
  stop_below_count_st :
  assert property (@(posedge clk_i) disable iff (rst_i)
      cpl_st_valid && cpl_st.stopped |->
      int'(cpl_st.vstart) < elements[slot_mid(
      cpl_st.slot, head_ptr
  )]);
  stop_below_count_queued :
  assert property (@(posedge clk_i) disable iff (rst_i)
      q_end && q_stop |-> int'(q_vstart) < elements[q_mid]);

endmodule

bind pv_lsu pv_lsu_chk u_pv_lsu_chk (
    .clk_i              (clk_i),
    .rst_i              (rst_i),
    .squash_valid       (ctl.squash_valid),
    .wb_valid           (wb_ld.valid),
    .wb_grant           (wb_ld.grant),
    .wb_grp             (wb_ld.grp),
    .wb_be              (wb_ld.be),
    .rd_valid           (mem.rd_valid),
    .rd_ready           (mem.rd_ready),
    .rd_addr            (mem.rd_addr),
    .sa_valid           (mem.sa_valid),
    .sa_ready           (mem.sa_ready),
    .sa_addr            (mem.sa_addr),
    .sd_valid           (mem.sd_valid),
    .sd_ready           (mem.sd_ready),
    .sd_strb            (mem.sd_strb),
    .xl_req_valid       (xl.req_valid),
    .xl_req_ready       (xl.req_ready),
    .xl_req_vaddr       (xl.req_vaddr),
    .xl_req_bytes       (xl.req_bytes),
    .cpl_ld_valid       (cpl_ld.valid),
    .cpl_st_valid       (cpl_st.valid),
    .tq_full            (tq_full),
    .s3_valid           (s3_valid),
    .accept             (accept),
    .entry              (nu),
    .head_ptr           (ctl.head_ptr),
    .emit_fire          (emit_fire),
    .emit_desc          (emit_desc),
    .status_push        (ldq_push || stq_push || cut_valid),
    .status_desc        (status_desc),
    .cpl_ld_fields_valid(cpl_ld_fields.valid),
    .cpl_ld_fields      (cpl_ld_fields.cpl),
    .cpl_st_fields_valid(cpl_st_fields.valid),
    .cpl_st_fields      (cpl_st_fields.cpl),
    .cpl_ld             (cpl_ld.cpl),
    .cpl_st             (cpl_st.cpl),
    .q_mid              (mctl.q_mid),
    .q_end              (mctl.q_end),
    .q_stop             (mctl.q_stop),
    .q_vstart           (mctl.q_vstart)
);
