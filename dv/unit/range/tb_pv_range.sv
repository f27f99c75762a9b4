// Unit testbench of the PV-E range checker against a byte-level reference.
module tb_pv_range;
  import pv_pkg::*;

  localparam logic [31:0] TCM_BASE = 32'h8000_0000;
  localparam logic [31:0] TCM_BYTES = 32'h0020_0000;
  localparam int REGIONS = 4;
  localparam int LATENCY = 2;  // request accepted to response, without backpressure

  logic clk = 1'b0;
  logic rst;

  always #5 clk = !clk;

  pv_xlate_if xl ();
  pv_sdrain_if sdrain ();
  pv_csr_if csr ();

  pv_range #(
      .TCM_BASE (TCM_BASE),
      .TCM_BYTES(TCM_BYTES)
  ) u_dut (
      .clk_i (clk),
      .rst_i (rst),
      .xl    (xl),
      .sdrain(sdrain),
      .csr   (csr)
  );

  // REFERENCE
  // Region registers as the interface note defines them, kept in the
  // representation the checker is required to hold.
  logic [63:0] ref_base[REGIONS];
  logic [63:0] ref_ctrl[REGIONS];

  typedef struct {
    logic [63:0] vaddr;
    logic        fault;
    int          accepted_at;
  } expect_t;

  expect_t expected[$];

  int errors = 0;
  int checked = 0;
  int faults_seen = 0;
  int cycle = 0;
  int seed = 1;
  bit ready_random = 1'b1;

  function automatic logic [63:0] csr_mask(input bit limit);
    // Base keeps bits 31 to 12, the limit bits 32 to 12 and the three flags.
    return limit ? 64'h0000_0001_FFFF_F007 : 64'h0000_0000_FFFF_F000;
  endfunction

  function automatic bit byte_allowed(input logic [63:0] addr, input bit store);
    if (addr >= 64'h1_0000_0000) return 1'b0;
    if (addr >= 64'(TCM_BASE) && addr < 64'(TCM_BASE) + 64'(TCM_BYTES)) return 1'b1;
    for (int i = 0; i < REGIONS; i++) begin
      logic [63:0] lo;
      logic [63:0] hi;
      lo = {ref_base[i][63:12], 12'h000};
      hi = {ref_ctrl[i][63:12], 12'h000};
      if (ref_ctrl[i][2] && (store ? ref_ctrl[i][1] : ref_ctrl[i][0]) && addr >= lo && addr < hi) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit access_fault(input logic [63:0] vaddr, input int bytes, input bit store);
    for (int b = 0; b < bytes; b++) begin
      if (!byte_allowed(vaddr + 64'(b), store)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // STIMULUS HELPERS
  function automatic logic [63:0] pick_addr();
    logic [63:0] page;
    int kind;
    kind = $urandom_range(0, 9);
    case (kind)
      0, 1: page = 64'(TCM_BASE) + 64'($urandom_range(0, 511)) * 64'h1000;
      2: page = 64'(TCM_BASE) + 64'(TCM_BYTES) - 64'h1000 * 64'($urandom_range(0, 2));
      3: page = 64'(TCM_BASE) - 64'h1000 * 64'($urandom_range(1, 2));
      4, 5, 6: begin
        int r;
        r = $urandom_range(0, REGIONS - 1);
        page = {ref_base[r][63:12], 12'h000} + 64'h1000 * 64'($urandom_range(0, 6)) - 64'h1000;
      end
      7: begin
        int r;
        r = $urandom_range(0, REGIONS - 1);
        page = {ref_ctrl[r][63:12], 12'h000} - 64'h1000 * 64'($urandom_range(0, 1));
      end
      8: page = {32'($urandom_range(1, 3)) << 0, 32'($urandom) & 32'hFFFF_F000};
      default: page = {32'h0, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
    endcase
    return {page[63:12], 12'($urandom)};
  endfunction

  task automatic drive_idle();
    xl.req_valid    = 1'b0;
    xl.rsp_ready    = 1'b0;
    csr.valid       = 1'b0;
    csr.wen         = 1'b0;
    csr.addr        = '0;
    csr.wdata       = '0;
    sdrain.lsu_done = 1'b1;
    sdrain.mem_done = 1'b1;
  endtask

  // One CSR access at the next clock edge; reads are checked before the edge.
  task automatic csr_access(input int index, input bit limit, input bit write,
                            input logic [63:0] value);
    logic [63:0] want;
    @(negedge clk);
    csr.valid = 1'b1;
    csr.addr  = CSR_RGN0 + 12'(2 * index) + 12'(limit);
    csr.wen   = write;
    csr.wdata = value;
    #1;
    want = limit ? ref_ctrl[index] : ref_base[index];
    if (!csr.hit) fail($sformatf("CSR 0x%03x not hit", csr.addr));
    if (csr.rdata !== want) begin
      fail($sformatf("CSR 0x%03x reads %h, want %h", csr.addr, csr.rdata, want));
    end
    if (write) begin
      if (limit) ref_ctrl[index] = value & csr_mask(1'b1);
      else ref_base[index] = value & csr_mask(1'b0);
    end
    @(negedge clk);
    csr.valid = 1'b0;
    csr.wen   = 1'b0;
  endtask

  task automatic check_misses();
    // Addresses next to the region registers must not answer.
    foreach (csr_probe[i]) begin
      @(negedge clk);
      csr.valid = 1'b1;
      csr.addr  = csr_probe[i];
      csr.wen   = 1'b0;
      #1;
      if (csr.hit) fail($sformatf("CSR 0x%03x hit", csr.addr));
    end
    @(negedge clk);
    csr.valid = 1'b0;
  endtask

  logic [11:0] csr_probe[4] = '{12'h8CF, 12'h8D8, 12'h8C4, 12'h0D0};

  task automatic random_regions();
    for (int i = 0; i < REGIONS; i++) begin
      logic [63:0] base;
      logic [63:0] ctrl;
      int width;
      width = $urandom_range(1, 8);
      case ($urandom_range(
          0, 3
      ))
        0: base = 64'(TCM_BASE) + 64'(TCM_BYTES) + 64'h1000 * 64'($urandom_range(0, 16));
        1: base = 64'h1000 * 64'($urandom_range(0, 64));
        2: base = 64'hFFFF_F000 - 64'h1000 * 64'($urandom_range(0, 4));
        default: base = {$urandom, $urandom};
      endcase
      ctrl = (base & 64'hFFFF_FFFF_FFFF_F000) + 64'h1000 * 64'(width);
      ctrl[2:0] = 3'($urandom);
      if ($urandom_range(0, 7) == 0) ctrl = {$urandom, $urandom};
      csr_access(i, 1'b0, 1'b1, base);
      csr_access(i, 1'b1, 1'b1, ctrl);
    end
  endtask

  // TRAFFIC
  // Requests and responses are driven and sampled at the falling edge.
  task automatic traffic(input int count, input int ready_pct);
    int sent;
    int idle_cycles;
    logic [63:0] vaddr;
    int bytes;
    bit store;
    sent = 0;
    idle_cycles = 0;
    vaddr = pick_addr();
    bytes = $urandom_range(1, 4096 - int'(vaddr[11:0]) > 128 ? 128 : 4096 - int'(vaddr[11:0]));
    store = 1'($urandom);
    while (sent < count || expected.size() != 0) begin
      @(negedge clk);
      xl.req_valid = sent < count && $urandom_range(0, 99) < 80;
      xl.req_vaddr = vaddr;
      xl.req_bytes = 8'(bytes);
      xl.req_store = store;
      xl.req_slot  = 3'($urandom);
      xl.rsp_ready = $urandom_range(0, 99) < ready_pct;
      #1;
      if (xl.rsp_valid && xl.rsp_ready) begin
        expect_t head;
        if (expected.size() == 0) begin
          fail("response without a request");
        end else begin
          head = expected.pop_front();
          if (xl.rsp_paddr !== head.vaddr[PA_W-1:0]) begin
            fail($sformatf("paddr %h for vaddr %h", xl.rsp_paddr, head.vaddr));
          end
          if ((xl.rsp_fault != MMU_OK) !== head.fault
              || (head.fault && xl.rsp_fault != MMU_ACCESS_FAULT)) begin
            fail($sformatf("vaddr %h fault %0d, want %0d", head.vaddr, xl.rsp_fault, head.fault));
          end
          checked++;
          if (head.fault) faults_seen++;
        end
        idle_cycles = 0;
      end
      if (xl.req_valid && xl.req_ready) begin
        expected.push_back('{vaddr: vaddr, fault: access_fault(vaddr, bytes, store),
                           accepted_at: cycle});
        sent++;
        vaddr = pick_addr();
        bytes =
            $urandom_range(1, (4096 - int'(vaddr[11:0])) > 128 ? 128 : (4096 - int'(vaddr[11:0])));
        store = 1'($urandom);
        idle_cycles = 0;
      end
      if (sdrain.req) fail("drain requested");
      if (++idle_cycles > 200) begin
        fail("no progress for 200 cycles");
        return;
      end
    end
    @(negedge clk);
    xl.req_valid = 1'b0;
    xl.rsp_ready = 1'b0;
  endtask

  // With the response port always ready the latency is fixed.
  task automatic latency_check(input int count);
    int accepted_at;
    bit waiting;
    accepted_at = 0;
    waiting = 1'b0;
    for (int n = 0; n < count;) begin
      @(negedge clk);
      xl.rsp_ready = 1'b1;
      xl.req_valid = !waiting;
      xl.req_vaddr = pick_addr();
      xl.req_bytes = 8'd1;
      xl.req_store = 1'($urandom);
      #1;
      if (xl.rsp_valid) begin
        if (cycle - accepted_at != LATENCY) begin
          fail($sformatf("latency %0d, want %0d", cycle - accepted_at, LATENCY));
        end
        waiting = 1'b0;
        n++;
      end
      if (xl.req_valid && !xl.req_ready) fail("request refused by an idle checker");
      if (xl.req_valid && xl.req_ready) begin
        accepted_at = cycle;
        waiting = 1'b1;
      end
    end
    @(negedge clk);
    xl.req_valid = 1'b0;
    xl.rsp_ready = 1'b0;
  endtask

  // RESET
  task automatic reset_cycles(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      #1;
      if (xl.req_ready || xl.rsp_valid || sdrain.req) fail("handshake output high in reset");
      @(negedge clk);
    end
    rst = 1'b0;
    expected.delete();
    for (int i = 0; i < REGIONS; i++) begin
      ref_base[i] = '0;
      ref_ctrl[i] = '0;
    end
  endtask

  // Requests in flight when reset rises give no response afterwards.
  task automatic reset_mid_traffic();
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      xl.req_valid = 1'b1;
      xl.req_vaddr = pick_addr();
      xl.req_bytes = 8'd4;
      xl.req_store = 1'b0;
      xl.rsp_ready = 1'b0;
    end
    xl.req_valid = 1'b0;
    reset_cycles(3);
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      xl.rsp_ready = 1'b1;
      #1;
      if (xl.rsp_valid) fail("response after reset for a request made before it");
    end
    xl.rsp_ready = 1'b0;
  endtask

  // A request offered in the first cycle after reset is taken and checked
  // against the reset state of the regions.
  task automatic first_cycle_access();
    logic [63:0] vaddr;
    int waited;
    for (int pass = 0; pass < 2; pass++) begin
      vaddr = pass == 0 ? 64'(TCM_BASE) + 64'h40 : 64'h0000_1000;
      @(negedge clk);
      rst = 1'b1;
      xl.req_valid = 1'b1;
      xl.req_vaddr = vaddr;
      xl.req_bytes = 8'd8;
      xl.req_store = 1'b1;
      xl.rsp_ready = 1'b1;
      @(negedge clk);
      rst = 1'b0;
      for (int i = 0; i < REGIONS; i++) begin
        ref_base[i] = '0;
        ref_ctrl[i] = '0;
      end
      #1;
      if (!xl.req_ready) fail("request refused in the first cycle after reset");
      @(negedge clk);
      xl.req_valid = 1'b0;
      waited = 0;
      #1;
      while (!xl.rsp_valid && waited < 10) begin
        @(negedge clk);
        #1;
        waited++;
      end
      if (!xl.rsp_valid) begin
        fail("no response to the first request after reset");
      end else if ((xl.rsp_fault != MMU_OK) !== access_fault(vaddr, 8, 1'b1)) begin
        fail($sformatf("first request after reset: fault %0d for %h", xl.rsp_fault, vaddr));
      end
      @(negedge clk);
    end
    xl.rsp_ready = 1'b0;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive_idle();
    xl.req_vaddr = '0;
    xl.req_bytes = '0;
    xl.req_store = 1'b0;
    xl.req_slot = '0;
    rst = 1'b1;
    reset_cycles(4);

    // Reset state: every region disabled, only the window allowed
    for (int i = 0; i < REGIONS; i++) begin
      csr_access(i, 1'b0, 1'b0, '0);
      csr_access(i, 1'b1, 1'b0, '0);
    end
    check_misses();
    traffic(200, 100);
    latency_check(20);

    for (int round = 0; round < 12; round++) begin
      random_regions();
      for (int i = 0; i < REGIONS; i++) begin
        csr_access(i, 1'b0, 1'b0, '0);
        csr_access(i, 1'b1, 1'b0, '0);
      end
      traffic(300, round % 3 == 0 ? 100 : 50);
    end

    // Each reset alone, then in mid-traffic, then a request right after it
    random_regions();
    reset_cycles(1);
    for (int i = 0; i < REGIONS; i++) csr_access(i, 1'b1, 1'b0, '0);
    random_regions();
    reset_mid_traffic();
    traffic(100, 70);
    random_regions();
    first_cycle_access();
    traffic(100, 70);

    if (faults_seen == 0 || faults_seen == checked) fail("fault mix is degenerate");
    if (errors == 0) begin
      $display("PASS range seed %0d: %0d responses checked, %0d faults", seed, checked,
               faults_seen);
    end else begin
      $display("FAIL range seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
