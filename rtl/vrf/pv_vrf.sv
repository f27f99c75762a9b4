// Vector register file: two ECC-protected banks, v0 mask copy, clear walk and scrubber.
module pv_vrf
  import pv_pkg::*;
(
    input  logic clk_i,
    input  logic rst_i,
    output logic ready_o,

    pv_vrf_rd_if.vrf rd,
    pv_vrf_wr_if.vrf wr,
    pv_mask_if.vrf   mask,
    pv_undo_if.vrf   undo,
    pv_err_if.src    err,
    pv_csr_if.slave  csr
);

  localparam int V0_ROWS = (GROUPS_PER_REG + BANKS - 1) / BANKS;
  localparam int COPIES = RD_PORTS + 2;
  localparam int READERS = RD_PORTS + 1;
  localparam int ENTRIES = READERS + V0_ROWS * LANES;
  localparam int V0_COPY = RD_PORTS + 1;
  localparam int V0_WORDS = GROUPS_PER_REG * LANES;
  localparam int WORD_IDX_W = $clog2(V0_WORDS);
  localparam int BIT_IDX_W = $clog2(LANE_W);
  localparam int INTERVAL_W = 16;

  if (ECC_CHECK_W != CW_W - LANE_W - 1 || ECC_CHECK_W > 8) begin : g_width_check
    $error("pv_vrf: codeword layout does not match the package");
  end

  // CLEAR WALK
  // Every row of every copy is written with the all-zero codeword, which is a
  // valid codeword of the linear code (zero data, no poison).

  logic             walking;
  logic [ROW_W-1:0] walk_row;
  logic             ready_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      walking  <= 1'b1;
      walk_row <= '0;
      ready_q  <= 1'b0;
    end else if (walking) begin
      walk_row <= walk_row + 1'b1;
      if (walk_row == ROW_W'(BANK_ROWS - 1)) begin
        walking <= 1'b0;
        ready_q <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q && !rst_i;

  // SCRUB CONTROL REGISTER
  // CSR_SCRUB fields:
  //   bit 0      EN        1 enables the background scrubber (reset 1)
  //   bits 31:16 INTERVAL  cycles from one scrub read to the next attempt (reset 64)
  // Other bits read as zero. An interval of 0 or 1 scrubs whenever a port is free.

  logic                  scrub_en;
  logic [INTERVAL_W-1:0] scrub_interval;
  logic                  csr_hit;

  assign csr_hit   = csr.valid && csr.addr == CSR_SCRUB;
  assign csr.hit   = csr_hit;
  assign csr.rdata = csr_hit ? XLEN'({scrub_interval, 15'd0, scrub_en}) : '0;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      scrub_en       <= 1'b1;
      scrub_interval <= INTERVAL_W'(64);
    end else if (csr_hit && csr.wen) begin
      scrub_en       <= csr.wdata[0];
      scrub_interval <= csr.wdata[31:16];
    end
  end

  // SCRUBBER
  // The walk order is bank, then row, then copy, so that back-to-back scrub
  // reads alternate banks. The v0 copy holds only the rows of v0.

  logic [INTERVAL_W-1:0]             scrub_count;
  logic                              scrub_due;
  logic [           2:0]             scrub_copy;
  logic                              scrub_bank;
  logic [     ROW_W-1:0]             scrub_row;
  logic                              scrub_issue;
  logic [     BANKS-1:0][COPIES-1:0] bank_scrub_ready;
  logic                              last_row;

  assign scrub_due = scrub_en && ready_q && (scrub_count + 1'b1 >= scrub_interval);
  assign scrub_issue = scrub_due && bank_scrub_ready[scrub_bank][scrub_copy];
  assign last_row    = (scrub_copy == 3'(V0_COPY)) ? (scrub_row == ROW_W'(V0_ROWS - 1)) :
      (scrub_row == ROW_W'(BANK_ROWS - 1));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      scrub_count <= '0;
      scrub_copy  <= '0;
      scrub_bank  <= 1'b0;
      scrub_row   <= '0;
    end else begin
      if (scrub_issue) scrub_count <= '0;
      else if (!scrub_due) scrub_count <= scrub_count + 1'b1;

      if (scrub_issue) begin
        scrub_bank <= !scrub_bank;
        if (scrub_bank) begin
          scrub_row <= last_row ? '0 : scrub_row + 1'b1;
          if (last_row) scrub_copy <= (scrub_copy == 3'(V0_COPY)) ? '0 : scrub_copy + 1'b1;
        end
      end
    end
  end

  // BANKS

  logic     [BANKS-1:0][V0_ROWS-1:0][LANES-1:0][LANE_W-1:0] v0_data;
  logic     [BANKS-1:0][V0_ROWS-1:0][LANES-1:0]             v0_poison;
  logic     [BANKS-1:0][V0_ROWS-1:0][LANES-1:0]             v0_read;
  logic     [BANKS-1:0][ENTRIES-1:0]                        log_valid;
  err_rec_t [BANKS-1:0][ENTRIES-1:0]                        log_rec;
  logic     [BANKS-1:0][ENTRIES-1:0]                        log_ack;
  logic     [BANKS-1:0][  ROW_W-1:0]                        cap_row;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pv_vrf_bank #(
        .BANK(bank)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_i        (rst_i),
        .rd_valid_i   (rd.req_valid[bank]),
        .rd_row_i     (rd.req_row[bank]),
        .rd_data_o    (rd.rsp_data[bank]),
        .rd_poison_o  (rd.rsp_poison[bank]),
        .wr_valid_i   (wr.valid[bank]),
        .wr_row_i     (wr.row[bank]),
        .wr_data_i    (wr.data[bank]),
        .wr_be_i      (wr.be[bank]),
        .wr_poison_i  (wr.poison[bank]),
        .wr_raw_i     (wr.raw[bank]),
        .wr_raw_cw_i  (wr.raw_cw[bank]),
        .wr_log_i     (wr.log[bank]),
        .wr_slot_i    (wr.slot[bank]),
        .cap_valid_o  (undo.cap_valid[bank]),
        .cap_slot_o   (undo.cap_slot[bank]),
        .cap_row_o    (cap_row[bank]),
        .cap_cw_o     (undo.cap_cw[bank]),
        .walk_valid_i (walking),
        .walk_row_i   (walk_row),
        .scrub_valid_i(scrub_issue && scrub_bank == 1'(bank)),
        .scrub_copy_i (scrub_copy),
        .scrub_row_i  (scrub_row),
        .scrub_ready_o(bank_scrub_ready[bank]),
        .v0_data_o    (v0_data[bank]),
        .v0_poison_o  (v0_poison[bank]),
        .v0_read_i    (v0_read[bank]),
        .log_valid_o  (log_valid[bank]),
        .log_rec_o    (log_rec[bank]),
        .log_ack_i    (log_ack[bank])
    );

    assign undo.cap_grp[bank] = {cap_row[bank], 1'(bank)};
  end

  // ERROR RECORD OUTPUT
  // The record is held in a register so that it stays stable until accepted.

  logic     err_valid;
  err_rec_t err_rec;
  logic     err_load;

  assign err_load  = !err_valid || err.ready;
  assign err.valid = err_valid;
  assign err.rec   = err_rec;

  always_comb begin
    log_ack = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (log_valid[bank][entry]) begin
          log_ack = '0;
          log_ack[bank][entry] = err_load;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      err_valid <= 1'b0;
    end else if (err_load) begin
      err_valid <= |log_ack;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (log_ack[bank][entry]) err_rec <= log_rec[bank][entry];
      end
    end
  end

  // MASK PORTS
  // Word k of v0 is lane k % LANES of group k / LANES, and the group selects
  // the bank and row. The view from the banks already holds every write a
  // request presented in the previous cycle must see.

  logic [V0_WORDS-1:0][  LANE_W-1:0] v0_word;
  logic [V0_WORDS-1:0]               v0_word_poison;
  logic [  NUM_FU-1:0][V0_WORDS-1:0] mask_word_read;

  always_comb begin
    for (int word = 0; word < V0_WORDS; word++) begin
      int group;
      group                = word / LANES;
      v0_word[word]        = v0_data[group%BANKS][group/BANKS][word%LANES];
      v0_word_poison[word] = v0_poison[group%BANKS][group/BANKS][word%LANES];
    end
  end

  for (genvar port = 0; port < NUM_FU; port++) begin : g_mask
    logic                       valid_q;
    logic [         ELEM_W-1:0] elem_q;
    logic [       WORD_IDX_W:0] word_lo;
    logic [       WORD_IDX_W:0] word_hi;
    logic [         LANE_W-1:0] low;
    logic [         LANE_W-1:0] high;
    logic                       low_poison;
    logic                       high_poison;
    logic [      BIT_IDX_W-1:0] shift;
    logic [       2*LANE_W-1:0] window;
    logic [2*LANE_W-MASK_W-1:0] unused_window;
    logic                       high_used;

    always_ff @(posedge clk_i) begin
      if (rst_i) valid_q <= 1'b0;
      else valid_q <= mask.req_valid[port];
    end

    always_ff @(posedge clk_i) begin
      if (mask.req_valid[port]) elem_q <= mask.req_elem[port];
    end

    assign word_lo = (WORD_IDX_W + 1)'(elem_q >> BIT_IDX_W);
    assign word_hi = word_lo + 1'b1;
    assign shift = elem_q[BIT_IDX_W-1:0];
    assign high_used = 32'(shift) + MASK_W > LANE_W;

    always_comb begin
      low         = '0;
      high        = '0;
      low_poison  = 1'b0;
      high_poison = 1'b0;
      for (int word = 0; word < V0_WORDS; word++) begin
        if (word_lo == (WORD_IDX_W + 1)'(word)) begin
          low        = v0_word[word];
          low_poison = v0_word_poison[word];
        end
        if (word_hi == (WORD_IDX_W + 1)'(word)) begin
          high        = v0_word[word];
          high_poison = v0_word_poison[word];
        end
      end
    end

    assign window = {high, low} >> shift;
    assign {unused_window, mask.rsp_mask[port]} = window;
    assign mask.rsp_poison[port] = low_poison || (high_poison && high_used);

    always_comb begin
      for (int word = 0; word < V0_WORDS; word++) begin
        mask_word_read[port][word] = valid_q && (word_lo == (WORD_IDX_W + 1)'(word) ||
            (high_used && word_hi == (WORD_IDX_W + 1)'(word)));
      end
    end
  end

  // MASK READ EVENTS
  // A word answered by any mask port is checked by its bank, which logs and
  // repairs an error of the v0 copy like one found by a bank port.

  always_comb begin
    v0_read = '0;
    for (int word = 0; word < V0_WORDS; word++) begin
      int group;
      group = word / LANES;
      for (int port = 0; port < NUM_FU; port++) begin
        if (mask_word_read[port][word]) v0_read[group%BANKS][group/BANKS][word%LANES] = 1'b1;
      end
    end
  end

endmodule
