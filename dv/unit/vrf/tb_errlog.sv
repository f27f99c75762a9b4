module tb_errlog;
  import pv_pkg::*;

  localparam int CYCLES = 20000;
  localparam int DEPTH = 8;
  localparam int RESERVED = 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic irq;

  pv_err_if src[3] ();
  pv_csr_if csr ();

  pv_errlog u_dut (
      .clk_i    (clk),
      .rst_i    (rst),
      .src_vrf  (src[0]),
      .src_lsu  (src[1]),
      .src_mem  (src[2]),
      .csr      (csr),
      .err_irq_o(irq)
  );

  always #5 clk = ~clk;

  int                    errors = 0;
  int                    checks = 0;
  int                    accepted = 0;
  int                    dropped = 0;
  int                    popped = 0;
  int                    merged = 0;

  err_rec_t              model        [$];
  longint unsigned       model_ovf;

  logic            [2:0] src_valid;
  err_rec_t              src_rec      [3];
  logic            [2:0] src_ready;
  int                    offer_rate;

  assign src[0].valid = src_valid[0];
  assign src[1].valid = src_valid[1];
  assign src[2].valid = src_valid[2];
  assign src[0].rec   = src_rec[0];
  assign src[1].rec   = src_rec[1];
  assign src[2].rec   = src_rec[2];
  assign src_ready    = {src[2].ready, src[1].ready, src[0].ready};

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("FAIL %0t: %s", $time, what);
  endtask

  function automatic err_rec_t random_rec(int source);
    err_rec_t rec;
    rec          = '0;
    rec.kind     = err_kind_e'($urandom_range(5));
    rec.vreg     = 5'($urandom());
    rec.word     = 4'($urandom());
    rec.lane     = 2'(source);
    rec.copy     = 2'($urandom());
    rec.syndrome = 8'($urandom());
    // few tags for dropped elements, so that drops of one tag meet in the log
    rec.tag      = (rec.kind == ERR_POISON_ST) ? 5'($urandom_range(3)) : 5'($urandom());
    rec.addr     = {$urandom(), $urandom()};
    rec.irq      = $urandom_range(1);
    return rec;
  endfunction

  function automatic logic [XLEN-1:0] expected_info();
    logic [XLEN-1:0] info;
    info = '0;
    if (model.size() != 0) begin
      info[2:0]   = model[0].kind;
      info[62]    = model[0].irq;
      info[7:3]   = model[0].vreg;
      info[11:8]  = model[0].word;
      info[13:12] = model[0].lane;
      info[15:14] = model[0].copy;
      info[23:16] = model[0].syndrome;
      info[28:24] = model[0].tag;
      info[63]    = 1'b1;
    end
    return info;
  endfunction

  // A drop of a tag whose drop record is still in the log is merged into it
  function automatic bit model_merges(err_rec_t rec);
    if (rec.kind != ERR_POISON_ST) return 1'b0;
    foreach (model[index])
    if (model[index].kind == ERR_POISON_ST && model[index].tag == rec.tag) return 1'b1;
    return 1'b0;
  endfunction

  // Only uncorrectable register-file records may take the last places
  function automatic int model_limit(err_rec_t rec);
    return (rec.kind == ERR_ECC_UNCORR || rec.kind == ERR_SCRUB_UNC) ? DEPTH : DEPTH - RESERVED;
  endfunction

  function automatic bit model_irq();
    foreach (model[index]) if (model[index].irq) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reset_model();
    model.delete();
    model_ovf = 0;
  endtask

  initial begin
    int choice;
    int winner;
    bit pop;
    logic [2:0] taken;
    void'($urandom(32'd7001));
    src_valid = '0;
    csr.valid = 1'b0;
    csr.wen   = 1'b0;
    csr.addr  = '0;
    csr.wdata = '0;
    reset_model();
    repeat (3) @(posedge clk);
    #1 rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // traffic phases: bursts that overflow, then quiet drains
      offer_rate = ((cycle / 1000) % 2 == 0) ? 60 : 5;

      // reset in the middle of traffic
      if (cycle == CYCLES / 2) begin
        rst = 1'b1;
      end else if (cycle == CYCLES / 2 + 3) begin
        rst = 1'b0;
      end

      for (int source = 0; source < 3; source++) begin
        if (!src_valid[source] && $urandom_range(99) < offer_rate) begin
          src_valid[source] = 1'b1;
          src_rec[source]   = random_rec(source);
        end
      end

      choice    = $urandom_range(99);
      csr.valid = choice < 70;
      csr.wen   = 1'b0;
      csr.wdata = {$urandom(), $urandom()};
      case (choice % 7)
        0, 1: csr.addr = CSR_ERRINFO;
        2: csr.addr = CSR_ERRADDR;
        3: csr.addr = CSR_ERROVF;
        4: begin
          csr.addr = CSR_ERRPOP;
          csr.wen  = (offer_rate < 10) || ($urandom_range(3) == 0);
        end
        5: begin
          csr.addr = CSR_ERROVF;
          csr.wen  = $urandom_range(19) == 0;
        end
        default: csr.addr = 12'h8C7;
      endcase

      #4;

      // outputs against the model
      checks++;
      pop = !rst && csr.valid && csr.wen && csr.addr == CSR_ERRPOP && model.size() != 0;
      winner = -1;
      for (int source = 2; source >= 0; source--) if (src_valid[source]) winner = source;
      for (int source = 0; source < 3; source++) begin
        bit expect_ready;
        expect_ready = (source == winner) && !rst && !(model.size() == DEPTH && pop);
        if (src_valid[source] && src_ready[source] !== expect_ready) begin
          fail($sformatf(
               "source %0d ready %0d, expected %0d", source, src_ready[source], expect_ready));
        end
      end
      if (!rst) begin
        if (irq !== model_irq()) fail($sformatf("irq %0d, expected %0d", irq, model_irq()));
        if (csr.valid) begin
          bit expect_hit;
          logic [XLEN-1:0] expect_data;
          expect_hit  = csr.addr inside {CSR_ERRINFO, CSR_ERRADDR, CSR_ERRPOP, CSR_ERROVF};
          expect_data = '0;
          if (csr.addr == CSR_ERRINFO) expect_data = expected_info();
          if (csr.addr == CSR_ERRADDR && model.size() != 0) expect_data = model[0].addr;
          if (csr.addr == CSR_ERROVF) expect_data = model_ovf;
          if (csr.hit !== expect_hit) fail($sformatf("csr %h hit %0d", csr.addr, csr.hit));
          if (expect_hit && csr.rdata !== expect_data) begin
            fail($sformatf("csr %h read %h, expected %h", csr.addr, csr.rdata, expect_data));
          end
        end
      end

      // model update at the edge
      taken = src_valid & src_ready;
      @(posedge clk);
      #1;
      if (rst) begin
        reset_model();
        src_valid = '0;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          popped++;
        end
        if (csr.valid && csr.wen && csr.addr == CSR_ERROVF) model_ovf = 0;
        for (int source = 0; source < 3; source++) begin
          if (taken[source]) begin
            if (model_merges(src_rec[source])) begin
              merged++;
            end else if (model.size() < model_limit(src_rec[source])) begin
              model.push_back(src_rec[source]);
              accepted++;
            end else begin
              model_ovf++;
              dropped++;
            end
            src_valid[source] = 1'b0;
          end
        end
      end
    end

    $display("errlog: %0d cycles, %0d accepted, %0d merged, %0d dropped, %0d popped, %0d errors",
             checks, accepted, merged, dropped, popped, errors);
    if (errors == 0 && accepted > 100 && merged > 10 && dropped > 10 && popped > 100)
      $display("PASS tb_errlog");
    else $display("FAIL tb_errlog");
    $finish;
  end

endmodule
