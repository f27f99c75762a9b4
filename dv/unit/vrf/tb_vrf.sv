module tb_vrf;
  import pv_pkg::*;

  localparam int V0_ROWS = (GROUPS_PER_REG + BANKS - 1) / BANKS;
  localparam int RAM_COPIES = RD_PORTS + 1;
  localparam int V0_COPY = RD_PORTS + 1;
  localparam int PAYLOAD_W = LANE_W + 1;
  localparam int LANE_B = LANE_W / 8;
  localparam int SCRUB_POSITIONS = BANKS * (RAM_COPIES * BANK_ROWS + V0_ROWS);

  typedef logic [LANE_W-1:0] word_t;
  typedef logic [CW_W-1:0] cw_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic ready;

  pv_vrf_rd_if rd ();
  pv_vrf_wr_if wr ();
  pv_mask_if mask ();
  pv_undo_if undo ();
  pv_err_if err ();
  pv_csr_if csr ();

  pv_vrf u_dut (
      .clk_i  (clk),
      .rst_i  (rst),
      .ready_o(ready),
      .rd     (rd),
      .wr     (wr),
      .mask   (mask),
      .undo   (undo),
      .err    (err),
      .csr    (csr)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %0t: %s", $time, what);
  endtask

  // REFERENCE CODE
  // Payload bit i is covered by the i-th odd-weight column of weight 3 or
  // more, in ascending weight and value order. The codeword is {check, poison, data}.

  function automatic logic [ECC_CHECK_W-1:0] ref_check(logic [PAYLOAD_W-1:0] payload);
    /* verilator no_inline_task */
    logic [ECC_CHECK_W-1:0] check;
    int col;
    check = '0;
    col   = 0;
    for (int weight = 3; weight <= ECC_CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << ECC_CHECK_W); value++) begin
        if ($countones(value) == weight && col < PAYLOAD_W) begin
          if (payload[col]) check ^= ECC_CHECK_W'(value);
          col++;
        end
      end
    end
    return check;
  endfunction

  function automatic cw_t ref_encode(word_t data, logic poison);
    return {ref_check({poison, data}), poison, data};
  endfunction

  // 0 clean, 1 single (corrected returned), 2 uncorrectable
  function automatic int ref_decode(cw_t cw, output word_t data, output logic poison);
    /* verilator no_inline_task */
    data   = cw[LANE_W-1:0];
    poison = cw[LANE_W];
    if (ref_encode(data, poison) == cw) return 0;
    for (int position = 0; position < CW_W; position++) begin
      cw_t fixed;
      fixed = cw ^ (cw_t'(1) << position);
      if (ref_encode(fixed[LANE_W-1:0], fixed[LANE_W]) == fixed) begin
        data   = fixed[LANE_W-1:0];
        poison = fixed[LANE_W];
        return 1;
      end
    end
    poison = 1'b1;
    return 2;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int chunk = 0; chunk < LANE_W; chunk += 32) word[chunk+:32] = $urandom();
    return word;
  endfunction

  // MODEL

  word_t model_data  [NUM_GROUPS][LANES];
  bit    model_poison[NUM_GROUPS][LANES];

  task automatic model_clear();
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        model_data[grp][lane]   = '0;
        model_poison[grp][lane] = 1'b0;
      end
    end
  endtask

  function automatic int grp_of(int bank, int row);
    return row * BANKS + bank;
  endfunction

  function automatic bit v0_bit(int index, output bit poison);
    int word;
    int grp;
    word   = index / LANE_W;
    grp    = word / LANES;
    poison = model_poison[grp][word%LANES];
    return model_data[grp][word%LANES][index%LANE_W];
  endfunction

  // ARRAY HOOKS
  // Generate-indexed hierarchy needs constant indices, so every copy watches a
  // request counter and acts when the request names it.

  int hook_bank;
  int hook_copy;
  int hook_lane;
  int hook_row;
  int hook_bit;
  int flip_count = 0;
  int peek_count = 0;
  cw_t peek_word[BANKS][RAM_COPIES+1][LANES];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hook_bank
    for (genvar copy = 0; copy < RAM_COPIES; copy++) begin : g_hook_copy
      for (genvar lane = 0; lane < LANES; lane++) begin : g_hook_lane
        always @(flip_count) begin
          if (hook_bank == bank && hook_copy == copy && hook_lane == lane) begin
            u_dut.g_bank[bank].u_bank.g_copy[copy].g_lane[lane].u_ram.flip_bit(hook_row, hook_bit);
          end
        end
        always @(peek_count) begin
          peek_word[bank][copy][lane] =
              u_dut.g_bank[bank].u_bank.g_copy[copy].g_lane[lane].u_ram.peek(hook_row);
        end
      end
    end
    for (genvar lane = 0; lane < LANES; lane++) begin : g_hook_v0
      always @(flip_count) begin
        if (hook_bank == bank && hook_copy == V0_COPY && hook_lane == lane) begin
          u_dut.g_bank[bank].u_bank.u_v0_copy.flip_bit(hook_row * LANES + lane, hook_bit);
        end
      end
      always @(peek_count) begin
        peek_word[bank][V0_COPY][lane] = (hook_row < V0_ROWS) ?
            u_dut.g_bank[bank].u_bank.u_v0_copy.data_o[hook_row*LANES+lane] : '0;
      end
    end
  end

  task automatic flip(int bank, int copy, int row, int lane, int bit_index);
    hook_bank = bank;
    hook_copy = copy;
    hook_row  = row;
    hook_lane = lane;
    hook_bit  = bit_index;
    flip_count++;
    #1;
  endtask

  task automatic peek_row(int row);
    hook_row = row;
    peek_count++;
    #1;
  endtask

  // Every copy of every word must hold a clean codeword of the model value
  task automatic check_arrays(string when);
    int bad;
    bad = 0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      peek_row(row);
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int copy = 0; copy <= V0_COPY; copy++) begin
          if (copy == V0_COPY && row >= V0_ROWS) continue;
          for (int lane = 0; lane < LANES; lane++) begin
            word_t data;
            logic  poison;
            int    kind;
            int    grp;
            grp  = grp_of(bank, row);
            kind = ref_decode(peek_word[bank][copy][lane], data, poison);
            checks++;
            if (kind != 0 || poison !== model_poison[grp][lane] ||
                (!poison && data !== model_data[grp][lane])) begin
              bad++;
              if (bad <= 5) begin
                fail($sformatf(
                     "%s: bank %0d copy %0d row %0d lane %0d holds %h",
                     when,
                     bank,
                     copy,
                     row,
                     lane,
                     peek_word[bank][copy][lane]
                     ));
              end
            end
          end
        end
      end
    end
  endtask

  // ERROR RECORDS

  err_rec_t records              [$];
  int       err_ready_rate = 100;

  always @(posedge clk) begin
    if (!rst && err.valid && err.ready) records.push_back(err.rec);
  end

  always @(negedge clk) err.ready <= ($urandom_range(99) < err_ready_rate);

  function automatic int count_records();
    return records.size();
  endfunction

  // STIMULUS AND CHECKING

  bit                 exp_rd            [ BANKS] [RD_PORTS];
  word_t              exp_rd_data       [ BANKS] [RD_PORTS] [LANES];
  bit                 exp_rd_pois       [ BANKS] [RD_PORTS] [LANES];
  bit                 exp_mask          [NUM_FU];
  logic  [MASK_W-1:0] exp_mask_bits     [NUM_FU];
  bit                 exp_mask_pois     [NUM_FU];
  bit                 exp_cap           [     2] [   BANKS];
  int                 exp_cap_slot      [     2] [   BANKS];
  int                 exp_cap_row       [     2] [   BANKS];
  word_t              exp_cap_data      [     2] [   BANKS] [LANES];
  bit                 exp_cap_pois      [     2] [   BANKS] [LANES];
  int                 reads_checked = 0;
  int                 masks_checked = 0;
  int                 caps_checked = 0;
  word_t              scratch_data;
  logic               scratch_poison;

  task automatic idle_inputs();
    rd.req_valid   = '0;
    wr.valid       = '0;
    wr.raw         = '0;
    wr.log         = '0;
    mask.req_valid = '0;
    csr.valid      = 1'b0;
    csr.wen        = 1'b0;
  endtask

  task automatic clear_expectations();
    foreach (exp_rd[bank, port]) exp_rd[bank][port] = 1'b0;
    foreach (exp_mask[port]) exp_mask[port] = 1'b0;
    foreach (exp_cap[stage, bank]) exp_cap[stage][bank] = 1'b0;
  endtask

  // Responses to the requests of the previous cycle, captures of two cycles ago
  task automatic check_outputs();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < RD_PORTS; port++) begin
        if (!exp_rd[bank][port]) continue;
        reads_checked++;
        for (int lane = 0; lane < LANES; lane++) begin
          logic  poison;
          word_t data;
          checks++;
          poison = rd.rsp_poison[bank][port][lane];
          data   = rd.rsp_data[bank][port][lane*LANE_W+:LANE_W];
          if (poison !== exp_rd_pois[bank][port][lane] ||
              (!poison && data !== exp_rd_data[bank][port][lane])) begin
            fail($sformatf(
                 "read bank %0d port %0d lane %0d: %h/%0d, expected %h/%0d",
                 bank,
                 port,
                 lane,
                 data,
                 poison,
                 exp_rd_data[bank][port][lane],
                 exp_rd_pois[bank][port][lane]
                 ));
          end
        end
      end
    end
    for (int port = 0; port < NUM_FU; port++) begin
      if (!exp_mask[port]) continue;
      masks_checked++;
      checks++;
      if (mask.rsp_poison[port] !== exp_mask_pois[port] ||
          (!exp_mask_pois[port] && mask.rsp_mask[port] !== exp_mask_bits[port])) begin
        fail($sformatf(
             "mask port %0d: %h/%0d, expected %h/%0d",
             port,
             mask.rsp_mask[port],
             mask.rsp_poison[port],
             exp_mask_bits[port],
             exp_mask_pois[port]
             ));
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      checks++;
      if (undo.cap_valid[bank] !== exp_cap[1][bank]) begin
        fail($sformatf("capture valid bank %0d is %0d", bank, undo.cap_valid[bank]));
      end else if (exp_cap[1][bank]) begin
        caps_checked++;
        if (undo.cap_slot[bank] !== SLOT_W'(exp_cap_slot[1][bank]) ||
            undo.cap_grp[bank] !== GRP_W'(grp_of(
                bank, exp_cap_row[1][bank]
            ))) begin
          fail($sformatf(
               "capture bank %0d slot %0d grp %0d", bank, undo.cap_slot[bank], undo.cap_grp[bank]));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          word_t data;
          logic  poison;
          void'(ref_decode(undo.cap_cw[bank][lane], data, poison));
          if (poison !== exp_cap_pois[1][bank][lane] ||
              (!poison && data !== exp_cap_data[1][bank][lane])) begin
            fail($sformatf("capture bank %0d lane %0d: %h", bank, lane, undo.cap_cw[bank][lane]));
          end
        end
      end
    end
  endtask

  // Expectations for the requests presented now, then the writes enter the model
  task automatic record_and_apply();
    for (int stage = 1; stage > 0; stage--) begin
      exp_cap[stage]      = exp_cap[stage-1];
      exp_cap_slot[stage] = exp_cap_slot[stage-1];
      exp_cap_row[stage]  = exp_cap_row[stage-1];
      exp_cap_data[stage] = exp_cap_data[stage-1];
      exp_cap_pois[stage] = exp_cap_pois[stage-1];
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < RD_PORTS; port++) begin
        exp_rd[bank][port] = rd.req_valid[bank][port];
        for (int lane = 0; lane < LANES; lane++) begin
          int grp;
          grp = grp_of(bank, rd.req_row[bank][port]);
          exp_rd_data[bank][port][lane] = model_data[grp][lane];
          exp_rd_pois[bank][port][lane] = model_poison[grp][lane];
        end
      end
    end
    for (int port = 0; port < NUM_FU; port++) begin
      exp_mask[port]      = mask.req_valid[port];
      exp_mask_pois[port] = 1'b0;
      for (int index = 0; index < MASK_W; index++) begin
        int element;
        bit poison;
        element = int'(mask.req_elem[port]) + index;
        if (element < VLEN) begin
          exp_mask_bits[port][index] = v0_bit(element, poison);
          exp_mask_pois[port] |= poison;
        end else begin
          exp_mask_bits[port][index] = 1'b0;
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      int grp;
      exp_cap[0][bank] = wr.valid[bank] && wr.log[bank];
      if (!wr.valid[bank]) continue;
      grp = grp_of(bank, wr.row[bank]);
      exp_cap_slot[0][bank] = wr.slot[bank];
      exp_cap_row[0][bank] = wr.row[bank];
      for (int lane = 0; lane < LANES; lane++) begin
        logic [LANE_B-1:0] be;
        exp_cap_data[0][bank][lane] = model_data[grp][lane];
        exp_cap_pois[0][bank][lane] = model_poison[grp][lane];
        if (wr.raw[bank]) begin
          word_t data;
          logic  poison;
          void'(ref_decode(wr.raw_cw[bank][lane], data, poison));
          model_data[grp][lane]   = data;
          model_poison[grp][lane] = poison;
        end else begin
          be = wr.be[bank][lane*LANE_B+:LANE_B];
          for (int byte_index = 0; byte_index < LANE_B; byte_index++) begin
            if (be[byte_index]) begin
              model_data[grp][lane][byte_index*8+:8] = wr.data[bank][lane*LANE_W+byte_index*8+:8];
            end
          end
          if (be == '1) model_poison[grp][lane] = wr.poison[bank][lane];
          else if (be != '0) model_poison[grp][lane] |= wr.poison[bank][lane];
        end
      end
    end
  endtask

  // The monitor records what is presented at each edge and checks the
  // registered outputs half a cycle later
  always @(posedge clk) begin
    if (rst) clear_expectations();
    else record_and_apply();
  end

  always @(negedge clk) begin
    if (!rst) check_outputs();
  end

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic present_write(int bank, int row, logic [DLEN-1:0] data, logic [DLEN_B-1:0] be,
                               logic [LANES-1:0] poison, bit log, int slot);
    wr.valid[bank]  = 1'b1;
    wr.row[bank]    = ROW_W'(row);
    wr.data[bank]   = data;
    wr.be[bank]     = be;
    wr.poison[bank] = poison;
    wr.raw[bank]    = 1'b0;
    wr.log[bank]    = log;
    wr.slot[bank]   = SLOT_W'(slot);
  endtask

  task automatic present_raw(int bank, int row, cw_t cw[LANES]);
    wr.valid[bank] = 1'b1;
    wr.row[bank]   = ROW_W'(row);
    wr.raw[bank]   = 1'b1;
    wr.log[bank]   = 1'b0;
    for (int lane = 0; lane < LANES; lane++) wr.raw_cw[bank][lane] = cw[lane];
  endtask

  task automatic present_read(int bank, int port, int row);
    rd.req_valid[bank][port] = 1'b1;
    rd.req_row[bank][port]   = ROW_W'(row);
  endtask

  task automatic csr_write(logic [11:0] addr, logic [XLEN-1:0] data);
    csr.valid = 1'b1;
    csr.wen   = 1'b1;
    csr.addr  = addr;
    csr.wdata = data;
    step();
  endtask

  task automatic set_scrub(bit enable, int interval);
    csr_write(CSR_SCRUB, XLEN'({16'(interval), 15'd0, enable}));
  endtask

  function automatic logic [DLEN-1:0] random_group();
    logic [DLEN-1:0] data;
    for (int chunk = 0; chunk < DLEN; chunk += 32) data[chunk+:32] = $urandom();
    return data;
  endfunction

  function automatic int random_row();
    // half the traffic goes to a few rows, v0 among them, to meet in the pipeline
    return ($urandom_range(1) == 0) ? $urandom_range(V0_ROWS + 1) : $urandom_range(BANK_ROWS - 1);
  endfunction

  task automatic random_cycle(int write_rate, int read_rate);
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < RD_PORTS; port++) begin
        if ($urandom_range(99) < read_rate) present_read(bank, port, random_row());
      end
      if ($urandom_range(99) < write_rate) begin
        int kind;
        kind = $urandom_range(19);
        if (kind == 0) begin
          cw_t cw[LANES];
          for (int lane = 0; lane < LANES; lane++) begin
            cw[lane] = ref_encode(random_word(), $urandom_range(9) == 0);
          end
          present_raw(bank, random_row(), cw);
        end else begin
          logic [DLEN_B-1:0] be;
          logic [ LANES-1:0] poison;
          case ($urandom_range(
              3
          ))
            0: be = '1;
            1: be = '0;
            default: for (int index = 0; index < DLEN_B; index++) be[index] = $urandom_range(1);
          endcase
          for (int lane = 0; lane < LANES; lane++) poison[lane] = ($urandom_range(29) == 0);
          present_write(bank, random_row(), random_group(), be, poison, $urandom_range(1),
                        $urandom_range(SLOTS - 1));
        end
      end
    end
    for (int port = 0; port < NUM_FU; port++) begin
      if ($urandom_range(99) < read_rate) begin
        mask.req_valid[port] = 1'b1;
        mask.req_elem[port]  = ELEM_W'($urandom_range(VLEN - 1));
      end
    end
  endtask

  task automatic do_reset(int cycles);
    rst = 1'b1;
    idle_inputs();
    clear_expectations();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      checks++;
      if (ready) fail("ready high in reset");
    end
    rst = 1'b0;
    model_clear();
  endtask

  // Wait for the clear walk and count its length
  task automatic wait_ready(string when);
    int cycles;
    cycles = 0;
    while (!ready) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > 4 * BANK_ROWS) begin
        fail($sformatf("%s: ready never rose", when));
        return;
      end
    end
    checks++;
    if (cycles != BANK_ROWS) fail($sformatf("%s: walk took %0d cycles", when, cycles));
  endtask

  task automatic drain(int cycles);
    repeat (cycles) step();
  endtask

  // DIRECTED CASES

  // A word read with a single error, then written first_record the repair lands
  task automatic cancel_race(int delay, bit busy);
    int bank;
    int row;
    int lane;
    int first_record;
    logic [DLEN-1:0] data;
    bank = $urandom_range(BANKS - 1);
    row  = $urandom_range(BANK_ROWS - 1);
    lane = $urandom_range(LANES - 1);
    data = random_group();
    flip(bank, 0, row, lane, $urandom_range(CW_W - 1));
    first_record = count_records();
    present_read(bank, 0, row);
    for (int cycle = 0; cycle <= delay; cycle++) begin
      if (cycle == delay) begin
        present_write(bank, row, data, '1, '0, 1'b0, 0);
      end else if (busy) begin
        present_write(bank, (row + 1) % BANK_ROWS, random_group(), '1, '0, 1'b0, 0);
      end
      step();
    end
    drain(12);
    for (int port = 0; port < RD_PORTS; port++) present_read(bank, port, row);
    step();
    drain(4);
    checks++;
    if (count_records() - first_record != 1) begin
      fail(
          $sformatf(
          "cancel race delay %0d busy %0d: %0d records", delay, busy, count_records() - first_record
          ));
    end
  endtask

  task automatic one_copy_flip();
    int bank;
    int row;
    int lane;
    int first_record;
    bank = 1;
    row  = 5;
    lane = LANES - 1;
    flip(bank, 1, row, lane, 3);
    first_record = count_records();
    present_read(bank, 0, row);
    step();
    drain(6);
    checks++;
    if (count_records() != first_record) fail("flip in copy 1 was seen on port 0");
    present_read(bank, 1, row);
    step();
    drain(6);
    checks++;
    if (count_records() != first_record + 1) begin
      fail("flip in copy 1 not logged once");
    end else begin
      err_rec_t rec;
      rec = records[first_record];
      if (rec.kind != ERR_ECC_CORR || rec.copy != 2'd1 || rec.lane != 2'(lane) ||
          rec.vreg != 5'(grp_of(
              bank, row
          ) / GROUPS_PER_REG) || rec.word != 4'(grp_of(
              bank, row
          ) % GROUPS_PER_REG) || rec.irq) begin
        fail($sformatf(
             "record of copy 1 flip: kind %0d copy %0d lane %0d", rec.kind, rec.copy, rec.lane));
      end
    end
  endtask

  task automatic double_error();
    int bank;
    int row;
    int lane;
    int first_record;
    int grp;
    bank = 0;
    row  = 9;
    lane = 0;
    grp  = grp_of(bank, row);
    flip(bank, 2, row, lane, 1);
    flip(bank, 2, row, lane, CW_W - 5);
    first_record = count_records();
    present_read(bank, 2, row);
    model_poison[grp][lane] = 1'b1;
    step();
    drain(6);
    for (int port = 0; port < RD_PORTS; port++) present_read(bank, port, row);
    step();
    drain(6);
    checks++;
    if (count_records() != first_record + 1) begin
      fail($sformatf("double error logged %0d times", count_records() - first_record));
    end else if (records[first_record].kind != ERR_ECC_UNCORR || !records[first_record].irq ||
                 records[first_record].copy != 2'd2) begin
      fail($sformatf(
           "double error record: kind %0d copy %0d",
           records[first_record].kind,
           records[first_record].copy
           ));
    end
  endtask

  // An undo restore of a saved word with a double error stores it poisoned,
  // so that no reader logs it again
  task automatic restore_double_error();
    int bank;
    int row;
    int grp;
    int first_record;
    cw_t cw[LANES];
    bank = 0;
    row  = 0;
    grp  = grp_of(bank, row);
    for (int lane = 0; lane < LANES; lane++) cw[lane] = ref_encode(random_word(), 1'b0);
    cw[1] ^= cw_t'(1) << 7;
    cw[1] ^= cw_t'(1) << (CW_W - 3);
    first_record = count_records();
    present_raw(bank, row, cw);
    step();
    drain(4);
    for (int port = 0; port < RD_PORTS; port++) present_read(bank, port, row);
    mask.req_valid[1] = 1'b1;
    mask.req_elem[1]  = ELEM_W'(v0_elem(grp, 1));
    step();
    drain(8);
    check_record_count("restore of a double error", first_record, 0);
    check_arrays("restore of a double error");
  endtask

  // MASK PORT ECC CASES

  function automatic int v0_elem(int grp, int lane);
    return (grp * LANES + lane) * LANE_W;
  endfunction

  task automatic check_mask_record(string what, int index, int grp, int lane, cw_t stored,
                                   bit double);
    err_rec_t                   rec;
    logic     [ECC_CHECK_W-1:0] syndrome;
    rec      = records[index];
    syndrome = ref_check(stored[PAYLOAD_W-1:0]) ^ stored[CW_W-1:PAYLOAD_W];
    checks++;
    if (rec.kind != (double ? ERR_ECC_UNCORR : ERR_ECC_CORR) || rec.irq != double ||
        rec.copy != 2'd3 || rec.addr != XLEN'(V0_COPY) || rec.vreg != 5'(grp / GROUPS_PER_REG) ||
        rec.word != 4'(grp % GROUPS_PER_REG) || rec.lane != 2'(lane) ||
        rec.syndrome != 8'(syndrome)) begin
      fail($sformatf(
           "%s record: kind %0d copy %0d addr %0d vreg %0d word %0d lane %0d syndrome %h",
           what,
           rec.kind,
           rec.copy,
           rec.addr,
           rec.vreg,
           rec.word,
           rec.lane,
           rec.syndrome
           ));
    end
  endtask

  task automatic check_record_count(string what, int first_record, int expected);
    checks++;
    if (count_records() - first_record != expected) begin
      fail($sformatf("%s: %0d records, expected %0d", what, count_records() - first_record, expected
           ));
    end
  endtask

  // The read window straddles into the flipped word from the word below, so
  // the high word of a mask port is checked as well
  task automatic mask_single_error();
    int  bank;
    int  row;
    int  lane;
    int  grp;
    int  first_record;
    cw_t stored;
    bank = 0;
    row  = 0;
    lane = LANES - 1;
    grp  = grp_of(bank, row);
    flip(bank, V0_COPY, row, lane, $urandom_range(CW_W - 1));
    peek_row(row);
    stored = peek_word[bank][V0_COPY][lane];
    first_record = count_records();
    mask.req_valid[2] = 1'b1;
    mask.req_elem[2] = ELEM_W'(v0_elem(grp, lane) - 1);
    step();
    drain(8);
    mask.req_valid[4] = 1'b1;
    mask.req_elem[4]  = ELEM_W'(v0_elem(grp, lane));
    step();
    drain(6);
    check_record_count("mask single error", first_record, 1);
    if (count_records() > first_record) begin
      check_mask_record("mask single error", first_record, grp, lane, stored, 1'b0);
    end
    check_arrays("mask single error");
  endtask

  // Back-to-back reads on several ports meet the pending write-back and must
  // not log the error again
  task automatic mask_double_error();
    int  bank;
    int  row;
    int  lane;
    int  grp;
    int  first_record;
    cw_t stored;
    bank = BANKS - 1;
    row  = V0_ROWS - 1;
    lane = 1;
    grp  = grp_of(bank, row);
    flip(bank, V0_COPY, row, lane, 2);
    flip(bank, V0_COPY, row, lane, CW_W - 2);
    peek_row(row);
    stored = peek_word[bank][V0_COPY][lane];
    first_record = count_records();
    model_poison[grp][lane] = 1'b1;
    for (int cycle = 0; cycle < 3; cycle++) begin
      for (int port = 0; port < 3; port++) begin
        mask.req_valid[port] = 1'b1;
        mask.req_elem[port]  = ELEM_W'(v0_elem(grp, lane) + port);
      end
      step();
    end
    drain(8);
    mask.req_valid[5] = 1'b1;
    mask.req_elem[5]  = ELEM_W'(v0_elem(grp, lane));
    for (int port = 0; port < RD_PORTS; port++) present_read(bank, port, row);
    step();
    drain(8);
    check_record_count("mask double error", first_record, 1);
    if (count_records() > first_record) begin
      check_mask_record("mask double error", first_record, grp, lane, stored, 1'b1);
    end
    check_arrays("mask double error");
  endtask

  // Two mask ports meet errors in two words of one bank in the same cycle, and
  // both are logged and repaired
  task automatic mask_two_words();
    int bank;
    int row;
    int grp;
    int first_record;
    cw_t stored[2];
    bank = 0;
    row  = 0;
    grp  = grp_of(bank, row);
    flip(bank, V0_COPY, row, 0, 5);
    flip(bank, V0_COPY, row, LANES - 1, CW_W - 1);
    peek_row(row);
    stored[0] = peek_word[bank][V0_COPY][0];
    stored[1] = peek_word[bank][V0_COPY][LANES-1];
    first_record = count_records();
    mask.req_valid[0] = 1'b1;
    mask.req_elem[0] = ELEM_W'(v0_elem(grp, 0));
    mask.req_valid[3] = 1'b1;
    mask.req_elem[3] = ELEM_W'(v0_elem(grp, LANES - 1));
    step();
    drain(10);
    check_record_count("mask errors in two words", first_record, 2);
    if (count_records() == first_record + 2) begin
      check_mask_record("mask error in the low word", first_record, grp, 0, stored[0], 1'b0);
      check_mask_record("mask error in the high word", first_record + 1, grp, LANES - 1, stored[1],
                        1'b0);
    end
    check_arrays("mask errors in two words");
  endtask

  // A mask read finds a single error in the v0 copy, then a write to the word
  // races its repair
  task automatic mask_cancel_race(int delay, bit busy);
    int  bank;
    int  row;
    int  lane;
    int  grp;
    int  first_record;
    cw_t stored;
    bank = $urandom_range(BANKS - 1);
    row  = $urandom_range(V0_ROWS - 1);
    lane = $urandom_range(LANES - 1);
    grp  = grp_of(bank, row);
    flip(bank, V0_COPY, row, lane, $urandom_range(CW_W - 1));
    peek_row(row);
    stored = peek_word[bank][V0_COPY][lane];
    first_record = count_records();
    mask.req_valid[0] = 1'b1;
    mask.req_elem[0] = ELEM_W'(v0_elem(grp, lane));
    for (int cycle = 0; cycle <= delay; cycle++) begin
      if (cycle == delay) begin
        present_write(bank, row, random_group(), '1, '0, 1'b0, 0);
      end else if (busy) begin
        present_write(bank, (row + 1) % BANK_ROWS, random_group(), '1, '0, 1'b0, 0);
      end
      step();
    end
    drain(12);
    mask.req_valid[1] = 1'b1;
    mask.req_elem[1]  = ELEM_W'(v0_elem(grp, lane));
    for (int port = 0; port < RD_PORTS; port++) present_read(bank, port, row);
    step();
    drain(4);
    check_record_count($sformatf("mask cancel race delay %0d busy %0d", delay, busy), first_record,
                       1);
    if (count_records() > first_record) begin
      check_mask_record("mask cancel race", first_record, grp, lane, stored, 1'b0);
    end
  endtask

  // One flip in every copy of both banks, found by the scrubber alone
  task automatic scrub_all_copies(int interval);
    int first_record;
    int bound;
    int flips;
    first_record = count_records();
    flips = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      int base;
      base = $urandom_range(BANK_ROWS - 1);
      for (int copy = 0; copy <= V0_COPY; copy++) begin
        int row;
        // distinct words, so that no repair hides another flip
        row = (copy == V0_COPY) ? $urandom_range(V0_ROWS - 1) :
            V0_ROWS + (base + copy * 5) % (BANK_ROWS - V0_ROWS);
        flip(bank, copy, row, $urandom_range(LANES - 1), $urandom_range(CW_W - 1));
        flips++;
      end
    end
    set_scrub(1'b1, interval);
    bound = SCRUB_POSITIONS * (interval + 1) + 100;
    drain(bound);
    check_arrays("scrub");
    checks++;
    if (count_records() - first_record != flips) begin
      fail($sformatf(
           "scrubber logged %0d records for %0d flips", count_records() - first_record, flips));
    end
    for (int index = first_record; index < count_records(); index++) begin
      if (records[index].kind != ERR_SCRUB_CORR)
        fail($sformatf("scrub record kind %0d", records[index].kind));
    end
  endtask

  // MAIN

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 4242;
    void'($urandom(seed));
    idle_inputs();
    clear_expectations();
    model_clear();
    do_reset(3);
    wait_ready("power-up");
    check_arrays("clear walk");

    // random traffic, scrubber at its reset setting
    repeat (4000) begin
      random_cycle(60, 50);
      step();
    end
    drain(4);
    check_arrays("random traffic");

    // single flips under traffic, with a slow error log
    set_scrub(1'b1, 4);
    err_ready_rate = 30;
    repeat (4000) begin
      if ($urandom_range(49) == 0) begin
        int bank;
        int copy;
        int row;
        int lane;
        bank = $urandom_range(BANKS - 1);
        copy = $urandom_range(V0_COPY);
        row  = (copy == V0_COPY) ? $urandom_range(V0_ROWS - 1) : $urandom_range(BANK_ROWS - 1);
        lane = $urandom_range(LANES - 1);
        peek_row(row);
        if (ref_decode(peek_word[bank][copy][lane], scratch_data, scratch_poison) == 0) begin
          flip(bank, copy, row, lane, $urandom_range(CW_W - 1));
        end
      end
      random_cycle(40, 50);
      step();
    end
    err_ready_rate = 100;
    drain(SCRUB_POSITIONS * 6);
    check_arrays("flips under traffic");
    foreach (records[index]) begin
      if (!(records[index].kind inside {ERR_ECC_CORR, ERR_SCRUB_CORR})) begin
        fail($sformatf("unexpected record kind %0d", records[index].kind));
      end
    end
    $display("flips under traffic: %0d records", records.size());

    // directed ECC cases with the scrubber off
    set_scrub(1'b0, 64);
    for (int delay = 0; delay < 6; delay++) begin
      cancel_race(delay, 1'b0);
      cancel_race(delay, 1'b1);
    end
    check_arrays("cancel race");
    one_copy_flip();
    double_error();
    check_arrays("double error");
    restore_double_error();
    mask_single_error();
    mask_double_error();
    mask_two_words();
    for (int delay = 0; delay < 6; delay++) begin
      mask_cancel_race(delay, 1'b0);
      mask_cancel_race(delay, 1'b1);
    end
    check_arrays("mask cancel race");
    scrub_all_copies(2);

    // slow error log sink
    err_ready_rate = 10;
    scrub_all_copies(0);
    err_ready_rate = 100;

    // reset in the middle of traffic, then an access right after the walk
    repeat (300) begin
      random_cycle(60, 50);
      step();
    end
    do_reset(2);
    wait_ready("reset under traffic");
    present_read(0, 0, 0);
    present_read(1, 2, BANK_ROWS - 1);
    mask.req_valid[0] = 1'b1;
    mask.req_elem[0]  = '0;
    present_write(1, 0, random_group(), '1, '0, 1'b1, 3);
    step();
    present_read(1, 1, 0);
    step();
    drain(4);
    check_arrays("after reset");
    repeat (1000) begin
      random_cycle(60, 50);
      step();
    end
    drain(4);
    check_arrays("end");

    $display("vrf: %0d checks, %0d reads, %0d mask reads, %0d captures, %0d records, %0d errors",
             checks, reads_checked, masks_checked, caps_checked, records.size(), errors);
    if (errors == 0 && reads_checked > 1000 && masks_checked > 1000 && caps_checked > 500) begin
      $display("PASS tb_vrf");
    end else begin
      $display("FAIL tb_vrf");
    end
    $finish;
  end

endmodule
