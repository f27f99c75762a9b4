// Port terminator for a functional unit that is not part of this build.
module pv_fu_absent (
    pv_fu_if.fu    fu,
    pv_opreq_if.fu op,
    pv_wb_if.fu    wb,
    pv_cpl_if.fu   cpl
);

  assign fu.ready         = 1'b0;

  assign op.req_valid     = 1'b0;
  assign op.req_slot      = '0;
  assign op.req_en        = '0;
  assign op.req_grp       = '0;
  assign op.req_last      = '0;
  assign op.req_mask_en   = 1'b0;
  assign op.req_mask_elem = '0;

  assign wb.valid         = 1'b0;
  assign wb.slot          = '0;
  assign wb.grp           = '0;
  assign wb.data          = '0;
  assign wb.be            = '0;
  assign wb.poison        = '0;
  assign wb.last          = 1'b0;

  assign cpl.valid        = 1'b0;
  assign cpl.cpl          = '0;

endmodule
