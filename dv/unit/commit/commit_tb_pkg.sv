// Shared types of the commit unit testbench.
package commit_tb_pkg;
  import pv_pkg::*;

  typedef enum int {
    K_ALU,
    K_MUL,
    K_FP,
    K_PERM,
    K_SRET,
    K_LOAD,
    K_FOF,
    K_STORE,
    K_ILLEGAL,
    K_VSET,
    K_CSR,
    K_IRQ
  } kind_e;

  typedef enum int {
    F_OK,
    F_TRAP,
    F_TRIM
  } fate_e;

  // What the testbench intends an instruction to do
  typedef struct {
    kind_e       kind;
    int          latency;      // dispatch to completion, before ordering
    fate_e       fate;
    int          k;            // trap element or trimmed vl
    int          vl;
    int          rate;         // store translation: one element every rate cycles
    int          issue_len;    // load run-ahead: cycles to issue every read, 0 for the latency
    int          queue_wait;   // cycles in the dispatch queue before a slot may be taken
    logic        bus_error;    // load fault from the R channel, in the queued status once back
    int          write_delay;  // cycles from the start to the first register write
    int          nwrites;
    int          grps[3];
    logic [5:0]  cause;
    logic [63:0] scalar;
    logic [4:0]  fflags;
    logic        vxsat;
    int          csr_addr;
    logic        csr_wen;
    logic [63:0] csr_wdata;
  } item_t;

  function automatic item_t default_item(kind_e kind);
    item_t it;
    it.kind        = kind;
    it.latency     = 4;
    it.fate        = F_OK;
    it.k           = 0;
    it.vl          = 16;
    it.rate        = 1;
    it.issue_len   = 0;
    it.queue_wait  = 0;
    it.bus_error   = 1'b0;
    it.write_delay = 0;
    it.nwrites     = 0;
    it.grps        = '{0, 0, 0};
    it.cause       = CAUSE_LD_PAGE;
    it.scalar      = 64'h0;
    it.fflags      = 5'h0;
    it.vxsat       = 1'b0;
    it.csr_addr    = CSR_VXSAT;
    it.csr_wen     = 1'b0;
    it.csr_wdata   = 64'h0;
    return it;
  endfunction

  // Run-ahead state of a memory id, as the memory path reports it
  typedef struct packed {
    logic              mem;        // load or store
    logic              started;    // taken by the address pipeline
    logic              ended;      // every request issued, up to a fault or stop
    logic              clean;
    logic              fault;
    logic              stop;
    logic              stop_req;
    logic              bus_error;
    logic              data_back;  // every issued read has returned
    logic              killed;
    logic              entered;    // has taken its window slot
    logic [5:0]        cause;
    logic [63:0]       tval;
    logic [ELEM_W-1:0] vstart;
  } ra_t;

  function automatic fu_e kind_fu(kind_e kind);
    case (kind)
      K_ALU:   return FU_ALU;
      K_MUL:   return FU_MUL;
      K_FP:    return FU_FPU;
      K_PERM:  return FU_PERM;
      K_SRET:  return FU_PERM;
      K_LOAD:  return FU_LD;
      K_FOF:   return FU_LD;
      K_STORE: return FU_ST;
      default: return FU_NONE;
    endcase
  endfunction

  function automatic logic kind_slotless(kind_e kind);
    return kind == K_VSET || kind == K_CSR || kind == K_IRQ;
  endfunction

  function automatic logic [31:0] kind_insn(kind_e kind, int unsigned salt);
    logic [31:0] insn;
    insn = {salt[24:0], 7'b0};
    case (kind)
      K_LOAD, K_FOF: insn[6:0] = OPC_LOAD_FP;
      K_STORE:       insn[6:0] = OPC_STORE_FP;
      K_CSR:         insn[6:0] = OPC_SYSTEM;
      K_VSET: begin
        insn[6:0]   = OPC_OP_V;
        insn[14:12] = 3'b111;
      end
      default:       insn[6:0] = OPC_OP_V;
    endcase
    return insn;
  endfunction

  // Undo codeword of a group value, distinct per lane
  function automatic logic [LANES-1:0][CW_W-1:0] value_cw(logic [63:0] value);
    logic [LANES-1:0][CW_W-1:0] cw;
    for (int l = 0; l < LANES; l++) cw[l] = CW_W'({8'(l + 1), value});
    return cw;
  endfunction

endpackage
