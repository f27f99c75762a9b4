// Range checker of PV-E: physical addresses checked against the TCM window and four regions.
module pv_range
  import pv_pkg::*;
#(
    parameter logic [31:0] TCM_BASE  = 32'h8000_0000,  // 4 KiB aligned
    parameter logic [31:0] TCM_BYTES = 32'h0020_0000   // multiple of 4 KiB
) (
    input logic clk_i,
    input logic rst_i,

    pv_xlate_if.xlate  xl,
    pv_sdrain_if.xlate sdrain,
    pv_csr_if.slave    csr
);

  localparam int REGIONS = 4;
  localparam int RGN_W = $clog2(REGIONS);
  localparam int TCM_AW = 32;  // address bits carried by the TCM port
  localparam int GRAN_W = TCM_AW - PAGE_OFS_W;  // granule number of an address below 4 GiB

  localparam logic [GRAN_W:0] WINDOW_LO = {1'b0, TCM_BASE[TCM_AW-1:PAGE_OFS_W]};
  localparam logic [TCM_AW:0] WINDOW_END = {1'b0, TCM_BASE} + {1'b0, TCM_BYTES};
  localparam logic [GRAN_W:0] WINDOW_HI = WINDOW_END[TCM_AW:PAGE_OFS_W];

  // pvrgnc_i fields
  localparam int RGNC_READ = 0;
  localparam int RGNC_WRITE = 1;
  localparam int RGNC_EN = 2;

  // REGION REGISTERS
  logic [REGIONS-1:0][GRAN_W-1:0] rgn_base;
  logic [REGIONS-1:0][  GRAN_W:0] rgn_limit;  // may be 4 GiB, so one bit wider
  logic [REGIONS-1:0]             rgn_read;
  logic [REGIONS-1:0]             rgn_write;
  logic [REGIONS-1:0]             rgn_en;

  // SKID ENTRY
  logic                           sk_valid;
  logic [   PA_W-1:0]             sk_addr;
  logic                           sk_high;
  logic                           sk_store;
  logic                           req_fire;

  // CHECK STAGE
  logic                           s1_valid;
  logic                           s1_load;
  logic [   PA_W-1:0]             s1_addr;
  logic                           s1_high;  // address bits above 31 set
  logic                           s1_store;
  logic [   GRAN_W:0]             s1_gran;
  logic                           s1_in_window;
  logic [REGIONS-1:0]             s1_in_region;
  logic                           s1_allowed;
  logic                           s1_adv;

  // RESPONSE STAGE
  logic                           s2_valid;
  logic [   PA_W-1:0]             s2_addr;
  logic                           s2_fault;
  logic                           s2_free;

  // CSR ACCESS
  logic                           csr_hit;
  logic [  RGN_W-1:0]             csr_region;
  logic                           csr_limit;  // odd address: pvrgnc_i

  // ================================================================
  // CSR ACCESS
  // ================================================================

  assign csr_hit    = csr.valid && csr.addr[11:3] == CSR_RGN0[11:3];
  assign csr_region = csr.addr[RGN_W:1];
  assign csr_limit  = csr.addr[0];

  assign csr.hit    = csr_hit;

  // Only the bits the TCM port can address are kept. The others read as zero.
  always_comb begin
    csr.rdata = '0;
    if (csr_limit) begin
      csr.rdata[TCM_AW:PAGE_OFS_W] = rgn_limit[csr_region];
      csr.rdata[RGNC_READ]         = rgn_read[csr_region];
      csr.rdata[RGNC_WRITE]        = rgn_write[csr_region];
      csr.rdata[RGNC_EN]           = rgn_en[csr_region];
    end else begin
      csr.rdata[TCM_AW-1:PAGE_OFS_W] = rgn_base[csr_region];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rgn_base  <= '0;
      rgn_limit <= '0;
      rgn_read  <= '0;
      rgn_write <= '0;
      rgn_en    <= '0;
    end else if (csr_hit && csr.wen) begin
      if (csr_limit) begin
        rgn_limit[csr_region] <= csr.wdata[TCM_AW:PAGE_OFS_W];
        rgn_read[csr_region]  <= csr.wdata[RGNC_READ];
        rgn_write[csr_region] <= csr.wdata[RGNC_WRITE];
        rgn_en[csr_region]    <= csr.wdata[RGNC_EN];
      end else begin
        rgn_base[csr_region] <= csr.wdata[TCM_AW-1:PAGE_OFS_W];
      end
    end
  end

  // ================================================================
  // CHECK
  // ================================================================

  // The request ready is the skid entry's valid bit, so the response ready
  // never passes through both stages into the load-store unit. A request
  // offered while the check stage is held waits in the skid entry, and one
  // offered to an empty skid goes straight to the check stage.
  assign xl.req_ready = !sk_valid && !rst_i;
  assign req_fire     = xl.req_valid && xl.req_ready;
  assign s2_free      = !s2_valid || xl.rsp_ready;
  assign s1_load      = !s1_valid || s2_free;
  assign s1_adv       = s1_valid && s2_free;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sk_valid <= 1'b0;
    end else if (s1_load) begin
      sk_valid <= 1'b0;
    end else if (req_fire) begin
      sk_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      sk_addr  <= xl.req_vaddr[PA_W-1:0];
      sk_high  <= |xl.req_vaddr[VA_W-1:TCM_AW];
      sk_store <= xl.req_store;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_valid <= 1'b0;
    end else if (s1_load) begin
      s1_valid <= sk_valid || req_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load && sk_valid) begin
      s1_addr  <= sk_addr;
      s1_high  <= sk_high;
      s1_store <= sk_store;
    end else if (s1_load && req_fire) begin
      s1_addr  <= xl.req_vaddr[PA_W-1:0];
      s1_high  <= |xl.req_vaddr[VA_W-1:TCM_AW];
      s1_store <= xl.req_store;
    end
  end

  // A request never leaves its 4 KiB page and every boundary sits on a 4 KiB
  // granule, so checking the granule covers every byte of the request.
  assign s1_gran      = {1'b0, s1_addr[TCM_AW-1:PAGE_OFS_W]};
  assign s1_in_window = s1_gran >= WINDOW_LO && s1_gran < WINDOW_HI;

  always_comb begin
    for (int i = 0; i < REGIONS; i++) begin
      s1_in_region[i] = rgn_en[i] && (s1_store ? rgn_write[i] : rgn_read[i])
                     && s1_gran >= {1'b0, rgn_base[i]} && s1_gran < rgn_limit[i];
    end
  end

  assign s1_allowed = !s1_high && (s1_in_window || |s1_in_region);

  // ================================================================
  // RESPONSE
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s2_valid <= 1'b0;
    end else if (s2_free) begin
      s2_valid <= s1_adv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s2_addr  <= s1_addr;
      s2_fault <= !s1_allowed;
    end
  end

  assign xl.rsp_valid = s2_valid && !rst_i;
  assign xl.rsp_paddr = s2_addr;
  assign xl.rsp_fault = s2_fault ? MMU_ACCESS_FAULT : MMU_OK;

  // ================================================================
  // SHOOTDOWN DRAIN
  // ================================================================

  // Nothing is cached, so no drain is ever started.
  assign sdrain.req   = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{sdrain.lsu_done, sdrain.mem_done, xl.req_bytes, xl.req_slot,
                           csr.wdata[XLEN-1:TCM_AW+1], csr.wdata[PAGE_OFS_W-1:RGNC_EN+1]};

endmodule
