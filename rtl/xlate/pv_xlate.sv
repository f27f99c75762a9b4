// Micro-TLB in front of the host MMU, answering translations in request order.
module pv_xlate
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_xlate_if.xlate  xl,
    pv_sdrain_if.xlate sdrain,

    // MMU
    output logic             mmu_req_valid_o,
    input  logic             mmu_req_ready_i,
    output logic [VPN_W-1:0] mmu_req_vpn_o,
    output logic             mmu_req_store_o,
    input  logic             mmu_rsp_valid_i,
    input  logic [PPN_W-1:0] mmu_rsp_ppn_i,
    input  logic [      1:0] mmu_rsp_size_i,
    input  logic [      1:0] mmu_rsp_fault_i,

    // SHOOTDOWN
    input  logic             sfence_req_i,
    input  logic [      1:0] sfence_kind_i,
    input  logic [     15:0] sfence_asid_i,
    input  logic [VPN_W-1:0] sfence_vpn_i,
    output logic             sfence_ack_o
);

  localparam int ENTRIES = 16;
  localparam int ENT_W = $clog2(ENTRIES);
  localparam int RQ_DEPTH = 8;
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int MMU_MAX = 4;  // MMU requests outstanding or answered and unread
  localparam int MMU_W = $clog2(MMU_MAX);

  typedef enum logic [1:0] {
    KIND_HIT   = 2'd0,
    KIND_NEW   = 2'd1,  // owns the next MMU response
    KIND_MERGE = 2'd2   // shares the response of the MMU request ahead of it
  } kind_e;

  typedef enum logic [2:0] {
    SD_IDLE,
    SD_XDRAIN,
    SD_PULSE,
    SD_GAP,
    SD_WAIT,
    SD_ACK
  } sd_state_e;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    mmu_fault_e       fault;
  } mmu_rsp_t;

  function automatic logic page_match(input logic [VPN_W-1:0] vpn_a, input logic [VPN_W-1:0] vpn_b,
                                      input page_size_e size);
    case (size)
      PAGE_1G: return vpn_a[VPN_W-1:18] == vpn_b[VPN_W-1:18];
      PAGE_2M: return vpn_a[VPN_W-1:9] == vpn_b[VPN_W-1:9];
      default: return vpn_a == vpn_b;
    endcase
  endfunction

  function automatic logic [PA_W-1:0] compose(input logic [PPN_W-1:0] ppn, input page_size_e size,
                                              input logic [29:0] vlow);
    case (size)
      PAGE_1G: return {ppn[PPN_W-1:18], vlow[29:0]};
      PAGE_2M: return {ppn[PPN_W-1:9], vlow[20:0]};
      default: return {ppn, vlow[11:0]};
    endcase
  endfunction

  // TLB ENTRIES
  logic [ENTRIES-1:0] ent_valid;
  logic [ENTRIES-1:0][VPN_W-1:0] ent_vpn;
  logic [ENTRIES-1:0][PPN_W-1:0] ent_ppn;
  page_size_e [ENTRIES-1:0] ent_size;
  logic [ENTRIES-1:0] ent_read;
  logic [ENTRIES-1:0] ent_write;
  logic [ENT_W-1:0] victim;

  // LOOKUP STAGES
  logic l1_valid;
  logic [VA_W-1:0] l1_vaddr;
  logic l1_store;
  logic l1_adv;
  logic [ENTRIES-1:0] l1_hit_vec;

  logic l2_valid;
  logic [VA_W-1:0] l2_vaddr;
  logic l2_store;
  logic l2_old;
  logic [ENTRIES-1:0] l2_hit_vec;
  logic l2_adv;
  logic [PA_W-1:0] l2_paddr;
  kind_e l2_kind;

  // LAST MMU REQUEST
  logic last_mmu_valid;
  logic [VPN_W-1:0] last_mmu_vpn;
  logic last_mmu_store;
  logic last_mmu_old;

  // MMU REQUESTS
  logic mmu_q_valid;
  logic [VPN_W-1:0] mmu_q_vpn;
  logic mmu_q_store;
  logic [MMU_W:0] mmu_inflight;
  logic [MMU_W:0] old_mmu_count;
  logic [MMU_W:0] mmu_pending;  // sent to the MMU register, not yet answered
  logic mmu_fire;

  logic [MMU_MAX-1:0][VPN_W-1:0] out_vpn;
  logic [MMU_MAX-1:0] out_store;
  logic [MMU_W-1:0] out_wr;
  logic [MMU_W-1:0] out_rd;

  // MMU RESPONSE BUFFER
  logic mrb_full;
  logic mrb_empty;
  logic mrb_pop;
  mmu_rsp_t mrb_head;
  mmu_rsp_t mrb_in;
  mmu_rsp_t last_rsp;
  logic [MMU_W:0] unused_mrb_count;

  // RESPONSE QUEUE
  kind_e [RQ_DEPTH-1:0] rq_kind;
  logic [RQ_DEPTH-1:0][PA_W-1:0] rq_addr;  // physical address of a hit, else low virtual bits
  logic [RQ_W-1:0] rq_wr;
  logic [RQ_W-1:0] rq_rd;
  logic [RQ_W:0] rq_count;
  logic [RQ_W:0] rq_count_next;
  logic [RQ_W:0] old_rq_count;
  logic [RQ_W:0] new_in_rq;  // entries that own an MMU response
  logic rq_push;
  logic rq_pop;
  mmu_rsp_t head_rsp;

  // SHOOTDOWN
  sd_state_e sd_state;
  logic sd_accept;
  logic [ENTRIES-1:0] sd_kill;

  // FILL
  logic fill_valid;
  logic [VPN_W-1:0] fill_vpn;
  logic fill_store;
  logic fill_old;
  logic [ENTRIES-1:0] fill_dup;

  // ================================================================
  // LOOKUP
  // ================================================================

  assign xl.req_ready = (!l1_valid || l1_adv) && !rst_i;
  assign l1_adv       = l1_valid && (!l2_valid || l2_adv);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      l1_valid <= 1'b0;
    end else if (xl.req_ready) begin
      l1_valid <= xl.req_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xl.req_valid && xl.req_ready) begin
      l1_vaddr <= xl.req_vaddr;
      l1_store <= xl.req_store;
    end
  end

  // CAM compare
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      l1_hit_vec[i] = ent_valid[i] && page_match(l1_vaddr[VA_W-1:PAGE_OFS_W], ent_vpn[i], ent_size[
                                                 i]) && (l1_store ? ent_write[i] : ent_read[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      l2_valid <= 1'b0;
      l2_old   <= 1'b0;
    end else begin
      if (!l2_valid || l2_adv) begin
        l2_valid <= l1_adv;
        l2_old   <= l1_adv && sd_accept;
      end else if (sd_accept) begin
        l2_old <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_adv) begin
      l2_vaddr   <= l1_vaddr;
      l2_store   <= l1_store;
      l2_hit_vec <= l1_hit_vec;
    end
  end

  // Hit mux
  always_comb begin
    l2_paddr = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (l2_hit_vec[i]) begin
        l2_paddr = l2_paddr | compose(ent_ppn[i], ent_size[i], l2_vaddr[29:0]);
      end
    end
  end

  always_comb begin
    if (|l2_hit_vec) begin
      l2_kind = KIND_HIT;
    end else if (last_mmu_valid && !last_mmu_old && new_in_rq != '0
                 && last_mmu_vpn == l2_vaddr[VA_W-1:PAGE_OFS_W]
                 && (l2_store == last_mmu_store)) begin
      // A load never shares a store's answer: the store may be squashed and its
      // fault would then reach a live load with the wrong cause.
      l2_kind = KIND_MERGE;
    end else begin
      l2_kind = KIND_NEW;
    end
  end

  assign l2_adv = l2_valid && (rq_count < (RQ_W + 1)'(RQ_DEPTH))
               && (l2_kind != KIND_NEW || (!mmu_q_valid && mmu_inflight < (MMU_W + 1)'(MMU_MAX)));
  assign rq_push = l2_adv;

  // ================================================================
  // MMU REQUESTS AND RESPONSES
  // ================================================================

  // The request register clears only at the first edge of a reset, so the
  // valid output is also gated with the reset itself.
  assign mmu_req_valid_o = mmu_q_valid && !rst_i;
  assign mmu_req_vpn_o = mmu_q_vpn;
  assign mmu_req_store_o = mmu_q_store;
  assign mmu_fire = mmu_q_valid && mmu_req_ready_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mmu_q_valid    <= 1'b0;
      mmu_inflight   <= '0;
      mmu_pending    <= '0;
      last_mmu_valid <= 1'b0;
      last_mmu_old   <= 1'b0;
      out_wr         <= '0;
      out_rd         <= '0;
    end else begin
      if (rq_push && l2_kind == KIND_NEW) begin
        mmu_q_valid    <= 1'b1;
        last_mmu_valid <= 1'b1;
        last_mmu_old   <= l2_old || sd_accept;
      end else begin
        if (mmu_fire) mmu_q_valid <= 1'b0;
        if (sd_accept) last_mmu_old <= 1'b1;
      end
      mmu_inflight <= mmu_inflight + (MMU_W + 1)'(rq_push && l2_kind == KIND_NEW)
                    - (MMU_W + 1)'(mrb_pop);
      mmu_pending  <= mmu_pending + (MMU_W + 1)'(rq_push && l2_kind == KIND_NEW)
                    - (MMU_W + 1)'(mmu_rsp_valid_i);
      if (mmu_fire) out_wr <= out_wr + 1'b1;
      if (mmu_rsp_valid_i) out_rd <= out_rd + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_push && l2_kind == KIND_NEW) begin
      mmu_q_vpn      <= l2_vaddr[VA_W-1:PAGE_OFS_W];
      mmu_q_store    <= l2_store;
      last_mmu_vpn   <= l2_vaddr[VA_W-1:PAGE_OFS_W];
      last_mmu_store <= l2_store;
    end
    if (mmu_fire) begin
      out_vpn[out_wr]   <= mmu_q_vpn;
      out_store[out_wr] <= mmu_q_store;
    end
  end

  // Responses to requests sent before a shootdown are used but never cached.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      old_mmu_count <= '0;
    end else if (sd_accept) begin
      old_mmu_count <= mmu_pending + (MMU_W + 1)'(rq_push && l2_kind == KIND_NEW)
                     - (MMU_W + 1)'(mmu_rsp_valid_i);
    end else if (mmu_rsp_valid_i && old_mmu_count != '0) begin
      old_mmu_count <= old_mmu_count - 1'b1;
    end
  end

  assign mrb_in = '{
          ppn: mmu_rsp_ppn_i,
          size: page_size_e'(mmu_rsp_size_i),
          fault: mmu_fault_e'(mmu_rsp_fault_i)
      };

  pv_common_fifo #(
      .WIDTH($bits(mmu_rsp_t)),
      .DEPTH(MMU_MAX)
  ) u_mrb (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .flush_i    (1'b0),
      .push_i     (mmu_rsp_valid_i),
      .push_data_i(mrb_in),
      .full_o     (mrb_full),
      .pop_i      (mrb_pop),
      .pop_data_o (mrb_head),
      .empty_o    (mrb_empty),
      .count_o    (unused_mrb_count)
  );

  // ================================================================
  // FILL
  // ================================================================

  assign fill_vpn   = out_vpn[out_rd];
  assign fill_store = out_store[out_rd];
  assign fill_old   = (old_mmu_count != '0) || sd_accept;
  assign fill_valid = mmu_rsp_valid_i && !fill_old && mmu_fault_e'(mmu_rsp_fault_i) == MMU_OK;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fill_dup[i] = ent_valid[i] && page_match(fill_vpn, ent_vpn[i], ent_size[i]);
    end
  end

  // Invalidation
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      sd_kill[i] = sd_accept && (sfence_kind_e'(sfence_kind_i) != SFENCE_PAGE ||
                                 page_match(sfence_vpn_i, ent_vpn[i], ent_size[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ent_valid <= '0;
      victim    <= '0;
    end else begin
      if (fill_valid && !(|fill_dup) && !l1_hit_vec[victim] && !l2_hit_vec[victim]) begin
        ent_valid[victim] <= 1'b1;
        victim <= victim + 1'b1;
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (sd_kill[i]) ent_valid[i] <= 1'b0;
      end
    end
  end

  // A page already present only learns the new permission, so no page is held twice.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ent_read  <= '0;
      ent_write <= '0;
    end else if (fill_valid) begin
      if (|fill_dup) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (fill_dup[i]) begin
            if (fill_store) ent_write[i] <= 1'b1;
            else ent_read[i] <= 1'b1;
          end
        end
      end else if (!l1_hit_vec[victim] && !l2_hit_vec[victim]) begin
        ent_read[victim]  <= !fill_store;
        ent_write[victim] <= fill_store;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid && !(|fill_dup) && !l1_hit_vec[victim] && !l2_hit_vec[victim]) begin
      ent_vpn[victim]  <= fill_vpn;
      ent_ppn[victim]  <= mmu_rsp_ppn_i;
      ent_size[victim] <= page_size_e'(mmu_rsp_size_i);
    end
  end

  // ================================================================
  // RESPONSE QUEUE
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rq_wr    <= '0;
      rq_rd    <= '0;
      rq_count <= '0;
      new_in_rq <= '0;
    end else begin
      if (rq_push) rq_wr <= rq_wr + 1'b1;
      if (rq_pop) rq_rd <= rq_rd + 1'b1;
      rq_count  <= rq_count_next;
      new_in_rq <= new_in_rq + (RQ_W + 1)'(rq_push && l2_kind == KIND_NEW) - (RQ_W + 1)'(mrb_pop);
    end
  end

  assign rq_count_next = rq_count + (RQ_W + 1)'(rq_push) - (RQ_W + 1)'(rq_pop);

  always_ff @(posedge clk_i) begin
    if (rq_push) begin
      rq_kind[rq_wr] <= l2_kind;
      rq_addr[rq_wr] <= (l2_kind == KIND_HIT) ? l2_paddr : PA_W'(l2_vaddr[29:0]);
    end
  end

  assign head_rsp = (rq_kind[rq_rd] == KIND_NEW) ? mrb_head : last_rsp;

  always_comb begin
    xl.rsp_valid = 1'b0;
    xl.rsp_paddr = rq_addr[rq_rd];
    xl.rsp_fault = MMU_OK;
    if (rq_count != '0) begin
      if (rq_kind[rq_rd] == KIND_HIT) begin
        xl.rsp_valid = 1'b1;
      end else begin
        xl.rsp_valid = (rq_kind[rq_rd] == KIND_MERGE) || !mrb_empty;
        xl.rsp_paddr = compose(head_rsp.ppn, head_rsp.size, rq_addr[rq_rd][29:0]);
        xl.rsp_fault = head_rsp.fault;
      end
    end
  end

  assign rq_pop  = xl.rsp_valid && xl.rsp_ready;
  assign mrb_pop = rq_pop && rq_kind[rq_rd] == KIND_NEW;

  always_ff @(posedge clk_i) begin
    if (mrb_pop) last_rsp <= mrb_head;
  end

  // ================================================================
  // SHOOTDOWN
  // ================================================================

  assign sd_accept = (sd_state == SD_IDLE) && sfence_req_i && !rst_i;

  // The micro-TLB holds no ASID, so a flush by ASID flushes every entry.
  logic unused_asid;
  assign unused_asid  = ^{sfence_asid_i, mrb_full, xl.req_bytes, xl.req_slot};
  assign sdrain.req   = (sd_state == SD_PULSE);
  assign sfence_ack_o = (sd_state == SD_ACK) && !rst_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      old_rq_count <= '0;
    end else if (sd_accept) begin
      old_rq_count <= rq_count_next;
    end else if (rq_pop && old_rq_count != '0) begin
      old_rq_count <= old_rq_count - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sd_state <= SD_IDLE;
    end else begin
      case (sd_state)
        SD_IDLE:  if (sfence_req_i) sd_state <= SD_XDRAIN;
        SD_XDRAIN: begin
          if (old_rq_count == '0 && old_mmu_count == '0 && !(l2_valid && l2_old)) begin
            sd_state <= SD_PULSE;
          end
        end
        SD_PULSE: sd_state <= SD_GAP;
        SD_GAP:   sd_state <= SD_WAIT;
        SD_WAIT:  if (sdrain.lsu_done && sdrain.mem_done) sd_state <= SD_ACK;
        default:  sd_state <= SD_IDLE;
      endcase
    end
  end

endmodule
