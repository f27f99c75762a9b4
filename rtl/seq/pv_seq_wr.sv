// Write-back check, undo reservation and bank write port grant.
module pv_seq_wr
  import pv_pkg::*;
#(
    localparam int NREQ  = 5,
    localparam int CNT_W = $clog2(UNDO_DEPTH + 1)
) (
    input logic                              clk_i,
    input logic                              rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // positions come from age_i
    input logic [SLOT_W-1:0]                 head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ SLOTS-1:0][    SLOT_W-1:0] age_i,
    input logic [ SLOTS-1:0][     SLOTS-1:0] older_i,
    input logic [ SLOTS-1:0]                 kill_i,
    input logic [ SLOTS-1:0][NUM_GROUPS-1:0] pend_wr_i,
    input logic [ SLOTS-1:0][NUM_GROUPS-1:0] pend_rd_i,
    input logic [ SLOTS-1:0]                 pend_mask_i,
    input logic                              oldest_uc_valid_i,
    input logic [SLOT_W-1:0]                 oldest_uc_slot_i,

    input  logic [CNT_W-1:0]           undo_free_i,
    output logic [BANKS-1:0]           undo_alloc_o,
    input  logic                       rst_valid_i,
    output logic                       rst_ready_o,
    input  logic [GRP_W-1:0]           rst_grp_i,
    input  logic [LANES-1:0][CW_W-1:0] rst_cw_i,

    input  logic [ NREQ-1:0]                 req_valid_i,
    input  logic [ NREQ-1:0][    SLOT_W-1:0] req_slot_i,
    input  logic [ NREQ-1:0][     GRP_W-1:0] req_grp_i,
    input  logic [ NREQ-1:0][      DLEN-1:0] req_data_i,
    input  logic [ NREQ-1:0][    DLEN_B-1:0] req_be_i,
    input  logic [ NREQ-1:0][     LANES-1:0] req_poison_i,
    input  logic [ NREQ-1:0]                 req_last_i,
    output logic [ NREQ-1:0]                 grant_o,
    output logic [SLOTS-1:0][NUM_GROUPS-1:0] last_clr_o,

    output logic [BANKS-1:0]                       vrf_valid_o,
    output logic [BANKS-1:0][ ROW_W-1:0]           vrf_row_o,
    output logic [BANKS-1:0][  DLEN-1:0]           vrf_data_o,
    output logic [BANKS-1:0][DLEN_B-1:0]           vrf_be_o,
    output logic [BANKS-1:0][ LANES-1:0]           vrf_poison_o,
    output logic [BANKS-1:0]                       vrf_raw_o,
    output logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] vrf_raw_cw_o,
    output logic [BANKS-1:0]                       vrf_log_o,
    output logic [BANKS-1:0][SLOT_W-1:0]           vrf_slot_o
);

  // UNDO RESTORE
  // Restores come only after a squash and rewrite groups of squashed slots,
  // so they bypass the hazard check and always win their bank.
  logic [BANKS-1:0] rst_bank;

  assign rst_ready_o = !rst_i;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      rst_bank[b] = rst_valid_i && rst_ready_o && rst_grp_i[0] == b[0];
    end
  end

  // WRITE-AFTER-WRITE AND WRITE-AFTER-READ CHECK
  logic [NREQ-1:0] eligible;
  logic [NREQ-1:0] needs_log;

  always_comb begin
    for (int w = 0; w < NREQ; w++) begin
      logic [ SLOTS-1:0] column;
      logic [SLOT_W-1:0] slot;
      slot = req_slot_i[w];
      for (int t = 0; t < SLOTS; t++) begin
        column[t] = pend_wr_i[t][req_grp_i[w]] || pend_rd_i[t][req_grp_i[w]] ||
                    (pend_mask_i[t] && int'(req_grp_i[w]) < GROUPS_PER_REG);
      end
      eligible[w] = req_valid_i[w] && !(|(column & older_i[slot])) && !kill_i[slot] &&
                    !rst_bank[req_grp_i[w][0]];
      // Writes of the oldest uncommitted slot and of committed slots stay on a trap.
      needs_log[w] = oldest_uc_valid_i && (age_i[slot] > age_i[oldest_uc_slot_i]);
    end
  end

  // OLDEST-FIRST PORT AND UNDO GRANT
  // Each request is placed at its slot's age. Each bank takes at most one
  // write, so at most two grants share the undo budget. The oldest candidate of
  // each bank wins, unless one entry is left and both winners need it. Then the
  // older keeps it and the other bank falls back to its oldest candidate that
  // needs no entry, which is what a sequential oldest-first pass would give.
  logic [SLOTS-1:0] pos_req;
  logic [SLOTS-1:0] pos_bank;
  logic [SLOTS-1:0] pos_log;
  logic [SLOTS-1:0] pos_grant;

  always_comb begin
    pos_req  = '0;
    pos_bank = '0;
    pos_log  = '0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int w = 0; w < NREQ; w++) begin
        if (eligible[w] && age_i[req_slot_i[w]] == SLOT_W'(p)) begin
          pos_req[p]  = 1'b1;
          pos_bank[p] = pos_bank[p] | req_grp_i[w][0];
          pos_log[p]  = pos_log[p] | needs_log[w];
        end
      end
    end
  end

  logic [BANKS-1:0][SLOTS-1:0] cand;
  logic [BANKS-1:0][SLOTS-1:0] cand_nolog;
  logic [BANKS-1:0][SLOTS-1:0] first;
  logic [BANKS-1:0][SLOTS-1:0] first_nolog;
  logic [BANKS-1:0]            first_log;
  logic                        bank1_older;
  logic                        budget_clash;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < SLOTS; p++) begin
        cand[b][p] = pos_req[p] && pos_bank[p] == b[0] && (!pos_log[p] || undo_free_i != '0);
        cand_nolog[b][p] = pos_req[p] && pos_bank[p] == b[0] && !pos_log[p];
      end
      for (int p = 0; p < SLOTS; p++) begin
        first[b][p]       = cand[b][p];
        first_nolog[b][p] = cand_nolog[b][p];
        for (int q = 0; q < p; q++) begin
          if (cand[b][q]) first[b][p] = 1'b0;
          if (cand_nolog[b][q]) first_nolog[b][p] = 1'b0;
        end
      end
      first_log[b] = |(first[b] & pos_log);
    end

    bank1_older = 1'b0;
    for (int p = 0; p < SLOTS; p++) begin
      logic bank0_before;
      bank0_before = 1'b0;
      for (int q = 0; q < p; q++) bank0_before = bank0_before || cand[0][q];
      if (first[1][p] && !bank0_before) bank1_older = 1'b1;
    end

    budget_clash = undo_free_i == CNT_W'(1) && first_log[0] && first_log[1];
    if (!budget_clash) pos_grant = first[0] | first[1];
    else if (bank1_older) pos_grant = first[1] | first_nolog[0];
    else pos_grant = first[0] | first_nolog[1];
  end

  // UNDO RESERVATION
  // Every slot has one writer at most, so a bank's reservation follows from
  // its winning position without going back through the request grants. This
  // keeps the undo log's free count one multiplexer closer to the requests.
  always_comb begin
    if (!budget_clash) undo_alloc_o = first_log;
    else if (bank1_older) undo_alloc_o = 2'b10;
    else undo_alloc_o = 2'b01;
  end

  always_comb begin
    last_clr_o = '0;
    for (int w = 0; w < NREQ; w++) begin
      logic [NUM_GROUPS-1:0] group_bit;
      group_bit  = NUM_GROUPS'(1) << req_grp_i[w];
      grant_o[w] = eligible[w] && pos_grant[age_i[req_slot_i[w]]];
      for (int s = 0; s < SLOTS; s++) begin
        if (grant_o[w] && req_last_i[w] && req_slot_i[w] == SLOT_W'(s)) begin
          last_clr_o[s] = last_clr_o[s] | group_bit;
        end
      end
    end
  end

  // WRITE PRESENTATION
  // At most one unit write is granted per bank, so the bank data is an AND-OR
  // of the granted requests.
  logic [BANKS-1:0]             next_valid;
  logic [BANKS-1:0][ ROW_W-1:0] next_row;
  logic [BANKS-1:0][  DLEN-1:0] next_data;
  logic [BANKS-1:0][DLEN_B-1:0] next_be;
  logic [BANKS-1:0][ LANES-1:0] next_poison;
  logic [BANKS-1:0]             next_raw;
  logic [BANKS-1:0]             next_log;
  logic [BANKS-1:0][SLOT_W-1:0] next_slot;

  always_comb begin
    next_valid  = '0;
    next_row    = '0;
    next_data   = '0;
    next_be     = '0;
    next_poison = '0;
    next_raw    = '0;
    next_log    = '0;
    next_slot   = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < NREQ; w++) begin
        if (grant_o[w] && req_grp_i[w][0] == b[0]) begin
          next_valid[b]  = 1'b1;
          next_row[b]    = next_row[b] | ROW_W'(req_grp_i[w] >> 1);
          next_data[b]   = next_data[b] | req_data_i[w];
          next_be[b]     = next_be[b] | req_be_i[w];
          next_poison[b] = next_poison[b] | req_poison_i[w];
          next_log[b]    = next_log[b] | needs_log[w];
          next_slot[b]   = next_slot[b] | req_slot_i[w];
        end
      end
      if (rst_bank[b]) begin
        next_valid[b] = 1'b1;
        next_row[b]   = ROW_W'(rst_grp_i >> 1);
        next_raw[b]   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      vrf_valid_o <= '0;
    end else begin
      vrf_valid_o <= next_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    vrf_row_o    <= next_row;
    vrf_data_o   <= next_data;
    vrf_be_o     <= next_be;
    vrf_poison_o <= next_poison;
    vrf_raw_o    <= next_raw;
    vrf_log_o    <= next_log;
    vrf_slot_o   <= next_slot;
    for (int b = 0; b < BANKS; b++) begin
      vrf_raw_cw_o[b] <= rst_cw_i;
    end
  end

endmodule
