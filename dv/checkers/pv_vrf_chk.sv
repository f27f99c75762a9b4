// Assertions on the register file ports, its write pipeline and its error output.
module pv_vrf_chk
  import pv_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_i,
    input logic                                ready_o,
    input logic                                walking,
    input logic     [ BANKS-1:0]               wr_valid,
    input logic     [ BANKS-1:0]               wr_log,
    input logic     [ BANKS-1:0][RD_PORTS-1:0] rd_valid,
    input logic     [NUM_FU-1:0]               mask_valid,
    input logic                                mask_checked,
    input logic     [ BANKS-1:0]               cap_valid,
    input logic     [ BANKS-1:0]               stage2_valid,
    input logic     [ BANKS-1:0]               inject,
    input logic                                err_valid,
    input logic                                err_ready,
    input err_rec_t                            err_rec
);

  // ONE ARRAY WRITE PER BANK
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_write :
    assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(
        {walking, stage2_valid[bank], inject[bank]}
    ));

    // UNDO CAPTURE TIMING
    a_capture_after_log :
    assert property (@(posedge clk_i) disable iff (rst_i)
        wr_valid[bank] && wr_log[bank] && ready_o |-> ##2 cap_valid[bank]);

    a_capture_has_log :
    assert property (@(posedge clk_i) disable iff (rst_i) cap_valid[bank] |-> $past(
        wr_valid[bank] && wr_log[bank], 2
    ));
  end

  // CLEAR WALK
  a_ready_stable :
  assert property (@(posedge clk_i) disable iff (rst_i) ready_o |=> ready_o);

  a_ready_after_walk :
  assert property (@(posedge clk_i) disable iff (rst_i) walking |-> !ready_o);

  a_idle_until_ready :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !ready_o |-> wr_valid == '0 && rd_valid == '0 && mask_valid == '0);

  // MASK READ CHECKS
  a_mask_check_after_request :
  assert property (@(posedge clk_i) disable iff (rst_i) mask_checked |-> $past(mask_valid != '0));

  // ERROR RECORD HANDSHAKE
  a_err_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      err_valid && !err_ready |=> err_valid && $stable(
      err_rec
  ));

endmodule

bind pv_vrf pv_vrf_chk u_vrf_chk (
    .clk_i       (clk_i),
    .rst_i       (rst_i),
    .ready_o     (ready_o),
    .walking     (walking),
    .wr_valid    (wr.valid),
    .wr_log      (wr.log),
    .rd_valid    (rd.req_valid),
    .mask_valid  (mask.req_valid),
    .mask_checked(|v0_read),
    .cap_valid   (undo.cap_valid),
    .stage2_valid({g_bank[1].u_bank.s2_valid, g_bank[0].u_bank.s2_valid}),
    .inject      ({g_bank[1].u_bank.inject, g_bank[0].u_bank.inject}),
    .err_valid   (err.valid),
    .err_ready   (err.ready),
    .err_rec     (err.rec)
);
