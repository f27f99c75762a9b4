// Error log: a FIFO of error records with an overflow count, read through custom CSRs.
module pv_errlog
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_err_if.log   src_vrf,
    pv_err_if.log   src_lsu,
    pv_err_if.log   src_mem,
    pv_csr_if.slave csr,

    output logic err_irq_o
);

  localparam int DEPTH = 8;
  localparam int RESERVED = 2;  // places kept for uncorrectable register-file errors
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int OVF_W = 32;
  localparam int REC_W = $bits(err_rec_t);
  localparam int TAGS = 2 ** TAG_W;

  // SOURCE SELECTION
  // Fixed priority vrf, lsu, mem. A selected record that finds no room is
  // taken and counted as lost, so no source waits on software. The selected
  // source is held only in reset and in a cycle that pops a full FIFO, because
  // the storage cannot take a push then.

  logic                 fifo_full;
  logic                 fifo_empty;
  logic                 fifo_push;
  logic                 fifo_pop;
  logic     [CNT_W-1:0] fifo_count;
  err_rec_t             head;
  err_rec_t             offer;
  logic                 offer_valid;
  logic                 hold;
  logic                 drop;
  logic                 merge;
  logic                 room;
  logic                 uncorrectable;
  logic     [ TAGS-1:0] drop_held;
  logic                 head_drop_pop;

  assign hold = rst_i || (fifo_full && fifo_pop);

  always_comb begin
    src_vrf.ready = 1'b0;
    src_lsu.ready = 1'b0;
    src_mem.ready = 1'b0;
    offer_valid   = 1'b1;
    if (src_vrf.valid) begin
      src_vrf.ready = !hold;
      offer         = src_vrf.rec;
    end else if (src_lsu.valid) begin
      src_lsu.ready = !hold;
      offer         = src_lsu.rec;
    end else begin
      src_mem.ready = !hold;
      offer         = src_mem.rec;
      offer_valid   = src_mem.valid;
    end
  end

  // ADMISSION
  // A poisoned store element that is dropped while the log still holds a drop
  // record of the same tag is merged into that record, because one masked
  // store can drop every element and would otherwise fill the log before
  // software can pop it. The last places are kept for uncorrectable
  // register-file errors, so that every double-bit error is logged.

  assign head_drop_pop = fifo_pop && head.kind == ERR_POISON_ST;
  assign merge = offer.kind == ERR_POISON_ST && drop_held[offer.tag] &&
      !(head_drop_pop && head.tag == offer.tag);
  assign uncorrectable = offer.kind == ERR_ECC_UNCORR || offer.kind == ERR_SCRUB_UNC;
  assign room = uncorrectable ? !fifo_full :
      (fifo_count - CNT_W'(fifo_pop) < CNT_W'(DEPTH - RESERVED));

  assign fifo_push = offer_valid && !hold && !merge && room;
  assign drop = offer_valid && !hold && !merge && !room;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drop_held <= '0;
    end else begin
      if (head_drop_pop) drop_held[head.tag] <= 1'b0;
      if (fifo_push && offer.kind == ERR_POISON_ST) drop_held[offer.tag] <= 1'b1;
    end
  end

  pv_common_fifo #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .flush_i    (1'b0),
      .push_i     (fifo_push),
      .push_data_i(offer),
      .full_o     (fifo_full),
      .pop_i      (fifo_pop),
      .pop_data_o (head),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  // OVERFLOW AND INTERRUPT COUNTS

  logic [OVF_W-1:0] overflow;
  logic [CNT_W-1:0] irq_count;
  logic             ovf_clear;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      overflow <= '0;
    end else if (ovf_clear) begin
      overflow <= OVF_W'(drop);
    end else if (drop && overflow != '1) begin
      overflow <= overflow + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      irq_count <= '0;
    end else begin
      irq_count <= irq_count + CNT_W'(fifo_push && offer.irq) - CNT_W'(fifo_pop && head.irq);
    end
  end

  // The count clears only at the first edge of a reset.
  assign err_irq_o = (irq_count != '0) && !rst_i;

  // CSRS
  // CSR_ERRINFO, read-only, describes the head record:
  //   bits 2:0   KIND      err_kind_e
  //   bits 7:3   VREG      vector register
  //   bits 11:8  WORD      word of the register within its lane
  //   bits 13:12 LANE
  //   bits 15:14 COPY      read port copy 0 to 2, 3 for the merge or v0 copy
  //   bits 23:16 SYNDROME
  //   bits 28:24 TAG       instruction tag of a memory record
  //   bit 62     IRQ       record raises the error interrupt
  //   bit 63     VALID     the log is not empty; every other field is 0 when clear
  // CSR_ERRADDR, read-only, holds the head address (the physical copy index,
  // 0 to 4, for register file records). A write to CSR_ERRPOP pops the head
  // and reads return 0. CSR_ERROVF counts lost records, saturates, and any
  // write clears it.

  logic [XLEN-1:0] info;

  always_comb begin
    info = '0;
    if (!fifo_empty) begin
      info[2:0]   = head.kind;
      info[62]    = head.irq;
      info[7:3]   = head.vreg;
      info[11:8]  = head.word;
      info[13:12] = head.lane;
      info[15:14] = head.copy;
      info[23:16] = head.syndrome;
      info[28:24] = head.tag;
      info[63]    = 1'b1;
    end
  end

  always_comb begin
    csr.hit   = csr.valid;
    csr.rdata = '0;
    case (csr.addr)
      CSR_ERRINFO: csr.rdata = info;
      CSR_ERRADDR: csr.rdata = fifo_empty ? '0 : head.addr;
      CSR_ERRPOP:  csr.rdata = '0;
      CSR_ERROVF:  csr.rdata = XLEN'(overflow);
      default:     csr.hit = 1'b0;
    endcase
  end

  assign fifo_pop  = csr.valid && csr.wen && csr.addr == CSR_ERRPOP && !fifo_empty;
  assign ovf_clear = csr.valid && csr.wen && csr.addr == CSR_ERROVF;

endmodule
