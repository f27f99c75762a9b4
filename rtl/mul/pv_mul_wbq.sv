// Write-back queue of the multiply and divide unit, reserved in program order and filled out of order.
module pv_mul_wbq
  import pv_pkg::*;
  import pv_mul_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_i,
    input  logic                        reserve_i,
    input  logic        [   SLOT_W-1:0] reserve_slot_i,
    output logic        [WBQ_IDX_W-1:0] reserve_index_o,
    input  logic                        fill_mul_i,
    input  logic        [WBQ_IDX_W-1:0] fill_mul_index_i,
    input  mul_wb_t                     fill_mul_data_i,
    input  logic                        fill_div_i,
    input  logic        [WBQ_IDX_W-1:0] fill_div_index_i,
    input  mul_wb_t                     fill_div_data_i,
    output logic                        pop_o,
    output logic        [ CREDIT_W-1:0] count_o,
    input  logic                        squash_valid_i,
    input  logic        [    SLOTS-1:0] squash_mask_i,
           pv_wb_if.fu                  wb,
           pv_cpl_if.fu                 cpl
);

  mul_wb_t [WBQ_DEPTH-1:0]             storage;
  logic    [WBQ_DEPTH-1:0][SLOT_W-1:0] owner;
  logic    [WBQ_DEPTH-1:0]             filled;
  logic    [WBQ_DEPTH-1:0]             live;
  logic    [WBQ_DEPTH-1:0]             ends;
  logic    [WBQ_IDX_W-1:0]             wr_ptr;
  logic    [WBQ_IDX_W-1:0]             rd_ptr;
  logic    [ CREDIT_W-1:0]             count;
  logic                                head_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // flags are kept beside the storage
  mul_wb_t                             head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [   SLOT_W-1:0]             head_slot;
  logic                                head_squashed;
  logic                                cpl_fire;
  logic                                vxsat_run;
  logic                                vxsat_now;
  logic                                cpl_valid_q;
  logic    [   SLOT_W-1:0]             cpl_slot_q;
  logic                                cpl_vxsat_q;

  assign reserve_index_o = wr_ptr;
  assign count_o         = count;
  assign head            = storage[rd_ptr];
  assign head_slot       = owner[rd_ptr];
  assign head_ready      = (count != '0) && filled[rd_ptr];
  assign head_squashed   = squash_valid_i && squash_mask_i[head_slot];

  // WRITE PORT
  assign wb.valid        = head_ready && live[rd_ptr] && !head_squashed;
  assign wb.slot         = head_slot;
  assign wb.grp          = head.grp;
  assign wb.data         = head.data;
  assign wb.be           = head.be;
  assign wb.poison       = head.poison;
  assign wb.last         = 1'b1;

  assign pop_o           = head_ready && (!live[rd_ptr] || wb.grant);
  assign cpl_fire        = pop_o && ends[rd_ptr] && !head_squashed;
  assign vxsat_now       = head.vxsat || (!head.first && vxsat_run);

  // FLAGS AND POINTERS
  // A squashed entry counts as filled, so a step killed before its result
  // arrives still leaves the queue in order.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      filled <= '0;
      live   <= '0;
      ends   <= '0;
    end else begin
      if (squash_valid_i) begin
        for (int e = 0; e < WBQ_DEPTH; e++) begin
          if (squash_mask_i[owner[e]]) begin
            filled[e] <= 1'b1;
            live[e]   <= 1'b0;
            ends[e]   <= 1'b0;
          end
        end
      end
      if (fill_mul_i) begin
        filled[fill_mul_index_i] <= 1'b1;
        live[fill_mul_index_i]   <= fill_mul_data_i.live;
        ends[fill_mul_index_i]   <= fill_mul_data_i.ends;
      end
      if (fill_div_i) begin
        filled[fill_div_index_i] <= 1'b1;
        live[fill_div_index_i]   <= fill_div_data_i.live;
        ends[fill_div_index_i]   <= fill_div_data_i.ends;
      end
      if (reserve_i) begin
        filled[wr_ptr] <= 1'b0;
        wr_ptr         <= wr_ptr + 1'b1;
      end
      if (pop_o) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CREDIT_W'(reserve_i) - CREDIT_W'(pop_o);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (reserve_i) owner[wr_ptr] <= reserve_slot_i;
    if (fill_mul_i) storage[fill_mul_index_i] <= fill_mul_data_i;
    if (fill_div_i) storage[fill_div_index_i] <= fill_div_data_i;
  end

  // COMPLETION
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cpl_valid_q <= 1'b0;
      vxsat_run   <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_fire;
      if (pop_o) vxsat_run <= vxsat_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_fire) begin
      cpl_slot_q  <= head_slot;
      cpl_vxsat_q <= vxsat_now;
    end
  end

  always_comb begin
    cpl.valid     = cpl_valid_q && !(squash_valid_i && squash_mask_i[cpl_slot_q]);
    cpl.cpl       = '0;
    cpl.cpl.slot  = cpl_slot_q;
    cpl.cpl.vxsat = cpl_vxsat_q;
  end

endmodule
