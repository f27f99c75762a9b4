// Operand read check, oldest-first bank port grant and read data routing.
module pv_seq_rd
  import pv_pkg::*;
#(
    localparam int NREQ   = NUM_FU,
    localparam int NOPS   = 3,
    localparam int PORT_W = $clog2(RD_PORTS)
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

    input  logic [ NREQ-1:0]                            req_valid_i,
    input  logic [ NREQ-1:0][    SLOT_W-1:0]            req_slot_i,
    input  logic [ NREQ-1:0][      NOPS-1:0]            req_en_i,
    input  logic [ NREQ-1:0][      NOPS-1:0][GRP_W-1:0] req_grp_i,
    input  logic [ NREQ-1:0][      NOPS-1:0]            req_last_i,
    input  logic [ NREQ-1:0]                            req_mask_en_i,
    input  logic [ NREQ-1:0][    ELEM_W-1:0]            req_mask_elem_i,
    output logic [ NREQ-1:0]                            grant_o,
    output logic [SLOTS-1:0][NUM_GROUPS-1:0]            last_clr_o,

    output logic [NREQ-1:0]                        rsp_valid_o,
    output logic [NREQ-1:0][  NOPS-1:0][ DLEN-1:0] rsp_data_o,
    output logic [NREQ-1:0][  NOPS-1:0][LANES-1:0] rsp_poison_o,
    output logic [NREQ-1:0][MASK_W-1:0]            rsp_mask_o,
    output logic [NREQ-1:0]                        rsp_mask_poison_o,

    output logic [BANKS-1:0][RD_PORTS-1:0]            vrf_req_valid_o,
    output logic [BANKS-1:0][RD_PORTS-1:0][ROW_W-1:0] vrf_req_row_o,
    input  logic [BANKS-1:0][RD_PORTS-1:0][ DLEN-1:0] vrf_rsp_data_i,
    input  logic [BANKS-1:0][RD_PORTS-1:0][LANES-1:0] vrf_rsp_poison_i,

    output logic [NUM_FU-1:0]             mask_req_valid_o,
    output logic [NUM_FU-1:0][ELEM_W-1:0] mask_req_elem_o,
    input  logic [NUM_FU-1:0][MASK_W-1:0] mask_rsp_mask_i,
    input  logic [NUM_FU-1:0]             mask_rsp_poison_i
);

  // READ-AFTER-WRITE CHECK
  // The groups that older slots still have to write are gathered per slot from
  // registered state alone, so the late requested group only selects one bit.
  logic [SLOTS-1:0][NUM_GROUPS-1:0] blocked;  // blocked[s]: groups pending in slots older than s
  logic [NREQ-1:0] raw_hazard;
  logic [NREQ-1:0] eligible;
  logic [NREQ-1:0][BANKS-1:0][1:0] need;  // read ports wanted per bank

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      blocked[s] = '0;
      for (int t = 0; t < SLOTS; t++) begin
        if (older_i[s][t]) blocked[s] = blocked[s] | pend_wr_i[t];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NREQ; r++) begin
      logic [NUM_GROUPS-1:0] slot_blocked;
      slot_blocked  = blocked[req_slot_i[r]];
      raw_hazard[r] = req_mask_en_i[r] && |slot_blocked[GROUPS_PER_REG-1:0];
      for (int i = 0; i < NOPS; i++) begin
        raw_hazard[r] = raw_hazard[r] || (req_en_i[r][i] && slot_blocked[req_grp_i[r][i]]);
      end
      for (int b = 0; b < BANKS; b++) begin
        need[r][b] = '0;
        for (int i = 0; i < NOPS; i++) begin
          need[r][b] = need[r][b] + 2'(req_en_i[r][i] && req_grp_i[r][i][0] == b[0]);
        end
      end
      eligible[r] = req_valid_i[r] && !raw_hazard[r] && !kill_i[req_slot_i[r]];
    end
  end

  // OLDEST-FIRST PORT GRANT
  // A slot has at most one requesting unit, and each request is placed at its
  // slot's age, so the grant chain runs over fixed positions. A request that
  // does not fit in both banks takes no port. The port need of a position
  // leaves out the read check, because it only counts where the position
  // requests.
  logic [SLOTS-1:0]                 pos_req;
  logic [SLOTS-1:0][BANKS-1:0][1:0] pos_need;
  logic [SLOTS-1:0]                 pos_grant;
  logic [SLOTS-1:0][BANKS-1:0][1:0] pos_base;  // ports taken by older positions

  always_comb begin
    pos_req  = '0;
    pos_need = '0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int r = 0; r < NREQ; r++) begin
        if (age_i[req_slot_i[r]] == SLOT_W'(p)) begin
          pos_req[p]  = pos_req[p] || eligible[r];
          pos_need[p] = pos_need[p] | (req_valid_i[r] ? need[r] : '0);
        end
      end
    end
  end

  // The chain is cut into blocks of two positions. Every block is evaluated
  // for each port count an older block can leave, and the counts then select
  // block by block, so the grant path crosses one short chain and a few muxes.
  localparam int BLOCK = 2;
  localparam int BLOCKS = SLOTS / BLOCK;
  localparam int STATES = 1 << (2 * BANKS);

  typedef logic [BANKS-1:0][1:0] ports_t;

  function automatic void grant_block(
      input ports_t start, input logic [BLOCK-1:0] req, input ports_t [BLOCK-1:0] need_in,
      output logic [BLOCK-1:0] grant, output ports_t [BLOCK-1:0] base, output ports_t used);
    logic fits;
    used = start;
    for (int p = 0; p < BLOCK; p++) begin
      base[p] = used;
      fits = req[p];
      for (int b = 0; b < BANKS; b++) begin
        if (3'(used[b]) + 3'(need_in[p][b]) > 3'(RD_PORTS)) fits = 1'b0;
      end
      grant[p] = fits;
      for (int b = 0; b < BANKS; b++) begin
        used[b] = used[b] + (fits ? need_in[p][b] : 2'd0);
      end
    end
  endfunction

  logic   [BLOCKS-1:0][STATES-1:0][BLOCK-1:0] block_grant;
  ports_t [BLOCKS-1:0][STATES-1:0][BLOCK-1:0] block_base;
  ports_t [BLOCKS-1:0][STATES-1:0]            block_used;
  ports_t [BLOCKS-1:0]                        block_start;

  always_comb begin
    ports_t start;
    for (int k = 0; k < BLOCKS; k++) begin
      for (int state = 0; state < STATES; state++) begin
        grant_block(ports_t'(state), pos_req[k*BLOCK+:BLOCK], pos_need[k*BLOCK+:BLOCK],
                    block_grant[k][state], block_base[k][state], block_used[k][state]);
      end
    end
    start = '0;
    for (int k = 0; k < BLOCKS; k++) begin
      block_start[k] = start;
      start = block_used[k][start];
    end
    for (int k = 0; k < BLOCKS; k++) begin
      pos_grant[k*BLOCK+:BLOCK] = block_grant[k][block_start[k]];
      pos_base[k*BLOCK+:BLOCK]  = block_base[k][block_start[k]];
    end
  end

  // PORT ASSIGNMENT
  // Operands of one request take consecutive ports after those of older slots.
  logic [NREQ-1:0][NOPS-1:0]             op_go;
  logic [NREQ-1:0][NOPS-1:0]             op_bank;
  logic [NREQ-1:0][NOPS-1:0][PORT_W-1:0] op_port;

  always_comb begin
    for (int r = 0; r < NREQ; r++) begin
      logic [SLOT_W-1:0]      position;
      logic [ BANKS-1:0][1:0] next_port;
      position   = age_i[req_slot_i[r]];
      grant_o[r] = eligible[r] && pos_grant[position];
      next_port  = pos_base[position];
      for (int i = 0; i < NOPS; i++) begin
        op_go[r][i]   = grant_o[r] && req_en_i[r][i];
        op_bank[r][i] = req_grp_i[r][i][0];
        op_port[r][i] = op_bank[r][i] ? next_port[1] : next_port[0];
        for (int b = 0; b < BANKS; b++) begin
          next_port[b] = next_port[b] + 2'(req_en_i[r][i] && op_bank[r][i] == b[0]);
        end
      end
    end
  end

  // PENDING-READ CLEARS
  always_comb begin
    last_clr_o = '0;
    for (int r = 0; r < NREQ; r++) begin
      for (int i = 0; i < NOPS; i++) begin
        logic [NUM_GROUPS-1:0] group_bit;
        group_bit = NUM_GROUPS'(1) << req_grp_i[r][i];
        for (int s = 0; s < SLOTS; s++) begin
          if (op_go[r][i] && req_last_i[r][i] && req_slot_i[r] == SLOT_W'(s)) begin
            last_clr_o[s] = last_clr_o[s] | group_bit;
          end
        end
      end
    end
  end

  // READ PRESENTATION
  logic [BANKS-1:0][RD_PORTS-1:0]            port_valid;
  logic [BANKS-1:0][RD_PORTS-1:0][ROW_W-1:0] port_row;

  always_comb begin
    port_valid = '0;
    port_row   = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < RD_PORTS; k++) begin
        for (int r = 0; r < NREQ; r++) begin
          for (int i = 0; i < NOPS; i++) begin
            if (op_go[r][i] && op_bank[r][i] == b[0] && op_port[r][i] == PORT_W'(k)) begin
              port_valid[b][k] = 1'b1;
              port_row[b][k]   = port_row[b][k] | ROW_W'(req_grp_i[r][i] >> 1);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      vrf_req_valid_o  <= '0;
      mask_req_valid_o <= '0;
    end else begin
      vrf_req_valid_o  <= port_valid;
      mask_req_valid_o <= grant_o & req_mask_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    vrf_req_row_o   <= port_row;
    mask_req_elem_o <= req_mask_elem_i;
  end

  // RESPONSE ROUTING
  // The port of each operand is kept for two cycles, so data taken from the
  // register file lands at the unit exactly RD_LAT cycles after the grant.
  logic [NREQ-1:0]                       grant_q1;
  logic [NREQ-1:0]                       grant_q2;
  logic [NREQ-1:0][NOPS-1:0]             bank_q1;
  logic [NREQ-1:0][NOPS-1:0]             bank_q2;
  logic [NREQ-1:0][NOPS-1:0][PORT_W-1:0] port_q1;
  logic [NREQ-1:0][NOPS-1:0][PORT_W-1:0] port_q2;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      grant_q1 <= '0;
      grant_q2 <= '0;
    end else begin
      grant_q1 <= grant_o;
      grant_q2 <= grant_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q1 <= op_bank;
    port_q1 <= op_port;
    bank_q2 <= bank_q1;
    port_q2 <= port_q1;
  end

  always_comb begin
    for (int r = 0; r < NREQ; r++) begin
      rsp_valid_o[r]       = grant_q2[r];
      rsp_mask_o[r]        = mask_rsp_mask_i[r];
      rsp_mask_poison_o[r] = mask_rsp_poison_i[r];
      for (int i = 0; i < NOPS; i++) begin
        rsp_data_o[r][i]   = vrf_rsp_data_i[bank_q2[r][i]][port_q2[r][i]];
        rsp_poison_o[r][i] = vrf_rsp_poison_i[bank_q2[r][i]][port_q2[r][i]];
      end
    end
  end

endmodule
