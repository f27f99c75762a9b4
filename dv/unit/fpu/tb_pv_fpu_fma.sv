// Vector testbench of the FMA lane against SoftFloat results read from a file.
module tb_pv_fpu_fma;
  import pv_fpu_pkg::*;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  logic        valid;
  logic        fp64;
  logic [ 2:0] rm;
  logic        neg_prod;
  logic        neg_add;
  logic        no_add;
  logic [ 1:0] en;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  logic        valid_out;
  logic [63:0] result;
  logic [ 4:0] flags;

  pv_fpu_fma u_dut (
      .clk_i     (clk),
      .rst_i     (rst),
      .valid_i   (valid),
      .fp64_i    (fp64),
      .rm_i      (rm),
      .neg_prod_i(neg_prod),
      .neg_add_i (neg_add),
      .a_i       (a),
      .b_i       (b),
      .c_i       (c),
      .no_add_i  (no_add),
      .en_i      (en),
      .valid_o   (valid_out),
      .result_o  (result),
      .flags_o   (flags)
  );

  typedef struct {
    int          line;
    logic        fp64;
    logic [1:0]  en;
    logic [63:0] result;
    logic [4:0]  flags;
    string       text;
  } expect_t;

  expect_t pending[$];
  int errors = 0;
  int checked = 0;

  // CHECK
  always @(posedge clk) begin
    if (!rst && valid_out) begin
      expect_t e;
      logic [63:0] care;
      e = pending.pop_front();
      care = e.fp64 ? '1 : {{32{e.en[1]}}, {32{e.en[0]}}};
      checked++;
      if (((result ^ e.result) & care) != '0 || flags != e.flags) begin
        errors++;
        if (errors <= 20)
          $display("ERROR line %0d: %s got %016h flags %02h", e.line, e.text, result & care, flags);
      end
    end
  end

  // DRIVE
  initial begin
    string path;
    int fd;
    int line = 0;
    int gap;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    valid = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    while (!$feof(
        fd
    )) begin
      int f64, mode, np, na, nadd, enable;
      logic [63:0] va, vb, vc, vr;
      int vf;
      expect_t e;
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h\n",
              f64,
              mode,
              np,
              na,
              nadd,
              enable,
              va,
              vb,
              vc,
              vr,
              vf
          ) != 11)
        break;
      line++;
      @(negedge clk);
      valid = 1'b1;
      fp64 = f64[0];
      rm = mode[2:0];
      neg_prod = np[0];
      neg_add = na[0];
      no_add = nadd[0];
      en = enable[1:0];
      a = va;
      b = vb;
      c = vc;
      e.line = line;
      e.fp64 = fp64;
      e.en = en;
      e.result = vr;
      e.flags = vf[4:0];
      e.text = $sformatf(
          "fp64 %0d rm %0d np %0d na %0d noadd %0d a %016h b %016h c %016h expected %016h flags %02h",
          f64,
          mode,
          np,
          na,
          nadd,
          va,
          vb,
          vc,
          vr,
          vf
      );
      pending.push_back(e);
      // Gaps check that outputs follow inputs by exactly the latency
      gap = $urandom_range(7);
      if (gap == 0) begin
        @(negedge clk);
        valid = 1'b0;
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (FMA_LATENCY + 2) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $display("ERROR %0d results missing", pending.size());
    end
    if (line == 0) begin
      errors++;
      $display("ERROR no vectors read from %s", path);
    end
    $display("total: %0d lane words checked", checked);
    if (errors == 0) $display("PASS pv_fpu_fma vectors");
    else $display("FAIL pv_fpu_fma vectors: %0d errors", errors);
    $finish;
  end

endmodule
