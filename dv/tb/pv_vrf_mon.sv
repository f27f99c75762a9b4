// Shadow of the vector register file, rebuilt from the register write interface.
module pv_vrf_mon
  import pv_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
          pv_vrf_wr_if.mon wr
);

  import "DPI-C" function void pv_vrf_mon_group(
    input int grp,
    input bit [DLEN-1:0] data,
    input bit [LANES-1:0] poison
  );
  import "DPI-C" function void pv_vrf_mon_clear();
  import "DPI-C" function void pv_vrf_mon_lanes(
    input int grp,
    input bit [LANES-1:0] touched,
    input bit [LANES-1:0] whole,
    input bit [LANES-1:0] fresh_poison
  );

  export "DPI-C" function pv_vrf_mon_v0_word;

  logic [ DLEN-1:0] shadow     [NUM_GROUPS];
  logic [LANES-1:0] poisoned   [NUM_GROUPS];

  // The undo-log controls do not change the architectural state.
  logic             unused_log;
  assign unused_log = ^{wr.log, wr.slot};

  // RESTORED WORDS
  // The register file stores an undo restore's codeword as decoded, so a
  // saved single error comes back corrected and a double error as poison.
  logic [BANKS-1:0][LANES-1:0][LANE_W-1:0] raw_data;
  logic [BANKS-1:0][LANES-1:0]             raw_poison;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_raw_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_raw_lane
      logic [       CW_W-1:0] unused_cw;
      logic                   unused_single;
      logic                   unused_double;
      logic [ECC_CHECK_W-1:0] unused_syndrome;

      pv_common_secded_dec #(
          .DATA_W(LANE_W)
      ) u_dec (
          .cw_i      (wr.raw_cw[bank][lane]),
          .data_o    (raw_data[bank][lane]),
          .poison_o  (raw_poison[bank][lane]),
          .cw_o      (unused_cw),
          .single_o  (unused_single),
          .double_o  (unused_double),
          .syndrome_o(unused_syndrome)
      );
    end
  end

  // V0 COPY READ-BACK
  // The soak reads the stored codewords of the v0 copy, which no port shows.
  function automatic void pv_vrf_mon_v0_word(input int bank, input int word,
                                             output bit [CW_W-1:0] cw);
    cw = (bank == 0) ? u_vrf.g_bank[0].u_bank.u_v0_copy.mem[word] :
        u_vrf.g_bank[1].u_bank.u_v0_copy.mem[word];
  endfunction

  // SHADOW UPDATE
  // A raw write restores whole lane words.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shadow[g]   <= '0;
        poisoned[g] <= '0;
      end
      pv_vrf_mon_clear();
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (wr.valid[b]) begin
          automatic int grp = BANKS * int'(wr.row[b]) + b;
          automatic logic [DLEN-1:0] data = shadow[grp];
          automatic logic [LANES-1:0] poison = poisoned[grp];
          automatic bit [LANES-1:0] touched = '0;
          automatic bit [LANES-1:0] whole = '0;
          automatic bit [LANES-1:0] fresh_poison = '0;
          if (wr.raw[b]) begin
            for (int l = 0; l < LANES; l++) begin
              data[l*LANE_W+:LANE_W] = raw_data[b][l];
              poison[l] = raw_poison[b][l];
              touched[l] = 1'b1;
              whole[l] = 1'b1;
            end
          end else begin
            for (int i = 0; i < DLEN_B; i++) begin
              if (wr.be[b][i]) data[8*i+:8] = wr.data[b][8*i+:8];
            end
            // A lane word keeps its poison when some of its bytes are kept
            for (int l = 0; l < LANES; l++) begin
              touched[l] = |wr.be[b][l*(LANE_W/8)+:(LANE_W/8)];
              whole[l] = &wr.be[b][l*(LANE_W/8)+:(LANE_W/8)];
              if (touched[l]) poison[l] = wr.poison[b][l] || (poison[l] && !whole[l]);
              fresh_poison[l] = touched[l] && wr.poison[b][l];
            end
          end
          shadow[grp]   <= data;
          poisoned[grp] <= poison;
          pv_vrf_mon_group(grp, data, poison);
          pv_vrf_mon_lanes(grp, touched, whole, fresh_poison);
        end
      end
    end
  end

endmodule

`ifdef PV_BUILD_E
bind pv_vpu_e pv_vrf_mon u_pv_vrf_mon (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .wr   (vrf_wr)
);
`else
bind pv_vpu_a pv_vrf_mon u_pv_vrf_mon (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .wr   (vrf_wr)
);
`endif
