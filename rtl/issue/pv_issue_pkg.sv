// Pre-decoded instruction fields held in the issue queue.
package pv_issue_pkg;
  import pv_pkg::*;

  // INSTRUCTION CLASS
  typedef enum logic [1:0] {
    CLS_VEC = 2'd0,  // takes a window slot
    CLS_CFG = 2'd1,  // vsetvli, vsetivli, vsetvl
    CLS_CSR = 2'd2   // vector or custom CSR access
  } iclass_e;

  // OPERAND REGISTER COUNT
  typedef enum logic [1:0] {
    EMUL_LMUL  = 2'd0,  // 2**delta x LMUL
    EMUL_EEW   = 2'd1,  // EEW/SEW x LMUL, EEW from the pre-decoded eew
    EMUL_FIXED = 2'd2   // 2**delta registers whatever vtype holds
  } emul_mode_e;

  typedef struct packed {
    emul_mode_e        mode;
    logic signed [2:0] delta;
  } shape_t;

  // DESTINATION AGAINST SOURCE OVERLAP
  typedef enum logic [2:0] {
    OVL_FREE  = 3'd0,  // same EEW
    OVL_NONE  = 3'd1,
    OVL_LOW   = 3'd2,  // allowed at the lowest register of the source only
    OVL_HIGH  = 3'd3,  // allowed at the top of the destination, source EMUL >= 1
    OVL_INDEX = 3'd4   // indexed load: by EEW against SEW, none for segments
  } ovl_e;

  // FLOATING-POINT WIDTH RULE
  typedef enum logic [1:0] {
    FPW_NONE = 2'd0,
    FPW_SEW  = 2'd1,  // SEW is a float format
    FPW_WIDE = 2'd2,  // 2 x SEW is a float format
    FPW_BOTH = 2'd3   // SEW and 2 x SEW are float formats
  } fpw_e;

  // AVL SOURCE OF THE VSETVL FAMILY
  typedef enum logic [1:0] {
    AVL_REG  = 2'd0,
    AVL_IMM  = 2'd1,
    AVL_MAX  = 2'd2,  // rs1 = x0, rd != x0
    AVL_KEEP = 2'd3   // rs1 = x0, rd = x0
  } avl_e;

  // CSR RESPONDER
  typedef enum logic [2:0] {
    CSRP_OWN    = 3'd0,
    CSRP_COMMIT = 3'd1,
    CSRP_VRF    = 3'd2,
    CSRP_ERR    = 3'd3,
    CSRP_RANGE  = 3'd4   // PV-E range regions
  } csr_port_e;

  typedef struct packed {
    iclass_e         cls;
    logic            illegal;      // encoding is reserved or its unit is absent
    fu_e             fu;
    logic            uses_vtype;   // vill and the vtype rules apply
    logic            vstart_zero;  // reserved with vstart != 0
    logic            is_load;
    logic            is_store;
    logic            is_ff;
    logic [2:0]      eew;          // memory EEW, index EEW, or 16 for vrgatherei16
    logic            wide_vd;
    logic            wide_vs2;
    logic            mask_vd;
    logic            scalar_ret;
    logic            is_fp;
    logic [1:0]      sew_min;      // lowest legal SEW code (extensions)
    fpw_e            fpw;
    // operands
    logic            vd_wr;
    logic            vd_rd;
    logic            vd_seg;       // vd group repeats for every field
    shape_t          vd_shape;
    logic            v0_dest_ok;   // a masked form may write v0
    logic            vs2_rd;
    shape_t          vs2_shape;
    ovl_e            vs2_ovl;
    logic            vs1_rd;
    shape_t          vs1_shape;
    ovl_e            vs1_ovl;
    logic            v0_rd;
    // vsetvl family
    avl_e            avl;
    vtype_t          cfg_vtype;
    logic [VL_W-1:0] cfg_vlmax;
    logic [VL_W-1:0] cfg_vl;       // vl for every AVL source but AVL_KEEP
    // CSR access
    csr_port_e       csr_port;
    logic            csr_wen;
  } predecode_t;

  // DISPATCH-TIME CHECK RESULT
  typedef struct packed {
    logic            illegal;
    vreg_range_t     rd_vd;
    vreg_range_t     rs_vd;
    vreg_range_t     rs_vs1;
    vreg_range_t     rs_vs2;
    logic            rs_v0;
    logic [VL_W-1:0] cfg_vl;   // new vl of a vsetvl-family instruction
  } check_t;

  // HELPERS
  function automatic shape_t shape(input emul_mode_e mode, input logic signed [2:0] delta);
    shape_t result;
    result.mode  = mode;
    result.delta = delta;
    return result;
  endfunction

  // LMUL as a signed power of two, 100 reads as -4 and is rejected by the caller
  function automatic logic signed [3:0] lmul_log2(input logic [2:0] vlmul);
    return {vlmul[2], vlmul};
  endfunction

endpackage
