// Hsiao SECDED encoder for a data word and its poison bit.
//
// The codeword is {check, poison, data}. Payload bit i is covered by the check
// bits set in hsiao_column(i): every weight-3 column in ascending order, then
// weight-5 and so on, which keeps the column sums and the XOR trees small.
module pv_common_secded_enc #(
    parameter  int DATA_W    = 64,
    localparam int PAYLOAD_W = DATA_W + 1,
    localparam int LOG_W     = $clog2(PAYLOAD_W),
    localparam int CHECK_W   = ((2 ** LOG_W) - LOG_W - 1 >= PAYLOAD_W) ? LOG_W + 1 : LOG_W + 2,
    localparam int CW_W      = PAYLOAD_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    input  logic              poison_i,
    output logic [  CW_W-1:0] cw_o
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

  assign payload = {poison_i, data_i};

  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = 1'b0;
      for (int col = 0; col < PAYLOAD_W; col++) begin
        if (COLUMNS[col][row]) check[row] ^= payload[col];
      end
    end
  end

  assign cw_o = {check, payload};

endmodule
