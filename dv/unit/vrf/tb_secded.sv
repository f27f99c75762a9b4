module tb_secded;

  localparam int WORDS_ALL_PAIRS = 4;
  localparam int WORDS_RANDOM = 2000;
  localparam int PAIRS_PER_WORD = 16;

  int errors[2];
  int checks[2];
  bit done  [2];

  for (genvar variant = 0; variant < 2; variant++) begin : g_width
    localparam int DATA_W = (variant == 0) ? 64 : 32;
    localparam int CHECK_W = (variant == 0) ? 8 : 7;
    localparam int CW_W = DATA_W + 1 + CHECK_W;

    logic [ DATA_W-1:0] enc_data;
    logic               enc_poison;
    logic [   CW_W-1:0] enc_cw;
    logic [   CW_W-1:0] dec_in;
    logic [ DATA_W-1:0] dec_data;
    logic               dec_poison;
    logic [   CW_W-1:0] dec_cw;
    logic               dec_single;
    logic               dec_double;
    logic [CHECK_W-1:0] dec_syndrome;

    pv_common_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i  (enc_data),
        .poison_i(enc_poison),
        .cw_o    (enc_cw)
    );

    pv_common_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .cw_i      (dec_in),
        .data_o    (dec_data),
        .poison_o  (dec_poison),
        .cw_o      (dec_cw),
        .single_o  (dec_single),
        .double_o  (dec_double),
        .syndrome_o(dec_syndrome)
    );

    // Reference check bits: payload bit i is covered by the i-th odd-weight
    // column of weight 3 or more, in ascending weight and value order
    function automatic logic [CHECK_W-1:0] ref_check(logic [DATA_W:0] payload);
      logic [CHECK_W-1:0] check = '0;
      int col = 0;
      for (int weight = 3; weight <= CHECK_W; weight += 2) begin
        for (int value = 0; value < (1 << CHECK_W); value++) begin
          if ($countones(value) == weight && col <= DATA_W) begin
            if (payload[col]) check ^= CHECK_W'(value);
            col++;
          end
        end
      end
      return check;
    endfunction

    function automatic logic [DATA_W-1:0] random_data();
      logic [DATA_W-1:0] data;
      for (int chunk = 0; chunk < DATA_W; chunk += 32) data[chunk+:32] = $urandom();
      return data;
    endfunction

    task automatic fail(string what);
      errors[variant]++;
      if (errors[variant] <= 10) $display("FAIL width %0d: %s", DATA_W, what);
    endtask

    task automatic encode(logic [DATA_W-1:0] data, logic poison, output logic [CW_W-1:0] cw);
      enc_data   = data;
      enc_poison = poison;
      #1;
      cw = enc_cw;
      checks[variant]++;
      if (cw[DATA_W-1:0] !== data || cw[DATA_W] !== poison || cw[CW_W-1:DATA_W+1] !== ref_check(
              {poison, data}
          )) begin
        fail($sformatf("encode %h poison %0d gave %h", data, poison, cw));
      end
    endtask

    task automatic check_clean(logic [CW_W-1:0] cw, logic [DATA_W-1:0] data, logic poison);
      dec_in = cw;
      #1;
      checks[variant]++;
      if (dec_data !== data || dec_poison !== poison || dec_single || dec_double ||
          dec_syndrome !== '0) begin
        fail($sformatf("clean word %h decoded wrongly", cw));
      end
    endtask

    task automatic check_single(logic [CW_W-1:0] cw, logic [DATA_W-1:0] data, logic poison,
                                int position);
      dec_in = cw ^ (CW_W'(1) << position);
      #1;
      checks[variant]++;
      if (dec_data !== data || dec_poison !== poison || !dec_single || dec_double ||
          dec_cw !== cw || dec_syndrome === '0) begin
        fail($sformatf("single error at %0d of %h not corrected", position, cw));
      end
    endtask

    task automatic check_double(logic [CW_W-1:0] cw, int first, int second);
      dec_in = cw ^ (CW_W'(1) << first) ^ (CW_W'(1) << second);
      #1;
      checks[variant]++;
      if (!dec_double || dec_single || !dec_poison) begin
        fail($sformatf("double error at %0d,%0d of %h not flagged", first, second, cw));
      end
    endtask

    initial begin
      logic [CW_W-1:0] cw;
      logic [DATA_W-1:0] data;
      logic poison;
      errors[variant] = 0;
      checks[variant] = 0;
      void'($urandom(32'd20260 + variant));
      #1;

      // every single and double error of a few words
      for (int word = 0; word < WORDS_ALL_PAIRS; word++) begin
        data   = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
        poison = word[0];
        encode(data, poison, cw);
        check_clean(cw, data, poison);
        for (int first = 0; first < CW_W; first++) begin
          check_single(cw, data, poison, first);
          for (int second = first + 1; second < CW_W; second++) check_double(cw, first, second);
        end
      end

      // every single and random double errors of many words
      for (int word = 0; word < WORDS_RANDOM; word++) begin
        data   = random_data();
        poison = $urandom_range(1);
        encode(data, poison, cw);
        check_clean(cw, data, poison);
        for (int position = 0; position < CW_W; position++) begin
          check_single(cw, data, poison, position);
        end
        for (int pair = 0; pair < PAIRS_PER_WORD; pair++) begin
          int first;
          int second;
          first  = $urandom_range(CW_W - 1);
          second = $urandom_range(CW_W - 2);
          if (second >= first) second++;
          check_double(cw, first, second);
        end
      end
      done[variant] = 1'b1;
    end
  end

  initial begin
    wait (done[0] && done[1]);
    for (int variant = 0; variant < 2; variant++) begin
      $display("codec width %0d: %0d checks, %0d errors", variant == 0 ? 64 : 32, checks[variant],
               errors[variant]);
    end
    if (errors[0] == 0 && errors[1] == 0 && checks[0] > 0 && checks[1] > 0)
      $display("PASS tb_secded");
    else $display("FAIL tb_secded");
    $finish;
  end

endmodule
