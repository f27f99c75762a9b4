// Permute and reduce unit: group walker, cross-lane network, reductions and write-back.
module pv_perm
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input logic    clk_i,
    input logic    rst_i,
    pv_fu_if.fu    fu,
    pv_opreq_if.fu op,
    pv_wb_if.fu    wb,
    pv_cpl_if.fu   cpl,
    pv_ctl_if.unit ctl
);

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return ctl.squash_valid && ctl.squash_mask[slot];
  endfunction

  // A step with the write-back queue entry it reserved
  typedef struct packed {
    perm_step_t           step;
    logic [WBQ_IDX_W-1:0] entry;
  } wait_t;

  // INSTRUCTION INTAKE
  perm_insn_t                     decoded;
  perm_insn_t                     next_insn;
  perm_insn_t                     cur_insn;
  logic                           next_valid;
  logic                           cur_valid;
  logic       [        IDX_W-1:0] j_q;
  logic       [        IDX_W-1:0] k_q;
  logic                           issue;
  logic                           cur_finish;
  logic                           load_cur;
  logic                           red_busy;
  logic                           red_start;
  logic                           red_done;
  logic       [FRED_CREDIT_W-1:0] fred_credits;
  logic                           fred_taken;
  logic                           fred_step;
  logic                           fred_issue;

  pv_perm_dec u_dec (
      .uop_i (fu.uop),
      .insn_o(decoded)
  );

  perm_step_t new_step;
  perm_step_t issue_step;
  logic       take;
  logic       held;
  logic       red_held;

  // A reduction result leaves through its own longer pipeline, so the steps
  // of the next instruction wait for it from the moment the final reduction
  // step is held for its grant.
  assign red_held   = held && issue_step.final_step && !issue_step.empty &&
      (issue_step.ctl.op == POP_RED);
  assign red_start  = issue && issue_step.final_step && !issue_step.empty &&
      (issue_step.ctl.op == POP_RED);
  assign fu.ready = !next_valid && !rst_i;
  assign cur_finish = take && new_step.final_step;
  assign load_cur = next_valid && (!cur_valid || cur_finish) && !squashed(next_insn.slot);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      next_valid <= 1'b0;
      cur_valid  <= 1'b0;
      j_q        <= '0;
      k_q        <= '0;
      red_busy   <= 1'b0;
    end else begin
      if (load_cur || squashed(next_insn.slot)) next_valid <= 1'b0;
      if (fu.valid && fu.ready && !squashed(fu.uop.slot)) next_valid <= 1'b1;

      if (load_cur) begin
        cur_valid <= 1'b1;
        j_q       <= next_insn.j_first;
        k_q       <= next_insn.k_first;
      end else if (cur_finish || squashed(cur_insn.slot)) begin
        cur_valid <= 1'b0;
      end else if (take) begin
        if (new_step.last_k) begin
          j_q <= j_q + 1'b1;
          k_q <= cur_insn.k_first;
        end else begin
          k_q <= k_q + 1'b1;
        end
      end

      if (red_start) red_busy <= 1'b1;
      else if (red_done) red_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fu.valid && fu.ready) next_insn <= decoded;
    if (load_cur) cur_insn <= next_insn;
  end

  // STEP GENERATION
  perm_ctl_t                            cur_ctl;
  logic      [    GRP_W-1:0]            vd_base;
  logic      [    GRP_W-1:0]            vs1_base;
  logic      [    GRP_W-1:0]            vs2_base;
  logic      [    IDX_W-1:0]            shift_groups;
  logic      [    IDX_W-1:0]            src_a;
  logic      [    IDX_W-1:0]            src_b;
  logic      [    IDX_W-1:0]            index_grp;
  logic      [    IDX_W-1:0]            index_grp_next;
  logic      [    IDX_W-1:0]            bit_grp;
  logic      [    IDX_W-1:0]            bit_grp_next;
  logic      [    IDX_W-1:0]            j_data_last;
  logic      [     VL_W-1:0]            elem_mask;
  logic      [          2:0]            rd_en;
  logic      [          2:0]            rd_last;
  logic      [          2:0][GRP_W-1:0] rd_grp;
  logic                                 mask_port;
  logic      [WBQ_IDX_W-1:0]            wbq_index;
  logic                                 wbq_room;

  assign cur_ctl = cur_insn.ctl;

  always_comb begin
    vd_base      = GRP_W'(cur_insn.vd) * GRP_W'(GROUPS_PER_REG);
    vs1_base     = GRP_W'(cur_insn.vs1) * GRP_W'(GROUPS_PER_REG);
    vs2_base     = GRP_W'(cur_insn.vs2) * GRP_W'(GROUPS_PER_REG);
    elem_mask    = ~({VL_W{1'b1}} << cur_ctl.elem_log);
    shift_groups = IDX_W'(cur_ctl.offset >> cur_ctl.elem_log);
    j_data_last  = (cur_ctl.op == POP_COMPRESS) ? cur_insn.j_last - 1'b1 : cur_insn.j_last;

    // Slides combine two neighbouring source groups, a below b
    if (cur_ctl.op == POP_SLIDEUP) begin
      src_a = j_q - shift_groups - 1'b1;
      src_b = j_q - shift_groups;
    end else begin
      src_a = j_q + shift_groups;
      src_b = j_q + shift_groups + 1'b1;
    end

    // vrgatherei16 reads 16-bit indices, two groups of them at SEW 8
    index_grp = cur_ctl.ei16 ? (j_q << cur_ctl.elem_log << 1) >> DLEN_B_LOG : j_q;
    index_grp_next = cur_ctl.ei16 ? ((j_q + 1'b1) << cur_ctl.elem_log << 1) >> DLEN_B_LOG :
        j_q + 1'b1;
    bit_grp = (j_q << cur_ctl.elem_log) >> DLEN_LOG;
    bit_grp_next = ((j_q + 1'b1) << cur_ctl.elem_log) >> DLEN_LOG;
  end

  always_comb begin
    logic last_k;
    logic final_j;
    last_k = (k_q == cur_insn.k_last);
    final_j = (j_q == cur_insn.j_last);

    new_step = '0;
    new_step.ctl = cur_ctl;
    new_step.slot = cur_insn.slot;
    new_step.j = j_q;
    new_step.k = k_q;
    new_step.empty = cur_insn.empty;
    new_step.first = (j_q == cur_insn.j_first) && (k_q == cur_insn.k_first);
    new_step.final_step = cur_insn.empty || (final_j && last_k);
    new_step.first_k = (k_q == cur_insn.k_first);
    new_step.last_k = last_k;
    new_step.flush = (cur_ctl.op == POP_COMPRESS) && final_j;
    new_step.grp = vd_base + GRP_W'(j_q);
    new_step.vd_grp = vd_base;
    new_step.lo = (j_q == cur_insn.j_first) ? POS_W'(cur_insn.start & elem_mask) : '0;
    new_step.hi = (j_q == j_data_last) ? POS_W'((cur_insn.stop - 1'b1) & elem_mask) + 1'b1 :
        POS_W'(1) << cur_ctl.elem_log;

    rd_en = '0;
    rd_last = '1;
    rd_grp = '0;
    mask_port = 1'b0;
    unique case (cur_ctl.op)
      POP_SLIDEUP, POP_SLIDEDN: begin
        rd_en[1]   = !src_a[IDX_W-1] && (src_a <= cur_insn.src_last);
        rd_en[2]   = !src_b[IDX_W-1] && (src_b <= cur_insn.src_last);
        rd_grp[1]  = vs2_base + GRP_W'(src_a);
        rd_grp[2]  = vs2_base + GRP_W'(src_b);
        rd_last[2] = final_j;
        mask_port  = cur_ctl.masked;
      end
      POP_GATHER: begin
        rd_en[1]   = cur_ctl.index_vec || (cur_ctl.offset < cur_ctl.vlmax);
        rd_grp[1]  = vs2_base + GRP_W'(k_q);
        rd_last[1] = final_j;
        rd_en[0]   = cur_ctl.index_vec && new_step.first_k;
        rd_grp[0]  = vs1_base + GRP_W'(index_grp);
        rd_last[0] = final_j || (index_grp_next != index_grp);
        rd_en[2]   = rd_en[0] && cur_ctl.ei16 && (cur_ctl.sew == 2'(SEW_8));
        rd_grp[2]  = rd_grp[0] + 1'b1;
        mask_port  = cur_ctl.masked;
      end
      POP_COMPRESS: begin
        rd_en[1]   = !new_step.flush;
        rd_grp[1]  = vs2_base + GRP_W'(j_q);
        rd_en[0]   = !new_step.flush;
        rd_grp[0]  = vs1_base + GRP_W'(bit_grp);
        rd_last[0] = (j_q == j_data_last) || (bit_grp_next != bit_grp);
      end
      POP_RED: begin
        rd_en[1]  = 1'b1;
        rd_grp[1] = vs2_base + GRP_W'(j_q);
        rd_en[0]  = new_step.first;
        rd_grp[0] = vs1_base;
        mask_port = cur_ctl.masked;
      end
      POP_CPOP, POP_FIRST, POP_MSET: begin
        rd_en[1]  = 1'b1;
        rd_grp[1] = vs2_base + GRP_W'(j_q);
        rd_en[0]  = cur_ctl.masked;
        rd_grp[0] = GRP_W'(j_q);
        rd_en[2]  = (cur_ctl.op == POP_MSET);
        rd_grp[2] = vd_base + GRP_W'(j_q);
      end
      POP_IOTA: begin
        rd_en[1]   = 1'b1;
        rd_grp[1]  = vs2_base + GRP_W'(bit_grp);
        rd_last[1] = final_j || (bit_grp_next != bit_grp);
        mask_port  = cur_ctl.masked;
      end
      POP_ID:  mask_port = cur_ctl.masked;
      POP_MV_XS: begin
        rd_en[1]  = 1'b1;
        rd_grp[1] = vs2_base;
      end
      default: ;
    endcase
    if (cur_insn.late_last) rd_last = {3{new_step.final_step}};
    if (cur_insn.empty) begin
      rd_en     = '0;
      mask_port = 1'b0;
    end
    new_step.rd_en = rd_en;

    unique case (cur_ctl.op)
      POP_GATHER: new_step.credit = last_k;
      POP_RED, POP_CPOP, POP_FIRST, POP_MV_XS: new_step.credit = new_step.final_step;
      default: new_step.credit = 1'b1;
    endcase
    if (cur_insn.empty) new_step.credit = 1'b1;
  end

  // OPERAND REQUEST
  // A step that writes reserves its queue entry as it enters the request
  // stage. Ordered and widening FP reductions take their groups slower than
  // one per cycle, so each holds a place in the engine's group buffer from
  // its read, and a held paced step has its place set aside already.
  wait_t issue_wait;
  logic  fred_paced;
  logic  fred_paced_held;
  logic  fred_room;
  logic  has_request;
  logic  step_ok;

  assign fred_step = (cur_ctl.op == POP_RED) && cur_ctl.fp_red && !cur_insn.empty;
  assign fred_issue = (issue_step.ctl.op == POP_RED) && issue_step.ctl.fp_red && !issue_step.empty;
  assign fred_paced = fred_step && (cur_ctl.ordered || cur_ctl.widen);
  assign fred_paced_held = held && fred_issue && (issue_step.ctl.ordered || issue_step.ctl.widen);
  assign fred_room = fred_credits > FRED_CREDIT_W'(fred_paced_held);
  assign has_request = (rd_en != '0) || mask_port;
  assign step_ok = cur_valid && !squashed(
      cur_insn.slot
  ) && (wbq_room || !new_step.credit) && !(fred_paced && !fred_room) && !red_busy && !red_held;
  assign issue_step = issue_wait.step;

  always_ff @(posedge clk_i) begin
    if (rst_i) fred_credits <= FRED_CREDIT_W'(FRED_DEPTH);
    else
      fred_credits <= fred_credits - FRED_CREDIT_W'(issue && fred_paced_held) +
          FRED_CREDIT_W'(fred_taken);
  end

  pv_common_opreq #(
      .step_t(wait_t)
  ) u_req (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (ctl.squash_valid),
      .squash_mask_i   (ctl.squash_mask),
      .next_valid_i    (step_ok),
      .next_read_i     (has_request),
      .next_slot_i     (cur_insn.slot),
      .next_en_i       (rd_en),
      .next_grp_i      (rd_grp),
      .next_last_i     (rd_last),
      .next_mask_en_i  (mask_port),
      .next_mask_elem_i(ELEM_W'(j_q << cur_ctl.elem_log)),
      .next_step_i     ('{step: new_step, entry: wbq_index}),
      .take_o          (take),
      .fire_o          (issue),
      .held_o          (held),
      .step_o          (issue_wait),
      .op              (op)
  );

  // OPERAND WAIT
  perm_step_t [RD_LAT-1:0]                wait_step;
  logic       [RD_LAT-1:0][WBQ_IDX_W-1:0] wait_entry;
  logic       [RD_LAT-1:0]                wait_valid;
  logic       [RD_LAT-1:0]                wait_alive;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wait_valid <= '0;
      wait_alive <= '0;
    end else begin
      wait_valid[0] <= issue;
      wait_alive[0] <= issue;
      for (int i = 1; i < RD_LAT; i++) begin
        wait_valid[i] <= wait_valid[i-1];
        wait_alive[i] <= wait_alive[i-1] && !squashed(wait_step[i-1].slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wait_step[0]  <= issue_step;
    wait_entry[0] <= issue_wait.entry;
    for (int i = 1; i < RD_LAT; i++) begin
      wait_step[i]  <= wait_step[i-1];
      wait_entry[i] <= wait_entry[i-1];
    end
  end

  // OPERAND STAGE
  // Operands are registered before the network and the reductions. The
  // register file's decode and the read port selection take much of the
  // cycle in which they return, and the compress and gather paths need
  // nearly all of one.
  perm_step_t                            rd_step;
  logic       [WBQ_IDX_W-1:0]            rd_entry;
  logic                                  rd_valid;
  logic                                  rd_alive_q;
  logic                                  rd_alive;
  logic       [          2:0][ DLEN-1:0] rd_data;
  logic       [          2:0][LANES-1:0] rd_poison;
  logic       [   MASK_W-1:0]            rd_mask;
  logic                                  rd_mask_poison;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_valid   <= 1'b0;
      rd_alive_q <= 1'b0;
    end else begin
      rd_valid   <= wait_valid[RD_LAT-1];
      rd_alive_q <= wait_alive[RD_LAT-1] && !squashed(wait_step[RD_LAT-1].slot);
    end
  end

  always_ff @(posedge clk_i) begin
    rd_step        <= wait_step[RD_LAT-1];
    rd_entry       <= wait_entry[RD_LAT-1];
    rd_data        <= op.rsp_data;
    rd_poison      <= op.rsp_poison;
    rd_mask        <= op.rsp_mask;
    rd_mask_poison <= op.rsp_mask_poison;
  end

  assign rd_alive = rd_alive_q && !squashed(rd_step.slot);

  // EXECUTE
  logic     net_sel;
  logic     mask_sel;
  perm_wb_t net_entry;
  logic     net_wr;
  perm_wb_t mask_entry;
  logic     mask_wr;

  assign net_sel  = (rd_step.ctl.op == POP_SLIDEUP) || (rd_step.ctl.op == POP_SLIDEDN) ||
      (rd_step.ctl.op == POP_GATHER) || (rd_step.ctl.op == POP_COMPRESS);
  assign mask_sel = !net_sel && (rd_step.ctl.op != POP_RED);

  pv_perm_net u_net (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .valid_i      (rd_alive && net_sel && !rd_step.empty),
      .step_i       (rd_step),
      .data_i       (rd_data),
      .poison_i     (rd_poison),
      .mask_i       (rd_mask),
      .mask_poison_i(rd_mask_poison),
      .entry_o      (net_entry),
      .wr_o         (net_wr)
  );

  pv_perm_mask u_mask (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .valid_i      (rd_alive && mask_sel),
      .step_i       (rd_step),
      .data_i       (rd_data),
      .poison_i     (rd_poison),
      .mask_i       (rd_mask),
      .mask_poison_i(rd_mask_poison),
      .entry_o      (mask_entry),
      .wr_o         (mask_wr)
  );

  // STAGE 1 REGISTERS
  logic                     s1_push;
  logic                     s1_alive;
  logic                     s1_live;
  logic                     s1_ends;
  perm_wb_t                 s1_entry;
  logic     [   SLOT_W-1:0] s1_slot;
  logic     [WBQ_IDX_W-1:0] s1_index;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_push  <= 1'b0;
      s1_alive <= 1'b0;
    end else begin
      s1_push  <= rd_valid && rd_step.credit && (rd_step.empty || rd_step.ctl.op != POP_RED);
      s1_alive <= rd_alive;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot  <= rd_step.slot;
    s1_index <= rd_entry;
    s1_ends  <= rd_step.final_step;
    s1_live  <= !rd_step.empty && (net_sel ? net_wr : mask_wr);
    s1_entry <= net_sel ? net_entry : mask_entry;
    if (rd_step.empty) begin
      s1_entry.has_scalar <= (rd_step.ctl.op == POP_CPOP) || (rd_step.ctl.op == POP_FIRST);
      s1_entry.data       <= (rd_step.ctl.op == POP_FIRST) ? '1 : '0;
      s1_entry.trap       <= 1'b0;
    end
    s1_entry.slot <= rd_step.slot;
  end

  // REDUCTIONS
  logic     red_push;
  logic     red_alive;
  perm_wb_t red_entry;
  logic     int_push;
  logic     int_alive;
  perm_wb_t int_entry;
  logic     fred_push;
  logic     fred_alive;
  perm_wb_t fred_entry;
  logic     int_valid;
  logic     fred_valid;

  assign int_valid = rd_valid && !rd_step.empty && rd_step.ctl.op == POP_RED && !rd_step.ctl.fp_red;
  assign fred_valid = rd_valid && !rd_step.empty && rd_step.ctl.op == POP_RED && rd_step.ctl.fp_red;

  pv_perm_red u_red (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .valid_i       (int_valid),
      .alive_i       (rd_alive),
      .step_i        (rd_step),
      .data_i        (rd_data),
      .poison_i      (rd_poison),
      .mask_i        (rd_mask),
      .mask_poison_i (rd_mask_poison),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (ctl.squash_mask),
      .push_o        (int_push),
      .alive_o       (int_alive),
      .entry_o       (int_entry)
  );

  pv_perm_fred u_fred (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .valid_i       (fred_valid),
      .alive_i       (rd_alive),
      .step_i        (rd_step),
      .data_i        (rd_data),
      .poison_i      (rd_poison),
      .mask_i        (rd_mask),
      .mask_poison_i (rd_mask_poison),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (ctl.squash_mask),
      .taken_o       (fred_taken),
      .push_o        (fred_push),
      .alive_o       (fred_alive),
      .entry_o       (fred_entry)
  );

  // One reduction is in flight at a time, so the entry of its final step is
  // kept here until the result arrives.
  logic [WBQ_IDX_W-1:0] red_index;

  always_ff @(posedge clk_i) begin
    if (rd_valid && rd_step.final_step && !rd_step.empty && rd_step.ctl.op == POP_RED)
      red_index <= rd_entry;
  end

  assign red_push  = int_push || fred_push;
  assign red_alive = fred_push ? fred_alive : int_alive;
  assign red_entry = fred_push ? fred_entry : int_entry;
  assign red_done  = red_push;

  // WRITE-BACK QUEUE
  logic                     push;
  logic                     fill;
  logic                     push_live;
  logic                     push_ends;
  logic     [WBQ_IDX_W-1:0] push_index;
  perm_wb_t                 push_entry;

  always_comb begin
    push       = s1_push || red_push;
    push_entry = red_push ? red_entry : s1_entry;
    push_index = red_push ? red_index : s1_index;
    push_live  = red_push ? red_alive : (s1_alive && s1_live);
    push_ends  = red_push ? red_alive : (s1_alive && s1_ends);
    fill       = push && (red_push ? red_alive : s1_alive) && !squashed(push_entry.slot);
  end

  pv_common_wbq #(
      .DEPTH (WBQ_DEPTH),
      .FLAG_W(5),
      .SCALAR(1'b1)
  ) u_wbq (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .reserve_i      (take && new_step.credit),
      .reserve_slot_i (cur_insn.slot),
      .reserve_index_o(wbq_index),
      .room_o         (wbq_room),
      .fill_i         (fill),
      .fill_index_i   (push_index),
      .fill_grp_i     (push_entry.grp),
      .fill_data_i    (push_entry.data),
      .fill_be_i      (push_entry.be),
      .fill_poison_i  (push_entry.poison),
      .fill_last_i    (1'b1),
      .fill_live_i    (push_live),
      .fill_ends_i    (push_ends),
      .fill_first_i   (1'b1),
      .fill_flags_i   (push_entry.fflags),
      .fill_scalar_i  (push_entry.has_scalar),
      .fill_trap_i    (push_entry.trap),
      .squash_valid_i (ctl.squash_valid),
      .squash_mask_i  (ctl.squash_mask),
      .wb             (wb),
      .cpl            (cpl)
  );

  // Stop requests name loads and stores only, and s1_valid is kept for the checker.
  logic unused_ctl;
  assign unused_ctl = ^{ctl.stop_valid, ctl.stop_slot, ctl.head_ptr, ctl.tail_ptr,
                        ctl.oldest_uc_valid, ctl.oldest_uc_slot, ctl.committed, ctl.squash_slot,
                        s1_slot};

endmodule
