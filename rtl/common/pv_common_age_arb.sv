// Grants up to NGRANT requesters per cycle, oldest window slot first.
//
// Each requester carries the window slot of its instruction. Age is the
// slot's distance from the window head, so the oldest instruction always wins
// and a stalled requester takes nothing from the others. Ties between
// requesters of one slot go to the lower index.
module pv_common_age_arb
  import pv_pkg::*;
#(
    parameter int NREQ   = 4,
    parameter int NGRANT = 1
) (
    input  logic [  NREQ-1:0]             req_i,
    input  logic [  NREQ-1:0][SLOT_W-1:0] slot_i,
    input  logic [SLOT_W-1:0]             head_i,
    output logic [  NREQ-1:0]             grant_o
);

  logic [NREQ-1:0][SLOT_W-1:0] age;
  logic [NREQ-1:0][  NREQ-1:0] beats;  // beats[i][j]: i is served before j

  // AGE MATRIX
  always_comb begin
    for (int i = 0; i < NREQ; i++) begin
      age[i] = slot_age(slot_i[i], head_i);
    end
    for (int i = 0; i < NREQ; i++) begin
      for (int j = 0; j < NREQ; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b0;
        end else if (age[i] != age[j]) begin
          beats[i][j] = req_i[i] && (age[i] < age[j]);
        end else begin
          beats[i][j] = req_i[i] && (i < j);
        end
      end
    end
  end

  // GRANT THE NGRANT OLDEST
  always_comb begin
    for (int j = 0; j < NREQ; j++) begin
      int unsigned ahead;
      ahead = 0;
      for (int i = 0; i < NREQ; i++) begin
        ahead += 32'(beats[i][j]);
      end
      grant_o[j] = req_i[j] && (ahead < NGRANT);
    end
  end

endmodule
