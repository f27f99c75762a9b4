// Unit testbench of the load data buffer with load write-back taking beats in squash cycles.
module tb_pv_axi_ldbuf;
  import pv_pkg::*;

  localparam int PTR_W = $clog2(LDBUF_BEATS) + 1;

  logic clk = 1'b0;
  logic rst;

  always #5 clk = !clk;

  // DUT
  logic              res_valid;
  logic [       2:0] res_beats;
  logic [ MID_W-1:0] res_mid;
  logic [ PTR_W-1:0] space;
  logic              squash_valid;
  logic [  MIDS-1:0] mid_dead;
  logic [ MID_W-1:0] head_ptr;
  logic              wr_valid;
  logic [MEM_DW-1:0] wr_data;
  logic              wr_last;
  logic [ MID_W-1:0] wr_mid;
  logic              rdat_valid;
  logic [MEM_DW-1:0] rdat_data;
  logic              rdat_err;
  logic              rdat_last;
  logic [ MID_W-1:0] rdat_mid;
  logic              rdat_ready;
  logic              empty;

  pv_axi_ldbuf u_dut (
      .clk_i         (clk),
      .rst_i         (rst),
      .res_valid_i   (res_valid),
      .res_beats_i   (res_beats),
      .res_mid_i     (res_mid),
      .space_o       (space),
      .squash_valid_i(squash_valid),
      .mid_dead_i    (mid_dead),
      .head_ptr_i    (head_ptr),
      .wr_valid_i    (wr_valid),
      .wr_data_i     (wr_data),
      .wr_err_i      (1'b0),
      .wr_last_i     (wr_last),
      .wr_mid_i      (wr_mid),
      .rdat_valid_o  (rdat_valid),
      .rdat_data_o   (rdat_data),
      .rdat_err_o    (rdat_err),
      .rdat_last_o   (rdat_last),
      .rdat_mid_o    (rdat_mid),
      .rdat_ready_i  (rdat_ready),
      .empty_o       (empty)
  );

  // REFERENCE
  // Ids run from head_ptr up to tail in program order. Each id counts the
  // beats it has reserved and not yet taken, and the beats still to arrive
  // wait in read order. A squash kills a suffix of the ids and gives back
  // everything they hold.
  typedef struct {
    logic [MID_W-1:0] mid;
    int               index;  // beat of its load
    bit               last;
  } beat_t;

  int                held             [MIDS];
  int                next_index       [MIDS];  // next beat expected on rdat
  int                sent_index       [MIDS];  // next beat to arrive
  beat_t             arriving         [   $];
  logic  [MID_W-1:0] tail;

  int                errors = 0;
  int                taken = 0;
  int                squash_takes = 0;
  int                squashes = 0;
  int                cycle = 0;

  function automatic int live_ids();
    return int'(MID_W'(tail - head_ptr));
  endfunction

  function automatic int held_sum();
    int sum = 0;
    for (int m = 0; m < MIDS; m++) sum += held[m];
    return sum;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // One cycle with the given inputs. Outputs are sampled before the edge and
  // the reference follows the handshakes that the edge completes.
  task automatic step(input bit do_res, input bit same_id, input int beats, input bit do_wr,
                      input bit ready, input bit do_squash, input int kill_from);
    beat_t b;
    logic [MID_W-1:0] mid;
    mid          = same_id ? tail - 1'b1 : tail;
    res_valid    = do_res;
    res_beats    = 3'(beats);
    res_mid      = mid;
    squash_valid = do_squash;
    mid_dead     = '0;
    if (do_squash) begin
      for (int age = kill_from; age < live_ids(); age++)
      mid_dead[MID_W'(head_ptr+MID_W'(age))] = 1'b1;
    end
    wr_valid = 1'b0;
    if (do_wr && arriving.size() != 0 && !mid_dead[arriving[0].mid]) begin
      b        = arriving.pop_front();
      wr_valid = 1'b1;
      wr_mid   = b.mid;
      wr_last  = b.last;
      wr_data  = MEM_DW'({b.mid, 16'(b.index)});
    end
    rdat_ready = ready;
    #1;

    // Handshakes of this cycle
    if (rdat_valid && rdat_ready) begin
      logic [MID_W-1:0] m;
      m = rdat_mid;
      taken++;
      if (do_squash) squash_takes++;
      if (held[m] == 0) fail($sformatf("beat of id %0d taken beyond its reservation", m));
      else held[m]--;
      if (rdat_data[15:0] != 16'(next_index[m]))
        fail($sformatf("id %0d beat %0d taken, expected beat %0d", m, rdat_data[15:0], next_index[m]
             ));
      next_index[m]++;
    end
    if (do_res) begin
      if (!same_id) begin
        held[mid]       = 0;
        next_index[mid] = 0;
        sent_index[mid] = 0;
        tail            = tail + 1'b1;
      end
      held[mid] += beats;
      for (int i = 0; i < beats; i++) begin
        arriving.push_back('{mid: mid, index: sent_index[mid], last: i == beats - 1});
        sent_index[mid]++;
      end
    end
    if (do_squash) begin
      squashes++;
      for (int m = 0; m < MIDS; m++) if (mid_dead[m]) held[m] = 0;
      arriving = arriving.find(x) with (!mid_dead[x.mid]);
      tail     = head_ptr + MID_W'(kill_from);
    end

    @(posedge clk);
    #1;
    cycle++;

    // An id leaves the window once it holds no beats.
    if (live_ids() != 0 && held[head_ptr] == 0 && !do_squash) head_ptr = head_ptr + 1'b1;

    if (int'(LDBUF_BEATS) - int'(space) != held_sum())
      fail($sformatf("space %0d with %0d beats held", space, held_sum()));
  endtask

  initial begin
    int seed = 1;
    int count = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("count=%d", count));
    void'($urandom(seed));

    rst          = 1'b1;
    res_valid    = 1'b0;
    squash_valid = 1'b0;
    wr_valid     = 1'b0;
    rdat_ready   = 1'b0;
    mid_dead     = '0;
    head_ptr     = '0;
    tail         = '0;
    for (int m = 0; m < MIDS; m++) held[m] = 0;
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;

    // DIRECTED: FIRST BEAT TAKEN IN THE CYCLE OF ITS OWN SQUASH
    step(1'b1, 1'b0, 4, 1'b0, 1'b0, 1'b0, 0);
    for (int i = 0; i < 4; i++) step(1'b0, 1'b0, 0, 1'b1, 1'b0, 1'b0, 0);
    while (!rdat_valid) step(1'b0, 1'b0, 0, 1'b0, 1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0, 1'b0, 1'b1, 1'b1, 0);
    if (squash_takes != 1) fail("the directed beat was not taken in the squash cycle");
    repeat (4) step(1'b0, 1'b0, 0, 1'b0, 1'b1, 1'b0, 0);
    if (space != PTR_W'(LDBUF_BEATS) || !empty)
      fail($sformatf("space %0d after the squash", space));

    // RANDOM TRAFFIC
    for (int i = 0; i < count; i++) begin
      int beats;
      bit same_id;
      bit do_res;
      bit do_squash;
      int kill_from;
      beats     = 1 + $urandom_range(3);
      same_id   = live_ids() != 0 && $urandom_range(3) == 0;
      do_res    = (same_id || live_ids() < SLOTS) && int'(space) >= beats && $urandom_range(2) == 0;
      do_squash = live_ids() != 0 && $urandom_range(40) == 0;
      kill_from = do_squash ? $urandom_range(live_ids() - 1) : 0;
      if (do_squash) do_res = 1'b0;
      step(do_res, same_id, beats, $urandom_range(3) != 0, $urandom_range(2) != 0, do_squash,
           kill_from);
    end

    // DRAIN
    repeat (200) step(1'b0, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
    if (held_sum() != 0 || !empty) fail($sformatf("%0d beats held after the drain", held_sum()));

    if (errors == 0) begin
      $display("PASS ldbuf seed %0d: %0d beats taken, %0d of them in squash cycles, %0d squashes",
               seed, taken, squash_takes, squashes);
    end else begin
      $display("FAIL ldbuf seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

  logic unused;
  assign unused = ^{rdat_err, rdat_last};

endmodule
