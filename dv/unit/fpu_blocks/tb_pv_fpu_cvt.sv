// Conversion block testbench driven by SoftFloat vectors, one vector per cycle.
module tb_pv_fpu_cvt;

  localparam int LATENCY = 3;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    logic [63:0] expect_result;
    logic [63:0] mask;
    logic [4:0]  expect_flags;
    logic [63:0] a;
    logic [4:0]  op;
    logic [2:0]  rm;
    longint      cycle;
    string       name;
  } check_t;

  logic        clk;
  logic        rst;
  logic        valid_in;
  logic [ 4:0] op;
  logic [ 1:0] sew;
  logic [ 2:0] rm;
  logic [63:0] a;
  logic [ 7:0] en;
  logic        valid_out;
  logic [63:0] result;
  logic [ 4:0] flags;

  pv_fpu_cvt dut (
      .clk_i   (clk),
      .rst_i   (rst),
      .valid_i (valid_in),
      .op_i    (op),
      .sew_i   (sew),
      .rm_i    (rm),
      .a_i     (a),
      .en_i    (en),
      .valid_o (valid_out),
      .result_o(result),
      .flags_o (flags)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // CHECKER
  check_t pending[$];
  int checked, errors;
  longint cycle;

  always @(posedge clk) cycle <= rst ? 0 : cycle + 1;

  always @(posedge clk) begin
    if (!rst) begin
      if (valid_out) begin
        check_t item;
        if (pending.size() == 0) begin
          $display("ERROR unexpected valid_o");
          errors++;
        end else begin
          item = pending.pop_front();
          checked++;
          if (cycle - item.cycle != LATENCY) begin
            errors++;
            if (errors <= MAX_REPORTS)
              $display("ERROR %s result after %0d cycles", item.name, cycle - item.cycle);
          end
          if (((result ^ item.expect_result) & item.mask) != '0 ||
              flags !== item.expect_flags) begin
            errors++;
            if (errors <= MAX_REPORTS)
              $display(
                  "ERROR %s op %b rm %0d a %h: result %h flags %b, expected %h flags %b mask %h",
                  item.name,
                  item.op,
                  item.rm,
                  item.a,
                  result,
                  flags,
                  item.expect_result,
                  item.expect_flags,
                  item.mask
              );
          end
        end
      end else if (flags != '0) begin
        errors++;
        if (errors <= MAX_REPORTS) $display("ERROR flags %b without valid_o", flags);
      end
    end
  end

  // STIMULUS
  initial begin
    string path, name;
    int file, fields, vectors, gap;
    int unsigned code, sew_value, rm_value, en_value, flags_value;
    logic [63:0] a_value, expect_value, mask_value;
    check_t item;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst = 1'b1;
    valid_in = 1'b0;
    op = '0;
    sew = '0;
    rm = '0;
    a = '0;
    en = '0;
    repeat (3) @(posedge clk);
    #1 rst = 1'b0;

    vectors = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %s\n",
          code,
          sew_value,
          rm_value,
          a_value,
          en_value,
          expect_value,
          mask_value,
          flags_value,
          name
      );
      if (fields <= 0) break;
      if (fields != 9) $fatal(1, "unparsed vector line %0d", vectors + 1);
      @(posedge clk);
      #1;
      valid_in = 1'b1;
      op = 5'(code);
      sew = 2'(sew_value);
      rm = 3'(rm_value);
      a = a_value;
      en = 8'(en_value);
      item.expect_result = expect_value;
      item.mask = mask_value;
      item.expect_flags = 5'(flags_value);
      item.a = a_value;
      item.op = 5'(code);
      item.rm = 3'(rm_value);
      item.name = name;
      item.cycle = cycle;
      pending.push_back(item);
      vectors++;

      // Idle cycles between vectors now and then
      gap = $urandom_range(15);
      if (gap == 0) begin
        @(posedge clk);
        #1 valid_in = 1'b0;
        op = 5'($urandom);
        a  = {$urandom, $urandom};
        en = 8'($urandom);
      end
    end
    $fclose(file);

    @(posedge clk);
    #1 valid_in = 1'b0;
    repeat (LATENCY + 2) @(posedge clk);

    if (vectors == 0) begin
      $display("ERROR no vectors read from %s", path);
      errors++;
    end
    if (pending.size() != 0) begin
      $display("ERROR %0d results never appeared", pending.size());
      errors++;
    end
    $display("total %0d vectors, %0d checked, %0d errors", vectors, checked, errors);
    if (errors == 0) $display("PASS pv_fpu_cvt");
    else $display("FAIL pv_fpu_cvt");
    $finish;
  end

endmodule
