// Hsiao SECDED decoder that corrects one bit and flags two.
//
// An uncorrectable syndrome (even weight, or odd weight that names no column)
// sets double_o and forces the poison output, so the word is never used as
// clean data.
module pv_common_secded_dec #(
    parameter  int DATA_W    = 64,
    localparam int PAYLOAD_W = DATA_W + 1,
    localparam int LOG_W     = $clog2(PAYLOAD_W),
    localparam int CHECK_W   = ((2 ** LOG_W) - LOG_W - 1 >= PAYLOAD_W) ? LOG_W + 1 : LOG_W + 2,
    localparam int CW_W      = PAYLOAD_W + CHECK_W
) (
    input  logic [   CW_W-1:0] cw_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               poison_o,
    output logic [   CW_W-1:0] cw_o,       // codeword with a single error repaired
    output logic               single_o,
    output logic               double_o,
    output logic [CHECK_W-1:0] syndrome_o
);

  localparam logic [PAYLOAD_W-1:0][CHECK_W-1:0] COLUMNS = hsiao_columns();

  function automatic logic [PAYLOAD_W-1:0][CHECK_W-1:0] hsiao_columns();
    logic [PAYLOAD_W-1:0][CHECK_W-1:0] columns;
    int count;
    columns = '0;
    count   = 0;
    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int value = 0; value < 2 ** CHECK_W; value++) begin
        if ($countones(value) == weight && count < PAYLOAD_W) begin
          columns[count] = CHECK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  logic [PAYLOAD_W-1:0] payload;
  logic [  CHECK_W-1:0] check;
  logic [  CHECK_W-1:0] syndrome;
  logic [     CW_W-1:0] flip;
  logic                 known;

  assign payload = cw_i[PAYLOAD_W-1:0];
  assign check   = cw_i[CW_W-1:PAYLOAD_W];

  // SYNDROME
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      syndrome[row] = check[row];
      for (int col = 0; col < PAYLOAD_W; col++) begin
        if (COLUMNS[col][row]) syndrome[row] ^= payload[col];
      end
    end
  end

  // ERROR POSITION
  always_comb begin
    for (int col = 0; col < PAYLOAD_W; col++) begin
      flip[col] = (syndrome == COLUMNS[col]);
    end
    for (int row = 0; row < CHECK_W; row++) begin
      flip[PAYLOAD_W+row] = (syndrome == CHECK_W'(1 << row));
    end
  end

  assign known      = |flip;

  // CORRECTION
  assign cw_o       = cw_i ^ flip;
  assign data_o     = cw_o[DATA_W-1:0];
  assign poison_o   = cw_o[DATA_W] || double_o;
  assign single_o   = known;
  assign double_o   = (syndrome != '0) && !known;
  assign syndrome_o = syndrome;

endmodule
