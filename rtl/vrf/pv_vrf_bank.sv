// One register file bank across all lanes, with its write pipeline and ECC repair.
module pv_vrf_bank
  import pv_pkg::*;
#(
    parameter int BANK = 0,
    localparam int V0_ROWS = (GROUPS_PER_REG + BANKS - 1) / BANKS,
    localparam int COPIES = RD_PORTS + 2,  // read port copies, merge copy, v0 copy
    localparam int READERS = RD_PORTS + 1,  // read ports, merge path
    localparam int ENTRIES = READERS + V0_ROWS * LANES  // readers, one per word of the v0 copy
) (
    input logic clk_i,
    input logic rst_i,

    // READ PORTS
    input  logic [RD_PORTS-1:0]            rd_valid_i,
    input  logic [RD_PORTS-1:0][ROW_W-1:0] rd_row_i,
    output logic [RD_PORTS-1:0][ DLEN-1:0] rd_data_o,
    output logic [RD_PORTS-1:0][LANES-1:0] rd_poison_o,

    // WRITE PORT
    input logic                        wr_valid_i,
    input logic [ ROW_W-1:0]           wr_row_i,
    input logic [  DLEN-1:0]           wr_data_i,
    input logic [DLEN_B-1:0]           wr_be_i,
    input logic [ LANES-1:0]           wr_poison_i,
    input logic                        wr_raw_i,
    input logic [ LANES-1:0][CW_W-1:0] wr_raw_cw_i,
    input logic                        wr_log_i,
    input logic [SLOT_W-1:0]           wr_slot_i,

    // UNDO CAPTURE
    output logic                        cap_valid_o,
    output logic [SLOT_W-1:0]           cap_slot_o,
    output logic [ ROW_W-1:0]           cap_row_o,
    output logic [ LANES-1:0][CW_W-1:0] cap_cw_o,

    // CLEAR WALK AND SCRUB
    input  logic              walk_valid_i,
    input  logic [ ROW_W-1:0] walk_row_i,
    input  logic              scrub_valid_i,
    input  logic [       2:0] scrub_copy_i,
    input  logic [ ROW_W-1:0] scrub_row_i,
    output logic [COPIES-1:0] scrub_ready_o,

    // V0 VIEW
    output logic [V0_ROWS-1:0][LANES-1:0][LANE_W-1:0] v0_data_o,
    output logic [V0_ROWS-1:0][LANES-1:0]             v0_poison_o,
    input  logic [V0_ROWS-1:0][LANES-1:0]             v0_read_i,    // answered by a mask port now

    // ERROR RECORDS
    output logic     [ENTRIES-1:0] log_valid_o,
    output err_rec_t [ENTRIES-1:0] log_rec_o,
    input  logic     [ENTRIES-1:0] log_ack_i
);

  localparam int MERGE = RD_PORTS;  // reader and copy index of the merge path
  localparam int MASK = READERS;  // entry of v0 copy word 0
  localparam int V0_COPY = RD_PORTS + 1;
  localparam int LANE_B = LANE_W / 8;
  localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int V0_ROW_W = (V0_ROWS > 1) ? $clog2(V0_ROWS) : 1;
  localparam int WORD_SEL_W = $clog2(GROUPS_PER_REG);

  typedef logic [LANE_W-1:0] word_t;
  typedef logic [CW_W-1:0] cw_t;

  // WRITE PIPELINE STATE
  // S1 reads the old word, S2 merges and encodes, S3 writes every copy and S4
  // remembers the last array write for forwarding.

  logic                                 s1_valid;
  logic  [        ROW_W-1:0]            s1_row;
  logic                                 s1_raw;
  logic                                 s1_log;
  logic  [       SLOT_W-1:0]            s1_slot;
  logic  [         DLEN-1:0]            s1_data;
  logic  [       DLEN_B-1:0]            s1_be;
  logic  [        LANES-1:0]            s1_poison;
  logic  [        LANES-1:0][ CW_W-1:0] s1_raw_cw;

  logic                                 s2_valid;
  logic  [        ROW_W-1:0]            s2_row;
  logic                                 s2_raw;
  logic                                 s2_log;
  logic  [       SLOT_W-1:0]            s2_slot;
  logic  [         DLEN-1:0]            s2_data;
  logic  [       DLEN_B-1:0]            s2_be;
  logic  [        LANES-1:0]            s2_poison;
  word_t [        LANES-1:0]            s2_old_data;  // decoded old word, or decoded raw word
  logic  [        LANES-1:0]            s2_old_poison;
  cw_t   [        LANES-1:0]            s2_old_cw;  // undo capture

  word_t [        LANES-1:0]            s2_fwd_data;
  logic  [        LANES-1:0]            s2_fwd_poison;
  cw_t   [        LANES-1:0]            s2_cw;

  logic                                 s3_valid;
  logic  [        ROW_W-1:0]            s3_row;
  logic  [        LANES-1:0]            s3_lanes;
  cw_t   [        LANES-1:0]            s3_cw;

  logic                                 s4_valid;
  logic  [        ROW_W-1:0]            s4_row;
  logic  [        LANES-1:0]            s4_lanes;
  cw_t   [        LANES-1:0]            s4_cw;

  // ARRAYS

  logic  [       COPIES-2:0]            ram_rd_en;
  logic  [       COPIES-2:0][ROW_W-1:0] ram_rd_row;
  cw_t   [       COPIES-2:0][LANES-1:0] ram_rd_cw;

  logic  [V0_ROWS*LANES-1:0]            v0_wr_en;
  cw_t   [V0_ROWS*LANES-1:0]            v0_wr_cw;
  cw_t   [V0_ROWS*LANES-1:0]            v0_cw;

  // Read address per copy; the scrubber borrows a copy only when it is idle
  always_comb begin
    for (int copy = 0; copy < RD_PORTS; copy++) begin
      ram_rd_en[copy]  = rd_valid_i[copy] || (scrub_valid_i && scrub_copy_i == 3'(copy));
      ram_rd_row[copy] = rd_valid_i[copy] ? rd_row_i[copy] : scrub_row_i;
    end
    ram_rd_en[MERGE]  = wr_valid_i || (scrub_valid_i && scrub_copy_i == 3'(MERGE));
    ram_rd_row[MERGE] = wr_valid_i ? wr_row_i : scrub_row_i;
  end

  for (genvar copy = 0; copy < COPIES - 1; copy++) begin : g_copy
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      pv_common_ram_1r1w #(
          .WIDTH(CW_W),
          .DEPTH(BANK_ROWS)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (ram_rd_en[copy]),
          .rd_addr_i(ram_rd_row[copy]),
          .rd_data_o(ram_rd_cw[copy][lane]),
          .wr_en_i  (s3_valid && s3_lanes[lane]),
          .wr_addr_i(s3_row),
          .wr_data_i(s3_cw[lane])
      );
    end
  end

  // v0 copy, word index row * LANES + lane
  always_comb begin
    for (int row = 0; row < V0_ROWS; row++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        v0_wr_en[row*LANES+lane] = s3_valid && s3_lanes[lane] && (s3_row == ROW_W'(row));
        v0_wr_cw[row*LANES+lane] = s3_cw[lane];
      end
    end
  end

  pv_common_ram_regs #(
      .WIDTH(CW_W),
      .DEPTH(V0_ROWS * LANES)
  ) u_v0_copy (
      .clk_i    (clk_i),
      .wr_en_i  (v0_wr_en),
      .wr_data_i(v0_wr_cw),
      .data_o   (v0_cw)
  );

  // FORWARDING
  // A reader whose array read happened in the previous cycle misses the writes
  // still in S2 and S3 and the one S4 just completed. Youngest wins.

  function automatic logic fwd_hit(input logic [ROW_W-1:0] row, input logic [LANE_IDX_W-1:0] lane);
    return (s2_valid && s2_row == row) || (s3_valid && s3_lanes[lane] && s3_row == row) ||
        (s4_valid && s4_lanes[lane] && s4_row == row);
  endfunction

  function automatic cw_t fwd_word(input logic [ROW_W-1:0] row, input logic [LANE_IDX_W-1:0] lane);
    if (s2_valid && s2_row == row) begin
      return s2_cw[lane];
    end else if (s3_valid && s3_lanes[lane] && s3_row == row) begin
      return s3_cw[lane];
    end else begin
      return s4_cw[lane];
    end
  endfunction

  // READERS
  // Readers 0 to RD_PORTS-1 decode their own copy. The merge reader decodes
  // the old word of a write, a raw codeword, or a scrub read of the merge or
  // v0 copy.

  logic  [ READERS-1:0]                             rdr_active;  // array read in the last cycle
  logic  [ READERS-1:0]                             rdr_scrub;
  logic  [ READERS-1:0][ROW_W-1:0]                  rdr_row;
  logic  [ READERS-1:0][      2:0]                  rdr_copy;
  logic                                             scrub_v0_q;
  logic  [V0_ROW_W-1:0]                             scrub_v0_row_q;

  cw_t   [ READERS-1:0][LANES-1:0]                  dec_in;
  word_t [ READERS-1:0][LANES-1:0]                  dec_data;
  logic  [ READERS-1:0][LANES-1:0]                  dec_poison;
  cw_t   [ READERS-1:0][LANES-1:0]                  dec_cw;
  logic  [ READERS-1:0][LANES-1:0]                  dec_single;
  logic  [ READERS-1:0][LANES-1:0]                  dec_double;
  logic  [ READERS-1:0][LANES-1:0][ECC_CHECK_W-1:0] dec_syndrome;
  logic  [ READERS-1:0][LANES-1:0]                  rdr_fwd;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rdr_active <= '0;
      rdr_scrub  <= '0;
      scrub_v0_q <= 1'b0;
    end else begin
      for (int port = 0; port < RD_PORTS; port++) begin
        rdr_active[port] <= ram_rd_en[port];
        rdr_scrub[port]  <= !rd_valid_i[port] && scrub_valid_i;
      end
      rdr_active[MERGE] <= !wr_valid_i && scrub_valid_i &&
          (scrub_copy_i == 3'(MERGE) || scrub_copy_i == 3'(V0_COPY));
      rdr_scrub[MERGE] <= !wr_valid_i && scrub_valid_i;
      scrub_v0_q <= !wr_valid_i && scrub_valid_i && scrub_copy_i == 3'(V0_COPY);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < RD_PORTS; port++) begin
      rdr_row[port]  <= ram_rd_row[port];
      rdr_copy[port] <= 3'(port);
    end
    rdr_row[MERGE]  <= scrub_row_i;
    rdr_copy[MERGE] <= scrub_copy_i;
    scrub_v0_row_q  <= V0_ROW_W'(scrub_row_i);
  end

  always_comb begin
    for (int port = 0; port < RD_PORTS; port++) dec_in[port] = ram_rd_cw[port];
    for (int lane = 0; lane < LANES; lane++) begin
      if (s1_valid) begin
        dec_in[MERGE][lane] = s1_raw ? s1_raw_cw[lane] : ram_rd_cw[MERGE][lane];
      end else if (scrub_v0_q) begin
        dec_in[MERGE][lane] = v0_cw[int'(scrub_v0_row_q)*LANES+lane];
      end else begin
        dec_in[MERGE][lane] = ram_rd_cw[MERGE][lane];
      end
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      pv_common_secded_dec #(
          .DATA_W(LANE_W)
      ) u_dec (
          .cw_i      (dec_in[reader][lane]),
          .data_o    (dec_data[reader][lane]),
          .poison_o  (dec_poison[reader][lane]),
          .cw_o      (dec_cw[reader][lane]),
          .single_o  (dec_single[reader][lane]),
          .double_o  (dec_double[reader][lane]),
          .syndrome_o(dec_syndrome[reader][lane])
      );
    end
  end

  always_comb begin
    for (int port = 0; port < RD_PORTS; port++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rdr_fwd[port][lane] = fwd_hit(rdr_row[port], LANE_IDX_W'(lane));
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      rdr_fwd[MERGE][lane] = s1_valid ? (s1_raw || fwd_hit(s1_row, LANE_IDX_W'(lane))) :
          fwd_hit(rdr_row[MERGE], LANE_IDX_W'(lane));
    end
  end

  // READ DATA
  always_comb begin
    for (int port = 0; port < RD_PORTS; port++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cw_t fwd;
        fwd = fwd_word(rdr_row[port], LANE_IDX_W'(lane));
        if (rdr_fwd[port][lane]) begin
          rd_data_o[port][lane*LANE_W+:LANE_W] = fwd[LANE_W-1:0];
          rd_poison_o[port][lane] = fwd[LANE_W];
        end else begin
          rd_data_o[port][lane*LANE_W+:LANE_W] = dec_data[port][lane];
          rd_poison_o[port][lane] = dec_poison[port][lane];
        end
      end
    end
  end

  // WRITE PIPELINE

  // S1: old word arrives from the merge copy
  always_ff @(posedge clk_i) begin
    if (rst_i) s1_valid <= 1'b0;
    else s1_valid <= wr_valid_i && !walk_valid_i;
  end

  always_ff @(posedge clk_i) begin
    s1_row    <= wr_row_i;
    s1_raw    <= wr_raw_i;
    s1_log    <= wr_log_i;
    s1_slot   <= wr_slot_i;
    s1_data   <= wr_data_i;
    s1_be     <= wr_be_i;
    s1_poison <= wr_poison_i;
    s1_raw_cw <= wr_raw_cw_i;
  end

  // S2: merge under byte enables and encode
  always_ff @(posedge clk_i) begin
    if (rst_i) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk_i) begin
    s2_row    <= s1_row;
    s2_raw    <= s1_raw;
    s2_log    <= s1_log;
    s2_slot   <= s1_slot;
    s2_data   <= s1_data;
    s2_be     <= s1_be;
    s2_poison <= s1_poison;
    for (int lane = 0; lane < LANES; lane++) begin
      cw_t fwd;
      fwd = fwd_word(s1_row, LANE_IDX_W'(lane));
      if (!s1_raw && fwd_hit(s1_row, LANE_IDX_W'(lane))) begin
        s2_old_data[lane]   <= fwd[LANE_W-1:0];
        s2_old_poison[lane] <= fwd[LANE_W];
        s2_old_cw[lane]     <= fwd;
      end else begin
        s2_old_data[lane] <= dec_data[MERGE][lane];
        s2_old_poison[lane] <= dec_poison[MERGE][lane];
        s2_old_cw[lane] <= fwd_hit(s1_row, LANE_IDX_W'(lane)) ? fwd : ram_rd_cw[MERGE][lane];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_merge
    logic  [LANE_B-1:0] be;
    word_t              merged;
    logic               merged_poison;
    cw_t                merged_cw;

    // An undo restore rewrites the saved word as decoded, so that a saved
    // double error comes back as poison and is not logged a second time.
    assign be = s2_raw ? '0 : s2_be[lane*LANE_B+:LANE_B];

    always_comb begin
      for (int byte_index = 0; byte_index < LANE_B; byte_index++) begin
        merged[byte_index*8+:8] = be[byte_index] ? s2_data[lane*LANE_W+byte_index*8+:8] :
            s2_old_data[lane][byte_index*8+:8];
      end
    end

    // A partly written word keeps the poison of the bytes it keeps
    assign merged_poison = (be == '0) ? s2_old_poison[lane] :
        (s2_poison[lane] || (s2_old_poison[lane] && be != '1));

    pv_common_secded_enc #(
        .DATA_W(LANE_W)
    ) u_enc (
        .data_i  (merged),
        .poison_i(merged_poison),
        .cw_o    (merged_cw)
    );

    assign s2_fwd_data[lane]   = merged;
    assign s2_fwd_poison[lane] = merged_poison;
    assign s2_cw[lane]         = merged_cw;
  end

  assign cap_valid_o = s2_valid && s2_log;
  assign cap_slot_o  = s2_slot;
  assign cap_row_o   = s2_row;
  assign cap_cw_o    = s2_old_cw;

  // ECC REPAIR ENTRIES
  // One entry per reader, and one per word of the v0 copy for mask reads,
  // holds an error until its record is logged and its write-back is done or
  // cancelled. Mask reads can meet several words of a bank in one cycle, and
  // a word that returned poison must be logged, so no mask event waits for
  // another's entry.
  // Any write presented to the row cancels the write-back, because the stored
  // word may already be stale.

  localparam int ENTRY_W = $clog2(ENTRIES);

  logic [      ENTRIES-1:0]                  ent_wb;
  logic [      ENTRIES-1:0]                  ent_log;
  logic [      ENTRIES-1:0][      ROW_W-1:0] ent_row;
  logic [      ENTRIES-1:0][ LANE_IDX_W-1:0] ent_lane;
  logic [      ENTRIES-1:0][            2:0] ent_copy;
  logic [      ENTRIES-1:0]                  ent_scrub;
  logic [      ENTRIES-1:0]                  ent_double;
  logic [      ENTRIES-1:0][ECC_CHECK_W-1:0] ent_syndrome;
  cw_t  [      ENTRIES-1:0]                  ent_cw;

  logic [      ENTRIES-1:0]                  evt_valid;
  logic [      ENTRIES-1:0][ LANE_IDX_W-1:0] evt_lane;
  logic [      ENTRIES-1:0][      ROW_W-1:0] evt_row;
  logic [      ENTRIES-1:0][            2:0] evt_copy;
  logic [      ENTRIES-1:0]                  evt_scrub;
  logic [      ENTRIES-1:0]                  evt_double;
  logic [      ENTRIES-1:0][ECC_CHECK_W-1:0] evt_syndrome;
  cw_t  [      ENTRIES-1:0]                  evt_cw;

  cw_t  [V0_ROWS*LANES-1:0]                  v0_dec_cw;
  logic [V0_ROWS*LANES-1:0]                  v0_single;
  logic [V0_ROWS*LANES-1:0]                  v0_double;
  logic [V0_ROWS*LANES-1:0][ECC_CHECK_W-1:0] v0_syndrome;
  logic [V0_ROWS*LANES-1:0]                  v0_fwd;

  logic [      ENTRIES-1:0]                  evt_alloc;
  logic [      ENTRIES-1:0]                  evt_wb;
  logic [      ENTRIES-1:0]                  ent_cancel;
  logic [      ENTRIES-1:0]                  ent_free;

  logic                                      inject;
  logic [      ENTRY_W-1:0]                  inject_sel;
  cw_t                                       inject_poisoned_cw;

  // EVENT DETECTION
  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      logic active;
      active = (reader == MERGE) ? (s1_valid ? !s1_raw : rdr_active[reader]) : rdr_active[reader];
      evt_row[reader] = (reader == MERGE && s1_valid) ? s1_row : rdr_row[reader];
      evt_copy[reader] = (reader == MERGE && s1_valid) ? 3'(MERGE) : rdr_copy[reader];
      evt_scrub[reader] = rdr_scrub[reader] && !(reader == MERGE && s1_valid);
      evt_valid[reader] = 1'b0;
      evt_lane[reader] = '0;
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (active && !rdr_fwd[reader][lane] &&
            (dec_single[reader][lane] || dec_double[reader][lane])) begin
          evt_valid[reader] = 1'b1;
          evt_lane[reader]  = LANE_IDX_W'(lane);
        end
      end
      evt_double[reader]   = dec_double[reader][evt_lane[reader]];
      evt_syndrome[reader] = dec_syndrome[reader][evt_lane[reader]];
      evt_cw[reader]       = dec_cw[reader][evt_lane[reader]];
    end

    // Mask reads see the v0 copy through the view, so only words the view did
    // not take from the write pipeline can raise an event.
    for (int word = 0; word < V0_ROWS * LANES; word++) begin
      evt_valid[MASK+word] = v0_read_i[word/LANES][word%LANES] && !v0_fwd[word] &&
          (v0_single[word] || v0_double[word]);
      evt_row[MASK+word] = ROW_W'(word / LANES);
      evt_lane[MASK+word] = LANE_IDX_W'(word % LANES);
      evt_copy[MASK+word] = 3'(V0_COPY);
      evt_scrub[MASK+word] = 1'b0;
      evt_double[MASK+word] = v0_double[word];
      evt_syndrome[MASK+word] = v0_syndrome[word];
      evt_cw[MASK+word] = v0_dec_cw[word];
    end
  end

  // ALLOCATION
  // An error that another entry already holds for the same copy is not
  // logged again. An error of another copy is logged, but the word is written
  // back only once, by the entry that found the word first.
  always_comb begin
    for (int reader = 0; reader < ENTRIES; reader++) begin
      logic same_error;
      logic repairing;
      same_error = 1'b0;
      repairing  = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (ent_row[entry] == evt_row[reader] && ent_lane[entry] == evt_lane[reader]) begin
          if ((ent_wb[entry] || ent_log[entry]) && ent_copy[entry] == evt_copy[reader]) begin
            same_error = 1'b1;
          end
          if (ent_wb[entry]) repairing = 1'b1;
        end
      end
      ent_free[reader] = !ent_wb[reader] && !ent_log[reader];
      evt_alloc[reader] = evt_valid[reader] && ent_free[reader] && !same_error;
      // The write itself repairs the merge copy; scrub reads of it need a write-back
      evt_wb[reader] = !(reader == MERGE && s1_valid) &&
          !(s1_valid && s1_row == evt_row[reader]) &&
          !(wr_valid_i && wr_row_i == evt_row[reader]) && !repairing;
      ent_cancel[reader] = wr_valid_i && wr_row_i == ent_row[reader];
    end

    // A scrub read of the v0 copy can find the same word in the same cycle.
    // The scrub entry then takes it, to avoid two records of one error.
    for (int word = 0; word < V0_ROWS * LANES; word++) begin
      if (scrub_v0_q && evt_alloc[MERGE] && evt_row[MERGE] == evt_row[MASK+word] &&
          evt_lane[MERGE] == evt_lane[MASK+word]) begin
        evt_alloc[MASK+word] = 1'b0;
      end
    end
  end

  // WRITE-BACK SELECTION
  always_comb begin
    inject     = 1'b0;
    inject_sel = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (ent_wb[entry] && !ent_cancel[entry]) begin
        inject     = !s2_valid && !walk_valid_i;
        inject_sel = ENTRY_W'(entry);
      end
    end
  end

  pv_common_secded_enc #(
      .DATA_W(LANE_W)
  ) u_poison_enc (
      .data_i  (ent_cw[inject_sel][LANE_W-1:0]),
      .poison_i(1'b1),
      .cw_o    (inject_poisoned_cw)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ent_wb  <= '0;
      ent_log <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (evt_alloc[entry]) begin
          ent_wb[entry]  <= evt_wb[entry];
          ent_log[entry] <= 1'b1;
        end else begin
          if (ent_cancel[entry] || (inject && inject_sel == ENTRY_W'(entry))) begin
            ent_wb[entry] <= 1'b0;
          end
          if (log_ack_i[entry]) ent_log[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (evt_alloc[entry]) begin
        ent_row[entry]      <= evt_row[entry];
        ent_lane[entry]     <= evt_lane[entry];
        ent_copy[entry]     <= evt_copy[entry];
        ent_scrub[entry]    <= evt_scrub[entry];
        ent_double[entry]   <= evt_double[entry];
        ent_syndrome[entry] <= evt_syndrome[entry];
        ent_cw[entry]       <= evt_cw[entry];
      end
    end
  end

  // RECORDS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [GRP_W-1:0] grp;
      grp = {ent_row[entry], 1'(BANK)};
      log_valid_o[entry] = ent_log[entry];
      log_rec_o[entry] = '0;
      log_rec_o[entry].kind       = ent_scrub[entry] ?
          (ent_double[entry] ? ERR_SCRUB_UNC : ERR_SCRUB_CORR) :
          (ent_double[entry] ? ERR_ECC_UNCORR : ERR_ECC_CORR);
      log_rec_o[entry].vreg = 5'(grp >> WORD_SEL_W);
      log_rec_o[entry].word = 4'(grp[WORD_SEL_W-1:0]);
      log_rec_o[entry].lane = 2'(ent_lane[entry]);
      log_rec_o[entry].copy = (ent_copy[entry] > 3'd3) ? 2'd3 : ent_copy[entry][1:0];
      log_rec_o[entry].syndrome = 8'(ent_syndrome[entry]);
      log_rec_o[entry].addr = XLEN'(ent_copy[entry]);
      log_rec_o[entry].irq = ent_double[entry];
    end
  end

  // SCRUB ADMISSION
  // A reader idle in the last cycle cannot allocate its entry in this one, so
  // the scrub result always finds the entry free. Using that instead of the
  // event itself keeps the decoders off the array address path.
  always_comb begin
    for (int copy = 0; copy < RD_PORTS; copy++) begin
      scrub_ready_o[copy] = !rd_valid_i[copy] && !wr_valid_i && !walk_valid_i &&
          ent_free[copy] && !rdr_active[copy];
    end
    scrub_ready_o[MERGE] = !wr_valid_i && !walk_valid_i && ent_free[MERGE] &&
        !rdr_active[MERGE] && !s1_valid;
    scrub_ready_o[V0_COPY] = scrub_ready_o[MERGE];
  end

  // ARRAY WRITE STAGE

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s3_valid <= walk_valid_i || s2_valid || inject;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid_i) begin
      s3_row   <= walk_row_i;
      s3_lanes <= '1;
      s3_cw    <= '0;
    end else if (s2_valid) begin
      s3_row   <= s2_row;
      s3_lanes <= '1;
      s3_cw    <= s2_cw;
    end else begin
      s3_row   <= ent_row[inject_sel];
      s3_lanes <= LANES'(1) << ent_lane[inject_sel];
      for (int lane = 0; lane < LANES; lane++) begin
        s3_cw[lane] <= ent_double[inject_sel] ? inject_poisoned_cw : ent_cw[inject_sel];
      end
    end
    s4_row   <= s3_row;
    s4_lanes <= s3_lanes;
    s4_cw    <= s3_cw;
  end

  // V0 VIEW
  // Holds every write presented up to two cycles ago, which is what a mask
  // request presented in the previous cycle must see.

  for (genvar row = 0; row < V0_ROWS; row++) begin : g_v0_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_v0_lane
      word_t data;
      logic  poison;

      pv_common_secded_dec #(
          .DATA_W(LANE_W)
      ) u_dec (
          .cw_i      (v0_cw[row*LANES+lane]),
          .data_o    (data),
          .poison_o  (poison),
          .cw_o      (v0_dec_cw[row*LANES+lane]),
          .single_o  (v0_single[row*LANES+lane]),
          .double_o  (v0_double[row*LANES+lane]),
          .syndrome_o(v0_syndrome[row*LANES+lane])
      );

      assign v0_fwd[row*LANES+lane] = (s2_valid && s2_row == ROW_W'(row)) ||
          (s3_valid && s3_lanes[lane] && s3_row == ROW_W'(row));

      always_comb begin
        if (s2_valid && s2_row == ROW_W'(row)) begin
          v0_data_o[row][lane]   = s2_fwd_data[lane];
          v0_poison_o[row][lane] = s2_fwd_poison[lane];
        end else if (s3_valid && s3_lanes[lane] && s3_row == ROW_W'(row)) begin
          v0_data_o[row][lane]   = s3_cw[lane][LANE_W-1:0];
          v0_poison_o[row][lane] = s3_cw[lane][LANE_W];
        end else begin
          v0_data_o[row][lane]   = data;
          v0_poison_o[row][lane] = poison;
        end
      end
    end
  end

endmodule
