// Two-entry skid buffer that registers both valid and ready.
module pv_common_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_i,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             main_valid;
  logic [WIDTH-1:0] main_data;
  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;

  assign in_ready_o  = !skid_valid;
  assign out_valid_o = main_valid;
  assign out_data_o  = main_data;

  // CONTROL
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready_i) begin
        main_valid <= skid_valid || in_valid_i;
        skid_valid <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (!main_valid || out_ready_i) begin
      main_data <= skid_valid ? skid_data : in_data_i;
    end
    if (main_valid && !out_ready_i && !skid_valid && in_valid_i) begin
      skid_data <= in_data_i;
    end
  end

endmodule
