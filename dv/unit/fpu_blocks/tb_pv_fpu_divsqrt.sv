// Divide and square-root testbench driven by SoftFloat vectors, with backpressure and kills.
module tb_pv_fpu_divsqrt;

  localparam int MAX_REPORTS = 20;
  localparam int TIMEOUT = 200;

  logic        clk;
  logic        rst;
  logic        kill;
  logic        in_valid;
  logic        in_ready;
  logic        sqrt;
  logic        fp64;
  logic [ 2:0] rm;
  logic [63:0] a;
  logic [63:0] b;
  logic        out_valid;
  logic        out_ready;
  logic [63:0] result;
  logic [ 4:0] flags;

  pv_fpu_divsqrt dut (
      .clk_i      (clk),
      .rst_i      (rst),
      .kill_i     (kill),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .sqrt_i     (sqrt),
      .fp64_i     (fp64),
      .rm_i       (rm),
      .a_i        (a),
      .b_i        (b),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .result_o   (result),
      .flags_o    (flags)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors, checked, kills;
  longint cycle;
  int latency[2][2];  // [sqrt][fp64]

  always @(posedge clk) cycle <= rst ? 0 : cycle + 1;

  // WATCHDOG
  longint last_progress;

  always @(posedge clk) begin
    if (rst || (in_valid && in_ready) || (out_valid && out_ready) || kill) last_progress <= cycle;
    else if (cycle - last_progress > 10 * TIMEOUT) begin
      $display("ERROR no handshake for %0d cycles", cycle - last_progress);
      $display("FAIL pv_fpu_divsqrt");
      $finish;
    end
  end

  // The testbench drives and samples at the falling edge, so every handshake seen here takes
  // place at the next rising edge.

  // Offer one element and wait for its result with random backpressure
  task automatic run_one(input logic [1:0] sqrt_fp64, input logic [2:0] mode,
                         input logic [63:0] a_value, input logic [63:0] b_value,
                         input logic [63:0] expect_result, input logic [4:0] expect_flags,
                         input string name);
    int waited;
    logic [63:0] width_mask;

    width_mask = sqrt_fp64[0] ? '1 : 64'h0000_0000_ffff_ffff;
    in_valid = 1'b1;
    sqrt = sqrt_fp64[1];
    fp64 = sqrt_fp64[0];
    rm = mode;
    a = a_value;
    b = b_value;
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    a = {$urandom, $urandom};
    b = {$urandom, $urandom};
    rm = 3'($urandom_range(4));
    sqrt = 1'($urandom);
    fp64 = 1'($urandom);

    waited = 0;
    while (1) begin
      out_ready = ($urandom_range(3) != 0);
      if (out_valid && out_ready) break;
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        $display("ERROR %s a %h b %h: no result after %0d cycles", name, a_value, b_value, waited);
        errors++;
        out_ready = 1'b0;
        return;
      end
    end
    checked++;
    if (((result ^ expect_result) & width_mask) != '0 || flags !== expect_flags) begin
      errors++;
      if (errors <= MAX_REPORTS)
        $display(
            "ERROR %s rm %0d a %h b %h: result %h flags %b, expected %h flags %b",
            name,
            mode,
            a_value,
            b_value,
            result,
            flags,
            expect_result,
            expect_flags
        );
    end
    @(negedge clk);
    out_ready = 1'b0;
  endtask

  // Measure the accept-to-result time with the result taken at once
  task automatic time_one(input logic [1:0] sqrt_fp64, input logic [63:0] a_value,
                          input logic [63:0] b_value);
    longint start;
    in_valid = 1'b1;
    sqrt = sqrt_fp64[1];
    fp64 = sqrt_fp64[0];
    rm = '0;
    a = a_value;
    b = b_value;
    while (!in_ready) @(negedge clk);
    start = cycle;
    @(negedge clk);
    in_valid = 1'b0;
    while (!out_valid && cycle - start < TIMEOUT) @(negedge clk);
    latency[sqrt_fp64[1]][sqrt_fp64[0]] = int'(cycle - start);
    out_ready = 1'b1;
    @(negedge clk);
    out_ready = 1'b0;
  endtask

  // Start an element and kill it part way
  task automatic kill_one();
    in_valid = 1'b1;
    sqrt = 1'($urandom);
    fp64 = 1'($urandom);
    rm = 3'($urandom_range(4));
    a = {$urandom, $urandom};
    b = {$urandom, $urandom};
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    repeat ($urandom_range(40)) @(negedge clk);
    kill = 1'b1;
    out_ready = 1'b1;
    #1;
    if (out_valid || in_ready) begin
      $display("ERROR out_valid_o or in_ready_o asserted with kill_i");
      errors++;
    end
    @(negedge clk);
    out_ready = 1'b0;
    kill = 1'b0;
    #1;
    if (out_valid) begin
      $display("ERROR out_valid_o the cycle after kill_i");
      errors++;
    end
    if (!in_ready) begin
      $display("ERROR in_ready_o low the cycle after kill_i");
      errors++;
    end
    kills++;
  endtask

  initial begin
    string path, name;
    int file, fields, vectors;
    int unsigned sqrt_value, fp64_value, rm_value, flags_value;
    logic [63:0] a_value, b_value, expect_value;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst = 1'b1;
    kill = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    sqrt = 1'b0;
    fp64 = 1'b0;
    rm = '0;
    a = '0;
    b = '0;
    latency = '{default: 0};
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Latency of ordinary operands: 1.5 / 1.25 and sqrt(2)
    for (int s = 0; s < 2; s++) begin
      for (int f = 0; f < 2; f++) begin
        if (pv_pkg::HAS_FP64 || f == 0)
          time_one({1'(s), 1'(f)}, f ? 64'h3ff8_0000_0000_0000 : 64'h3fc0_0000,
                   f ? 64'h3ff4_0000_0000_0000 : 64'h3fa0_0000);
      end
    end

    vectors = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %s\n",
          sqrt_value,
          fp64_value,
          rm_value,
          a_value,
          b_value,
          expect_value,
          flags_value,
          name
      );
      if (fields <= 0) break;
      if (fields != 8) $fatal(1, "unparsed vector line %0d", vectors + 1);
      vectors++;
      if ($urandom_range(199) == 0) kill_one();
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(negedge clk);
      run_one({1'(sqrt_value), 1'(fp64_value)}, 3'(rm_value), a_value, b_value, expect_value,
              5'(flags_value), name);
    end
    $fclose(file);

    if (vectors == 0) begin
      $display("ERROR no vectors read from %s", path);
      errors++;
    end
    for (int s = 0; s < 2; s++) begin
      for (int f = 0; f < 2; f++) begin
        if (pv_pkg::HAS_FP64 || f == 0)
          $display(
              "cycles per element %0s %0s: %0d from accept to result",
              s ? "sqrt" : "div",
              f ? "FP64" : "FP32",
              latency[s][f]
          );
      end
    end
    $display("total %0d vectors, %0d checked, %0d kills, %0d errors", vectors, checked, kills,
             errors);
    if (errors == 0) $display("PASS pv_fpu_divsqrt");
    else $display("FAIL pv_fpu_divsqrt");
    $finish;
  end

endmodule
